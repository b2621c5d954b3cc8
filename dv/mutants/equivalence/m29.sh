#!/usr/bin/env bash
# mutant 29 against the design, as two whole decoder lanes: every output and every register of the mutant
# must equal the design's in every cycle from reset, except the run unit's busy flag while reset is asserted
# and in the first cycle after it; k-induction, so the proof is unbounded
# usage: m29.sh [WORK [MUTANT]]; with another mutant of the lane in place of 29 the proof must fail
default=29
module=fb_dlane
sources=list:dv/unit/fb_dlane/files.f
# the changed line is found by its text in the reset branch, so moved lines do not matter
anchor='if (!rst_ni) begin'
loose=u_run.index_busy_q
pair=
limit=3000
verdict="two whole decoder lanes agree in every output and register from reset"
source "$(dirname "$0")/prove.sh"
