#!/usr/bin/env python3
"""Run the top-level test list in the simulator and count the results.

Each test names a testbench test, a seed, the build parameters and, for coding tests, a frame and its
configuration. The reference model turns the frame into the expected packets and reconstruction before the
simulator runs. The closing line is "N passed, N failed". The exit status is 0 when every failure is listed in
dv/known_failures.txt with a reason, and 1 on any other failure or on a test that could not run.
"""

import argparse
import collections
import concurrent.futures
import importlib.util
import os
import pathlib
import random
import re
import subprocess
import sys
import zlib

ROOT = pathlib.Path(__file__).resolve().parents[2]
GENERATOR = ROOT / "dv" / "tests" / "cases" / "gen_frames.py"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
SIM_MAKEFILE = "tools/sim.mk"
TOP = ROOT / "rtl" / "fb_top.v"


def design_has_color():
    """Whether fb_top has the COLOR parameter of the color release, from its parameter list."""
    header = TOP.read_text().split(");", 1)[0] if TOP.exists() else ""
    return re.search(r"\bCOLOR\s*=", header) is not None


HAS_COLOR = design_has_color()


def build_color(entry):
    """COLOR for the build of a test: None for a design without the parameter, else the test's or the default."""
    if not HAS_COLOR:
        return None
    return 1 if entry["color"] is None else entry["color"]


def test(name, kind, lanes=8, max_bits=16, seed=1, frame=None, near=0, lock=0, restart=16, plusargs=(),
         drop=(), flip=(), frames=1, second=None, group="quick", cut=(), extend=(), shorten=(), segments=None,
         stop_after=None, write_errors=None, owed_at_new_frame=None, restart_after_stop=False, drawn=None,
         thresholds=(0, 0, 0), near_must_move=True, note="",
         sequence=None, rate=None, near_map=False, step=False, beats_cover=False, loop_targets=(), mode=0,
         color=None, premise=None, mix=None, reserved=()):
    """One entry of the list.

    second holds the NEAR, lock mask and band length after an encoder restart, and in a reenable_config test
    also the next frame's frame and MODE. Link faults are given by packet
    index in the stream: drop, flip (packet, beat, bit; beat -1 is the trailer), cut (packet, beats kept, the last
    of them with tlast) and extend (packet, copies of the trailer sent after it, the last with tlast). shorten
    (packet, bits) cuts a packet's payload to a whole number of beats, with LENGTH and the CRC made to match, so
    it passes the receive checks but cannot be decoded; it is built into the stream of a decode_loss test. segments
    builds the stream of a decode_loss test from pieces of frames (see build_segments), stop_after ends its link
    before that packet index and then disables the decoder, restart_after_stop then enables it again for the whole
    clean stream, or with "rest" for the packets after the stop, and write_errors names destination lines
    [first, end) whose writes are answered with SLVERR.
    owed_at_new_frame names destination lines [first, end) whose concealed lines may still be owed when their lane
    starts a new frame, so each is either written whole or never written.
    drawn gives a frame of any size as (class, width, height, bits); thresholds are the T1 to T3 registers,
    given to the device and the model alike. sequence names different frames of one size that are sent one after
    the other (frame is the first), rate holds the BUDGET bits and the RATE and RATE_THRESH fields, near_map codes
    the model's packets with a NEAR pattern in place of the ceiling, step checks the NEAR bounds of a frame far
    above the budget followed by a flat frame, and beats_cover needs decisions that the beats waiting made or let
    through. loop_targets names coding events of the decoder's loop that the model's coding of the test must
    reach (see loop_events).

    mode is the MODE of FRAME_FMT: 0 grayscale, 1 three components coded independently, 2 with the transform; a
    color test names a color frame of the generator. color is the build's COLOR parameter, the default build when
    None. premise names a property of the model's packets that the test needs (see check_premise), and mix names
    the MODE and frame of each frame of a mode_mix test. reserved (packet, value) sets bits [61:58] of header
    beat 0 of a grayscale packet, where a color packet has COMP and MODE, with the CRC made to match; it is built
    into the stream of a decode_loss test.
    """
    if sequence:
        frame, frames = sequence[0], len(sequence)
    if rate:
        plusargs = tuple(plusargs) + tuple(f"+{key}={value}" for key, value in rate.items())
    if drawn:
        kind_of_frame, width, height, bits = drawn
        frame = GENERATOR_MODULE.drawn_name(kind_of_frame, width, height, bits, lanes)
    return dict(name=name, kind=kind, lanes=lanes, max_bits=max_bits, seed=seed, frame=frame, near=near,
                lock=lock, restart=restart, plusargs=list(plusargs), drop=list(drop), flip=list(flip),
                frames=frames, second=second, group=group, cut=list(cut), extend=list(extend), segments=segments,
                shorten=list(shorten), stop_after=stop_after, write_errors=write_errors,
                owed_at_new_frame=owed_at_new_frame,
                restart_after_stop=restart_after_stop,
                drawn=drawn, thresholds=tuple(thresholds), near_must_move=near_must_move, note=note,
                sequence=sequence, rate=rate, near_map=near_map, step=step, beats_cover=beats_cover,
                loop_targets=tuple(loop_targets), mode=mode, color=color, premise=premise, mix=mix,
                reserved=list(reserved))


def load_generator():
    spec = importlib.util.spec_from_file_location("gen_frames", GENERATOR)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


GENERATOR_MODULE = load_generator()


STALLS = ("+ready=50", "+tx_stall=30", "+rx_gap=30")
# the random set, its first seeds also in the quick group
RANDOM_SEEDS = range(1, 101)
RANDOM_QUICK_SEEDS = range(1, 9)
RANDOM_PIXELS = 40000
# perf tests run at these memory seeds, as offsets to the test's own seed
PERF_SEEDS = (("", 0), ("_s2", 1000), ("_s3", 2000))
CONTAINER_BITS = (8, 10, 12, 16)
PACED = ("+period=617", "+check_targets=1")
UP_FRONT = ("+period=0", "+check_targets=1")
SLOW_MEMORY = ("+lat_min=100", "+lat_max=100")

# the processor and monitor ends of the requirements: 3840 wide, 12 bits, 16-bit containers at a 7680-byte stride
FIRMWARE_MEMORY = ("+src_fmt=3", "+src_stride=7680", "+dst_fmt=3", "+dst_stride=7680")
FIRMWARE_RATE = dict(budget=3600, upper=7200, lower=3600, watermark=255)


def test_list():
    tests = [
        test("reg_reset", "reg_reset"),
        test("reg_after_reset", "reg_after_reset", seed=2),
        test("config_error", "config_error", frame="flat_mid_s64_b8"),
    ]

    # encoder and decoder alone against the model, small frames of every class
    small = ["overlay_black_s64_b8", "overlay_ramp_s64_b10", "flat_zero_s64_b8", "flat_max_s64_b16",
             "ramp_h_s64_b12", "ramp_v_s64_b8", "noise_full_s64_b8", "noise_low_s64_b12", "phantom_s64_b12",
             "checker_s64_b8", "checker_s64_b16", "checker8_s64_b10", "checker_full_scale_s64_b12",
             "rawmix_s64_b10", "runedge_s64_b8_l8", "runedge_s64_b16_l8", "runedge_s128_b8_l8", "escape_s960_b16"]
    for index, frame in enumerate(small):
        tests.append(test(f"encode_{frame}", "encode", seed=10 + index, frame=frame))
        tests.append(test(f"decode_{frame}", "decode", seed=40 + index, frame=frame))
    # DEC_EN cleared and set again while a lane holds a packet, so no lane acts on the stop and every lane keeps
    # its frame, the stream decodes exactly and DEC_FRAMES counts each frame once
    for toggles in (1, 4):
        tests.append(test(f"dec_en_toggle_keeps_frame_t{toggles}", "decode_toggle", seed=900 + toggles, frames=2,
                          frame="phantom_s64_b12", plusargs=("+dec_toggle_every=40", f"+dec_toggles={toggles}")))
    # four toggles within one frame, as many as there are destination copies
    tests.append(test("dec_en_toggle_keeps_frame_in_frame", "decode_toggle", seed=905, frame="phantom_s64_b12",
                      plusargs=("+dec_toggle_every=24", "+dec_toggles=4")))
    # every lane acts on a stop in mid-frame and the link goes on with the same frame, whose next packet is
    # therefore a decoder frame start
    tests.append(test("stop_and_resume", "decode_loss", seed=906, frame="phantom_s64_b12", restart=4,
                      stop_after=5 * 8 + 3, restart_after_stop="rest"))

    # directed cases named in the design review
    tests += [
        test("overlay_near0", "loopback", seed=60, frame="overlay_black_s128_b8", lock=0x18, plusargs=STALLS),
        test("overlay_near3", "loopback", seed=61, frame="overlay_black_s128_b8", near=3, lock=0x18,
             plusargs=STALLS),
        test("checkerboard_raw", "loopback", seed=62, frame="checker_s64_b12", restart=4, plusargs=STALLS),
        test("raw_then_coded", "loopback", seed=63, frame="rawmix_s64_b12", restart=8, near=2),
        test("run_to_edge", "loopback", seed=64, frame="runedge_s128_b8_l8", plusargs=STALLS),
        test("escape_16bit", "loopback", seed=65, frame="escape_s960_b16"),
        # rows of a ramp, so the lines are coded, ending in runs that stop at the stripe edge or one pixel before
        test("run_to_edge_smooth", "loopback", seed=79, frame="runedge_smooth_s128_b8_l8", plusargs=STALLS),
        test("run_to_edge_smooth_b16", "loopback", seed=58, frame="runedge_smooth_s128_b16_l8", restart=4, near=2,
             plusargs=STALLS),
        test("near_change", "rate", seed=66, frame="phantom_s64_b12", near=7, lock=0x18, restart=4,
             plusargs=("+budget=40", "+upper=32", "+lower=8")),
        test("rate_watermark", "rate", seed=77, frame="noise_low_s960_b12", near=5, lock=0x02, restart=8,
             rate=dict(budget=900, upper=200, lower=150, watermark=10), beats_cover=True,
             plusargs=("+ready=50", "+tx_stall=70", "+rx_gap=30")),
        test("pulse_lost_in_reset", "pulse_in_reset", seed=67, frame="ramp_v_s64_b8"),
        test("missing_pulse", "sync_error", seed=68, frame="phantom_s64_b10", frames=2, plusargs=("+sync=missing",)),
        test("early_frame_start", "sync_error", seed=69, frame="phantom_s64_b10", frames=2,
             plusargs=("+sync=early",)),
        test("stop_quiet_source", "stop_quiet_source", seed=70, frame="overlay_ramp_s64_b8"),
        test("encoder_restart", "encoder_restart", seed=71, frame="phantom_s64_b12", frames=2,
             second=dict(near=4, lock=0x01, restart=8)),
        # the second frame, the first after the re-enable, is coded by the model as frame number 1
        test("encoder_reenable", "encoder_reenable", seed=78, frame="phantom_s64_b10",
             second=dict(near=0, lock=0, restart=16), plusargs=("+period=200",)),
        # the same at a pace where the next frame's pulses arrive before the continuing frame has been fetched
        test("encoder_reenable_fast", "encoder_reenable", seed=78, frame="phantom_s64_b10",
             second=dict(near=0, lock=0, restart=16), plusargs=("+period=20",)),
        # the registers of the next frame written while the continuing frame is coded, after the re-enable
        # when that frame is number 0 and before it when it is number 1; the next frame is numbered on, so it
        # takes the other copy than the continuing frame. Each frame has its own source and destination
        test("encoder_reenable_config_even", "reenable_config", seed=81, frame="phantom_s128_b10", restart=16,
             second=dict(frame="overlay_ramp_s128_b12", near=3, lock=0x18, restart=4),
             plusargs=("+period=20", "+tx_stall=30", "+config_at=after")),
        test("encoder_reenable_config_odd", "reenable_config", seed=82, frame="phantom_s128_b10", restart=16,
             frames=2, second=dict(frame="overlay_ramp_s128_b12", near=3, lock=0x18, restart=4),
             plusargs=("+period=20", "+tx_stall=30", "+config_at=before")),
        test("reset_mid_encode", "reset_mid", seed=72, frame="noise_full_s64_b12",
             plusargs=("+side=encoder", "+reset_at=700") + STALLS),
        test("reset_mid_decode", "reset_mid", seed=73, frame="overlay_black_s64_b8",
             plusargs=("+side=decoder", "+reset_at=400")),
        test("reset_mid_both", "reset_mid", seed=74, frame="phantom_s64_b12", plusargs=("+reset_at=1500",)),
        test("loss_at_band_end", "loopback", seed=75, frame="phantom_s64_b12", restart=4, drop=(3 * 8 + 2,)),
        test("outage_all_lanes", "loopback", seed=76, frame="phantom_s64_b12", restart=4,
             drop=tuple(range(2 * 8, 10 * 8))),
    ]

    # the decoder's loop at every NEAR, at 16 bits and at the low end: escapes, modulo wrap at both ends, clamp to
    # 0 and to MAXVAL, every case of the median with both signs, and every k, each checked to occur in the
    # model's coding of the test. Half of the stripes are locked at NEAR 0, the other half at the ceiling.
    for max_bits in (16, 8):
        tag = "b16" if max_bits == 16 else "m8"
        for near in range(16):
            lock = 0 if near == 0 else (0x55 if near % 2 else 0xAA)
            tests.append(test(f"loop_{tag}_near{near}", "loopback", max_bits=max_bits,
                              seed=300 + 20 * (max_bits == 8) + near, frame=f"loop_mix_s256_b{max_bits}",
                              near=near, lock=lock, restart=4, plusargs=STALLS if near % 2 else (),
                              loop_targets=("escape", "wrap", "clamp", "median")))
        tests.append(test(f"loop_{tag}_k", "loopback", max_bits=max_bits, seed=340 + max_bits,
                          frame=f"loop_k_s256_b{max_bits}", restart=0, plusargs=STALLS,
                          loop_targets=("k", "median")))
        # the model's packets into the receive port with NEAR 0 to 15 in turn, changing every 4 lines inside
        # bands of 16
        tests.append(test(f"loop_{tag}_near_map", "monitor", max_bits=max_bits, seed=350 + max_bits,
                          frame=f"loop_mix_tall_s256_b{max_bits}", near=15, restart=16, near_map=True,
                          plusargs=("+rx_gap=30",), loop_targets=("escape", "wrap", "clamp", "median")))
    # 8-bit frames on the 16-bit build
    for near, lock in ((2, 0x55), (13, 0xAA)):
        tests.append(test(f"loop_m16_b8_near{near}", "loopback", seed=360 + near, frame="loop_mix_s256_b8",
                          near=near, lock=lock, restart=4, plusargs=STALLS,
                          loop_targets=("escape", "wrap", "clamp", "median")))

    # near-lossless with locked stripes and a band every 4 lines
    for index, (frame, near) in enumerate([("phantom_s64_b12", 7), ("noise_low_s64_b16", 15), ("ramp_h_s64_b10", 1)]):
        tests.append(test(f"encode_{frame}_near{near}", "encode", seed=80 + index, frame=frame, near=near,
                          lock=0x18, restart=4))
        tests.append(test(f"loopback_{frame}_near{near}", "loopback", seed=85 + index, frame=frame, near=near,
                          lock=0x18, restart=4, plusargs=STALLS))

    # loopback with backpressure on every port, two frames back to back
    for index, frame in enumerate(["overlay_ramp_s64_b8", "phantom_s64_b12", "noise_full_s64_b16"]):
        tests.append(test(f"loopback_{frame}", "loopback", seed=90 + index, frame=frame, frames=2, plusargs=STALLS))
    tests.append(test("loopback_one_band", "loopback", seed=95, frame="phantom_s64_b10", restart=0,
                      plusargs=STALLS))

    # encoder and decoder context stores at every band end, at each band length, NEAR 0 and above
    for index, (name, frame, restart, near, lock) in enumerate([
            ("ctx_match_r1_near0", "rawmix_s128_b8", 1, 0, 0),
            ("ctx_match_r1_near2", "runedge_s128_b8_l8", 1, 2, 0x18),
            ("ctx_match_r4_near0", "runedge_s960_b8_l8", 4, 0, 0),
            ("ctx_match_r4_near7", "phantom_s128_b12", 4, 7, 0),
            ("ctx_match_r16_near5", "rawmix_s128_b12", 16, 5, 0),
            ("ctx_match_r0_near3", "rawmix_s128_b10", 0, 3, 0x81),
            ("ctx_match_r0_near1", "runedge_s960_b16_l8", 0, 1, 0)]):
        tests.append(test(name, "loopback", seed=150 + index, frame=frame, restart=restart, near=near,
                          lock=lock, plusargs=STALLS))

    # the two ends as the requirements' firmware drives them, full-width frames
    tests.append(test("processor_end", "rate", seed=150, near=3, lock=0x18, restart=16, rate=FIRMWARE_RATE,
                      sequence=["phantom_full_b12", "overlay_ramp_full_b12", "noise_low_full_b12"],
                      plusargs=FIRMWARE_MEMORY))
    tests.append(test("processor_end_step", "rate", seed=151, near=3, lock=0x18, restart=16, rate=FIRMWARE_RATE,
                      sequence=["noise_full_full_b12", "flat_mid_full_b12"], plusargs=FIRMWARE_MEMORY, step=True))
    tests.append(test("monitor_end", "monitor", seed=152, frame="phantom_full_b12", near=3, lock=0x18, restart=16,
                      near_map=True, plusargs=FIRMWARE_MEMORY))
    tests.append(test("monitor_end_faults", "monitor", seed=153, frame="phantom_full_b12", near=3, lock=0x18,
                      restart=16, near_map=True, drop=(8 * 21 + 5,), flip=((8 * 40 + 1, 4, 77),),
                      plusargs=FIRMWARE_MEMORY))

    # link faults, expected from the model's decode of the same faulty stream
    tests.append(test("loopback_drop", "loopback", seed=100, frame="phantom_s64_b12", restart=4, drop=(19,)))
    tests.append(test("loopback_flip", "loopback", seed=101, frame="overlay_black_s64_b8", restart=4,
                      flip=((12, 2, 37),)))
    tests.append(test("loopback_drop_flip", "loopback", seed=102, frame="noise_low_s64_b10", restart=8,
                      drop=(3, 64), flip=((40, 0, 100), (90, 3, 5))))

    # losses, concealment and the decoder's stop, against the model's decode of the same stream
    lane = 8
    tests += [
        # frame 7 cut after line 9; frame 263 (same low 8 bits) from line 6 to 12 on lanes 0-3 and from the band
        # start at line 8 to the end on lanes 4-7; then frame 263 again (65,536 frames on) from line 5 to 11.
        # The pace leaves the lanes time to write their owed lines before each new frame, as the model assumes
        test("frame_number_repeat", "decode_loss", seed=150, frame="phantom_s64_b12", restart=4,
             segments=[dict(frame=7, image="inverted", start=0, end=10),
                       dict(frame=263, image="inverted", start=6, end=13, starts=[6, 6, 6, 6, 8, 8, 8, 8],
                            ends=[13, 13, 13, 13, 16, 16, 16, 16]),
                       dict(frame=263, image="frame", start=5, end=12)],
             plusargs=("+period=300",)),
        test("loss_last_line_rl0", "loopback", seed=151, frame="phantom_s64_b12", restart=0, frames=2,
             drop=(15 * lane + 3, 15 * lane + 7), plusargs=STALLS),
        test("loss_one_line_all_lanes", "loopback", seed=152, frame="phantom_s64_b12", restart=4,
             drop=tuple(range(5 * lane, 6 * lane))),
        test("loss_write_backpressure", "loopback", seed=153, frame="phantom_s128_b12", restart=4,
             drop=(3 * lane + 1, 4 * lane + 6, 5 * lane + 2, 9 * lane + 5),
             plusargs=("+ready=15", "+lat_min=40", "+lat_max=160", "+rx_gap=20")),
        test("loss_write_errors", "loopback", seed=154, frame="phantom_s128_b12", restart=4,
             drop=(3 * lane + 1, 4 * lane + 6, 5 * lane + 2, 9 * lane + 5), write_errors=(4, 6),
             plusargs=("+ready=30",)),
        test("flip_each_beat", "loopback", seed=155, frame="overlay_black_s64_b8", restart=4,
             flip=((2 * lane + 1, 0, 20), (5 * lane + 2, 1, 100), (9 * lane + 3, 2, 127), (13 * lane + 4, -1, 7))),
        test("flip_header_checks", "loopback", seed=156, frame="overlay_black_s64_b8", restart=4,
             flip=((3 * lane + 0, 0, 3), (6 * lane + 5, 0, 71), (10 * lane + 6, 1, 40))),
        test("packet_cut_short", "loopback", seed=157, frame="phantom_s64_b12", restart=4,
             cut=((2 * lane + 1, 1), (6 * lane + 3, 2), (10 * lane + 5, 3)), plusargs=("+rx_gap=20",)),
        test("packet_overrun", "loopback", seed=158, frame="phantom_s64_b12", restart=4,
             extend=((3 * lane + 2, 1), (7 * lane + 6, 3)), plusargs=("+rx_gap=20",)),
        test("stop_quiet_link", "decode_loss", seed=159, frame="phantom_s64_b12", restart=4,
             drop=(5 * lane + 2, 9 * lane + 6), stop_after=11 * lane + 3),
        test("stop_and_restart", "decode_loss", seed=163, frame="overlay_black_s64_b8", restart=4,
             drop=(3 * lane + 4,), stop_after=7 * lane + 6, restart_after_stop=True),
        # lines 4 to 11 of frame 3 lost on every lane and found at line 12, then frame 4 follows at once through a
        # slow memory, so the lanes start it while they still owe lines of frame 3
        test("owed_at_new_frame", "decode_loss", seed=170, frame="phantom_s960_b12", restart=4,
             segments=[dict(frame=3, image="frame", start=0, end=16), dict(frame=4, image="frame", start=0, end=4)],
             drop=tuple(range(4 * lane, 12 * lane)), owed_at_new_frame=(4, 12),
             plusargs=("+ready=15", "+lat_min=60", "+lat_max=160", "+period=150")),
        # frame 5 at BITS 10 to line 7, then the same FRAME at BITS 12 from line 8: the geometry change starts a
        # new frame, whose lines 0 to 7 are lost and concealed as zeros, and the old frame's lines 8 to 15 stay
        # unwritten
        test("geometry_change", "decode_loss", seed=169, frame="phantom_s64_b10", restart=4,
             segments=[dict(frame=5, image="frame", start=0, end=8),
                       dict(frame=5, image="frame", start=8, end=16, bits=12)],
             plusargs=("+dst_fmt=3", "+period=300")),
        # frame 5 to line 7, then the same FRAME from line 8 with another WIDTH, HEIGHT or BITS: the lanes start a
        # new frame, and each frame goes to a destination of its own, checked with its own geometry, with the
        # counters read before the new frame's destination is programmed and at the end
        test("geometry_width", "decode_frames", seed=171, frame="phantom_s64_b10", restart=4,
             segments=[dict(frame=5, start=0, end=8), dict(frame=5, source="phantom_s128_b10", start=8, end=16)]),
        test("geometry_height", "decode_frames", seed=173, frame="phantom_s64_b10", restart=4,
             segments=[dict(frame=5, start=0, end=8), dict(frame=5, source=("phantom", 64, 24, 10), start=8,
                                                           end=24)]),
        test("geometry_bits_frames", "decode_frames", seed=175, frame="phantom_s64_b10", restart=4,
             segments=[dict(frame=5, start=0, end=8), dict(frame=5, start=8, end=16, bits=12)]),
        # the same changes with the new frame over the old frame's destination, a stride that holds both, so the
        # old frame is checked before the new one arrives and the new one at the end
        test("geometry_width_shared", "decode_frames", seed=176, frame="phantom_s64_b10", restart=4,
             segments=[dict(frame=5, start=0, end=8, dst_stride=192),
                       dict(frame=5, source="phantom_s128_b10", start=8, end=16, shared=True)]),
        test("geometry_width_narrower_shared", "decode_frames", seed=172, frame="phantom_s128_b12", restart=4,
             segments=[dict(frame=5, start=0, end=8),
                       dict(frame=5, source="phantom_s64_b12", start=8, end=16, shared=True)]),
        test("geometry_height_shared", "decode_frames", seed=177, frame="phantom_s64_b10", restart=4,
             segments=[dict(frame=5, start=0, end=8),
                       dict(frame=5, source=("phantom", 64, 24, 10), start=8, end=24, shared=True)]),
        test("geometry_height_shorter_shared", "decode_frames", seed=174, frame="phantom_s64_b10", restart=4,
             segments=[dict(frame=5, start=0, end=8),
                       dict(frame=5, source=("phantom", 64, 12, 10), start=8, end=12, shared=True)]),
        # a payload cut short with a matching LENGTH and CRC passes the receive checks and cannot be decoded
        test("malformed_payload", "decode_loss", seed=167, frame="noise_low_s960_b12", restart=4,
             shorten=((2 * lane + 3, 128), (9 * lane + 6, 256))),
        test("conceal_meets_decode", "decode_loss", seed=160, frame="noise_full_s960_b12", restart=8,
             drop=tuple(2 * lane + s for s in range(6)) + tuple(10 * lane + s for s in range(2, 8)),
             plusargs=("+ready=20", "+lat_min=60", "+lat_max=120")),
        # lane 2 loses lines 1, 5 and 9, so three runs of owed lines meet while everything is queued at once
        test("loss_three_runs", "decode_loss", seed=162, frame="phantom_s128_b12", restart=4,
             drop=(1 * lane + 2, 5 * lane + 2, 9 * lane + 2, 9 * lane + 5), plusargs=("+ready=15",)),
        # the longest wait of the receive port: every lane owes lines 1 to 39, lane 2 then loses lines 41 and 45,
        # so the packet of line 46 would start its third run while both its receive buffers are full, and the
        # oldest run is written behind the owed lines of the other lanes through a slow memory
        test("rx_wait_third_run", "decode_loss", seed=168, frame="phantom_full_b12", restart=4,
             drop=tuple(line * lane + s for line in range(1, 40) for s in range(lane)) + (41 * lane + 2,
                                                                                          45 * lane + 2),
             plusargs=("+ready=15", "+lat_min=60", "+lat_max=160")),
        # lines 4 to 23 lost on every lane and found at line 24: 20 owed lines a lane in the 40 line periods left
        test("outage_lines_4_to_23", "decode_loss", seed=161, frame="phantom_full_b12", restart=4, frames=2,
             drop=tuple(range(4 * lane, 24 * lane)),
             plusargs=("+period=617", "+outage_first=4", "+outage_end=24", "+no_rx_stall", "+check_targets=1")),
        # half a frame scaled to 64 lines: lines 8 to 39 lost on every lane and found at line 40, 32 owed lines a
        # lane in the 24 line periods left, with a memory that takes every beat
        test("outage_half_frame", "decode_loss", seed=164, frame="phantom_full_b12", restart=8, frames=2,
             drop=tuple(range(8 * lane, 40 * lane)),
             plusargs=("+period=617", "+ready=100", "+outage_first=8", "+outage_end=40", "+no_rx_stall",
                       "+check_targets=1", "+outage_third")),
        # the same in the 16-bit container, for which the specification gives its figures
        test("outage_half_frame_c16", "decode_loss", seed=164, frame="phantom_full_b12", restart=8, frames=2,
             drop=tuple(range(8 * lane, 40 * lane)),
             plusargs=("+period=617", "+ready=100", "+dst_fmt=3", "+outage_first=8", "+outage_end=40",
                       "+no_rx_stall", "+check_targets=1", "+outage_third")),
    ]

    # a loss, a corrupted packet and a packet cut short at LANES 2, then a stop with the link quiet
    tests.append(test("loss_l2", "loopback", lanes=2, seed=165, frame="phantom_s32_b10", restart=4,
                      drop=(2 * 2 + 1, 9 * 2, 9 * 2 + 1), flip=((5 * 2, 2, 3),), cut=((12 * 2 + 1, 2),),
                      plusargs=STALLS))
    tests.append(test("stop_quiet_link_l2", "decode_loss", lanes=2, seed=166, frame="phantom_s32_b10", restart=4,
                      drop=(6 * 2 + 1,), stop_after=9 * 2 + 1))

    # errors on the memory ports
    tests.append(test("axi_errors", "axi_errors", seed=110, frame="phantom_s64_b12"))

    tests += encoder_frame_tests()

    # other builds
    for lanes, frame in [(1, "phantom_s32_b12"), (2, "overlay_black_s32_b8"), (4, "noise_low_s64_b10"),
                         (1, "runedge_s32_b8_l1"), (2, "runedge_s32_b16_l2"), (4, "runedge_s64_b8_l4")]:
        tests.append(test(f"loopback_l{lanes}_{frame}", "loopback", lanes=lanes, seed=120 + lanes, frame=frame,
                          plusargs=STALLS))
    for lanes in (1, 2, 4):
        tests.append(test(f"reg_reset_l{lanes}", "reg_reset", lanes=lanes, seed=125 + lanes))
    for max_bits, frame in [(8, "overlay_black_s64_b8"), (10, "phantom_s64_b10"), (12, "checker_s64_b12")]:
        tests.append(test(f"loopback_m{max_bits}_{frame}", "loopback", max_bits=max_bits, seed=130 + max_bits,
                          frame=frame, plusargs=STALLS))
        tests.append(test(f"reg_reset_m{max_bits}", "reg_reset", max_bits=max_bits, seed=140 + max_bits))

    # every other MAX_BITS at two lanes, which lint in a fraction of the time of eight, BITS at the build's
    # maximum and the source in a packed container where BITS allows
    for max_bits, kind, src_fmt in [(9, "phantom", 1), (11, "overlay_ramp", 2), (13, "noise_low", 3),
                                    (14, "runedge", 3), (15, "ramp_h", 3)]:
        tests.append(test(f"loopback_m{max_bits}_l2_{kind}_b{max_bits}", "loopback", lanes=2, max_bits=max_bits,
                          seed=130 + max_bits, drawn=(kind, 128, 16, max_bits), restart=8, near=1, lock=0x2,
                          plusargs=STALLS + (f"+src_fmt={src_fmt}",)))

    # the other linted builds elaborate and read back their parameters
    for lanes, max_bits in [(1, 8), (1, 12), (2, 8), (4, 12)]:
        tests.append(test(f"reg_reset_l{lanes}_m{max_bits}", "reg_reset", lanes=lanes, max_bits=max_bits,
                          seed=150 + 16 * lanes + max_bits))

    # random configurations on fixed seeds
    for seed in RANDOM_SEEDS:
        tests.append(draw_random(seed, "quick" if seed in RANDOM_QUICK_SEEDS else "random"))

    tests += frame_copy_tests()
    tests += color_tests()
    tests += frame_tag_variant_tests()
    tests += late_response_tests()

    # targets on full-width frames of each class, each at three memory seeds
    for suffix, offset in PERF_SEEDS:
        tests.append(test(f"latency_noise16{suffix}", "loopback", seed=190 + offset, frame="noise_full_full_b16",
                          group="perf", plusargs=PACED + SLOW_MEMORY))
        tests.append(test(f"latency_checker12{suffix}", "loopback", seed=191 + offset, frame="checker_full_b12",
                          group="perf", plusargs=PACED + SLOW_MEMORY))
        for index, frame in enumerate(["overlay_black_full_b8", "overlay_ramp_full_b12", "flat_mid_full_b8",
                                       "ramp_h_full_b10", "ramp_v_full_b16", "noise_low_full_b12",
                                       "phantom_full_b12", "noise_full_full_b16", "checker_full_b12"]):
            tests.append(test(f"perf_encode_{frame}{suffix}", "encode", seed=200 + index + offset, frame=frame,
                              plusargs=UP_FRONT, group="perf"))
            tests.append(test(f"perf_decode_{frame}{suffix}", "decode", seed=220 + index + offset, frame=frame,
                              plusargs=UP_FRONT, group="perf"))
            tests.append(test(f"perf_latency_{frame}{suffix}", "loopback", seed=240 + index + offset, frame=frame,
                              plusargs=PACED, group="perf"))
    return tests


def with_keys(entry, **keys):
    """A test entry with keys of its own kind's preparation added."""
    entry.update(keys)
    return entry


# write addresses taken in bursts, AWREADY high for 1 to 3 cycles and low for 10 to 40
AW_BURSTS = ("+aw_high_min=1", "+aw_high_max=3", "+aw_low_min=10", "+aw_low_max=40")


def frame_copy_tests():
    """Frames whose tails are still written when newer frames start: destinations, DEC_FRAMES and LOST_LINES."""
    tests = []
    lane = 8

    # two frames of FRAME 4 back to back (a restarted encoder), the second one's destination written once the
    # first has a line in memory: every line of each frame at its own destination
    for lanes in (8, 1):
        source = ("phantom", 128, 8, 8)
        tests.append(with_keys(
            test(f"dst_same_frame_twice_l{lanes}", "frame_destinations", lanes=lanes, seed=700 + lanes,
                 drawn=source, restart=4, plusargs=AW_BURSTS,
                 segments=[dict(frame=4, source=source, start=0, end=8),
                           dict(frame=4, source=source, image="inverted", start=0, end=8)]),
            overlap=[(0, 1)]))

    # frames 10 to 14, one band a frame, each with its own destination. Lane 7 loses line 2 of frame 10 and
    # drops lines 3 to 15 while it waits for a band start, loses the whole of frame 11, and the link pauses
    # before its first packet of frame 12, so it still owes lines of frame 10 when frame 12 starts
    tests.append(with_keys(
        test("dst_lane_two_frames_behind", "frame_destinations", seed=710, frame="phantom_s64_b12", restart=0,
             plusargs=("+aw_high_min=1", "+aw_high_max=1", "+aw_low_min=20", "+aw_low_max=40"),
             segments=[dict(frame=10, start=0, end=16, skip=[(2, 7)]),
                       dict(frame=11, image="inverted", start=0, end=16, starts=[0] * lane, ends=[16] * 7 + [0]),
                       dict(frame=12, source="noise_low_s64_b12", start=0, end=16),
                       dict(frame=13, source="noise_low_s64_b12", image="inverted", start=0, end=16),
                       dict(frame=14, source="ramp_h_s64_b12", start=0, end=16)]),
        pause=(2, 7, 1500, 4000), overlap=[(0, 2)]))

    # frames 30 to 34 at 3840 x 8, frame 34 the fourth decoder frame start after frame 30, so it takes frame 30's
    # destination copy and ends it. Between them lanes 0 to 6 receive line 0 of frames 31 to 33 only, each frame
    # with its own destination
    noisy = ("noise_low", 3840, 8, 12)
    flat = ("flat_mid", 3840, 8, 12)
    others = [8] * (lane - 1)
    between = [dict(frame=31 + number, source=flat, image="inverted" if number % 2 else "frame", start=0, end=1,
                    ends=[1] * (lane - 1) + [0]) for number in range(3)]
    slow_writes = ("+aw_high_min=1", "+aw_high_max=1", "+aw_low_min=20", "+aw_low_max=40")

    # lane 7's lines of frame 30 sent after the other lanes' whole frame, so that it still decodes them when frame
    # 34 arrives: the receive port waits at the last beat of frame 34's first packet. The memory takes every
    # write at once, so that a line begun late was not yet taken by the write master
    tests.append(with_keys(
        test("dst_reuse_wait_decoding", "frame_destinations", seed=730, frame="phantom_s64_b12", restart=4,
             plusargs=("+ready=100", "+lat_min=4", "+lat_max=8"),
             segments=[dict(frame=30, source=noisy, start=0, end=8, ends=others + [0]),
                       dict(frame=30, source=noisy, start=0, end=8, starts=others + [0], more=True)] + between +
                      [dict(frame=34, source=noisy, image="inverted", start=0, end=8)]),
        overlap=[(0, 4)], wait_at=[4]))

    # lane 7 loses line 1 of frame 30 at one band a frame, so it owes lines 1 to 7 behind the decoded lines of a
    # slow memory, and receives nothing more: frame 34 ends frame 30, and the owed lines not yet begun are never
    # written and count in LOST_LINES only
    tests.append(with_keys(
        test("dst_reuse_drop_owed", "frame_destinations", seed=731, frame="phantom_s64_b12", restart=0,
             plusargs=("+aw_high_min=1", "+aw_high_max=1", "+aw_low_min=30", "+aw_low_max=60"),
             segments=[dict(frame=30, source=noisy, start=0, end=8, skip=[(1, 7)])] + between +
                      [dict(frame=34, source=noisy, image="inverted", start=0, end=8, ends=others + [0])]),
        drop_at=[4]))

    # lane 7 receives lines 0 to 3 of frame 30 and then nothing while the other lanes go on to frame 34: frame 30
    # ends at frame 34's frame start, and lane 7's next packet, line 4 of frame 30, starts a new frame (a decoder
    # frame start with a destination of its own) whose lines 0 to 3 are concealed as zeros and whose band from
    # line 4 is decoded. The counters are read with the writes settled before frames 34 and 35
    tests.append(with_keys(
        test("dst_reuse_idle_lane", "frame_destinations", seed=732, frame="phantom_s64_b12", restart=4,
             plusargs=slow_writes,
             segments=[dict(frame=30, source=noisy, start=0, end=8, ends=others + [4])] + between +
                      [dict(frame=34, source=noisy, image="inverted", start=0, end=8, ends=others + [0]),
                       dict(frame=30, source=noisy, start=4, end=8, starts=others + [4])]),
        settle_before=[4, 5]))

    # frames 0, 2, ..., 78 of full width, every lane receiving only line 0 of each, back to back, write responses
    # 200 cycles after the last beat: each frame but the last ends when every lane has left it
    tests.append(test("dec_frames_even_numbers", "decode_loss", seed=711, frame="phantom_full_b12", restart=4,
                      segments=[dict(frame=number, image="frame" if number % 4 else "inverted", start=0, end=1)
                                for number in range(0, 80, 2)],
                      plusargs=("+lat_min=200", "+lat_max=200", "+wait_idle")))

    # six frames of 4,095 lines with consecutive numbers, every lane receiving only line 0 of each: each new
    # frame cuts the one before short by 4,094 lines a lane, far more than wait to be counted at once otherwise
    for lanes in (8, 1):
        tests.append(with_keys(
            test(f"lost_lines_cut_short_l{lanes}", "decode_loss", lanes=lanes, seed=720 + lanes,
                 drawn=("phantom", 8 * lanes, 4095, 8), restart=4,
                 segments=[dict(frame=number, image="frame", start=0, end=1) for number in range(6)],
                 plusargs=("+wait_idle",)),
            lost_rule=True))
    return tests


def prepare_lost_rule(entry, work, frames, model):
    """A decode_loss test whose LOST_LINES the rules of the specification also give, counted from its stream."""
    plusargs = prepare(dict(entry, lost_rule=False), work, frames, model)
    values = dict(arg.lstrip("+").split("=", 1) for arg in plusargs if arg.startswith(("+exp_lost=", "+input=")))
    rule = lost_by_rule_color if entry["mode"] else lost_by_rule
    expected = rule(read_packets(pathlib.Path(values["input"])))
    if int(values["exp_lost"]) != expected:
        raise RuntimeError(f"the model counts {values['exp_lost']} lost lines, the rules {expected}")
    return plusargs


PacketFields = collections.namedtuple("PacketFields", "frame line stripe band comp mode width height bits")


def packet_fields(packet):
    """The header fields that the rule counts read, from the first two beats of a packet."""
    first, second = int(packet[0][1:], 16), int(packet[1][1:], 16)
    return PacketFields(frame=(first >> 24) & 0xFFFF, line=(first >> 40) & 0xFFF, stripe=(first >> 52) & 0x7,
                        band=(first >> 56) & 1, comp=(first >> 58) & 0x3, mode=(first >> 60) & 0x3,
                        width=second & 0x1FFF, height=(second >> 16) & 0xFFF, bits=(second >> 32) & 0x1F)


def lost_by_rule_color(packets):
    """LOST_LINES of a color stream by the rules of the interface specification's "Decoder order, loss and
    concealment": a packet of another FRAME, geometry or MODE, or of an earlier (LINE, COMP), starts a new frame,
    whose component-lines not reached in the frame left count, and so do the component-lines skipped up to a
    packet further on. The count takes a skip only up to a band start of component 0, which the lane decodes at
    once."""
    lost = 0
    lanes_at = {}
    for packet in packets:
        frame, line, stripe, band, comp, mode, width, height, bits = packet_fields(packet)
        key = (frame, width, height, bits, mode)
        position = 3 * line + comp
        current = lanes_at.get(stripe)
        if current is None or current["key"] != key or position < current["next"]:
            if current is not None:
                lost += 3 * current["height"] - current["next"]
            current = dict(key=key, next=0, height=height)
        if position != current["next"]:
            if not band or comp != 0:
                raise RuntimeError(f"the rule count takes a skip only to a band start of component 0, stripe "
                                   f"{stripe} jumps to line {line} component {comp}")
            lost += position - current["next"]
        current["next"] = position + 1
        lanes_at[stripe] = current
    return lost


def frame_tag_variant_tests():
    """Frame tags, the lost-line count and a source ahead of the encoder in color and at LANES 1."""
    tests = []

    # six color frames of 4,095 lines, every lane receiving only line 0 of each: each new frame cuts the one before
    # short by 12,282 component-lines a lane
    tests.append(with_keys(
        test("color_lost_lines_cut_short_l8", "decode_loss", seed=760, drawn=("color_phantom", 64, 4095, 8), mode=2,
             restart=4, segments=[dict(frame=number, start=0, end=1) for number in range(6)],
             plusargs=("+wait_idle",)),
        lost_rule=True))
    # frame 0 cut after line 0, then frame 1 from the band start at line 4,092: each lane finds 12,282
    # component-lines of frame 0 and 12,276 of frame 1 lost with one packet, and conceals the latter as zeros
    tests.append(with_keys(
        test("color_lost_lines_late_band_l8", "decode_loss", seed=761, drawn=("color_phantom", 64, 4095, 8),
             mode=1, restart=4, segments=[dict(frame=0, start=0, end=1), dict(frame=1, start=4092, end=4095)],
             plusargs=("+wait_idle",)),
        lost_rule=True))

    # frames 0, 2, ..., 78 as in dec_frames_even_numbers, in color and at LANES 1
    tests.append(test("color_dec_frames_even_numbers", "decode_loss", seed=762, frame="color_phantom_full_b12",
                      mode=2, restart=4,
                      segments=[dict(frame=number, image="frame" if number % 4 else "inverted", start=0, end=1)
                                for number in range(0, 80, 2)],
                      plusargs=("+lat_min=200", "+lat_max=200", "+wait_idle")))
    tests.append(test("dec_frames_even_numbers_l1", "decode_loss", lanes=1, seed=763, drawn=("phantom", 480, 64, 12),
                      restart=4,
                      segments=[dict(frame=number, image="frame" if number % 4 else "inverted", start=0, end=1)
                                for number in range(0, 80, 2)],
                      plusargs=("+lat_min=200", "+lat_max=200", "+wait_idle")))

    # three frames of 8 lines, every pulse in 24 consecutive cycles, at LANES 1 and in color
    tests.append(test("source_ahead_three_frames_l1", "source_ahead", lanes=1, seed=764, drawn=("phantom", 64, 8, 10),
                      frames=3, plusargs=("+early_after=0", "+tx_stall=30")))
    tests.append(test("color_source_ahead_m2", "source_ahead", seed=765, drawn=("color_phantom", 64, 8, 10),
                      mode=2, frames=3, plusargs=("+early_after=0", "+tx_stall=30")))
    # two color frames of FRAME 4 back to back, as dst_same_frame_twice_l8 sends them, each with three planes of
    # its own
    source = ("color_phantom", 128, 8, 8)
    tests.append(with_keys(
        test("color_dst_same_frame_twice_l8", "color_destinations", seed=768, drawn=source, mode=2, restart=4,
             plusargs=AW_BURSTS,
             segments=[dict(frame=4, source=source, start=0, end=8),
                       dict(frame=4, source=source, image="inverted", start=0, end=8)]),
        overlap=[(0, 1)]))

    # FRAME_SIZE.HEIGHT written while frame 1 waits credited behind frame 0, before frame 2's frame start: up from
    # 16 to 24 lines, which makes that frame start a sync error, and down from 24 to 16, which does not
    for name, seed, heights in (("source_ahead_height_up", 766, (16, 24)), ("source_ahead_height_down", 767, (24, 16))):
        tests.append(with_keys(
            test(name, "source_ahead_height", seed=seed, drawn=("noise_full", 3840, max(heights), 12),
                 restart=8, plusargs=("+tx_stall=30",)),
            heights=heights))
    return tests


def late_response_tests():
    """DEC_FRAMES while the write responses of an old frame return after newer frames have started."""
    tests = []

    # frame 20 brings only line 7, the band start of RESTART_LINES 7 and its last line, so each lane decodes it and
    # owes lines 0 to 6. The memory takes every write at once and holds the responses, so eight bursts of frame
    # 20 wait. Frames 21 to 28 then bring only line 3, no band start, each packet a decoder frame start at which
    # the lane leaves the frame before and owes lines 0 to 3. The responses are let go once the link is idle:
    # frames 20 to 27 have ended and frame 28, which holds frame 20's destination copy, has not. Frame 29 follows
    # whole, so the lanes leave frame 28
    def segments(source):
        return ([dict(frame=20, source=source, start=7, end=8)] +
                [dict(frame=20 + number, source=source, start=3, end=4) for number in range(1, 9)] +
                [dict(frame=29, source=source, image="inverted", start=0, end=8)])

    held = ("+ready=100", "+lat_min=4", "+lat_max=8")
    source = ("phantom", 32, 8, 8)
    tests.append(with_keys(
        test("late_write_responses_l1", "late_responses", lanes=1, max_bits=8, seed=771, drawn=source,
             restart=7, plusargs=held, segments=segments(source)),
        release_at=9))
    # at LANES 8 lane 7 alone receives line 7 of frame 20, so that its eight bursts are those held, and every
    # lane receives line 3 of frames 21 to 28. After the release lanes 0 to 6 receive line 7 of frame 28 and
    # finish it, and the counters are read with the writes settled: lane 7 has neither written its last line of
    # frame 28 nor left it, so frame 28 has not ended
    source = ("phantom", 64, 8, 8)
    eight = segments(source)
    eight[0]["starts"] = [8] * 7 + [7]
    eight.insert(9, dict(frame=28, source=source, start=7, end=8, ends=[8] * 7 + [7], more=True))
    tests.append(with_keys(
        test("late_write_responses_l8", "late_responses", seed=778, drawn=source, restart=7, plusargs=held,
             segments=eight),
        release_at=9, settle_at=10))
    # the same in MODE 2 at LANES 1, where a lane finishes a frame with component 2 of its last line. Write
    # addresses are taken one in 200 to 300 cycles, so that the three decoded component-lines of line 7 are among
    # the eight bursts held: with every address taken at once, owed component-lines fill them while component 1
    # decodes, and the lane cannot pass on its decoded lines until the release
    source = ("color_phantom", 32, 8, 8)
    tests.append(with_keys(
        test("color_late_write_responses_l1", "late_responses", lanes=1, max_bits=8, seed=779, drawn=source,
             mode=2, restart=7, segments=segments(source),
             plusargs=held + ("+aw_high_min=1", "+aw_high_max=1", "+aw_low_min=200", "+aw_low_max=300")),
        release_at=9))
    return tests


def ended_by_rule(packets, lanes):
    """Decoder frames ended by the rules of the interface specification's "Interrupt" and "Concealment", for a
    stream that brings each frame once: a frame ends when every lane has received its last component-line or a
    packet of a newer frame, or at the decoder frame start four starts after its own."""
    starts = []
    finished = []
    reached = {}
    for packet in packets:
        frame, line, stripe, _, comp, mode, width, height, bits = packet_fields(packet)
        key = (frame, width, height, bits, mode)
        planes = 3 if mode else 1
        position = planes * line + comp
        if key not in starts:
            starts.append(key)
            finished.append(set())
        index = starts.index(key)
        if reached.get((index, stripe), -1) >= position or any(reached.get((later, stripe), -1) >= 0
                                                                for later in range(index + 1, len(starts))):
            raise RuntimeError(f"the rule count takes each frame once, stripe {stripe} comes back to frame {frame}")
        reached[(index, stripe)] = position
        for older in range(index):
            finished[older].add(stripe)
        if position == planes * height - 1:
            finished[index].add(stripe)
    return sum(1 for index in range(len(starts)) if index + 4 < len(starts) or len(finished[index]) == lanes)


def prepare_late_responses(entry, work, frames, model):
    """A late_responses test: the frames of a frame_destinations test, or of a color_destinations test in color,
    sent while the memory holds every write response until the link is idle before segment entry["release_at"],
    and with the writes settled before segment entry["settle_at"] where the entry names one. The model decodes
    the packets before each of these points for the DEC_FRAMES expected there, and its counts there and over the
    whole stream must equal the counts by the rules."""
    if entry["mode"]:
        plusargs = prepare_color_destinations(entry, work, frames, model)
    else:
        plusargs = prepare_destinations(entry, work, frames, model)
    segment_starts = [int(line) for line in (work / "segment_starts.txt").read_text().split()]
    stream = read_packets(work / "stream.hex")
    total = next(int(arg.split("=", 1)[1]) for arg in plusargs if arg.startswith("+exp_dec_frames="))
    points = [("release", entry["release_at"])]
    if entry.get("settle_at") is not None:
        points.append(("settle", entry["settle_at"]))
    checks = [(stream, total, "in the whole stream")]
    for name, segment in points:
        if not 2 <= segment < len(segment_starts):
            raise RuntimeError(f"the {name} point names segment {segment}, not a segment after the second")
        first = segment_starts[segment]
        if entry["mode"]:
            _, decoded = decode_color_frames(model, work, entry, stream[:first], f"_{name}")
        else:
            _, decoded = decode_frames(model, work, entry, stream[:first], f"_{name}")
        counted = sum(1 for frame in decoded if frame["ended"])
        checks.append((stream[:first], counted, f"before segment {segment}"))
        plusargs += [f"+{name}_packet={first}", f"+{name}_frames={counted}"]
    for packets, counted, when in checks:
        expected = ended_by_rule(packets, entry["lanes"])
        if counted != expected:
            raise RuntimeError(f"the model ends {counted} frames {when}, the rules {expected}")
    return plusargs


def prepare_source_ahead_height(entry, work, frames, model):
    """A source_ahead_height test: frame 0 at the first of entry["heights"] and frames 1 and 2 at the second, each
    coded by the model from the first lines of the test's frame with its own frame number."""
    first, second = entry["heights"]
    width, height, bits = frame_geometry(entry)
    if max(first, second) != height:
        raise RuntimeError(f"the frame has {height} lines, the taller HEIGHT is {max(first, second)}")
    pixels = read_pgm(frames / f"{entry['frame']}.pgm")
    settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"])
    stream = ""
    for number, lines in enumerate((first, second, second)):
        raw = work / f"frame{number}.raw"
        write_raw_frames(pixels[:width * lines], 1, raw)
        packets, _ = model_encode(model, work, f"f{number}", entry, settings, width, lines, bits, raw, number)
        stream += packets.read_text()
    expected = work / "expected.hex"
    expected.write_text(stream)
    return [f"+expect={expected}", f"+frame={frames / (entry['frame'] + '.hex')}", f"+near={entry['near']}",
            f"+lock={entry['lock']}", f"+restart={entry['restart']}", f"+height_a={first}",
            f"+height_b={second}"] + [f"+t{index + 1}={value}" for index, value in enumerate(entry["thresholds"])]


def decode_color_frames(model, work, entry, packets, tag):
    """Model decode of a color packet list: its counters and its frames, each with its geometry, the state of every
    component-line, its planes, whether it has ended and the lanes that left it."""
    stream = work / f"stream{tag}.hex"
    write_packets(packets, stream)
    counters = work / f"counters{tag}.txt"
    decoded = work / f"decoded{tag}.raw"
    lines = work / f"lines{tag}.txt"
    geometry = work / f"geometry{tag}.txt"
    ends = work / f"ends{tag}.txt"
    command = [str(model), "decode", "--in", str(stream), "--out", str(decoded), "--lanes", str(entry["lanes"]),
               "--max-bits", str(entry["max_bits"]), "--counters", str(counters), "--lines", str(lines),
               "--geometry", str(geometry), "--ends", str(ends), "--ctxdump", str(work / f"ctx_dec{tag}.txt"),
               "--color", "1"]
    if run(command, log=work / f"model_decode{tag}.log").returncode != 0:
        raise RuntimeError("the model could not decode the color stream")
    values = {key: int(value) for key, value in
              (line.split() for line in counters.read_text().splitlines() if line.strip())}
    states = [[int(field) for field in line.split()] for line in lines.read_text().splitlines() if line.strip()]
    frame_ends = [[int(field) for field in line.split()] for line in ends.read_text().splitlines() if line.strip()]
    data = decoded.read_bytes()
    frames_out = []
    at_state = 0
    at_byte = 0
    for line in geometry.read_text().splitlines():
        fields = [int(field) for field in line.split()]
        number, width, height, bits, lanes = fields[:5]
        frame_mode = fields[5] if len(fields) > 5 else 0
        planes = 3 if frame_mode else 1
        status = {}
        for record in states[at_state:at_state + height * lanes * planes]:
            if record[0] != number or len(record) != (6 if planes == 3 else 5):
                raise RuntimeError(f"the model's component-line states of frame {number} are out of order")
            status[(record[1], record[2], record[5] if planes == 3 else 0)] = record[4]
        at_state += height * lanes * planes
        size = width * height * 2
        if len(frame_ends) <= len(frames_out):
            raise RuntimeError("the model's frame ends do not match its geometry file")
        ended, evicted, left = frame_ends[len(frames_out)]
        frames_out.append(dict(frame=number, width=width, height=height, bits=bits, mode=frame_mode, status=status,
                               planes=[data[at_byte + k * size:at_byte + (k + 1) * size] for k in range(planes)],
                               ended=bool(ended), evicted=bool(evicted), left={s for s in range(lanes) if left >> s & 1}))
        at_byte += size * planes
    if at_state != len(states) or at_byte != len(data) or len(frame_ends) != len(frames_out):
        raise RuntimeError("the model's decoded color frames do not match its geometry file")
    return values, frames_out


# distance between the three destination planes of a color frame
PLANE_SPACING = 0x0040_0000


def prepare_color_destinations(entry, work, frames, model):
    """A color_destinations test: the frames of a frame_destinations test in color, each with three destination
    planes of its own, sent without waiting for their writes.

    A segment gives frame, start and end, and may give starts and ends, the same per lane, source and image as for
    prepare_frames, and mode (the test's by default). The plan holds one entry a plane, three a frame in component
    order, each with the frame's packets. A component-line that the model conceals in a frame that its lane later
    leaves may still be owed when the lane starts the newer frame, so it is written whole at its own plane or
    never. entry["overlap"] pairs frames (older, newer) whose lines must still be on their way when the newer one
    starts.
    """
    if entry["drop"] or entry["flip"] or entry["cut"] or entry["extend"] or entry["shorten"] or \
            entry["stop_after"] is not None:
        raise RuntimeError("a color_destinations test takes no link faults and no stop")
    lanes = entry["lanes"]
    stream = []
    plan = []
    segment_starts = []
    for index, segment in enumerate(entry["segments"]):
        name = segment_source(entry, segment) or entry["frame"]
        if isinstance(segment.get("source"), tuple):
            width, height, bits = segment["source"][1:]
        else:
            width, height, bits = frame_geometry(dict(frame=name))
        planes = read_color(frames, name)
        if segment.get("image", "frame") == "inverted":
            planes = [[(1 << bits) - 1 - value for value in plane] for plane in planes]
        raw = work / f"segment{index}.raw"
        write_color_frames(planes, 1, raw)
        settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"],
                        mode=segment.get("mode", entry["mode"]))
        packets_path, _ = model_encode(model, work, f"segment{index}", entry, settings, width, height, bits, raw,
                                       segment["frame"])
        starts = segment.get("starts", [segment["start"]] * lanes)
        ends = segment.get("ends", [segment["end"]] * lanes)
        chosen = [packet for packet, header in zip(read_packets(packets_path), read_color_headers(packets_path))
                  if starts[header["stripe"]] <= header["line"] < ends[header["stripe"]]]
        segment_starts.append(len(stream))
        sources = []
        for component, plane in enumerate(planes):
            plane_raw = work / f"segment{index}_c{component}.raw"
            write_raw_frames(plane, 1, plane_raw)
            sources.append(work / f"segment{index}_c{component}_source.hex")
            raw_to_hex(plane_raw, sources[-1], width, height, bits)
        fmt = container_of(bits)
        plan.append(dict(first=len(stream), end=len(stream) + len(chosen), width=width, height=height, bits=bits,
                         base=DESTINATION_BASE + index * DESTINATION_SPACING, fmt=fmt,
                         stride=((width * CONTAINER_BITS[fmt] + 7) // 8 + 31) // 32 * 32 + 32,
                         frame=segment["frame"] & 0xFFFF, sources=sources))
        stream += chosen

    (work / "segment_starts.txt").write_text("".join(f"{start}\n" for start in segment_starts))
    values, decoded = decode_color_frames(model, work, entry, stream, "")
    if len(decoded) != len(plan):
        raise RuntimeError(f"the model decodes {len(decoded)} frames from {len(plan)} segments")
    rows = []
    for index, (step, result) in enumerate(zip(plan, decoded)):
        shape = (step["frame"], step["width"], step["height"], step["bits"])
        if (result["frame"], result["width"], result["height"], result["bits"]) != shape or not result["mode"]:
            raise RuntimeError(f"the model's frame {index} is not segment {index}'s color frame")
        before = dict(lines_written=0, lost_lines=0, concealed_lines=0)
        ended = 0
        if step["first"]:
            before, earlier = decode_color_frames(model, work, entry, stream[:step["first"]], f"_before{index}")
            ended = sum(1 for frame in earlier if frame["ended"])
        for component in range(3):
            recon_raw = work / f"recon_frame{index}_c{component}.raw"
            recon_raw.write_bytes(result["planes"][component])
            recon_hex = work / f"recon_frame{index}_c{component}.hex"
            raw_to_hex(recon_raw, recon_hex, step["width"], step["height"], step["bits"])
            states = work / f"line_state_frame{index}_c{component}.txt"
            text = ""
            for y in range(step["height"]):
                for s in range(lanes):
                    state = result["status"][(y, s, component)]
                    text += f"{y} {s} {3 if state == 1 and s in result['left'] else state}\n"
            states.write_text(text)
            rows.append(f"{step['first']} {step['end']} {step['width']} {step['height']} {step['bits']} "
                        f"{step['base'] + component * PLANE_SPACING:x} {step['stride']} {step['fmt']} "
                        f"{step['sources'][component]} {recon_hex} {states} {before['lines_written']} "
                        f"{before['lost_lines']} {before['concealed_lines']} {ended}\n")
    plan_path = work / "frame_plan.txt"
    plan_path.write_text("".join(rows))
    plusargs = [f"+frame_plan={plan_path}", f"+input={work / 'stream.hex'}",
                f"+exp_crc={values['crc_errors']}", f"+exp_hdr={values['header_errors']}",
                f"+exp_lost={values['lost_lines']}", f"+exp_concealed={values['concealed_lines']}",
                f"+exp_dec_lines={values['lines_written']}", f"+exp_near_max={values['near_max_seen']}",
                f"+exp_dec_frames={sum(1 for frame in decoded if frame['ended'])}",
                f"+mode={entry['mode']}", f"+near={entry['near']}", f"+lock={entry['lock']}",
                f"+restart={entry['restart']}"]
    plusargs += [f"+t{index + 1}={value}" for index, value in enumerate(entry["thresholds"])]
    if entry.get("overlap"):
        plusargs.append("+premise_pairs=" + ",".join(f"{older},{newer}" for older, newer in entry["overlap"]))
    return plusargs + color_plusargs(entry["frame"], [], frames)


COLOR_PACED = ("+period=1851", "+check_targets=1")
COLOR_PERF_FRAMES = ["color_overlay_full_b8", "color_overlay_black_full_b8", "color_ramp_full_b10",
                     "color_flat_full_b8", "color_noise_low_full_b12", "color_phantom_full_b12",
                     "color_noise_full_full_b16", "color_checker_full_b12"]
RANDOM_COLOR_SEEDS = range(1, 41)
RANDOM_COLOR_QUICK_SEEDS = range(1, 5)


def color_tests():
    """The color tests of the specification's list, all against the model."""
    tests = []
    lane = 8

    # loopbacks of every class in both color modes at NEAR 0, every other one with backpressure, and
    # near-lossless with two stripes locked
    classes = [("color_overlay", 8), ("color_overlay_black", 10), ("color_ramp", 12), ("color_flat", 8),
               ("color_noise_full", 16), ("color_noise_low", 12), ("color_phantom", 12), ("color_checker", 8)]
    for index, (kind, bits) in enumerate(classes):
        for mode in (1, 2):
            stalls = STALLS if (index + mode) % 2 else ()
            tag = "_stalls" if stalls else ""
            tests.append(test(f"color_loopback_m{mode}_{kind[6:]}_b{bits}{tag}", "loopback", seed=400 + 2 * index + mode,
                              frame=f"{kind}_s64_b{bits}", mode=mode, restart=8, plusargs=stalls))
    for index, (kind, bits, near) in enumerate([("color_phantom", 12, 3), ("color_overlay", 8, 7),
                                                ("color_noise_low", 16, 15), ("color_ramp", 10, 1)]):
        for mode in (1, 2):
            stalls = STALLS if (index + mode) % 2 else ()
            tag = "_stalls" if stalls else ""
            tests.append(test(f"color_loopback_m{mode}_{kind[6:]}_b{bits}_near{near}{tag}", "loopback",
                              seed=420 + 2 * index + mode, frame=f"{kind}_s128_b{bits}", mode=mode, near=near,
                              lock=0x18, restart=4, plusargs=stalls))
    # encoder and decoder alone, two frames back to back
    tests.append(test("color_encode_m2_phantom_b12", "encode", seed=430, frame="color_phantom_s64_b12", mode=2,
                      frames=2))
    tests.append(test("color_decode_m2_overlay_b8", "decode", seed=431, frame="color_overlay_s64_b8", mode=2,
                      frames=2))

    # directed cases of the design review
    for bits in (8, 16):
        # stripes 0 to 3 at NEAR 0, 4 to 7 at NEAR 15
        tests.append(test(f"color_clamp_b{bits}", "loopback", seed=440 + bits, frame=f"color_clamp_s128_b{bits}_l8",
                          mode=2, near=15, lock=0x0F, restart=8, plusargs=STALLS, premise=("clamp",)))
    tests += [
        test("color_run_edge_c2", "loopback", seed=460, frame="color_runedge_s128_b8_l8", mode=2, plusargs=STALLS,
             premise=("run_edge_c2",)),
        test("color_edges_l1", "loopback", lanes=1, seed=461, frame="color_edges_s128_b8_l1", mode=2, near=2,
             restart=4, plusargs=STALLS),
        test("color_edges_l8", "loopback", seed=462, frame="color_edges_s128_b8_l8", mode=2, near=2, lock=0x55,
             restart=4, plusargs=STALLS),
        test("color_raw_last_code", "loopback", seed=472, frame="color_noise_low_s128_b16", mode=2, restart=8,
             premise=("raw_last_code",), plusargs=STALLS),
        test("color_raw_one_component", "loopback", seed=463, frame="color_rawone_s128_b8_l8", mode=2,
             premise=("one_raw",)),
        test("color_checker_raw", "loopback", seed=464, frame="color_checker_s64_b12", mode=2, restart=4,
             premise=("all_raw",), plusargs=STALLS),
        # restart_lines 4: line 3 ends the first band, line 7 the second
        test("color_loss_c0_band_end", "loopback", seed=465, frame="color_phantom_s64_b12", mode=2, restart=4,
             drop=(color_packet(dict(lanes=lane), 3, 0, 2),)),
        test("color_loss_c2_band_end", "loopback", seed=466, frame="color_phantom_s64_b12", mode=2, restart=4,
             drop=(color_packet(dict(lanes=lane), 7, 2, 5),)),
        test("color_loss_c1", "loopback", seed=467, frame="color_overlay_s64_b8", mode=2, restart=4,
             drop=(color_packet(dict(lanes=lane), 5, 1, 3),),
             flip=((color_packet(dict(lanes=lane), 9, 1, 6), 2, 40),)),
        # LANES 4: a component-line of each component cut short or overrun, which the receive checks discard
        test("color_packet_cut_extend", "loopback", lanes=4, seed=474, drawn=("color_overlay", 128, 16, 8), mode=1,
             restart=4, cut=((color_packet(dict(lanes=4), 4, 1, 2), 2), (color_packet(dict(lanes=4), 11, 0, 3), 3)),
             extend=((color_packet(dict(lanes=4), 9, 2, 1), 1),), plusargs=("+rx_gap=20",)),
        # payloads of each component cut short in mid-band, with LENGTH and CRC to match, so the lane finds them
        # malformed while it decodes them
        test("color_malformed_payload", "decode_loss", lanes=4, seed=475, drawn=("color_noise_low", 128, 16, 12),
             mode=2, restart=4,
             shorten=((color_packet(dict(lanes=4), 5, 1, 2), 128), (color_packet(dict(lanes=4), 10, 2, 0), 128),
                      (color_packet(dict(lanes=4), 13, 0, 3), 256))),
        # the link ends inside component 1 of line 6, so lanes 0 and 1 owe component 2 of that line and lanes 2
        # and 3 owe components 1 and 2, then the rest of the frame; lane 1 also lost component 2 of line 3
        test("color_stop_mid_frame", "decode_loss", lanes=4, seed=476, drawn=("color_phantom", 128, 16, 12),
             mode=2, restart=4, drop=(color_packet(dict(lanes=4), 3, 2, 1),),
             stop_after=color_packet(dict(lanes=4), 6, 1, 2)),
        test("color_near_change_xform", "rate", seed=468, frame="color_phantom_s64_b12", mode=2, near=7, lock=0x18,
             restart=4, plusargs=("+budget=40", "+upper=32", "+lower=8")),
        test("color_gray_mix", "mode_mix", seed=469, frame="color_phantom_s64_b12", restart=8, plusargs=STALLS,
             mix=[(0, "color_phantom_s64_b12", 0), (2, "color_phantom_s64_b12", 0), (0, "color_overlay_s64_b12", 1)]),
        test("color_mode3_refused", "mode_refused", seed=473, frame="flat_mid_s64_b8"),
        test("color0_refuses", "color_refuses", seed=470, frame="color_overlay_s64_b8", mode=2, color=0),
        # a CRC error in the band-start packet of one stripe after a band that lane decoded whole
        test("gray_flip_band_start", "loopback", seed=484, frame="phantom_s64_b12", near=2, restart=4,
             flip=((8 * lane + 3, 1, 100),)),
        test("gray_reserved_bits", "decode_loss", seed=483, frame="phantom_s64_b12", near=2, restart=4,
             reserved=((0, 0xF), (9, 0x1), (21, 0x6), (40, 0xA), (63, 0x5), (64, 0x9), (127, 0x3))),
        test("color0_gray_after", "color0_gray_after", seed=482, frame="phantom_s64_b12", near=3, lock=0x18,
             restart=4, color=0, plusargs=STALLS, mix=[(2, "color_overlay_s64_b8", 0)]),
        # the decoder alone, one frame number throughout: MODE 1 lines 0 to 5, MODE 2 lines 6 to 11 and MODE 1
        # lines 12 to 15, so each new frame starts on the change of MODE alone, mid-band. The pace leaves the
        # lanes time to write their owed component-lines before each new frame, as the model assumes
        test("color_mode_switch_mid_frame", "decode_loss", seed=485, frame="color_phantom_s64_b12", mode=1, near=2,
             restart=4, segments=[dict(mode=1, start=0, end=6), dict(mode=2, start=6, end=12),
                                  dict(mode=1, start=12, end=16)], plusargs=("+period=300",)),
        # the decoder disabled after component 0 of line 9 in stripes 4 to 7 and component 1 in stripes 0 to 3,
        # the rest of the stream sent to the disabled decoder
        test("color_stop_mid_line", "decode_loss", seed=489, frame="color_overlay_s64_b8", mode=2, near=1,
             restart=4, segments=[dict(mode=2, start=0, end=16)], stop_after=color_packet(dict(lanes=lane), 9, 1, 4)),
        # the encoder disabled after two frames and restarted with another NEAR, lock and band length, and the
        # enable cleared and set again in mid-frame, each second frame coded by the model as frame number 0
        # after the restart and as the next number after the re-enable
        test("color_encoder_restart", "encoder_restart", seed=490, frame="color_phantom_s64_b12", mode=2, frames=2,
             second=dict(near=4, lock=0x01, restart=8)),
        test("color_encoder_reenable", "encoder_reenable", seed=491, frame="color_phantom_s64_b10", mode=1,
             second=dict(near=0, lock=0, restart=16), plusargs=("+period=200",)),
        # the registers of the next frame written around a re-enable in mid-frame, as in
        # encoder_reenable_config_even and _odd, with the MODE changing between color and grayscale
        test("color_reenable_to_gray_even", "reenable_config", seed=492, frame="color_phantom_s64_b12",
             mode=2, near=2, lock=0x81, restart=8,
             second=dict(frame="overlay_ramp_s64_b8", mode=0, near=5, lock=0x24, restart=4),
             plusargs=("+period=20", "+tx_stall=30", "+config_at=before")),
        test("color_reenable_from_gray_odd", "reenable_config", seed=493, frame="phantom_s64_b10",
             frames=2, near=1, lock=0x02, restart=4,
             second=dict(frame="color_overlay_s64_b12", mode=1, near=4, lock=0x40, restart=8),
             plusargs=("+period=20", "+tx_stall=30", "+config_at=after")),
        test("color_reset_mid", "reset_mid", seed=471, frame="color_noise_low_s64_b12", mode=2,
             plusargs=("+reset_at=2500",) + STALLS),
    ]

    # rate control in color frames: the V rule with three budgets a stripe-line, V kept from frame to frame, and
    # NEAR forced up by the beats waiting behind a stalled stream
    tests += [
        test("color_rate_m1_budget", "rate", seed=474, frame="color_phantom_s128_b12", mode=1, frames=2, near=6,
             lock=0x81, restart=8, plusargs=("+budget=60", "+upper=100", "+lower=20")),
        test("color_rate_m2_frames_l4", "rate", lanes=4, seed=475, drawn=("color_overlay", 512, 12, 10), mode=2,
             frames=2, near=5, lock=0x2, restart=0, plusargs=("+budget=150", "+upper=300", "+lower=100")),
        test("color_rate_m2_watermark", "rate", seed=476, drawn=("color_noise_low", 1024, 16, 12), mode=2,
             near=9, lock=0x10, restart=4, beats_cover=True,
             plusargs=("+budget=2000", "+upper=4000", "+lower=1", "+watermark=10", "+tx_stall=70", "+ready=30",
                       "+rx_gap=40")),
    ]

    # bit flips in the fields of color packets. A flip that also breaks a header check counts as a header error
    # only. restart_lines 4, so each flip damages its own band
    flips = [((1, 1, 2), 0, 58), ((2, 2, 4), 0, 58), ((5, 0, 0), 0, 61), ((6, 2, 7), 0, 60), ((8, 0, 3), 1, 100),
             ((9, 1, 5), 0, 17), ((12, 1, 6), 0, 56), ((13, 2, 1), -1, 5), ((14, 0, 4), 0, 16)]
    flips = tuple((color_packet(dict(lanes=lane), *where), beat, bit) for where, beat, bit in flips)
    for mode in (1, 2):
        tests.append(test(f"color_flip_fields_m{mode}", "loopback", seed=476 + mode, frame="color_overlay_s64_b8",
                          mode=mode, restart=4, near=2 * mode - 2, flip=flips))

    # packets cut short and lengthened, and losses that leave several runs of owed component-lines behind slow
    # writes, under the transform
    at = dict(lanes=lane)
    tests += [
        test("color_cut_extend", "loopback", seed=486, frame="color_overlay_s64_b8", mode=2, restart=4, near=1,
             cut=((color_packet(at, 2, 1, 3), 2), (color_packet(at, 9, 0, 6), 3)),
             extend=((color_packet(at, 6, 2, 0), 1), (color_packet(at, 13, 1, 7), 3))),
        test("color_loss_runs", "loopback", seed=487, frame="color_phantom_s128_b12", mode=2, restart=4, near=2,
             drop=tuple(color_packet(at, 1, 1, s) for s in range(6)) + tuple(color_packet(at, 5, 0, s)
                                                                          for s in range(2, 8)) +
             (color_packet(at, 9, 2, 2), color_packet(at, 9, 0, 5)),
             plusargs=("+ready=15", "+lat_min=40", "+lat_max=160", "+rx_gap=20")),
    ]

    # stream backpressure far above the other tests, both color modes, two frames
    for mode in (1, 2):
        tests.append(test(f"color_backpressure_m{mode}", "loopback", seed=478 + mode, frame="color_phantom_s128_b12",
                          mode=mode, frames=2, near=3 * (mode - 1), lock=0x18, restart=4,
                          plusargs=("+ready=10", "+tx_stall=90", "+rx_gap=90")))

    # MODE 2, 0, 1 and 2 back to back, each frame's registers written while the frame before it is coded
    tests.append(test("color_mode_inflight", "mode_inflight", seed=488, frame="color_phantom_s64_b12", near=2,
                      lock=0x24, restart=4, plusargs=("+tx_stall=20",),
                      mix=[(2, "color_phantom_s64_b12", 0), (0, "color_phantom_s64_b12", 0),
                           (1, "color_phantom_s64_b12", 0), (2, "color_phantom_s64_b12", 0)]))

    # every MODE change on both sides, color to color included
    tests.append(test("color_mode_mix_all", "mode_mix", seed=481, frame="color_phantom_s64_b12", near=2, lock=0x81,
                      restart=4, plusargs=STALLS,
                      mix=[(1, "color_phantom_s64_b12", 0), (2, "color_overlay_s64_b12", 0),
                           (1, "color_noise_low_s64_b12", 0), (0, "color_phantom_s64_b12", 2),
                           (2, "color_phantom_s64_b12", 0)]))

    # random color configurations, a group of their own so that the grayscale draws stay as they were
    for seed in RANDOM_COLOR_SEEDS:
        tests.append(draw_random_color(seed, "quick" if seed in RANDOM_COLOR_QUICK_SEEDS else "random"))

    # targets on full-width 64-line color frames of each class under the transform, memory latency 20 to 100
    for index, frame in enumerate(COLOR_PERF_FRAMES):
        kind = frame.rsplit("_full_", 1)[0][6:]
        tests.append(test(f"perf_color_{kind}_encode", "encode", seed=500 + index, frame=frame, mode=2,
                          plusargs=UP_FRONT, group="perf"))
        tests.append(test(f"perf_color_{kind}_decode", "decode", seed=520 + index, frame=frame, mode=2,
                          plusargs=UP_FRONT, group="perf"))
        tests.append(test(f"perf_color_{kind}_latency", "loopback", seed=540 + index, frame=frame, mode=2,
                          plusargs=COLOR_PACED, group="perf"))
    return tests


def encoder_frame_tests():
    """Frame numbers, configuration copies and rate control at a re-enable, and a source ahead of the encoder."""
    tests = []
    rng = random.Random(3701)
    # frame 0 at HEIGHT 10 and BITS 13 all but sent behind a stalled transmit port, its reads done, then the next
    # frame's thresholds, HEIGHT, BITS and ceiling written and ENC_EN set again while the encoder is still busy
    for index, width in enumerate((128, 960)):
        tests.append(test(f"encoder_reenable_reads_done_s{width}", "reenable_reads_done", seed=700 + index,
                          drawn=("phantom", width, 10, 13), near=0, lock=0,
                          second=dict(drawn=("phantom", width, 9, 10), near=3, lock=0, thresholds=(1, 2, 3)),
                          plusargs=(f"+held_lines={rng.randint(1, 4)}",)))
    # the same with only NEAR.LOCK changed, so the locked stripes' last lines of frame 0 must stay at NEAR 0
    tests.append(test("encoder_reenable_reads_done_lock", "reenable_reads_done", seed=702,
                      drawn=("phantom", 128, 10, 13), near=3, lock=0x18,
                      second=dict(drawn=("phantom", 128, 10, 13), near=3, lock=0x81, thresholds=(0, 0, 0)),
                      plusargs=(f"+held_lines={rng.randint(1, 4)}",)))
    # three frames of 8 lines, every pulse in 24 consecutive cycles behind a stalling transmit port
    tests.append(test("source_ahead_three_frames", "source_ahead", seed=703, drawn=("phantom", 64, 8, 10),
                      frames=3, plusargs=("+early_after=0", "+tx_stall=30")))
    # every pulse of frame 0 at once, then k pulses of frame 1 and a frame start: frame 1 is finished, and
    # frame 2 starts at the first frame start after frame 1 has been fetched
    for k in sorted({1, 7} | set(rng.sample(range(2, 7), 2))):
        tests.append(test(f"source_ahead_early_k{k}", "source_ahead", seed=704 + k, drawn=("phantom", 64, 8, 10),
                          frames=3, plusargs=(f"+early_after={k}",)))
    # rate control climbing one step a line on noise, ENC_EN cleared and set again 1 to 10 cycles apart once
    # every stripe has sent line 7: NEAR must go on from where it was
    for lanes in (8, 8, 1):
        stripe = 8 * rng.randint(2, 6)
        ceiling = rng.randint(4, 8)
        gap = rng.randint(1, 10)
        bits = rng.choice((12, 16))
        tests.append(test(f"rate_reenable_l{lanes}_sw{stripe}", "rate", lanes=lanes, seed=712 + len(tests),
                          drawn=("noise_full", stripe * lanes, 16, bits), near=ceiling, restart=16,
                          rate=dict(budget=0, upper=0, lower=0, watermark=255),
                          plusargs=("+src_fmt=3", "+dst_fmt=3", "+period=400", "+reenable_line=8",
                                    f"+reenable_gap={gap}")))
    return tests


def prepare_reenable_reads_done(entry, work, frames, model):
    """Frame 0 with the test's settings and the frame of entry["second"] as frame 1 with its own settings and
    thresholds, coded by the model one after the other; the second frame's files are written in the test's folder."""
    second = entry["second"]
    name_a = GENERATOR_MODULE.drawn_name(*entry["drawn"], entry["lanes"])
    width, height, bits = entry["drawn"][1:]
    name_b = GENERATOR_MODULE.write_drawn(work, *second["drawn"], entry["lanes"])
    width_b, height_b, bits_b = second["drawn"][1:]
    if width_b != width:
        raise RuntimeError("the two frames of a reenable_reads_done test must have one width")
    raw_a = work / "frame_a.raw"
    write_raw_frames(read_pgm(frames / f"{name_a}.pgm"), 1, raw_a)
    raw_b = work / "frame_b.raw"
    write_raw_frames(read_pgm(work / f"{name_b}.pgm"), 1, raw_b)
    settings_a = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"])
    settings_b = dict(near=second["near"], lock=second["lock"], restart=entry["restart"])
    packets_a, _ = model_encode(model, work, "a", entry, settings_a, width, height, bits, raw_a, 0)
    packets_b, _ = model_encode(model, work, "b", dict(entry, thresholds=second["thresholds"]), settings_b, width,
                                height_b, bits_b, raw_b, 1)
    expected = work / "expected.hex"
    expected.write_text(packets_a.read_text() + packets_b.read_text())
    plusargs = [f"+expect={expected}", f"+frame={frames / (name_a + '.hex')}", f"+frame_b={work / (name_b + '.hex')}",
                f"+near={entry['near']}", f"+lock={entry['lock']}", f"+restart={entry['restart']}",
                f"+near_b={second['near']}", f"+lock_b={second['lock']}"]
    plusargs += [f"+t{index + 1}={value}" for index, value in enumerate(entry["thresholds"])]
    plusargs += [f"+t{index + 1}_b={value}" for index, value in enumerate(second["thresholds"])]
    return plusargs


def draw_random_color(seed, group):
    """A color loopback with its settings drawn from the seed, as draw_random does for grayscale."""
    rng = random.Random(10007 * seed)
    lanes = rng.choice((1, 2, 4, 8))
    max_bits = rng.choice((8, 10, 12, 16))
    bits = rng.randint(8, max_bits)
    stripe = 8 * rng.randint(1, 60)
    width = stripe * lanes
    height = max(8, min(rng.randint(8, 24), RANDOM_PIXELS // (3 * width)))
    kind = rng.choice(sorted(GENERATOR_MODULE.COLOR_CLASSES))
    mode = rng.choice((1, 2))
    holding = [code for code, size in enumerate(CONTAINER_BITS) if size >= bits]
    near = 0 if rng.random() < 0.3 else rng.randint(1, 15)
    lock = rng.randint(0, (1 << lanes) - 1)
    restart = rng.choice((0, rng.randint(1, 8), rng.randint(9, 64)))
    thresholds = draw_thresholds(rng, bits)
    latency_min = rng.randint(1, 100)
    plusargs = [f"+src_fmt={rng.choice(holding)}", f"+dst_fmt={rng.choice(holding)}", f"+lat_min={latency_min}",
                f"+lat_max={rng.randint(latency_min, 250)}", f"+ready={rng.randint(10, 100)}",
                f"+r_gap={rng.randint(0, 50)}", f"+tx_stall={rng.randint(0, 80)}", f"+rx_gap={rng.randint(0, 80)}",
                f"+period={0 if rng.random() < 0.5 else rng.randint(20, 1800)}"]
    note = (f"LANES {lanes} MAX_BITS {max_bits} MODE {mode} frame {kind} {width} x {height} BITS {bits} NEAR {near} "
            f"lock {lock:#x} RESTART_LINES {restart} T {thresholds[0]} {thresholds[1]} {thresholds[2]} " +
            " ".join(plusargs))
    return test(f"random_color_{seed}", "loopback", lanes=lanes, max_bits=max_bits, seed=600 + seed,
                drawn=(kind, width, height, bits), near=near, lock=lock, restart=restart, plusargs=plusargs,
                group=group, thresholds=thresholds, note=note, mode=mode)


def default_thresholds(bits):
    factor = (min((1 << bits) - 1, 4095) + 128) >> 8
    return factor + 2, 4 * factor + 3, 17 * factor + 4


def draw_thresholds(rng, bits):
    """T1 to T3 registers, some left at 0 for the default, with T1 <= T2 <= T3 <= MAXVAL in effect."""
    maxval = (1 << bits) - 1
    if rng.random() < 0.3:
        return (0, 0, 0)
    while True:
        values = sorted(rng.randint(1, min(maxval, 300) if rng.random() < 0.7 else maxval) for _ in range(3))
        registers = [0 if rng.random() < 0.3 else value for value in values]
        effective = [register or default for register, default in zip(registers, default_thresholds(bits))]
        if effective[0] <= effective[1] <= effective[2] <= maxval:
            return tuple(registers)


def draw_random(seed, group):
    """One loopback test with every setting drawn from the seed, within the specification's limits."""
    rng = random.Random(seed)
    lanes = rng.choice((1, 2, 4, 8))
    max_bits = rng.randint(8, 16)
    bits = rng.randint(8, max_bits)
    if rng.random() < 0.1:
        # tall and narrow, so line numbers pass 255 and bands run long
        stripe = 8 * rng.randint(1, max(1, 8 // lanes))
        height = rng.randint(256, 600)
    else:
        stripe = 8 * rng.randint(1, 60)
        height = rng.randint(8, 40)
    width = stripe * lanes
    height = max(8, min(height, RANDOM_PIXELS // width))
    kind = rng.choice(sorted(GENERATOR_MODULE.CLASSES))
    holding = [code for code, size in enumerate(CONTAINER_BITS) if size >= bits]
    src_fmt = rng.choice(holding)
    dst_fmt = rng.choice(holding)
    near = 0 if rng.random() < 0.3 else rng.randint(1, 15)
    lock = rng.randint(0, (1 << lanes) - 1)
    band = rng.random()
    if band < 0.15:
        restart = 0
    elif band < 0.6:
        restart = rng.randint(1, 8)
    elif band < 0.85:
        restart = rng.randint(9, 64)
    else:
        restart = rng.randint(65, 255)
    thresholds = draw_thresholds(rng, bits)
    latency_min = rng.randint(1, 100)
    latency_max = rng.randint(latency_min, 250)
    plusargs = [f"+src_fmt={src_fmt}", f"+dst_fmt={dst_fmt}", f"+lat_min={latency_min}", f"+lat_max={latency_max}",
                f"+ready={rng.randint(10, 100)}", f"+r_gap={rng.randint(0, 50)}", f"+tx_stall={rng.randint(0, 80)}",
                f"+rx_gap={rng.randint(0, 80)}", f"+period={0 if rng.random() < 0.5 else rng.randint(20, 600)}"]
    rate = rng.random() < 0.3
    frames = 1
    if rate:
        # a budget well under the raw size, so that NEAR moves within a few lines on most frames
        raw_bits = stripe * bits
        upper = rng.randint(0, 2 * raw_bits)
        plusargs += [f"+budget={rng.randint(raw_bits // 16, raw_bits // 2)}", f"+upper={upper}",
                     f"+lower={rng.randint(0, upper)}", f"+watermark={rng.randint(0, 255)}"]
    else:
        frames = rng.choice((1, 1, 2))
    note = (f"LANES {lanes} MAX_BITS {max_bits} frame {kind} {width} x {height} BITS {bits} frames {frames} "
            f"containers {CONTAINER_BITS[src_fmt]}/{CONTAINER_BITS[dst_fmt]} NEAR {near} lock {lock:#x} "
            f"RESTART_LINES {restart} rate {'on' if rate else 'off'} T {thresholds[0]} {thresholds[1]} "
            f"{thresholds[2]} " + " ".join(plusargs))
    return test(f"random_{seed}", "rate" if rate else "loopback", lanes=lanes, max_bits=max_bits, seed=seed,
                drawn=(kind, width, height, bits), near=near, lock=lock, restart=restart, plusargs=plusargs,
                frames=frames, group=group, thresholds=thresholds, near_must_move=False, note=note)


def run(command, log=None, cwd=ROOT, timeout=None):
    result = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            timeout=timeout)
    if log is not None:
        log.write_text(result.stdout)
    return result


def frame_geometry(entry):
    if entry.get("drawn"):
        return entry["drawn"][1:]
    name = entry["frame"]
    listing = run([sys.executable, str(GENERATOR), "--list"]).stdout.split("\n")
    for line in listing:
        fields = line.split()
        if fields and fields[0] == name:
            return int(fields[1]), int(fields[2]), int(fields[3])
    raise RuntimeError(f"frame {name} is not in the generator's catalogue")


def raw_to_hex(raw_path, hex_path, width, height, bits):
    data = raw_path.read_bytes()
    pixels = width * height
    if len(data) < pixels * 2:
        raise RuntimeError(f"{raw_path} holds {len(data) // 2} pixels, {pixels} expected")
    digits = (bits + 3) // 4
    lines = [f"{width} {height} {bits}"]
    for index in range(pixels):
        lines.append(format(data[2 * index] | data[2 * index + 1] << 8, f"0{digits}x"))
    hex_path.write_text("\n".join(lines) + "\n")


def read_packets(path):
    """A packet file as a list of packets, each a list of its beat lines."""
    packets = []
    current = []
    for line in path.read_text().split():
        current.append(line)
        if line[0] == "1":
            packets.append(current)
            current = []
    if current:
        raise RuntimeError(f"{path} ends inside a packet")
    return packets


def write_packets(packets, path):
    path.write_text("".join(line + "\n" for packet in packets for line in packet))


def resolve_flips(packets, flip):
    """Flips with beat -1 name the trailer, which is the packet's last beat. A flip of beat 2 must hit payload."""
    resolved = []
    for packet, beat, bit in flip:
        if beat == 2 and len(packets[packet]) < 4:
            raise RuntimeError(f"packet {packet} has no payload beat to flip")
        resolved.append((packet, len(packets[packet]) - 1 if beat < 0 else beat, bit))
    return resolved


def shorten_packets(packets, shorten):
    """Packets with their payload cut to the given bits, a multiple of 128, and LENGTH and the CRC made to match."""
    packets = [list(packet) for packet in packets]
    for packet, bits in shorten:
        beats = [int(line[1:], 16) for line in packets[packet]]
        length = (beats[0] >> 64) & 0x1FFF
        raw = (beats[0] >> 55) & 1
        if bits % 128 or not 0 < bits < length or raw:
            raise RuntimeError(f"packet {packet} of LENGTH {length} (RAW {raw}) cannot be cut to {bits} bits")
        header = (beats[0] & ~(0x1FFF << 64)) | bits << 64
        kept = [header, beats[1]] + beats[2:2 + bits // 128]
        crc = zlib.crc32(b"".join(beat.to_bytes(16, "little") for beat in kept))
        lines = ["0" + format(beat, "032x") for beat in kept] + ["1" + format(crc, "032x")]
        packets[packet] = lines
    return packets


def mark_reserved(packets, reserved):
    """Packets with bits [61:58] of header beat 0 set to the given value and the CRC made to match."""
    packets = [list(packet) for packet in packets]
    for packet, value in reserved:
        beats = [int(line[1:], 16) for line in packets[packet][:-1]]
        if (beats[0] >> 16) & 0xF != 1:
            raise RuntimeError(f"packet {packet} is not a grayscale packet")
        beats[0] = (beats[0] & ~(0xF << 58)) | (value & 0xF) << 58
        crc = zlib.crc32(b"".join(beat.to_bytes(16, "little") for beat in beats))
        packets[packet] = ["0" + format(beat, "032x") for beat in beats] + ["1" + format(crc, "032x")]
    return packets


def apply_faults(packets, drop, flip, cut, extend):
    """The model packets as the stream source sends them with the test's link faults, each with its index."""
    packets = [list(packet) for packet in packets]
    for packet, beat, bit in flip:
        word = int(packets[packet][beat][1:], 16) ^ (1 << bit)
        packets[packet][beat] = packets[packet][beat][0] + format(word, "032x")
    for packet, beats in cut:
        if not 1 <= beats < len(packets[packet]):
            raise RuntimeError(f"packet {packet} of {len(packets[packet])} beats cannot be cut to {beats}")
        packets[packet] = packets[packet][:beats - 1] + ["1" + packets[packet][beats - 1][1:]]
    for packet, beats in extend:
        trailer = packets[packet][-1][1:]
        packets[packet] = packets[packet][:-1] + ["0" + trailer] * (beats + 1)
        packets[packet][-1] = "1" + trailer
    return [(index, packet) for index, packet in enumerate(packets) if index not in set(drop)]


def read_pgm(path):
    data = path.read_bytes()
    header = data.split(b"\n", 3)
    width, height = (int(value) for value in header[1].split())
    maxval = int(header[2])
    body = header[3]
    if maxval > 255:
        return [body[2 * i] << 8 | body[2 * i + 1] for i in range(width * height)]
    return list(body[:width * height])


def write_raw_frames(pixels, copies, path):
    one = b"".join(bytes((value & 0xFF, value >> 8)) for value in pixels)
    path.write_bytes(one * copies)


def near_pattern(entry, height, frames):
    """NEAR of every stripe-line for the model: 0 on locked stripes, else cycling from 0 to the ceiling."""
    values = []
    for frame in range(frames):
        for line in range(height):
            for stripe in range(entry["lanes"]):
                locked = (entry["lock"] >> stripe) & 1
                values.append(0 if locked else (line // 4 + stripe + frame) % (entry["near"] + 1))
    return values


def model_encode(model, work, tag, entry, settings, width, height, bits, frames_raw, frame_number):
    config = work / f"model_{tag}.cfg"
    config.write_text(f"width {width}\nheight {height}\nbits {bits}\nlanes {entry['lanes']}\n"
                      f"restart_lines {settings['restart']}\nnear_ceiling {settings['near']}\n"
                      f"lock_mask {settings['lock']}\nframe_number {frame_number}\n"
                      f"t1 {entry['thresholds'][0]}\nt2 {entry['thresholds'][1]}\nt3 {entry['thresholds'][2]}\n" +
                      (f"mode {settings['mode']}\n" if settings.get("mode") else ""))
    packets = work / f"expected_{tag}.hex"
    recon = work / f"recon_{tag}.raw"
    command = [str(model), "encode", "--cfg", str(config), "--in", str(frames_raw), "--out", str(packets),
               "--recon", str(recon), "--ctxdump", str(work / f"ctx_enc_{tag}.txt")]
    if settings.get("near_from"):
        command += ["--near-from", str(settings["near_from"])]
    if settings.get("near_map"):
        command += ["--near-map", str(settings["near_map"])]
    if run(command, log=work / f"model_encode_{tag}.log").returncode != 0:
        raise RuntimeError("the model could not encode the frame")
    return packets, recon


def coding_events(model, work, entry):
    """The model's coding events of every packet of the first encoding, for the testbench's covergroups.

    A decode_loss test leaves out the packets that the device never decodes whole.
    """
    events = work / "coding_events.txt"
    command = [str(model.parent / "coding_events"), str(work / "model_a.cfg"), str(work / "frames.raw"), str(events)]
    if run(command, log=work / "coding_events.log").returncode != 0:
        raise RuntimeError("the model's coding events could not be written")
    if entry["kind"] == "decode_loss":
        skipped = set(entry["drop"]) | {packet for packet, _ in entry["shorten"]}
        lines = [line for line in events.read_text().splitlines() if int(line.split()[0]) not in skipped]
        events.write_text("".join(line + "\n" for line in lines))
    return events


def loop_constants(bits, near):
    """MAXVAL, RANGE, qbpp and LIMIT of a stripe-line, from the bitstream specification."""
    maxval = (1 << bits) - 1
    modulo_range = (maxval + 2 * near) // (2 * near + 1) + 1
    return maxval, modulo_range, (modulo_range - 1).bit_length(), 4 * bits


def escape_possible(bits, near):
    """Whether a regular pixel's code can reach the escape: the largest MErrval, from the most negative reduced
    Errval or, at NEAR 0 with the other mapping, from the most positive, against LIMIT - qbpp - 1 at k = 0."""
    _, modulo_range, qbpp, limit = loop_constants(bits, near)
    largest = max(2 * (modulo_range // 2) - 1, 2 * ((modulo_range - 1) // 2) + (near == 0))
    return largest >= limit - qbpp - 1


def loop_events(model, work, entry, bits):
    """Coding events of the decoder's loop in the coded packets of the model's coding, by NEAR.

    The model codes the test's frames again with its trace of every coding step. From each regular and run
    interruption step this works out, as the decoder does, the k, whether the code is an escape, the
    reconstruction from the reduced Errval with its modulo wrap and clamp, and for a regular pixel the case of the
    median and the sign of its context. The worked reconstruction must equal the model's Rx. Raw lines are left
    out, since the decoder decodes none of their codes.
    """
    trace = work / "loop_trace.txt"
    packets_path = work / "loop_packets.hex"
    command = [str(model), "encode", "--cfg", str(work / "model_a.cfg"), "--in", str(work / "frames.raw"),
               "--out", str(packets_path), "--trace", str(trace)]
    if entry["near_map"]:
        command += ["--near-map", str(work / "near_map.txt")]
    if run(command, log=work / "loop_events.log").returncode != 0:
        raise RuntimeError("the model could not trace the coding")
    if packets_path.read_text().split() != (work / "expected.hex").read_text().split():
        raise RuntimeError("the traced coding differs from the expected packets")
    headers = read_headers(packets_path)
    steps = []
    for text in trace.read_text().splitlines():
        # a stripe-line starts with a step at x=0 other than an interruption, which follows its run
        if text.startswith("x=0 ") and " interruption " not in text:
            steps.append([])
        if steps:
            steps[-1].append(text)
    if len(steps) != len(headers):
        raise RuntimeError(f"the trace holds {len(steps)} stripe-lines, the packets {len(headers)}")
    events = {}
    for header, lines in zip(headers, steps):
        if header["raw"]:
            continue
        near = header["near"]
        seen = events.setdefault(near, collections.Counter())
        maxval, modulo_range, qbpp, limit = loop_constants(bits, near)
        for text in lines:
            if " regular " not in text and " interruption " not in text:
                continue
            fields = {key: int(value) for key, value in re.findall(r"(\w+)=([-+]?\d+)", text.split(" bits=")[0])}
            if " regular " in text:
                sign, code, code_limit = fields["sign"], fields["MErrval"], limit
                ra, rb, rc = fields["Ra"], fields["Rb"], fields["Rc"]
                case = "min" if rc >= max(ra, rb) else "max" if rc <= min(ra, rb) else "gradient"
                if ra != rb:
                    seen[f"median {case} {'+' if sign > 0 else '-'}"] += 1
            else:
                sign = -1 if fields["RItype"] == 0 and fields["Ra"] > fields["Rb"] else 1
                code, code_limit = fields["EMErrval"], fields["limit"]
            k = fields["k"]
            seen[f"k {k}"] += 1
            if (code >> k) >= code_limit - qbpp - 1:
                seen["escape regular" if " regular " in text else "escape interruption"] += 1
            value = fields["Px"] + sign * fields["Errval"] * (2 * near + 1)
            if value < -near:
                value += modulo_range * (2 * near + 1)
                seen["wrap low"] += 1
            elif value > maxval + near:
                value -= modulo_range * (2 * near + 1)
                seen["wrap high"] += 1
            if value < 0:
                value = 0
                seen["clamp 0"] += 1
            elif value > maxval:
                value = maxval
                seen["clamp MAXVAL"] += 1
            if value != fields["Rx"]:
                raise RuntimeError(f"reconstruction {value} against the model's {fields['Rx']}: {text[:80]}")
    return events


def check_loop_targets(model, work, entry, bits):
    """The events that a test of the decoder's loop targets, at every NEAR of its coded packets; the missing ones.

    escape: a regular escape at each NEAR where the code can reach one. wrap: the wrap at both ends. clamp: the
    clamp to 0 and to MAXVAL at each NEAR above 0, since at NEAR 0 the reconstruction is the source pixel. median:
    the three cases with both signs. k: every k from 0 to B - 1 over the test, since the reduced |Errval| is at
    most 2^(B-1), which keeps A below N x 2^(B-1) and k at B - 1 or less.
    """
    events = loop_events(model, work, entry, bits)
    if entry["near_map"]:
        nears = set(range(entry["near"] + 1))
    else:
        nears = {0} if entry["lock"] or entry["near"] == 0 else set()
        if entry["lock"] != (1 << entry["lanes"]) - 1:
            nears.add(entry["near"])
    missing = [f"no coded line at NEAR {near}" for near in sorted(nears - set(events))]
    wanted = []
    for near in sorted(events):
        if "escape" in entry["loop_targets"] and escape_possible(bits, near):
            wanted.append((near, "escape regular"))
        if "wrap" in entry["loop_targets"]:
            wanted += [(near, "wrap low"), (near, "wrap high")]
        if "clamp" in entry["loop_targets"] and near > 0:
            wanted += [(near, "clamp 0"), (near, "clamp MAXVAL")]
        if "median" in entry["loop_targets"]:
            wanted += [(near, f"median {case} {sign}") for case in ("min", "max", "gradient") for sign in "+-"]
    missing += [f"{name} at NEAR {near}" for near, name in wanted if name not in events[near]]
    if "k" in entry["loop_targets"]:
        seen = {int(name.split()[1]) for near in events for name in events[near] if name.startswith("k ")}
        missing += [f"k {k}" for k in range(bits) if k not in seen]
    summary = work / "loop_events.txt"
    def order(name):
        return (name.rstrip("0123456789"), int(name[len(name.rstrip("0123456789")):] or 0))
    summary.write_text("".join(f"NEAR {near}: " + ", ".join(f"{name} ({events[near][name]})" for name in
                                                         sorted(events[near], key=order)) + "\n"
                               for near in sorted(events)))
    return missing


def build_model(model_build):
    """The reference model and the coding event helper that links its library."""
    results = [run(["make", "--no-print-directory", "-C", "dv/model", f"BUILD={model_build}"])]
    if results[0].returncode == 0:
        results.append(run(["cc", "-std=c99", "-O2", "-Wall", "-Wextra", "-Idv/model", "-o",
                            str(model_build / "coding_events"), "dv/tests/coding_events.c", "dv/model/fbref.c"]))
    return results


def build_segments(model, work, entry, segments, pixels, width, height, bits):
    """A packet stream made of pieces of frames, each coded by the model with its own frame number.

    Each segment gives frame (the frame number), image ("frame" for the test's frame, "inverted" for it with
    every pixel inverted), start and end (its lines [start, end)) and optionally starts and ends, the same per
    lane, and bits, a BITS at or above the frame's for the header and the coding, the pixels unchanged.
    """
    maxval = (1 << bits) - 1
    stream = []
    for index, segment in enumerate(segments):
        image = pixels if segment["image"] == "frame" else [maxval - value for value in pixels]
        raw = work / f"segment{index}.raw"
        write_raw_frames(image, 1, raw)
        settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"])
        segment_bits = segment.get("bits", bits)
        if segment_bits < bits:
            raise RuntimeError(f"segment {index} codes {bits}-bit pixels at BITS {segment_bits}")
        packets_path, _ = model_encode(model, work, f"segment{index}", entry, settings, width, height, segment_bits,
                                       raw, segment["frame"])
        packets = read_packets(packets_path)
        starts = segment.get("starts", [segment["start"]] * entry["lanes"])
        ends = segment.get("ends", [segment["end"]] * entry["lanes"])
        for packet_index, packet in enumerate(packets):
            line, stripe = packet_index // entry["lanes"], packet_index % entry["lanes"]
            if starts[stripe] <= line < ends[stripe]:
                stream.append(packet)
    return stream


def model_decode(model, work, entry, faulty, width, height, stop, tag):
    """One decoder run of the model: its counters and, per decoded frame, its pixels and line states."""
    counters = work / f"counters{tag}.txt"
    decoded = work / f"decoded{tag}.raw"
    lines = work / f"lines{tag}.txt"
    command = [str(model), "decode", "--in", str(faulty), "--out", str(decoded), "--lanes", str(entry["lanes"]),
               "--max-bits", str(entry["max_bits"]), "--counters", str(counters), "--lines", str(lines),
               "--ctxdump", str(work / f"ctx_dec{tag}.txt")]
    if stop:
        command.append("--stop")
    if run(command, log=work / f"model_decode{tag}.log").returncode != 0:
        raise RuntimeError("the model could not decode the faulty stream")
    values = dict(line.split() for line in counters.read_text().splitlines() if line.strip())
    records = []
    for line in lines.read_text().splitlines():
        frame, y, stripe, _, status = (int(field) for field in line.split())
        if y == 0 and stripe == 0:
            records.append({})
        records[-1][(y, stripe)] = status
    data = decoded.read_bytes()
    size = width * height * 2
    if len(data) != size * len(records) or any(len(record) != height * entry["lanes"] for record in records):
        raise RuntimeError("the model's decoded frames do not all have the test frame's size")
    frames = [(record, data[index * size:(index + 1) * size]) for index, record in enumerate(records)]
    return values, frames


DESTINATION_BASE = 0x4000_0000
DESTINATION_SPACING = 0x0100_0000


def container_of(bits):
    """The smallest destination container that holds BITS, as the testbench picks it by default."""
    return next(code for code, size in enumerate(CONTAINER_BITS) if size >= bits)


def segment_source(entry, segment):
    """Name of the frame that a segment codes in place of the test's frame, or None."""
    source = segment.get("source")
    if isinstance(source, tuple):
        return GENERATOR_MODULE.drawn_name(*source, entry["lanes"])
    return source


def decode_frames(model, work, entry, packets, tag):
    """Model decode of a packet list: its counters and its frames, each with the geometry of its packets."""
    stream = work / f"stream{tag}.hex"
    write_packets(packets, stream)
    counters = work / f"counters{tag}.txt"
    decoded = work / f"decoded{tag}.raw"
    lines = work / f"lines{tag}.txt"
    geometry = work / f"geometry{tag}.txt"
    ends = work / f"ends{tag}.txt"
    command = [str(model), "decode", "--in", str(stream), "--out", str(decoded), "--lanes", str(entry["lanes"]),
               "--max-bits", str(entry["max_bits"]), "--counters", str(counters), "--lines", str(lines),
               "--geometry", str(geometry), "--ends", str(ends), "--ctxdump", str(work / f"ctx_dec{tag}.txt")]
    if run(command, log=work / f"model_decode{tag}.log").returncode != 0:
        raise RuntimeError("the model could not decode the stream")
    values = {key: int(value) for key, value in
              (line.split() for line in counters.read_text().splitlines() if line.strip())}
    states = [[int(field) for field in line.split()] for line in lines.read_text().splitlines() if line.strip()]
    data = decoded.read_bytes()
    frames_out = []
    at_state = 0
    at_byte = 0
    frame_ends = [[int(field) for field in line.split()] for line in ends.read_text().splitlines() if line.strip()]
    for line in geometry.read_text().splitlines():
        number, width, height, bits, lanes = (int(field) for field in line.split())
        status = {}
        for frame, y, stripe, _, state in states[at_state:at_state + height * lanes]:
            if frame != number:
                raise RuntimeError(f"the model's line states of frame {number} are out of order")
            status[(y, stripe)] = state
        at_state += height * lanes
        size = width * height * 2
        if len(frame_ends) <= len(frames_out):
            raise RuntimeError("the model's frame ends do not match its geometry file")
        ended, evicted, left = frame_ends[len(frames_out)]
        frames_out.append(dict(frame=number, width=width, height=height, bits=bits, status=status,
                               pixels=data[at_byte:at_byte + size], ended=bool(ended), evicted=bool(evicted),
                               left={s for s in range(lanes) if left >> s & 1}))
        at_byte += size
    if at_state != len(states) or at_byte != len(data) or len(frame_ends) != len(frames_out):
        raise RuntimeError("the model's decoded frames do not match its geometry file")
    return values, frames_out


def frames_ended(frames_out, lanes):
    """Decoder frames that the model has ended: every lane has written the last line or moved on to a newer frame,
    or the frame was ended four decoder frame starts later."""
    return sum(1 for f in frames_out if f["ended"])


def prepare_frames(entry, work, frames, model):
    """A decode_frames test: each segment is a frame with a destination of its own.

    A segment gives frame, start and end as for build_segments, skip, the (line, stripe) packets it leaves out,
    and may give source, a frame of the catalogue or
    a drawn frame as (class, width, height, bits), in place of the test's frame, bits, dst_fmt and dst_stride,
    the destination container and stride (by default the smallest container that holds BITS and a line plus 32
    bytes), and shared, which writes the frame over the destination of the segment before it, with that
    segment's settings. Each other segment has a destination of its own. A segment with more set holds further
    packets of the frame of the segment before it, sent after that segment, and shares its plan entry. The model decodes the whole stream,
    and each of its frames, with its own geometry, is the expected content of its destination. The model's decode of the packets before each segment gives the counters that software
    reads before the testbench programs that segment's destination. Returns the plusargs.
    """
    if entry["drop"] or entry["flip"] or entry["cut"] or entry["extend"] or entry["shorten"] or \
            entry["stop_after"] is not None:
        raise RuntimeError("a decode_frames test takes no link faults and no stop")
    lanes = entry["lanes"]
    settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"])
    stream = []
    plan = []
    segment_starts = []
    for index, segment in enumerate(entry["segments"]):
        name = segment_source(entry, segment) or entry["frame"]
        if isinstance(segment.get("source"), tuple):
            width, height, image_bits = segment["source"][1:]
        else:
            width, height, image_bits = frame_geometry(dict(frame=name))
        pixels = read_pgm(frames / f"{name}.pgm")
        if segment.get("image", "frame") == "inverted":
            pixels = [(1 << image_bits) - 1 - value for value in pixels]
        bits = segment.get("bits", image_bits)
        if bits < image_bits:
            raise RuntimeError(f"segment {index} codes {image_bits}-bit pixels at BITS {bits}")
        raw = work / f"segment{index}.raw"
        write_raw_frames(pixels, 1, raw)
        source_hex = work / f"segment{index}_source.hex"
        raw_to_hex(raw, source_hex, width, height, bits)
        packets_path, _ = model_encode(model, work, f"segment{index}", entry, settings, width, height, bits, raw,
                                       segment["frame"])
        starts = segment.get("starts", [segment["start"]] * lanes)
        ends = segment.get("ends", [segment["end"]] * lanes)
        skipped = set(segment.get("skip", ()))
        chosen = [packet for number, packet in enumerate(read_packets(packets_path))
                  if starts[number % lanes] <= number // lanes < ends[number % lanes] and
                  (number // lanes, number % lanes) not in skipped]
        segment_starts.append(len(stream))
        if segment.get("more"):
            # more packets of the frame before, sent after it: the same frame, destination and plan entry
            if not plan or (plan[-1]["frame"], plan[-1]["width"], plan[-1]["height"], plan[-1]["bits"]) != \
                    (segment["frame"] & 0xFFFF, width, height, bits):
                raise RuntimeError(f"segment {index} continues no frame of its geometry")
            plan[-1]["end"] += len(chosen)
            stream += chosen
            continue
        base = DESTINATION_BASE + index * DESTINATION_SPACING
        fmt = segment.get("dst_fmt", container_of(bits))
        stride = segment.get("dst_stride", ((width * CONTAINER_BITS[fmt] + 7) // 8 + 31) // 32 * 32 + 32)
        if segment.get("shared"):
            base, stride, fmt = plan[-1]["base"], plan[-1]["stride"], plan[-1]["fmt"]
        if (width * CONTAINER_BITS[fmt] + 7) // 8 > stride or CONTAINER_BITS[fmt] < bits:
            raise RuntimeError(f"segment {index}'s lines do not fit its destination")
        plan.append(dict(first=len(stream), end=len(stream) + len(chosen), width=width, height=height, bits=bits,
                         base=base, stride=stride, fmt=fmt, frame=segment["frame"] & 0xFFFF, source=source_hex))
        stream += chosen

    (work / "segment_starts.txt").write_text("".join(f"{start}\n" for start in segment_starts))
    values, decoded = decode_frames(model, work, entry, stream, "")
    if len(decoded) != len(plan):
        raise RuntimeError(f"the model decodes {len(decoded)} frames from {len(plan)} segments")
    rows = []
    for index, (step, result) in enumerate(zip(plan, decoded)):
        shape = (step["frame"], step["width"], step["height"], step["bits"])
        if (result["frame"], result["width"], result["height"], result["bits"]) != shape:
            raise RuntimeError(f"the model's frame {index} is not segment {index}'s frame")
        recon_raw = work / f"recon_frame{index}.raw"
        recon_raw.write_bytes(result["pixels"])
        recon_hex = work / f"recon_frame{index}.hex"
        raw_to_hex(recon_raw, recon_hex, step["width"], step["height"], step["bits"])
        states = work / f"line_state_frame{index}.txt"
        states.write_text("".join(f"{y} {s} {result['status'][(y, s)]}\n"
                                  for y in range(step["height"]) for s in range(lanes)))
        before = dict(lines_written=0, lost_lines=0, concealed_lines=0)
        ended = 0
        if step["first"]:
            before, earlier = decode_frames(model, work, entry, stream[:step["first"]], f"_before{index}")
            ended = frames_ended(earlier, lanes)
        rows.append(f"{step['first']} {step['end']} {step['width']} {step['height']} {step['bits']} "
                    f"{step['base']:x} {step['stride']} {step['fmt']} {step['source']} {recon_hex} {states} "
                    f"{before['lines_written']} {before['lost_lines']} {before['concealed_lines']} {ended}\n")
    plan_path = work / "frame_plan.txt"
    plan_path.write_text("".join(rows))
    return [f"+frame_plan={plan_path}", f"+input={work / 'stream.hex'}",
            f"+exp_crc={values['crc_errors']}", f"+exp_hdr={values['header_errors']}",
            f"+exp_lost={values['lost_lines']}", f"+exp_concealed={values['concealed_lines']}",
            f"+exp_dec_lines={values['lines_written']}", f"+exp_near_max={values['near_max_seen']}",
            f"+exp_dec_frames={frames_ended(decoded, lanes)}",
            f"+ctx_dec={work / 'ctx_dec.txt'}", f"+ctx_lines={work / 'lines.txt'}",
            f"+frame={frames / (entry['frame'] + '.hex')}", f"+near={entry['near']}", f"+lock={entry['lock']}",
            f"+restart={entry['restart']}"] + [f"+t{index + 1}={value}"
                                               for index, value in enumerate(entry["thresholds"])]


def prepare_destinations(entry, work, frames, model):
    """A frame_destinations test: the frames of prepare_frames, sent without waiting for their writes.

    A line that the model conceals in a frame that its lane later leaves for a newer frame may still be owed when
    the lane starts that frame, so it is written whole at its own frame's destination or never. entry["pause"]
    names a segment, a stripe and the least and most cycles that the link goes quiet before that stripe's first
    packet of the segment, and entry["overlap"] pairs of segments (older, newer): lines of the older must still
    be on their way when the newer one starts. Segments here are entries of the plan, so a segment with more set
    counts with the one it continues. entry["wait_at"], entry["drop_at"] and entry["settle_before"] name plan
    entries whose first packet ends the entry four before it (see the checks of test_frame_destinations).
    """
    plusargs = prepare_frames(entry, work, frames, model)
    rows = (work / "frame_plan.txt").read_text().splitlines()
    # the lanes that left each frame, for a new frame of their own or at the frame's end four decoder frame
    # starts later, as the model's decode of the whole stream gives them
    ends = [[int(field) for field in line.split()] for line in (work / "ends.txt").read_text().splitlines()]
    if len(ends) != len(rows):
        raise RuntimeError("the model's frame ends do not match the plan")
    for row, (_, _, left) in zip(rows, ends):
        path = pathlib.Path(row.split()[10])
        states = [[int(field) for field in line.split()] for line in path.read_text().splitlines()]
        path.write_text("".join(f"{y} {s} {3 if state == 1 and left >> s & 1 else state}\n" for y, s, state in states))
    if entry.get("pause"):
        segment, stripe, low, high = entry["pause"]
        first, end = (int(field) for field in rows[segment].split()[:2])
        headers = read_color_headers(work / "stream.hex")
        at = next((index for index in range(first, end) if headers[index]["stripe"] == stripe), None)
        if at is None:
            raise RuntimeError(f"segment {segment} holds no packet of stripe {stripe}")
        plusargs += [f"+pause_at={at}", f"+pause_min={low}", f"+pause_max={high}"]
    if entry.get("overlap"):
        plusargs.append("+premise_pairs=" + ",".join(f"{older},{newer}" for older, newer in entry["overlap"]))
    # frames whose first packet is a decoder frame start that ends the frame four starts back, which the model
    # must end there: the receive port waits at its last beat (wait_at), owed lines of the ended frame are left
    # unwritten (drop_at), and the counters settle before the packets of a frame (settle_before)
    for key in ("wait_at", "drop_at"):
        for newer in entry.get(key, ()):
            if newer < 4 or not ends[newer - 4][1]:
                raise RuntimeError(f"case not reached: the model does not end frame {newer - 4} at frame {newer}")
            plusargs.append(f"+{key}={newer}")
    if entry.get("settle_before"):
        plusargs.append("+settle_before=" + ",".join(str(index) for index in entry["settle_before"]))
    return plusargs


def lost_by_rule(packets):
    """LOST_LINES of a clean stream in which each lane takes lines 0, 1, ... of every frame it joins, by the rules of
    the interface specification's "Frames and lines" and "Concealment": a packet of another FRAME or geometry,
    or of a lower line, starts a new frame, and the lines the lane has not reached in the frame it leaves are
    lost."""
    lost = 0
    lanes_at = {}
    for packet in packets:
        frame, line, stripe, _, _, _, width, height, bits = packet_fields(packet)
        key = (frame, width, height, bits)
        current = lanes_at.get(stripe)
        if current is None or current["key"] != key or line < current["next"]:
            if current is not None:
                lost += current["height"] - current["next"]
            current = dict(key=key, next=0, height=height)
        if line != current["next"]:
            raise RuntimeError(f"the rule count takes no gap in a frame, stripe {stripe} jumps to line {line}")
        current["next"] = line + 1
        lanes_at[stripe] = current
    return lost


def expected_destination(model, work, entry, runs, width, height, bits):
    """Model decode of the faulty stream, run by run (a stream and whether the decoder is stopped after it; every
    run starts with lanes that hold no frame): the destination after the test, the state of every stripe-line in
    it and the counters, with the plusargs that pass them on."""
    lanes = entry["lanes"]
    stripe_width = width // lanes
    totals = dict(crc_errors=0, header_errors=0, lost_lines=0, concealed_lines=0, lines_written=0,
                  near_max_seen=0)
    values_out = [0] * (width * height)
    state = {(y, s): -1 for y in range(height) for s in range(lanes)}
    source = {}
    ended = 0
    count = 0
    for tag, (faulty, stop) in enumerate(runs):
        values, frames = model_decode(model, work, entry, faulty, width, height, stop, tag if tag else "")
        for key in totals:
            if key == "near_max_seen":
                totals[key] = max(totals[key], int(values[key]))
            else:
                totals[key] += int(values[key])

        # a decoder frame ends when every lane has written its last line or moved on to a newer frame
        joined = [{s for (y, s), status in record.items() if status >= 0} for record, _ in frames]
        for index, (record, _) in enumerate(frames):
            later = set().union(*joined[index + 1:]) if index + 1 < len(frames) else set()
            if all(record[(height - 1, s)] >= 0 or s in later for s in range(lanes)):
                ended += 1

        # later frames overwrite earlier ones line by line, and a line the model never writes keeps what was there
        for record, frame_bytes in frames:
            for (y, stripe), status in record.items():
                if status < 0:
                    continue
                for x in range(stripe * stripe_width, (stripe + 1) * stripe_width):
                    offset = 2 * (y * width + x)
                    values_out[y * width + x] = frame_bytes[offset] | frame_bytes[offset + 1] << 8
                state[(y, stripe)] = status
                source[(y, stripe)] = count
            count += 1
    for key, status in state.items():
        if status == 0 and source[key] != count - 1:
            state[key] = 2
        if status == 1 and entry["owed_at_new_frame"] and entry["owed_at_new_frame"][0] <= key[0] < \
                entry["owed_at_new_frame"][1]:
            state[key] = 3
    recon_raw = work / "recon_expected.raw"
    write_raw_frames(values_out, 1, recon_raw)
    line_state = work / "line_state.txt"
    line_state.write_text("".join(f"{y} {s} {state[(y, s)]}\n" for y in range(height) for s in range(lanes)))
    plusargs = [f"+exp_crc={totals['crc_errors']}", f"+exp_hdr={totals['header_errors']}",
                f"+exp_lost={totals['lost_lines']}", f"+exp_concealed={totals['concealed_lines']}",
                f"+exp_dec_lines={totals['lines_written']}", f"+exp_near_max={totals['near_max_seen']}",
                f"+exp_dec_frames={ended}", f"+line_state={line_state}"]
    return recon_raw, plusargs


def last_frame(raw_path, width, height):
    data = raw_path.read_bytes()
    size = width * height * 2
    return data[len(data) - size:]


def color_packet(entry, line, component, stripe):
    """Index of a color packet in the stream: line, then component, then lane."""
    return (3 * line + component) * entry["lanes"] + stripe


def read_color(frames, name):
    return [read_pgm(frames / f"{name}_c{component}.pgm") for component in range(3)]


def write_color_frames(planes, copies, path):
    """Color frames for the model: the three planes of a frame back to back, frames back to back."""
    one = b"".join(bytes((value & 0xFF, value >> 8)) for plane in planes for value in plane)
    path.write_bytes(one * copies)


def split_color(data, width, height, frame=-1):
    """The three planes of one frame of a color raw file, the last by default, as bytes."""
    size = width * height * 2
    count = len(data) // (3 * size)
    if count == 0 or len(data) % (3 * size):
        raise RuntimeError(f"the model's color file holds {len(data)} bytes, not whole {width}x{height} frames")
    first = (count + frame if frame < 0 else frame) * 3 * size
    return [data[first + component * size:first + (component + 1) * size] for component in range(3)]


def write_plane_hex(work, tag, planes, width, height, bits):
    """One hex file a plane, as the testbench loads them; returns the paths."""
    paths = []
    for component, plane in enumerate(planes):
        raw = work / f"{tag}_c{component}.raw"
        raw.write_bytes(plane)
        paths.append(work / f"{tag}_c{component}.hex")
        raw_to_hex(raw, paths[-1], width, height, bits)
    return paths


def color_plusargs(name, paths, frames):
    """The frame and reconstruction of a color test: component 0 by the grayscale names, 1 and 2 by their own."""
    plusargs = [f"+frame={frames / (name + '_c0.hex')}"]
    plusargs += [f"+frame_c{component}={frames / (name + f'_c{component}.hex')}" for component in (1, 2)]
    if paths:
        plusargs += [f"+recon={paths[0]}", f"+recon_c1={paths[1]}", f"+recon_c2={paths[2]}"]
    return plusargs


def read_color_headers(path):
    """Header fields of every packet with its component and mode, in stream order."""
    headers = []
    for packet in read_packets(path):
        word = int(packet[0][1:], 16)
        headers.append(dict(frame=(word >> 24) & 0xFFFF, line=(word >> 40) & 0xFFF, stripe=(word >> 52) & 0x7,
                            near=(word >> 20) & 0xF, raw=(word >> 55) & 1, band=(word >> 56) & 1,
                            reset=(word >> 57) & 1, comp=(word >> 58) & 0x3, mode=(word >> 60) & 0x3,
                            version=(word >> 16) & 0xF, length=(word >> 64) & 0x1FFF))
    return headers


def check_premise(entry, packets_path, height):
    """The property of the model's packets that a directed color test needs; the problems found.

    all_raw: every component-line raw. one_raw: exactly one raw component-line, of component 1 or 2, with the
    components of its stripe-line coded. color: every packet of VERSION 2 with the test's MODE, in the order
    line, component, lane. near_moves: NEAR differs between stripe-lines of one stripe.
    """
    headers = read_color_headers(packets_path)
    lanes = entry["lanes"]
    problems = []
    for index, header in enumerate(headers):
        line, rest = divmod(index % (3 * height * lanes), 3 * lanes)
        component, stripe = divmod(rest, lanes)
        if (header["version"], header["mode"], header["line"], header["comp"], header["stripe"]) != \
                (2, entry["mode"], line, component, stripe):
            problems.append(f"packet {index} is VERSION {header['version']} MODE {header['mode']} line "
                            f"{header['line']} component {header['comp']} stripe {header['stripe']}")
            break
    raw = [index for index, header in enumerate(headers) if header["raw"]]
    for premise in entry["premise"] or ():
        if premise == "all_raw" and len(raw) != len(headers):
            problems.append(f"{len(headers) - len(raw)} of {len(headers)} component-lines coded, all must be raw")
        elif premise == "one_raw" and (len(raw) != 1 or headers[raw[0]]["comp"] == 0):
            problems.append(f"raw component-lines {raw[:6]}, exactly one of component 1 or 2 wanted")
        elif premise == "near_moves" and len({h["near"] for h in headers}) < 2:
            problems.append("NEAR never changes")
        elif premise not in ("all_raw", "one_raw", "near_moves", "raw_last_code", "run_edge_c2", "clamp"):
            problems.append(f"unknown premise {premise}")
    return problems


def color_trace(entry, work, model, packets_path):
    """The model's trace of a color test's coding, one list of steps a packet, with the packets' headers."""
    trace = work / "trace.txt"
    traced = work / "trace_packets.hex"
    command = [str(model), "encode", "--cfg", str(work / "model_a.cfg"), "--in", str(work / "frames.raw"),
               "--out", str(traced), "--trace", str(trace)]
    if run(command, log=work / "trace.log").returncode != 0:
        raise RuntimeError("the model could not trace the coding")
    if traced.read_text().split() != packets_path.read_text().split():
        raise RuntimeError("the traced coding differs from the expected packets")
    headers = read_color_headers(packets_path)
    steps = []
    for text in trace.read_text().splitlines():
        if text.startswith("x=0 ") and " interruption " not in text:
            steps.append([])
        if steps:
            steps[-1].append(text)
    if len(steps) != len(headers):
        raise RuntimeError(f"the trace holds {len(steps)} component-lines, the packets {len(headers)}")
    return headers, steps


def color_coding_events(entry, headers, steps, recon_raw, width, height, bits):
    """Coding events of every coded packet of components 1 and 2 under the transform, from the model's trace.

    Each packet's counter holds: regular samples whose prediction P'c + g(x) lies below 0 (clamp low), above
    MAXVAL (clamp high) or inside, runs that reach the stripe edge (run_edge), and of those the runs that start
    after the first sample (run_to_edge). g(x) is component 0's reconstruction from the model.
    """
    stripe_width = width // entry["lanes"]
    packets_a_frame = 3 * height * entry["lanes"]
    maxval = (1 << bits) - 1
    bases = {}
    events = []
    for index, (header, lines) in enumerate(zip(headers, steps)):
        seen = collections.Counter()
        events.append(seen)
        if header["raw"] or header["comp"] == 0 or header["mode"] != 2:
            continue
        frame = index // packets_a_frame
        if frame not in bases:
            bases[frame] = split_color(recon_raw.read_bytes(), width, height, frame)[0]
        base = bases[frame]
        for text in lines:
            fields = {key: int(value) for key, value in re.findall(r"(\w+)=([-+]?\d+)", text.split(" bits=")[0])}
            if " run " in text and fields["x"] + fields["length"] == stripe_width:
                seen["run_edge"] += 1
                seen["run_to_edge"] += fields["x"] > 0
            if " regular " not in text:
                continue
            ra, rb, rc = fields["Ra"], fields["Rb"], fields["Rc"]
            median = min(ra, rb) if rc >= max(ra, rb) else max(ra, rb) if rc <= min(ra, rb) else ra + rb - rc
            offset = 2 * (header["line"] * width + header["stripe"] * stripe_width + fields["x"])
            value = median + fields["sign"] * fields["C"] + (base[offset] | base[offset + 1] << 8)
            seen["clamp low" if value < 0 else "clamp high" if value > maxval else "inside"] += 1
    return events


def write_color_events(path, headers, events):
    """One line a packet for the testbench's color covergroup: index, component, MODE, RAW, clamps at 0 and at
    MAXVAL, and runs of the transform that start after the first sample and reach the stripe edge."""
    path.write_text("".join(f"{index} {header['comp']} {header['mode']} {header['raw']} {seen['clamp low']} "
                            f"{seen['clamp high']} {seen['run_to_edge']}\n"
                            for index, (header, seen) in enumerate(zip(headers, events))))
    return path


def check_trace_premise(entry, work, headers, steps, events):
    """Coding events under the transform that a directed color test needs, from the model's trace; the problems.

    run_edge_c2: a run of component 2 that reaches the stripe edge. clamp: regular samples of components 1 and 2
    whose prediction P'c + g(x) lies below 0 and others above MAXVAL, with g(x) component 0's reconstruction from
    the model, so that the clamp acts at both ends.
    """
    wanted = [name for name in entry["premise"] or () if name in ("run_edge_c2", "clamp")]
    if not wanted:
        return []
    seen = collections.Counter()
    for header, counts in zip(headers, events):
        seen.update({key: value for key, value in counts.items() if key not in ("run_edge", "run_to_edge")})
        if header["comp"] == 2:
            seen["run_edge_c2"] += counts["run_edge"]
    problems = []
    if "run_edge_c2" in wanted and not seen["run_edge_c2"]:
        problems.append("no run of component 2 reaches the stripe edge")
    if "clamp" in wanted and not (seen["clamp low"] and seen["clamp high"]):
        problems.append(f"the clamp acts {seen['clamp low']} times at 0 and {seen['clamp high']} at MAXVAL")
    (work / "trace_events.txt").write_text("".join(f"{key} {value}\n" for key, value in sorted(seen.items())))
    return problems


def model_decode_color(model, work, entry, stream, width, height, tag, color=1, stop=False):
    """Model decode of a color stream: counters, and per decoded frame its planes and component-line states.
    With stop, the decoder is disabled after the stream, so the rest of every lane's frame is concealed."""
    counters = work / f"counters{tag}.txt"
    decoded = work / f"decoded{tag}.raw"
    lines = work / f"lines{tag}.txt"
    command = [str(model), "decode", "--in", str(stream), "--out", str(decoded), "--lanes", str(entry["lanes"]),
               "--max-bits", str(entry["max_bits"]), "--counters", str(counters), "--lines", str(lines),
               "--ctxdump", str(work / f"ctx_dec{tag}.txt"), "--color", str(color)]
    if stop:
        command.append("--stop")
    if run(command, log=work / f"model_decode{tag}.log").returncode != 0:
        raise RuntimeError("the model could not decode the color stream")
    values = {key: int(value) for key, value in
              (line.split() for line in counters.read_text().splitlines() if line.strip())}
    records = []
    last = None
    for text in lines.read_text().splitlines():
        fields = [int(field) for field in text.split()]
        if len(fields) != 6:
            raise RuntimeError(f"the model's line record '{text}' is not of a color frame")
        frame, y, stripe, _, status, component = fields
        # frames of one frame number follow one another when only MODE or the position starts the new one
        if frame != last or (y, stripe, component) in records[-1]:
            records.append({})
            last = frame
        records[-1][(y, stripe, component)] = status
    data = decoded.read_bytes() if decoded.exists() else b""
    if len(data) != 3 * width * height * 2 * len(records):
        raise RuntimeError(f"the model decoded {len(records)} frames, its output holds {len(data)} bytes")
    frames_out = [(record, split_color(data, width, height, index)) for index, record in enumerate(records)]
    return values, frames_out


def expected_color_destination(model, work, entry, faulty, width, height, bits, stop=False):
    """Destination planes, component-line states and counters after a color stream with faults, as plusargs."""
    lanes = entry["lanes"]
    stripe_width = width // lanes
    values, frames_out = model_decode_color(model, work, entry, faulty, width, height, "", stop=stop)
    planes = [bytearray(width * height * 2) for _ in range(3)]
    state = {(y, s, k): -1 for y in range(height) for s in range(lanes) for k in range(3)}
    for index, (record, frame_planes) in enumerate(frames_out):
        for (y, stripe, component), status in record.items():
            if status < 0:
                continue
            first, end = 2 * (y * width + stripe * stripe_width), 2 * (y * width + (stripe + 1) * stripe_width)
            planes[component][first:end] = frame_planes[component][first:end]
            state[(y, stripe, component)] = status if index == len(frames_out) - 1 or status != 0 else 2
    paths = write_plane_hex(work, "recon_expected", [bytes(plane) for plane in planes], width, height, bits)
    plusargs = []
    for component in range(3):
        path = work / f"line_state_c{component}.txt"
        path.write_text("".join(f"{y} {s} {state[(y, s, component)]}\n" for y in range(height) for s in range(lanes)))
        plusargs.append(f"+line_state={path}" if component == 0 else f"+line_state_c{component}={path}")
    plusargs += [f"+exp_crc={values['crc_errors']}", f"+exp_hdr={values['header_errors']}",
                 f"+exp_lost={values['lost_lines']}", f"+exp_concealed={values['concealed_lines']}",
                 f"+exp_dec_lines={values['lines_written']}", f"+exp_near_max={values['near_max_seen']}",
                 f"+exp_dec_frames={color_frames_ended(frames_out, lanes, height)}"]
    return paths, plusargs


def color_frames_ended(frames_out, lanes, height):
    """Decoder frames that every lane has finished, by writing its last component-line or moving on."""
    joined = [{s for (_, s, _), state in record.items() if state >= 0} for record, _ in frames_out]
    ended = 0
    for index, (record, _) in enumerate(frames_out):
        later = set().union(*joined[index + 1:]) if index + 1 < len(frames_out) else set()
        if all(record[(height - 1, s, 2)] >= 0 or s in later for s in range(lanes)):
            ended += 1
    return ended


def prepare_mix(entry, work, frames, model):
    """A mode_mix test: each frame coded by the model alone with its frame number, the packets joined."""
    width, height, bits = frame_geometry(dict(frame=entry["frame"]))
    rows = []
    stream = ""
    for number, (frame_mode, name, source_component) in enumerate(entry["mix"]):
        raw = work / f"mix{number}.raw"
        settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"], mode=frame_mode)
        if frame_mode == 0:
            pixels = read_color(frames, name)[source_component]
            write_raw_frames(pixels, 1, raw)
            sources = [frames / f"{name}_c{source_component}.hex"]
        else:
            write_color_frames(read_color(frames, name), 1, raw)
            sources = [frames / f"{name}_c{component}.hex" for component in range(3)]
        packets, recon = model_encode(model, work, f"mix{number}", entry, settings, width, height, bits, raw, number)
        stream += packets.read_text()
        data = recon.read_bytes()
        planes = [data[-width * height * 2:]] if frame_mode == 0 else split_color(data, width, height)
        recons = write_plane_hex(work, f"recon_mix{number}", planes, width, height, bits)
        names = [str(path) for path in sources] + ["-"] * (3 - len(sources))
        names += [str(path) for path in recons] + ["-"] * (3 - len(recons))
        rows.append(f"{frame_mode} " + " ".join(names) + "\n")
    (work / "expected.hex").write_text(stream)
    (work / "mix_plan.txt").write_text("".join(rows))
    return [f"+mix_plan={work / 'mix_plan.txt'}", f"+expect={work / 'expected.hex'}",
            f"+frame={frames / (entry['frame'] + '_c0.hex')}", f"+near={entry['near']}", f"+lock={entry['lock']}",
            f"+restart={entry['restart']}"]


def prepare_inflight(entry, work, frames, model):
    """A mode_inflight test: the packets of every frame as prepare_mix makes them, from one color frame whose
    component 0 a grayscale frame codes, and the last frame's reconstruction as the destination."""
    names = {name for _, name, _ in entry["mix"]}
    if len(names) != 1 or any(component != 0 for _, _, component in entry["mix"]) or entry["mix"][0][0] == 0 \
            or entry["mix"][-1][0] == 0:
        raise RuntimeError("a mode_inflight test needs one frame, component 0 for grayscale, color first and last")
    plusargs = prepare_mix(entry, work, frames, model)
    last = (work / "mix_plan.txt").read_text().splitlines()[-1].split()
    modes = ",".join(str(frame_mode) for frame_mode, _, _ in entry["mix"])
    plusargs = [arg for arg in plusargs if not arg.startswith(("+mix_plan=", "+frame="))]
    return plusargs + [f"+mode={entry['mix'][0][0]}", f"+modes={modes}"] + \
        color_plusargs(entry["frame"], [pathlib.Path(path) for path in last[4:7]], frames)


RAW_LAST_LINE = 5


def tune_raw_last_code(entry, work, frames, model):
    """The test's color frame with component 0 of line RAW_LAST_LINE remade in every stripe so that its code
    passes SW x BITS on its last sample, under the test's settings; returns the folder and name of the new frame.

    The first SW - 1 samples are noise of one pattern a stripe, whose amplitude is searched for the largest at
    which the line still fits when its last sample repeats the one before it. The last sample is then set to the
    far end of the range. The samples before it code the same in both versions, so the line is raw only because
    of its last code. Components 1 and 2 of the line keep their differences to component 0 and must be coded,
    so that they start from the contexts of the raw reset. The model's packets are the proof, and a stripe where
    any of this fails stops the test as not reached.
    """
    import numpy as np
    width, height, bits = frame_geometry(entry)
    lanes = entry["lanes"]
    stripe_width = width // lanes
    maxval = (1 << bits) - 1
    planes = np.array(read_color(frames, entry["frame"]), dtype=np.int64).reshape(3, height, width)
    rng = np.random.default_rng(entry["seed"])
    pattern = rng.normal(size=(lanes, stripe_width - 1))
    settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"], mode=entry["mode"])
    if entry["restart"] and RAW_LAST_LINE % entry["restart"] == 0:
        raise RuntimeError("the tuned line must not start a band")

    def shape(amplitudes, spike):
        trial = planes.copy()
        for stripe in range(lanes):
            left = stripe * stripe_width
            row = np.clip(np.rint(maxval / 2 + amplitudes[stripe] * pattern[stripe]), 0, maxval)
            trial[0, RAW_LAST_LINE, left:left + stripe_width - 1] = row
            before = int(row[-1])
            trial[0, RAW_LAST_LINE, left + stripe_width - 1] = (0 if before > maxval // 2 else maxval) if spike else before
        return trial

    def lines_of(trial, tag, component=0):
        raw = work / f"tune_{tag}.raw"
        write_color_frames([list(plane.reshape(-1)) for plane in trial], 1, raw)
        packets, _ = model_encode(model, work, f"tune_{tag}", entry, settings, width, height, bits, raw, 0)
        headers = read_color_headers(packets)
        return [headers[color_packet(entry, RAW_LAST_LINE, component, stripe)] for stripe in range(lanes)]

    low = np.zeros(lanes)
    high = np.full(lanes, maxval / 2)
    for step in range(24):
        middle = (low + high) / 2
        for stripe, header in enumerate(lines_of(shape(middle, False), "search")):
            if header["raw"]:
                high[stripe] = middle[stripe]
            else:
                low[stripe] = middle[stripe]
    tuned = shape(low, True)
    # components 1 and 2 of the line keep their differences to component 0, so that the transform codes them
    for component in (1, 2):
        difference = planes[component, RAW_LAST_LINE] - planes[0, RAW_LAST_LINE]
        tuned[component, RAW_LAST_LINE] = np.clip(tuned[0, RAW_LAST_LINE] + difference, 0, maxval)
    quiet = lines_of(shape(low, False), "quiet")
    loud = lines_of(tuned, "spike")
    missed = [stripe for stripe in range(lanes) if quiet[stripe]["raw"] or not loud[stripe]["raw"]]
    if missed:
        raise RuntimeError(f"no line raw on its last code found in stripes {missed}")
    # components 1 and 2 of the line must be coded, so that they start from the contexts of the raw reset
    after = [header for component in (1, 2) for header in lines_of(tuned, "after", component) if header["raw"]]
    if after:
        raise RuntimeError(f"{len(after)} component-lines after the raw one are raw as well")
    (work / "tuned_lengths.txt").write_text("".join(
        f"stripe {stripe} fits in {quiet[stripe]['length']} of {stripe_width * bits} bits with a quiet last sample, "
        f"raw with the far one\n" for stripe in range(lanes)))
    GENERATOR_MODULE.write_color_frame(work, "tuned", tuned, bits)
    return work, "tuned"


def prepare_color_segments(entry, work, frames, model):
    """A color decode_loss test: the stream joins the lines [start, end) of the test's frame coded in each
    segment's MODE (the test's by default) and frame number (0 by default), "inverted" as image inverting every
    sample, and the model's decode of that stream gives the destination. With stop_after the decoder is disabled
    once the packets before that index have been sent."""
    width, height, bits = frame_geometry(entry)
    name = entry["frame"]
    frames_raw = work / "frames.raw"
    planes = read_color(frames, name)
    write_color_frames(planes, 1, frames_raw)
    inverted_raw = None
    stream = []
    for number, segment in enumerate(entry["segments"]):
        segment_mode = segment.get("mode", entry["mode"])
        settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"], mode=segment_mode)
        source_raw = frames_raw
        if segment.get("image", "frame") == "inverted":
            if inverted_raw is None:
                inverted_raw = work / "frames_inverted.raw"
                write_color_frames([[(1 << bits) - 1 - value for value in plane] for plane in planes], 1,
                                   inverted_raw)
            source_raw = inverted_raw
        packets, _ = model_encode(model, work, f"s{number}", entry, settings, width, height, bits, source_raw,
                                  segment.get("frame", 0))
        headers = read_color_headers(packets)
        stream += [packet for packet, header in zip(read_packets(packets), headers)
                   if segment["start"] <= header["line"] < segment["end"]]
    plusargs = []
    stop = entry["stop_after"]
    if stop is not None:
        # the link goes quiet before packet stop, the decoder is disabled, and the rest goes to the disabled decoder
        write_packets(stream[stop:], work / "after.hex")
        plusargs += ["+stop_delay=50", f"+after={work / 'after.hex'}"]
        stream = stream[:stop]
    clean = work / "stream.hex"
    write_packets(stream, clean)
    recon_paths, more = expected_color_destination(model, work, entry, clean, width, height, bits,
                                                   stop=stop is not None)
    # the stream as the expected packets gives the testbench the NEAR of every stripe-line for its bound check
    plusargs += [f"+mode={entry['segments'][0].get('mode', entry['mode'])}", f"+near={entry['near']}",
                 f"+lock={entry['lock']}", f"+restart={entry['restart']}", f"+input={clean}", f"+expect={clean}",
                 f"+ctx_dec={work / 'ctx_dec.txt'}", f"+ctx_lines={work / 'lines.txt'}"]
    plusargs += [f"+t{index + 1}={value}" for index, value in enumerate(entry["thresholds"])]
    return plusargs + more + color_plusargs(name, recon_paths, frames)


def prepare_color(entry, work, frames, model):
    """Files and plusargs of a color test: the model's packets and reconstruction of the three planes, and where
    the test has link faults, the model's decode of the faulty stream."""
    if entry["kind"] == "color_destinations":
        return prepare_color_destinations(entry, work, frames, model)
    if entry["kind"] == "mode_mix":
        return prepare_mix(entry, work, frames, model)
    if entry["kind"] == "mode_inflight":
        return prepare_inflight(entry, work, frames, model)
    width, height, bits = frame_geometry(entry)
    name = entry["frame"]
    if entry["kind"] == "decode_loss" and entry["segments"]:
        return prepare_color_segments(entry, work, frames, model)
    if "raw_last_code" in (entry["premise"] or ()):
        frames, name = tune_raw_last_code(entry, work, frames, model)
    planes = read_color(frames, name)
    frames_raw = work / "frames.raw"
    write_color_frames(planes, entry["frames"], frames_raw)
    settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"], mode=entry["mode"])
    packets, recon_raw = model_encode(model, work, "a", entry, settings, width, height, bits, frames_raw, 0)
    expected = work / "expected.hex"
    expected.write_text(packets.read_text())
    plusargs = []
    if entry["second"]:
        # the frame after an encoder restart, frame number 0 again, or after a re-enable, numbered on, with
        # the second settings
        single = work / "frame.raw"
        write_color_frames(planes, 1, single)
        packets_b, recon_raw = model_encode(model, work, "b", entry, dict(entry["second"], mode=entry["mode"]),
                                            width, height, bits, single, next_frame_number(entry))
        expected.write_text(packets.read_text() + packets_b.read_text())
        plusargs += [f"+near_b={entry['second']['near']}", f"+lock_b={entry['second']['lock']}",
                     f"+restart_b={entry['second']['restart']}"]
    problems = check_premise(entry, expected, height)
    events_path = None
    # the coding events of the transform, for the premises and the covergroup of every test whose packets the
    # device codes or decodes whole
    if entry["mode"] == 2 and entry["kind"] in ("loopback", "encode", "decode") and not (
            entry["kind"] == "decode" and (entry["drop"] or entry["flip"] or entry["cut"] or entry["extend"])):
        headers, steps = color_trace(entry, work, model, expected)
        events = color_coding_events(entry, headers, steps, recon_raw, width, height, bits)
        problems += check_trace_premise(entry, work, headers, steps, events)
        events_path = write_color_events(work / "color_events.txt", headers, events)
    elif any(name in ("run_edge_c2", "clamp") for name in entry["premise"] or ()):
        problems.append("a premise of the transform's coding needs a MODE 2 test that codes every packet")
    if problems:
        raise RuntimeError("the case was not reached: " + "; ".join(problems[:4]))
    plusargs += [f"+mode={entry['mode']}", f"+near={entry['near']}", f"+lock={entry['lock']}",
                 f"+restart={entry['restart']}"]
    plusargs += [f"+t{index + 1}={value}" for index, value in enumerate(entry["thresholds"])]
    if events_path is not None:
        plusargs.append(f"+color_events={events_path}")
    if entry["kind"] == "color_refuses":
        values, _ = model_decode_color(model, work, entry, expected, width, height, "", color=0)
        if values["header_errors"] != len(read_packets(expected)):
            raise RuntimeError(f"the model of a COLOR 0 build counts {values['header_errors']} header errors")
        return plusargs + color_plusargs(name, [], frames) + [f"+expect={expected}",
                                                               f"+exp_hdr={values['header_errors']}"]
    recon_paths = write_plane_hex(work, "recon", split_color(recon_raw.read_bytes(), width, height), width, height,
                                  bits)
    if entry["kind"] == "rate":
        plusargs += [f"+capture={work / 'captured.hex'}", f"+destination={work / 'destination.hex'}"]
        return plusargs + color_plusargs(name, [], frames)
    plusargs.append(f"+expect={expected}")
    if not entry["second"]:
        plusargs.append(f"+ctx_enc={work / 'ctx_enc_a.txt'}")
    if entry["kind"] in ("loopback", "encode"):
        plusargs.append(f"+exp_raw_lines={sum(h['raw'] for h in read_color_headers(expected))}")
    faults = entry["drop"] or entry["flip"] or entry["cut"] or entry["extend"]
    if faults or entry["kind"] == "decode_loss":
        stream = read_packets(expected)
        stop = None
        if entry["kind"] == "decode_loss":
            # the testbench sends the stream from a file, with payloads shortened and the link ended at the stop
            if entry["segments"] or entry["restart_after_stop"] or entry["write_errors"]:
                raise RuntimeError("a color decode_loss test takes no segments, restart or write errors")
            stream = shorten_packets(stream, entry["shorten"])
            stop = entry["stop_after"]
            if stop is not None:
                plusargs.append("+stop_delay=50")
                write_packets(stream[stop:], work / "after.hex")
                plusargs.append(f"+after={work / 'after.hex'}")
                stream = stream[:stop]
            clean = work / "stream.hex"
            write_packets(stream, clean)
            plusargs.append(f"+input={clean}")
        elif entry["shorten"] or entry["stop_after"] is not None:
            raise RuntimeError("shorten and stop_after need a decode_loss test")
        flips = resolve_flips(stream, entry["flip"])
        faulty = work / "faulty.hex"
        write_packets([packet for _, packet in apply_faults(stream, entry["drop"], flips, entry["cut"],
                                                            entry["extend"])], faulty)
        recon_paths, more = expected_color_destination(model, work, entry, faulty, width, height, bits,
                                                       stop=stop is not None)
        plusargs += more
        plusargs += [f"+ctx_dec={work / 'ctx_dec.txt'}", f"+ctx_lines={work / 'lines.txt'}"]
        plusargs += ["+drop=" + ",".join(str(value) for value in entry["drop"])] if entry["drop"] else []
        plusargs += ["+flip=" + ",".join(f"{p},{b},{i}" for p, b, i in flips)] if flips else []
        plusargs += ["+cut=" + ",".join(f"{p},{b}" for p, b in entry["cut"])] if entry["cut"] else []
        plusargs += ["+extend=" + ",".join(f"{p},{b}" for p, b in entry["extend"])] if entry["extend"] else []
    return plusargs + color_plusargs(name, recon_paths, frames)


def next_frame_number(entry):
    """Frame number of the frame of entry["second"]: 0 after the encoder is restarted from idle, and the next
    number after a re-enable in mid-frame, whose frame goes on."""
    return 0 if entry["kind"] == "encoder_restart" else entry["frames"]


def prepare_reenable_config(entry, work, frames, model):
    """A reenable_config test: the test's frame coded entry["frames"] times from frame number 0, the last of
    them the frame that continues through the re-enable, then the frame of entry["second"] with its own MODE,
    BITS, NEAR, lock and band length as the next frame number. Each frame gets the model's reconstruction of its own
    planes. The first frame takes the grayscale or color plusargs, the second the same ones ending in _b."""
    second = entry["second"]
    runs = []
    for tag, name, frame_mode, settings, copies, number in (
            ("a", entry["frame"], entry["mode"], entry, entry["frames"], 0),
            ("b", second["frame"], second.get("mode", 0), second, 1, next_frame_number(entry))):
        width, height, bits = frame_geometry(dict(frame=name))
        raw = work / f"frames_{tag}.raw"
        if frame_mode == 0:
            write_raw_frames(read_pgm(frames / f"{name}.pgm"), copies, raw)
        else:
            write_color_frames(read_color(frames, name), copies, raw)
        coded = dict(near=settings["near"], lock=settings["lock"], restart=settings["restart"], mode=frame_mode)
        packets, recon = model_encode(model, work, tag, entry, coded, width, height, bits, raw, number)
        if frame_mode == 0:
            planes = [last_frame(recon, width, height)]
            sources = [frames / f"{name}.hex"]
        else:
            planes = split_color(recon.read_bytes(), width, height)
            sources = [frames / f"{name}_c{component}.hex" for component in range(3)]
        recons = write_plane_hex(work, f"recon_{tag}", planes, width, height, bits)
        runs.append(dict(packets=packets, sources=sources, recons=recons, mode=frame_mode, width=width))
    if runs[0]["width"] != runs[1]["width"]:
        raise RuntimeError("the two frames of a reenable_config test must have one width")
    expected = work / "expected.hex"
    expected.write_text(runs[0]["packets"].read_text() + runs[1]["packets"].read_text())
    plusargs = [f"+expect={expected}", f"+mode={entry['mode']}", f"+near={entry['near']}", f"+lock={entry['lock']}",
                f"+restart={entry['restart']}", f"+mode_b={second.get('mode', 0)}", f"+near_b={second['near']}",
                f"+lock_b={second['lock']}", f"+restart_b={second['restart']}",
                f"+packets_b={len(read_packets(runs[1]['packets']))}"]
    plusargs += [f"+t{index + 1}={value}" for index, value in enumerate(entry["thresholds"])]
    for side, suffix in zip(runs, ("", "_b")):
        for component, (source, recon) in enumerate(zip(side["sources"], side["recons"])):
            plane_suffix = suffix if component == 0 else f"{suffix}_c{component}"
            plusargs += [f"+frame{plane_suffix}={source}", f"+recon{plane_suffix}={recon}"]
    return plusargs


def prepare_color0_gray_after(entry, work, frames, model):
    """A grayscale loopback in a COLOR 0 build after a refused color FRAME: the grayscale files as for a loopback,
    and the model's packets of the color frame in mix, which the build must discard as bad headers."""
    plusargs = prepare(dict(entry, kind="loopback", mix=None), work, frames, model)
    color_mode, name, _ = entry["mix"][0]
    width, height, bits = frame_geometry(dict(frame=name))
    frames_raw = work / "color_frame.raw"
    write_color_frames(read_color(frames, name), 1, frames_raw)
    settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"], mode=color_mode)
    packets, _ = model_encode(model, work, "color", dict(entry, thresholds=(0, 0, 0)), settings, width, height,
                              bits, frames_raw, 0)
    values, _ = model_decode_color(model, work, entry, packets, width, height, "_color", color=0)
    if values["header_errors"] != len(read_packets(packets)) or values["header_errors"] == 0:
        raise RuntimeError(f"the model of a COLOR 0 build counts {values['header_errors']} header errors")
    return plusargs + [f"+color_input={packets}", f"+color_mode={color_mode}", f"+exp_hdr={values['header_errors']}"]


def prepare(entry, work, frames, model):
    """Frame, model configuration, expected packets and reconstruction; returns the extra plusargs."""
    if entry["kind"] == "color0_gray_after":
        return prepare_color0_gray_after(entry, work, frames, model)
    if entry.get("lost_rule"):
        return prepare_lost_rule(entry, work, frames, model)
    target = "test-perf" if entry["group"] == "perf" else "test"
    plusargs = [f"+target={target}", f"+frames={entry['frames']}"]
    if entry["kind"] == "reenable_config":
        return plusargs + prepare_reenable_config(entry, work, frames, model)
    if entry["kind"] == "reenable_reads_done":
        return plusargs + prepare_reenable_reads_done(entry, work, frames, model)
    if entry["kind"] == "source_ahead_height":
        return plusargs + prepare_source_ahead_height(entry, work, frames, model)
    if entry["kind"] == "late_responses":
        return plusargs + prepare_late_responses(entry, work, frames, model)
    if entry["mode"] or entry["kind"] in ("mode_mix", "mode_inflight"):
        return plusargs + prepare_color(entry, work, frames, model)
    if entry["frame"] is None:
        return plusargs
    if entry["kind"] == "decode_frames":
        return plusargs + prepare_frames(entry, work, frames, model)
    if entry["kind"] == "frame_destinations":
        return plusargs + prepare_destinations(entry, work, frames, model)
    width, height, bits = frame_geometry(entry)
    frame_hex = frames / f"{entry['frame']}.hex"
    pixels = read_pgm(frames / f"{entry['frame']}.pgm")
    copies = entry["frames"]
    if entry["kind"] == "sync_error":
        # the frame after the sync error is skipped, the third frame is coded as the second
        copies = 2
    frames_raw = work / "frames.raw"
    if entry["sequence"]:
        write_sequence(entry, frames, frames_raw, width, height, bits)
        plusargs.append("+frame_list=" + ",".join(str(frames / f"{name}.hex") for name in entry["sequence"]))
    else:
        write_raw_frames(pixels, copies, frames_raw)
    first = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"])
    if entry["near_map"]:
        first["near_map"] = work / "near_map.txt"
        first["near_map"].write_text(" ".join(str(value) for value in near_pattern(entry, height, copies)) + "\n")
    packets, recon_raw = model_encode(model, work, "a", entry, first, width, height, bits, frames_raw, 0)
    if not entry["near_map"] and not entry["segments"] and entry["kind"] != "rate":
        plusargs.append(f"+coding_events={coding_events(model, work, entry)}")
    expected = work / "expected.hex"
    expected.write_text(packets.read_text())
    if entry["loop_targets"]:
        missing = check_loop_targets(model, work, entry, bits)
        if missing:
            raise RuntimeError("the case was not reached: " + "; ".join(missing[:6]))
    if entry["second"]:
        single = work / "frame.raw"
        write_raw_frames(pixels, 1, single)
        packets_b, recon_raw = model_encode(model, work, "b", entry, entry["second"], width, height, bits, single,
                                            next_frame_number(entry))
        expected.write_text(packets.read_text() + packets_b.read_text())
        plusargs += [f"+near_b={entry['second']['near']}", f"+lock_b={entry['second']['lock']}",
                     f"+restart_b={entry['second']['restart']}"]
    if not entry["second"] and entry["kind"] != "rate":
        plusargs.append(f"+ctx_enc={work / 'ctx_enc_a.txt'}")
    recon_last = work / "recon_last.raw"
    recon_last.write_bytes(last_frame(recon_raw, width, height))
    faults = entry["drop"] or entry["flip"] or entry["cut"] or entry["extend"]
    if faults or entry["write_errors"] or entry["kind"] in ("decode_loss", "monitor"):
        # the stream source applies the faults by packet index, the model decodes the same faulty stream
        packets = read_packets(expected)
        stop = None
        if entry["kind"] == "decode_loss":
            if entry["segments"]:
                packets = build_segments(model, work, entry, entry["segments"], pixels, width, height, bits)
            packets = shorten_packets(packets, entry["shorten"])
            packets = mark_reserved(packets, entry["reserved"])
            stop = entry["stop_after"]
            if stop is not None:
                plusargs.append("+stop_delay=50")
                write_packets(packets[stop:], work / "after.hex")
                plusargs.append(f"+after={work / 'after.hex'}")
                packets = packets[:stop]
            clean = work / "stream.hex"
            write_packets(packets, clean)
            plusargs.append(f"+input={clean}")
        flips = resolve_flips(packets, entry["flip"])
        faulty = work / "faulty.hex"
        indexed = apply_faults(packets, entry["drop"], flips, entry["cut"], entry["extend"])
        write_packets([packet for _, packet in indexed], faulty)
        runs = [(faulty, stop is not None)]
        if entry["restart_after_stop"] == "rest":
            # enabled again, the link goes on where it stopped, and every lane starts a new frame in mid-frame
            runs.append((work / "after.hex", False))
            plusargs.append(f"+restart_input={work / 'after.hex'}")
        elif entry["restart_after_stop"]:
            # the decoder is enabled again and the clean stream follows, which lanes without a frame take
            runs.append((expected, False))
            plusargs.append(f"+restart_input={expected}")
        expected_raw, more = expected_destination(model, work, entry, runs, width, height, bits)
        recon_last.write_bytes(expected_raw.read_bytes())
        plusargs += more
        # context stores of the decoder are compared only on the bands that it decoded whole
        plusargs += [f"+ctx_dec={work / 'ctx_dec.txt'}", f"+ctx_lines={work / 'lines.txt'}"]
        plusargs += ["+drop=" + ",".join(str(value) for value in entry["drop"])] if entry["drop"] else []
        plusargs += ["+flip=" + ",".join(f"{p},{b},{i}" for p, b, i in flips)] if flips else []
        plusargs += ["+cut=" + ",".join(f"{p},{b}" for p, b in entry["cut"])] if entry["cut"] else []
        plusargs += ["+extend=" + ",".join(f"{p},{b}" for p, b in entry["extend"])] if entry["extend"] else []
    if entry["write_errors"]:
        plusargs += [f"+wr_error_first={entry['write_errors'][0]}", f"+wr_error_end={entry['write_errors'][1]}"]
    recon_hex = work / "recon.hex"
    raw_to_hex(recon_last, recon_hex, width, height, bits)
    plusargs += [f"+frame={frame_hex}", f"+recon={recon_hex}", f"+near={entry['near']}",
                 f"+lock={entry['lock']}", f"+restart={entry['restart']}"]
    plusargs += [f"+t{index + 1}={value}" for index, value in enumerate(entry["thresholds"])]
    if entry["kind"] == "rate":
        # NEAR comes from the device, so the model is run after the simulation
        plusargs += [f"+capture={work / 'captured.hex'}", f"+destination={work / 'destination.hex'}"]
        plusargs = [arg for arg in plusargs if not arg.startswith("+recon=")]
    else:
        plusargs.append(f"+expect={expected}")
    return plusargs


def write_sequence(entry, frames, path, width, height, bits):
    """The frames of a sequence back to back, each checked to have the size of the first."""
    data = b""
    for name in entry["sequence"]:
        if frame_geometry(dict(frame=name)) != (width, height, bits):
            raise RuntimeError(f"frame {name} differs in size from {entry['sequence'][0]}")
        data += b"".join(bytes((value & 0xFF, value >> 8)) for value in read_pgm(frames / f"{name}.pgm"))
    path.write_bytes(data)


def read_headers(path):
    """Header fields of every packet of a packet file in order, with the frame counted from 0 as FRAME changes."""
    headers = []
    at_header = True
    frame_index = -1
    last_frame = None
    for line in path.read_text().split():
        word = int(line[1:], 16)
        if at_header:
            frame = (word >> 24) & 0xFFFF
            if frame != last_frame:
                frame_index += 1
                last_frame = frame
            headers.append(dict(frame=frame_index, line=(word >> 40) & 0xFFF, stripe=(word >> 52) & 0x7,
                                near=(word >> 20) & 0xF, raw=(word >> 55) & 1, length=(word >> 64) & 0x1FFF))
        at_header = line[0] == "1"
    return headers


def step_bounds(entry, width, height, bits):
    """Lines by which NEAR must reach the ceiling on a frame far above the budget and 0 on a flat frame after it.

    The derivation is in the verification document, section "Rate control checks". A line of the first frame
    carries at least 9 bits a pixel and at most SW x BITS, a line of the flat frame none, and a decision may
    miss the length of the line just before it.
    """
    stripe_width = width // entry["lanes"]
    budget, upper, lower = entry["rate"]["budget"], entry["rate"]["upper"], entry["rate"]["lower"]
    floor_bits = 9 * stripe_width
    gain = floor_bits - budget
    if gain <= 0 or entry["rate"]["watermark"] < 255:
        raise RuntimeError("the step bounds need a floor above the budget and the watermark at 255")
    first_up = upper // gain + 2
    fill_max = height * (stripe_width * bits - budget)
    first_down = 0 if fill_max < lower else (fill_max - lower) // budget + 2
    return dict(floor_bits=floor_bits, up=first_up + entry["near"] - 1, down=first_down + entry["near"] - 1)


def rate_settings(entry, width):
    """BUDGET bits, thresholds and watermark of a rate test, with the testbench's defaults."""
    settings = dict(budget=width // entry["lanes"], upper=64, lower=16, watermark=255)
    for arg in entry["plusargs"]:
        key, _, value = arg.lstrip("+").partition("=")
        if key in settings:
            settings[key] = int(value)
    return settings


def check_rule(entry, headers, width):
    """Every NEAR of the packet stream against the rule, with V worked out from the LENGTH fields.

    The decision for a line sees V with or without the length of the line before it, so either is accepted.
    The beats waiting are left out, so this runs only where the watermark is above the 126 beats a lane can hold.
    """
    settings = rate_settings(entry, width)
    if settings["watermark"] <= 126:
        return []
    problems = []
    for stripe in range(entry["lanes"]):
        if (entry["lock"] >> stripe) & 1:
            continue
        lines = [h for _, h in sorted(((h["frame"], h["line"]), h) for h in headers if h["stripe"] == stripe)]
        fill = [0]
        near = 0
        for index, header in enumerate(lines):
            allowed = allowed_near(near, (fill[index], fill[max(index - 1, 0)]), settings, entry["near"])
            if header["near"] not in allowed:
                problems.append(f"frame {header['frame']} line {header['line']} stripe {stripe} at NEAR "
                                f"{header['near']} after {near}, V {fill[max(index - 1, 0)]} or {fill[index]}")
            near = header["near"]
            fill.append(max(fill[-1] + header["length"] - settings["budget"], 0))
    return problems


def allowed_near(near, fills, settings, ceiling):
    """The NEAR values the rule allows after near, for each V that the choice may have seen."""
    allowed = set()
    for seen in fills:
        step = near
        if seen > settings["upper"]:
            step = near + 1
        elif seen < settings["lower"]:
            step = max(near - 1, 0)
        allowed.add(min(step, ceiling))
    return allowed


def check_rule_color(entry, headers, width):
    """Every NEAR of a color stream against the rule, with V worked out from the LENGTH fields of the component-lines.

    V grows by each component-line's LENGTH and shrinks by one budget, floored at zero, so a stripe-line drains
    three budgets. NEAR is chosen at component 0 and may see V with or without the component-line just before it
    (component 2 of the line above). Components 1 and 2 must carry component 0's NEAR. As in check_rule, the beats
    waiting are left out, so the rule is checked only where the watermark is above the 126 beats a lane can hold.
    """
    settings = rate_settings(entry, width)
    problems = []
    for stripe in range(entry["lanes"]):
        lines = [h for h in headers if h["stripe"] == stripe]
        current = None
        for header in lines:
            if header["comp"] == 0:
                current = header["near"]
            elif header["near"] != current:
                problems.append(f"frame {header['frame']} line {header['line']} stripe {stripe} component "
                                f"{header['comp']} at NEAR {header['near']}, component 0 at {current}")
        if settings["watermark"] <= 126 or (entry["lock"] >> stripe) & 1:
            continue
        fill = [0]
        near = 0
        for index, header in enumerate(lines):
            if header["comp"] == 0:
                allowed = allowed_near(near, (fill[index], fill[max(index - 1, 0)]), settings, entry["near"])
                if header["near"] not in allowed:
                    problems.append(f"frame {header['frame']} line {header['line']} stripe {stripe} at NEAR "
                                    f"{header['near']} after {near}, V {fill[max(index - 1, 0)]} or {fill[index]}")
                near = header["near"]
            fill.append(max(fill[-1] + header["length"] - settings["budget"], 0))
    return problems


def check_step(entry, headers, width, height, bits):
    """NEAR bounds of the step frames; returns problems and the lines seen against the bounds."""
    bounds = step_bounds(entry, width, height, bits)
    problems = []
    settled = {0: 0, 1: 0}
    for stripe in range(entry["lanes"]):
        if (entry["lock"] >> stripe) & 1:
            continue
        for frame, target in ((0, entry["near"]), (1, 0)):
            lines = sorted((h["line"], h) for h in headers if h["frame"] == frame and h["stripe"] == stripe)
            if len(lines) != height:
                problems.append(f"frame {frame} stripe {stripe} has {len(lines)} lines")
                continue
            # premise of the bound: the frame's payload is as the derivation takes it
            for line, h in lines:
                if frame == 0 and h["length"] < bounds["floor_bits"]:
                    problems.append(f"premise: line {line} stripe {stripe} of the busy frame has {h['length']} bits")
                if frame == 1 and h["length"] != 0:
                    problems.append(f"premise: line {line} stripe {stripe} of the flat frame has {h['length']} bits")
            limit = bounds["up"] if frame == 0 else bounds["down"]
            late = [line for line, h in lines if line >= limit and h["near"] != target]
            if late:
                problems.append(f"frame {frame} stripe {stripe} at NEAR {lines[late[0]][1]['near']} on line "
                                f"{late[0]}, NEAR {target} is due from line {limit}")
            reached = height
            for line, h in reversed(lines):
                if h["near"] != target:
                    break
                reached = line
            settled[frame] = max(settled[frame], reached)
    info = (f"ceiling from line {settled[0]} (bound {bounds['up']}), NEAR 0 from line {settled[1]} "
            f"(bound {bounds['down']})")
    return problems, info


def check_rate(entry, work, frames, model):
    """Packets and decode of a rate-controlled run against the model fed with the device's NEAR choices.

    Returns the problems found and a line of information for a run that passes.
    """
    width, height, bits = frame_geometry(entry)
    captured = work / "captured.hex"
    if not captured.exists():
        return "no captured packets", ""
    headers = read_headers(captured)
    problems = []
    changes = 0
    for stripe in range(entry["lanes"]):
        previous = None
        for frame in range(entry["frames"]):
            nears = {h["line"]: h["near"] for h in headers if h["frame"] == frame and h["stripe"] == stripe}
            for line in range(height):
                near = nears.get(line)
                if near is None:
                    problems.append(f"no packet for frame {frame} line {line} stripe {stripe}")
                    continue
                if (entry["lock"] >> stripe) & 1 and near != 0:
                    problems.append(f"locked stripe {stripe} at NEAR {near}")
                if near > entry["near"]:
                    problems.append(f"NEAR {near} above the ceiling on line {line} stripe {stripe}")
                if previous is not None and abs(near - previous) > 1:
                    problems.append(f"NEAR moved by {near - previous} on frame {frame} line {line} stripe {stripe}")
                if previous is not None and near != previous:
                    changes += 1
                previous = near
    if changes == 0 and entry["near_must_move"]:
        problems.append("NEAR never changed, so the case was not reached")
    problems += check_rule(entry, headers, width)
    info = ""
    if entry["beats_cover"]:
        counts = re.search(r"NOTE rate_chk: (\d+) decisions under rate control, (\d+) up on V, (\d+) up on beats "
                           r"alone, (\d+) down", (work / "sim.log").read_text())
        if not counts:
            problems.append("the rate checker printed no decision counts")
        elif int(counts.group(3)) == 0 or int(counts.group(4)) == 0:
            problems.append("no step up on the beats waiting alone, or no step down, so the case was not reached")
        else:
            info = f"{counts.group(3)} steps up on the beats waiting alone, {counts.group(4)} down"
    if entry["step"]:
        step_problems, info = check_step(entry, headers, width, height, bits)
        problems += step_problems
    sequence = work / "frame.raw"
    if entry["sequence"]:
        write_sequence(entry, frames, sequence, width, height, bits)
    else:
        write_raw_frames(read_pgm(frames / f"{entry['frame']}.pgm"), entry["frames"], sequence)
    settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"], near_from=captured)
    packets, recon = model_encode(model, work, "rate", entry, settings, width, height, bits, sequence, 0)
    if packets.read_text().split() != captured.read_text().split():
        problems.append("packets differ from the model run with the device's NEAR")
    recon_last = work / "recon_rate_last.raw"
    recon_last.write_bytes(last_frame(recon, width, height))
    expected_hex = work / "recon_rate.hex"
    raw_to_hex(recon_last, expected_hex, width, height, bits)
    destination = work / "destination.hex"
    if not destination.exists() or [int(v, 16) for v in destination.read_text().split()[3:]] != \
            [int(v, 16) for v in expected_hex.read_text().split()[3:]]:
        problems.append("decoded frame differs from the model")
    return "; ".join(problems[:4]), info


def check_rate_color(entry, work, frames, model):
    """Packets and decode of a color run under rate control against the model fed with the device's NEAR.

    The three component-lines of a stripe-line carry one NEAR, which the model checks as it takes them. The rule
    of the virtual buffer is checked by check_rule_color, with the steps, bounds and lock.
    """
    width, height, bits = frame_geometry(entry)
    captured = work / "captured.hex"
    if not captured.exists():
        return "no captured packets", ""
    headers = read_color_headers(captured)
    problems = []
    changes = 0
    for stripe in range(entry["lanes"]):
        previous = None
        lines = [h for h in headers if h["stripe"] == stripe and h["comp"] == 0]
        if len(lines) != entry["frames"] * height:
            problems.append(f"stripe {stripe} sent {len(lines)} component-0 lines")
        for header in lines:
            near = header["near"]
            if (entry["lock"] >> stripe) & 1 and near != 0:
                problems.append(f"locked stripe {stripe} at NEAR {near}")
            if near > entry["near"]:
                problems.append(f"NEAR {near} above the ceiling on line {header['line']} stripe {stripe}")
            if previous is not None and abs(near - previous) > 1:
                problems.append(f"NEAR moved by {near - previous} on line {header['line']} stripe {stripe}")
            changes += previous is not None and near != previous
            previous = near
    if changes == 0 and entry["near_must_move"]:
        problems.append("NEAR never changed, so the case was not reached")
    problems += check_rule_color(entry, headers, width)
    info = f"{changes} NEAR changes"
    if entry["beats_cover"]:
        counts = re.search(r"NOTE rate_chk: (\d+) decisions under rate control, (\d+) up on V, (\d+) up on beats "
                           r"alone, (\d+) down", (work / "sim.log").read_text())
        if not counts:
            problems.append("the rate checker printed no decision counts")
        elif int(counts.group(3)) == 0 or int(counts.group(4)) == 0:
            problems.append("no step up on the beats waiting alone, or no step down, so the case was not reached")
        else:
            info += f", {counts.group(3)} steps up on the beats waiting alone, {counts.group(4)} down"
    frames_raw = work / "frames.raw"
    settings = dict(near=entry["near"], lock=entry["lock"], restart=entry["restart"], mode=entry["mode"],
                    near_from=captured)
    packets, recon = model_encode(model, work, "rate", entry, settings, width, height, bits, frames_raw, 0)
    if packets.read_text().split() != captured.read_text().split():
        problems.append("packets differ from the model run with the device's NEAR")
    planes = split_color(recon.read_bytes(), width, height)
    expected = write_plane_hex(work, "recon_rate", planes, width, height, bits)
    for component in range(3):
        destination = work / ("destination.hex" if component == 0 else f"destination.hex_c{component}")
        if not destination.exists() or [int(v, 16) for v in destination.read_text().split()[3:]] != \
                [int(v, 16) for v in expected[component].read_text().split()[3:]]:
            problems.append(f"decoded component {component} differs from the model")
    return "; ".join(problems[:4]), info


def run_one(entry, args, frames, model):
    work = pathlib.Path(args.build) / "tests" / entry["name"]
    work.mkdir(parents=True, exist_ok=True)
    if entry["color"] is not None and build_color(entry) is None:
        return entry["name"], "FAIL", f"the design has no COLOR parameter, so no COLOR {entry['color']} build"
    try:
        plusargs = prepare(entry, work, frames, model)
    except (RuntimeError, OSError, KeyError, IndexError) as error:
        return entry["name"], "NORUN", str(error)
    plusargs += entry["plusargs"]
    command = ["make", "--no-print-directory", "-f", SIM_MAKEFILE, "sim-run", f"LANES={entry['lanes']}",
               f"MAX_BITS={entry['max_bits']}", f"SEED={entry['seed']}", f"TEST={entry['kind']}",
               f"SIM_BUILD={args.build}", "PLUSARGS=" + " ".join(plusargs), f"SIM_TIMEOUT={args.timeout}"]
    if build_color(entry) is not None:
        command.append(f"COLOR={build_color(entry)}")
    if args.sim:
        command.append(f"SIM={args.sim}")
    if args.design_files:
        command.append(f"SIM_F={args.design_files}")
    log = work / "sim.log"
    try:
        result = run(command, log=log, timeout=args.timeout + 600)
    except subprocess.TimeoutExpired:
        return entry["name"], "NORUN", "timed out"
    text = result.stdout
    for line in text.splitlines():
        if line.startswith("MEASURE"):
            with open(pathlib.Path(args.build) / "measurements.txt", "a") as out:
                out.write(f"{entry['name']} {line}\n")
    verdicts = re.findall(r"^(PASS|FAIL) (\S+)", text, re.MULTILINE)
    if not verdicts:
        tail = text.strip().splitlines()[-1:] or ["no output"]
        return entry["name"], "NORUN", f"no result line ({tail[0][:120]}), log {log}"
    if verdicts[-1][0] == "PASS" and result.returncode == 0:
        if entry["kind"] == "rate":
            check = check_rate_color if entry["mode"] else check_rate
            try:
                problem, info = check(entry, work, frames, model)
            except (RuntimeError, OSError) as error:
                return entry["name"], "NORUN", f"the check after the simulation could not run: {error}"
            if problem:
                return entry["name"], "FAIL", problem
            return entry["name"], "PASS", info
        return entry["name"], "PASS", ""
    return entry["name"], "FAIL", f"log {log}"


def make_frames(tests, frames):
    """Frames of the catalogue and drawn frames for the tests; returns the generator's results."""
    for drawn in sorted({(entry["drawn"], entry["lanes"]) for entry in tests if entry["drawn"]}):
        (kind, width, height, bits), lanes = drawn
        GENERATOR_MODULE.write_drawn(frames, kind, width, height, bits, lanes)
    for drawn in sorted({(segment["source"], entry["lanes"]) for entry in tests for segment in entry["segments"] or []
                         if isinstance(segment.get("source"), tuple)}):
        (kind, width, height, bits), lanes = drawn
        GENERATOR_MODULE.write_drawn(frames, kind, width, height, bits, lanes)
    wanted = sorted({name for entry in tests if not entry["drawn"]
                     for name in [entry["frame"]] + (entry["sequence"] or []) +
                     [frame for _, frame, _ in entry["mix"] or []] +
                     [(entry["second"] or {}).get("frame")] if name} |
                    {segment["source"] for entry in tests for segment in entry["segments"] or []
                     if isinstance(segment.get("source"), str)})
    if not wanted:
        return []
    return [run([sys.executable, str(GENERATOR), "--out", str(frames), "--only"] + wanted)]


def known_failures():
    known = {}
    if KNOWN_FAILURES.exists():
        for line in KNOWN_FAILURES.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if reason.strip():
                known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--group", default="quick", choices=("quick", "perf", "random", "all"))
    parser.add_argument("--only", nargs="*", help="test names (regular expressions)")
    parser.add_argument("--sim", help="simulator for tools/sim.mk's SIM (its default when absent)")
    parser.add_argument("--design-files", help="file list of the design, in place of the default")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds a simulation may take")
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()
    args.build = str(pathlib.Path(args.build).resolve())

    tests = [entry for entry in test_list() if args.group == "all" or entry["group"] == args.group]
    if args.only:
        tests = [entry for entry in tests if any(re.fullmatch(pattern, entry["name"]) for pattern in args.only)]
    if args.list:
        for entry in tests:
            print(entry["name"], entry["kind"], entry["lanes"], entry["max_bits"], entry["seed"], entry["frame"])
        return 0
    if not tests:
        print("no test selected")
        print("0 passed, 0 failed")
        return 1

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    (build / "measurements.txt").write_text("")
    model_build = build / "model"
    frames = build / "frames"
    setup = build_model(model_build.resolve())
    setup += make_frames(tests, frames)
    for entry in tests:
        if entry["note"]:
            print(f"NOTE {entry['name']} seed {entry['seed']}: {entry['note']}", flush=True)
    configurations = sorted({(entry["lanes"], entry["max_bits"], build_color(entry) if HAS_COLOR else -1)
                             for entry in tests if entry["color"] is None or HAS_COLOR})
    for lanes, max_bits, color in configurations:
        command = ["make", "--no-print-directory", "-f", SIM_MAKEFILE, "sim-build", f"LANES={lanes}",
                   f"MAX_BITS={max_bits}", f"SIM_BUILD={args.build}"]
        if color >= 0:
            command.append(f"COLOR={color}")
        if args.sim:
            command.append(f"SIM={args.sim}")
        if args.design_files:
            command.append(f"SIM_F={args.design_files}")
        setup.append(run(command))
    broken = [result for result in setup if result.returncode != 0]
    if broken:
        for result in broken:
            print(result.stdout[-3000:])
        print("NORUN setup failed, no test could run")
        print(f"0 passed, {len(tests)} failed")
        return 1

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, entry, args, frames, model_build / "fbref") for entry in tests]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, detail = future.result()
            results.append((name, verdict, detail))
            print(f"{verdict} {name} {detail}".rstrip(), flush=True)

    known = known_failures()
    passed = sum(1 for _, verdict, _ in results if verdict == "PASS")
    failed = len(results) - passed
    unexpected = []
    for name, verdict, detail in sorted(results):
        if verdict == "PASS":
            continue
        if verdict == "NORUN":
            # a test that could not run fails, whether or not it is listed
            unexpected.append(f"{name} could not run: {detail}")
        elif name in known:
            print(f"known failure {name}: {known[name]}")
        else:
            unexpected.append(f"{name} failed: {detail}")
    for line in unexpected:
        print(f"unexpected: {line}")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
