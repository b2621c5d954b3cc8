#!/usr/bin/env python3
"""Measure the NEAR 0 packet payload against ffmpeg's JPEG-LS encoder on the full-width 8-bit test frames.

Every full-width 8-bit frame of the test frame generator is coded at NEAR 0 with LANES 8, once with
RESTART_LINES 16 and once with one band a frame. The payload is the sum of the LENGTH fields of the frame's
packets. The JPEG-LS figure is the scan data of ffmpeg's output, from the end of the SOS segment up to the EOI
marker, so the file's markers and segments are not counted. A frame meets the target when its payload is at
most 105% of the JPEG-LS figure. A miss is printed and does not change the exit status. The exit status is 1
when a measurement cannot be made or a check of the packets or of the JPEG-LS file fails.

The full-width 8-bit color frames are reported beside them, with no target: the payload of three components
coded independently (MODE 1) and with the transform (MODE 2), at NEAR 0 with RESTART_LINES 16, against ffmpeg's
JPEG-LS encoder on the same frame as RGB (green is component 0, red 1 and blue 2). A reference model that cannot
code color leaves that report out with its reason printed, and the exit status is that of the grayscale part.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
GENERATOR = ROOT / "dv" / "tests" / "cases" / "gen_frames.py"
MAKE_TARGET = "make compression"

WIDTH = 3840
HEIGHT = 64
BITS = 8
LANES = 8
RESTARTS = (16, 0)
TARGET = 1.05

SYNC = 0xFB5A
VERSION = 1
COLOR_VERSION = 2
COLOR_RESTART = 16


class NoColorModel(Exception):
    pass


class MeasureError(Exception):
    pass


def run(command, what):
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=600)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise MeasureError(f"{what}: {error}") from error
    if result.returncode != 0:
        detail = (result.stderr or result.stdout).strip().splitlines()
        raise MeasureError(f"{what} failed with status {result.returncode}: {' | '.join(detail[-3:])}")
    return result


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def read_pgm(path):
    data = path.read_bytes()
    tokens = []
    position = 0
    while len(tokens) < 4:
        while data[position:position + 1].isspace():
            position += 1
        if data[position:position + 1] == b"#":
            while data[position:position + 1] not in (b"\n", b""):
                position += 1
            continue
        start = position
        while not data[position:position + 1].isspace():
            position += 1
        tokens.append(data[start:position])
    position += 1
    if tokens[0] != b"P5":
        raise MeasureError(f"{path.name}: not a binary PGM")
    width, height, maxval = (int(token) for token in tokens[1:])
    if (width, height, maxval) != (WIDTH, HEIGHT, (1 << BITS) - 1):
        raise MeasureError(f"{path.name}: {width}x{height} maxval {maxval}, expected {WIDTH}x{HEIGHT} 8-bit")
    body = data[position:position + width * height]
    if len(body) != width * height:
        raise MeasureError(f"{path.name}: short file")
    return np.frombuffer(body, dtype=np.uint8).reshape(height, width)


def read_packets(path):
    """Packets of a packet file as lists of (tlast, tdata) beats."""
    packets = []
    current = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("//")[0].replace("_", "").strip()
        if not text:
            continue
        if len(text) != 33 or text[0] not in "01":
            raise MeasureError(f"{path.name} line {number}: not a beat")
        current.append((text[0] == "1", int(text[1:], 16)))
        if current[-1][0]:
            packets.append(current)
            current = []
    if current:
        raise MeasureError(f"{path.name}: ends inside a packet")
    return packets


def measure_packets(path, restart):
    """Payload bits and raw lines of one frame's packets, after checking their headers against the frame."""
    packets = read_packets(path)
    stripe_width = WIDTH // LANES
    seen = set()
    payload_bits = 0
    raw_lines = 0
    line_bits = [0] * HEIGHT
    for index, beats in enumerate(packets):
        where = f"{path.name} packet {index}"
        if len(beats) < 3:
            raise MeasureError(f"{where}: {len(beats)} beats")
        beat0 = beats[0][1]
        beat1 = beats[1][1]
        if field(beat0, 0, 16) != SYNC or field(beat0, 16, 4) != VERSION:
            raise MeasureError(f"{where}: bad SYNC or VERSION")
        near = field(beat0, 20, 4)
        line = field(beat0, 40, 12)
        stripe = field(beat0, 52, 3)
        raw = field(beat0, 55, 1)
        band = field(beat0, 56, 1)
        length = field(beat0, 64, 13)
        shape = (field(beat1, 0, 13), field(beat1, 16, 12), field(beat1, 32, 5), field(beat1, 40, 4))
        if shape != (WIDTH, HEIGHT, BITS, LANES):
            raise MeasureError(f"{where}: WIDTH, HEIGHT, BITS, LANES are {shape}")
        if near != 0:
            raise MeasureError(f"{where}: NEAR {near}")
        expected_band = line == 0 or (restart != 0 and line % restart == 0)
        if band != expected_band:
            raise MeasureError(f"{where}: BAND {band} on line {line} with restart_lines {restart}")
        if length > stripe_width * BITS or (raw and length != stripe_width * BITS):
            raise MeasureError(f"{where}: LENGTH {length}, RAW {raw}")
        if len(beats) != 3 + (length + 127) // 128:
            raise MeasureError(f"{where}: {len(beats)} beats for LENGTH {length}")
        if (line, stripe) in seen or line >= HEIGHT or stripe >= LANES:
            raise MeasureError(f"{where}: line {line} stripe {stripe} repeated or out of range")
        seen.add((line, stripe))
        payload_bits += length
        raw_lines += raw
        line_bits[line] += length
    if len(seen) != HEIGHT * LANES:
        raise MeasureError(f"{path.name}: {len(seen)} stripe-lines, expected {HEIGHT * LANES}")
    return payload_bits, raw_lines, line_bits


def check_decode(model, packets, source, work, tag):
    """The packets must decode to the source exactly, or the payload is not a NEAR 0 coding of the frame."""
    decoded = work / f"{tag}_decoded.raw"
    counters = work / f"{tag}_decoded.counters"
    run([str(model), "decode", "--in", str(packets), "--out", str(decoded), "--counters", str(counters),
         "--lanes", str(LANES), "--max-bits", "16"], f"decoding {packets.name}")
    pixels = np.fromfile(decoded, dtype="<u2")
    if pixels.size != source.size or not np.array_equal(pixels.reshape(source.shape), source):
        raise MeasureError(f"{packets.name}: decoded frame differs from the source")
    values = dict(line.split() for line in counters.read_text().splitlines() if line.strip())
    for name in ("crc_errors", "header_errors", "lost_lines", "concealed_lines", "decode_errors"):
        if int(values.get(name, -1)) != 0:
            raise MeasureError(f"{packets.name}: decoder counter {name} is {values.get(name)}")


def jpegls_scan_bytes(path):
    """Size of the scan data of a one-scan JPEG-LS file, with the SOS segment's NEAR."""
    data = path.read_bytes()
    if data[:2] != b"\xff\xd8":
        raise MeasureError(f"{path.name}: no SOI")
    position = 2
    while True:
        if position + 4 > len(data) or data[position] != 0xFF:
            raise MeasureError(f"{path.name}: bad segment at byte {position}")
        marker = data[position + 1]
        length = int.from_bytes(data[position + 2:position + 4], "big")
        segment = data[position + 4:position + 2 + length]
        position += 2 + length
        if marker == 0xDA:
            components = segment[0]
            near = segment[1 + 2 * components]
            break
    start = position
    # a 0xff inside the scan is followed by a stuffed zero bit, so a following byte of 0x80 or more is a marker
    while position + 1 < len(data) and not (data[position] == 0xFF and data[position + 1] >= 0x80):
        position += 1
    if data[position:position + 2] != b"\xff\xd9" or position + 2 != len(data):
        raise MeasureError(f"{path.name}: scan does not end with EOI at the end of the file")
    return position - start, near, len(data)


def measure_ffmpeg(source, work, name):
    raw = work / f"{name}.gray"
    coded = work / f"{name}.jls"
    back = work / f"{name}_jls.gray"
    source.tofile(raw)
    common = ["ffmpeg", "-nostdin", "-hide_banner", "-loglevel", "error", "-y"]
    run(common + ["-f", "rawvideo", "-pix_fmt", "gray", "-s", f"{WIDTH}x{HEIGHT}", "-i", str(raw),
                  "-c:v", "jpegls", "-frames:v", "1", str(coded)], f"ffmpeg on {name}")
    scan_bytes, near, file_bytes = jpegls_scan_bytes(coded)
    if near != 0:
        raise MeasureError(f"{coded.name}: NEAR {near} in the scan header")
    run(common + ["-i", str(coded), "-f", "rawvideo", "-pix_fmt", "gray", str(back)], f"ffmpeg decoding {name}")
    if back.read_bytes() != source.tobytes():
        raise MeasureError(f"{coded.name}: does not decode to the source")
    return scan_bytes, file_bytes


def measure_frame(name, frames, work, model, packets_dir):
    source = read_pgm(frames / f"{name}.pgm")
    result = {"name": name}
    for restart in RESTARTS:
        tag = f"{name}_restart{restart}"
        if packets_dir:
            packets = packets_dir / f"{tag}.hex"
            if not packets.is_file():
                raise MeasureError(f"no packet file {packets}")
        else:
            config = work / f"{tag}.cfg"
            config.write_text(f"width {WIDTH}\nheight {HEIGHT}\nbits {BITS}\nlanes {LANES}\n"
                              f"restart_lines {restart}\nnear_ceiling 0\nlock_mask 0\n")
            packets = work / f"{tag}.hex"
            run([str(model), "encode", "--cfg", str(config), "--in", str(frames / f"{name}.pgm"), "--out",
                 str(packets)], f"model on {tag}")
        result[restart] = measure_packets(packets, restart)
        check_decode(model, packets, source, work, tag)
    result["jpegls"], result["jpegls_file"] = measure_ffmpeg(source, work, name)
    return result


def frame_names(only):
    listing = run([sys.executable, str(GENERATOR), "--list"], "listing the test frames").stdout
    names = []
    for line in listing.splitlines():
        name, width, height, bits = line.split()
        if (int(width), int(height), int(bits)) == (WIDTH, HEIGHT, BITS) and not name.startswith("color_"):
            names.append(name)
    if only:
        unknown = set(only) - set(names)
        if unknown:
            raise MeasureError("not full-width 8-bit test frames: " + " ".join(sorted(unknown)))
        names = [name for name in names if name in only]
    if not names:
        raise MeasureError("the generator lists no full-width 8-bit frame")
    return names


def color_frame_names(listing):
    """The color classes at full width and 8 bits, without the directed frames of one lane count."""
    names = []
    for line in listing.splitlines():
        name, width, height, bits = line.split()
        if name.startswith("color_") and not re.search(r"_l\d+$", name) and \
                (int(width), int(height), int(bits)) == (WIDTH, HEIGHT, BITS):
            names.append(name)
    return names


def measure_color_packets(path, mode):
    """Payload bits and raw component-lines of one color frame's packets, after checking their headers."""
    packets = read_packets(path)
    stripe_width = WIDTH // LANES
    payload_bits = 0
    raw_lines = 0
    if len(packets) != 3 * HEIGHT * LANES:
        raise MeasureError(f"{path.name}: {len(packets)} packets, expected {3 * HEIGHT * LANES}")
    for index, beats in enumerate(packets):
        where = f"{path.name} packet {index}"
        beat0 = beats[0][1]
        line, rest = divmod(index, 3 * LANES)
        component, stripe = divmod(rest, LANES)
        if field(beat0, 0, 16) != SYNC or field(beat0, 16, 4) != COLOR_VERSION or field(beat0, 60, 2) != mode:
            raise MeasureError(f"{where}: bad SYNC, VERSION or MODE")
        if (field(beat0, 40, 12), field(beat0, 58, 2), field(beat0, 52, 3)) != (line, component, stripe):
            raise MeasureError(f"{where}: out of the order line, component, lane")
        length = field(beat0, 64, 13)
        raw = field(beat0, 55, 1)
        if field(beat0, 20, 4) != 0 or length > stripe_width * BITS or (raw and length != stripe_width * BITS):
            raise MeasureError(f"{where}: NEAR {field(beat0, 20, 4)}, LENGTH {length}, RAW {raw}")
        payload_bits += length
        raw_lines += raw
    return payload_bits, raw_lines


def measure_color_frame(name, frames, work, model):
    """Model payload in MODE 1 and 2, each decoded back to the source, and ffmpeg's JPEG-LS scan of the RGB frame."""
    planes = np.stack([read_pgm(frames / f"{name}_c{component}.pgm") for component in range(3)])
    raw = work / f"{name}.planes"
    planes.astype("<u2").tofile(raw)
    result = {"name": name}
    for mode in (1, 2):
        tag = f"{name}_mode{mode}"
        config = work / f"{tag}.cfg"
        config.write_text(f"width {WIDTH}\nheight {HEIGHT}\nbits {BITS}\nlanes {LANES}\nmode {mode}\n"
                          f"restart_lines {COLOR_RESTART}\nnear_ceiling 0\nlock_mask 0\n")
        packets = work / f"{tag}.hex"
        try:
            run([str(model), "encode", "--cfg", str(config), "--in", str(raw), "--out", str(packets)],
                f"model on {tag}")
        except MeasureError as error:
            if "unknown key mode" in str(error):
                raise NoColorModel("the reference model does not code color frames (no mode key)") from error
            raise
        result[mode] = measure_color_packets(packets, mode)
        decoded = work / f"{tag}_decoded.raw"
        counters = work / f"{tag}_decoded.counters"
        run([str(model), "decode", "--in", str(packets), "--out", str(decoded), "--counters", str(counters),
             "--lanes", str(LANES), "--max-bits", "16"], f"decoding {packets.name}")
        back = np.fromfile(decoded, dtype="<u2")
        if back.size != planes.size or not np.array_equal(back.reshape(planes.shape), planes):
            raise MeasureError(f"{packets.name}: decoded frame differs from the source")
    rgb = np.stack([planes[1], planes[0], planes[2]], axis=-1).astype(np.uint8)
    source = work / f"{name}.rgb"
    coded = work / f"{name}.jls"
    back = work / f"{name}_jls.rgb"
    rgb.tofile(source)
    common = ["ffmpeg", "-nostdin", "-hide_banner", "-loglevel", "error", "-y"]
    run(common + ["-f", "rawvideo", "-pix_fmt", "rgb24", "-s", f"{WIDTH}x{HEIGHT}", "-i", str(source),
                  "-c:v", "jpegls", "-frames:v", "1", str(coded)], f"ffmpeg on {name}")
    scan_bytes, near, _ = jpegls_scan_bytes(coded)
    if near != 0:
        raise MeasureError(f"{coded.name}: NEAR {near} in the scan header")
    run(common + ["-i", str(coded), "-f", "rawvideo", "-pix_fmt", "rgb24", str(back)], f"ffmpeg decoding {name}")
    if back.read_bytes() != rgb.tobytes():
        raise MeasureError(f"{coded.name}: does not decode to the source")
    result["jpegls"] = scan_bytes
    return result


def print_color_table(results):
    columns = ("frame", "payload MODE 1", "payload MODE 2", "jpeg-ls RGB", "MODE 2 / MODE 1", "MODE 2 / jpeg-ls",
               "raw 1/2")
    rows = []
    for result in results:
        bits1, raw1 = result[1]
        bits2, raw2 = result[2]
        rows.append((result["name"], f"{bits1 / 8:.0f}", f"{bits2 / 8:.0f}", str(result["jpegls"]),
                     f"{bits2 / bits1:.3f}" if bits1 else "-", f"{bits2 / (8 * result['jpegls']):.3f}",
                     f"{raw1}/{raw2}"))
    widths = [max(len(column), *(len(row[i]) for row in rows)) for i, column in enumerate(columns)]
    print("  ".join(column.ljust(width) for column, width in zip(columns, widths)))
    print("  ".join("-" * width for width in widths))
    for row in rows:
        print("  ".join(value.ljust(width) if i == 0 else value.rjust(width)
                        for i, (value, width) in enumerate(zip(row, widths))))


def color_report(frames, work, model, jobs):
    """The color payload report; returns 1 when a measurement fails, 0 otherwise."""
    print()
    print(f"color payload at NEAR 0 ({MAKE_TARGET}), reported with no target: {WIDTH}x{HEIGHT}, {BITS} bits, "
          f"three components, LANES {LANES}, RESTART_LINES {COLOR_RESTART}")
    try:
        listing = run([sys.executable, str(GENERATOR), "--list"], "listing the test frames").stdout
        names = color_frame_names(listing)
        if not names:
            raise MeasureError("the generator lists no full-width 8-bit color frame")
        run([sys.executable, str(GENERATOR), "--out", str(frames), "--only", *names], "writing the color frames")
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
            results = list(pool.map(lambda name: measure_color_frame(name, frames, work, model), names))
    except NoColorModel as error:
        print(f"color: NOT MEASURED, {error}")
        return 0
    except MeasureError as error:
        print(f"color: FAILED, the measurement did not run: {error}")
        return 1
    print("payload: sum of the LENGTH fields of the frame's 3 x 64 x 8 packets in bytes; jpeg-ls RGB: bytes of the "
          "scan data of ffmpeg's JPEG-LS encoder on the frame as rgb24, in its default settings")
    print("raw: component-lines sent raw in MODE 1 and MODE 2; every packet set and JPEG-LS file was decoded back "
          "to the source exactly")
    print()
    print_color_table(results)
    return 0


def verdict(payload_bits, jpegls_bytes):
    ratio = payload_bits / (8 * jpegls_bytes) if jpegls_bytes else (0.0 if payload_bits == 0 else float("inf"))
    return ratio, "met" if ratio <= TARGET else "MISSED"


def print_table(results):
    columns = ("frame", "payload r16", "payload r0", "jpeg-ls", "ratio r16", "r16", "ratio r0", "r0", "raw r16/r0")
    rows = []
    misses = []
    for result in results:
        bits16, raw16, _ = result[16]
        bits0, raw0, _ = result[0]
        ratio16, met16 = verdict(bits16, result["jpegls"])
        ratio0, met0 = verdict(bits0, result["jpegls"])
        rows.append((result["name"], f"{bits16 / 8:.0f}", f"{bits0 / 8:.0f}", str(result["jpegls"]),
                     f"{ratio16:.3f}", met16, f"{ratio0:.3f}", met0, f"{raw16}/{raw0}"))
        misses += [f"{result['name']} restart_lines {restart}" for restart, met in ((16, met16), (0, met0))
                   if met != "met"]
    widths = [max(len(column), *(len(row[i]) for row in rows)) for i, column in enumerate(columns)]
    print("  ".join(column.ljust(width) for column, width in zip(columns, widths)))
    print("  ".join("-" * width for width in widths))
    for row in rows:
        print("  ".join(value.ljust(width) if i == 0 else value.rjust(width)
                        for i, (value, width) in enumerate(zip(row, widths))))
    return misses


# line positions inside a band of 16 lines: the band's first line, the next three, the rest
BAND_PARTS = (("first line", range(0, 1)), ("lines 1-3", range(1, 4)), ("lines 4-15", range(4, 16)))


def print_band_cost(results):
    """Payload at restart_lines 16 less payload at one band a frame, by the line's position in its band."""
    columns = ("frame", "extra r16") + tuple(name for name, _ in BAND_PARTS)
    rows = []
    for result in results:
        lines16 = result[16][2]
        lines0 = result[0][2]
        extra = [lines16[line] - lines0[line] for line in range(HEIGHT)]
        parts = [sum(extra[line] for line in range(HEIGHT) if line % 16 in positions) for _, positions in BAND_PARTS]
        rows.append((result["name"], f"{sum(extra) / 8:.0f}") + tuple(f"{part / 8:.0f}" for part in parts))
    widths = [max(len(column), *(len(row[i]) for row in rows)) for i, column in enumerate(columns)]
    print("  ".join(column.ljust(width) for column, width in zip(columns, widths)))
    print("  ".join("-" * width for width in widths))
    for row in rows:
        print("  ".join(value.ljust(width) if i == 0 else value.rjust(width)
                        for i, (value, width) in enumerate(zip(row, widths))))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=str(ROOT / "build" / "compression"), help="work folder")
    parser.add_argument("--model", default=str(ROOT / "build" / "model" / "fbref"), help="reference model")
    parser.add_argument("--packets", help="folder of captured packet files FRAME_restart16.hex and "
                        "FRAME_restart0.hex, measured instead of the model's packets")
    parser.add_argument("--only", nargs="*", help="frame names to measure (all full-width 8-bit frames when absent)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args()

    print(f"compression at NEAR 0 ({MAKE_TARGET}): {WIDTH}x{HEIGHT}, {BITS} bits, LANES {LANES}, "
          f"target payload <= {TARGET:.0%} of JPEG-LS")
    try:
        model = pathlib.Path(args.model)
        if not (model.is_file() and os.access(model, os.X_OK)):
            raise MeasureError(f"reference model {model} not found (make model builds it)")
        if shutil.which("ffmpeg") is None:
            raise MeasureError("ffmpeg not found")
        packets_dir = pathlib.Path(args.packets) if args.packets else None
        if packets_dir and not packets_dir.is_dir():
            raise MeasureError(f"no packet folder {packets_dir}")
        work = pathlib.Path(args.out)
        frames = work / "frames"
        frames.mkdir(parents=True, exist_ok=True)
        names = frame_names(args.only)
        run([sys.executable, str(GENERATOR), "--out", str(frames), "--only", *names], "writing the test frames")
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            results = list(pool.map(lambda name: measure_frame(name, frames, work, model, packets_dir), names))
    except MeasureError as error:
        print(f"compression: FAILED, the measurement did not run: {error}")
        return 1

    if packets_dir:
        print(f"packets: captured from the device, read from {packets_dir}")
    else:
        print("packets: the reference model's. The top-level tests compare the device's packets with the model's "
              "bit for bit, so these are the device's sizes wherever those tests pass.")
    print("payload: sum of the header LENGTH fields in bytes, headers, padding and CRC excluded")
    print("jpeg-ls: bytes of ffmpeg's scan data (SOS segment end to EOI), markers and segments excluded")
    print("r16: restart_lines 16, r0: restart_lines 0 (one band a frame), raw: stripe-lines sent raw")
    print("every packet set and every JPEG-LS file was decoded back to the source frame exactly")
    print()
    misses = print_table(results)
    print()
    print("extra payload bytes of restart_lines 16 over one band a frame, by line position in the band")
    print_band_cost(results)
    print()
    for miss in misses:
        print(f"missed: {miss}")
    print(f"compression: {len(results)} frames measured at 2 restart settings, {2 * len(results) - len(misses)} met, "
          f"{len(misses)} missed")
    if packets_dir:
        print("color: not measured from captured packets")
        return 0
    return color_report(frames, work, model, args.jobs)


if __name__ == "__main__":
    sys.exit(main())
