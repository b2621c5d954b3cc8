#!/usr/bin/env bash
# mutant 37 against the design, as two copies of the write master's line setup (fb_wdma_setup): the mutant's
# component register may hold 3 where the design's holds 0, and every other register and every output must
# be equal in every cycle from reset; k-induction, so the proof is unbounded
# usage: m37.sh [WORK [MUTANT]]; with another mutant of the same file in place of 37 the proof must fail
default=37
module=fb_wdma_setup
sources=rtl/fb_wdma_setup.v
anchor=
# comp_q picks the destination base, and its default branch is that of component 0
loose=comp_q
pair=0:3
limit=1800
verdict="two line setups of the write master agree in every output and register from reset, the component register excepted as 0 against 3"
source "$(dirname "$0")/prove.sh"
