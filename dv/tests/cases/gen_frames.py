#!/usr/bin/env python3
"""Test frames for the codec testbench and the reference model.

Each frame is written as NAME.pgm (binary PGM, two bytes a sample above 8 bits) and NAME.hex (a line "W H B",
then one pixel a line in hex, raster order). A color frame, whose name starts with color_, is written as one such
pair a component, NAME_c0 to NAME_c2, with green in component 0, red in 1 and blue in 2. Every frame comes from a
fixed seed, so a run is repeatable.
"""

import argparse
import pathlib
import sys

import numpy as np

FULL_WIDTH = 3840
FULL_HEIGHT = 64
DEPTHS = (8, 10, 12, 16)

# 5 x 7 glyphs, one string of five bits a row
FONT = {
    "0": ("01110", "10001", "10011", "10101", "11001", "10001", "01110"),
    "1": ("00100", "01100", "00100", "00100", "00100", "00100", "01110"),
    "2": ("01110", "10001", "00001", "00010", "00100", "01000", "11111"),
    "3": ("11110", "00001", "00001", "01110", "00001", "00001", "11110"),
    "4": ("00010", "00110", "01010", "10010", "11111", "00010", "00010"),
    "5": ("11111", "10000", "11110", "00001", "00001", "10001", "01110"),
    "6": ("00110", "01000", "10000", "11110", "10001", "10001", "01110"),
    "7": ("11111", "00001", "00010", "00100", "01000", "01000", "01000"),
    "8": ("01110", "10001", "10001", "01110", "10001", "10001", "01110"),
    "9": ("01110", "10001", "10001", "01111", "00001", "00010", "01100"),
    "A": ("01110", "10001", "10001", "11111", "10001", "10001", "10001"),
    "B": ("11110", "10001", "10001", "11110", "10001", "10001", "11110"),
    "C": ("01110", "10001", "10000", "10000", "10000", "10001", "01110"),
    "D": ("11110", "10001", "10001", "10001", "10001", "10001", "11110"),
    "E": ("11111", "10000", "10000", "11110", "10000", "10000", "11111"),
    "H": ("10001", "10001", "10001", "11111", "10001", "10001", "10001"),
    "I": ("01110", "00100", "00100", "00100", "00100", "00100", "01110"),
    "L": ("10000", "10000", "10000", "10000", "10000", "10000", "11111"),
    "M": ("10001", "11011", "10101", "10101", "10001", "10001", "10001"),
    "O": ("01110", "10001", "10001", "10001", "10001", "10001", "01110"),
    "P": ("11110", "10001", "10001", "11110", "10000", "10000", "10000"),
    "R": ("11110", "10001", "10001", "11110", "10100", "10010", "10001"),
    "S": ("01111", "10000", "10000", "01110", "00001", "00001", "11110"),
    "T": ("11111", "00100", "00100", "00100", "00100", "00100", "00100"),
    "V": ("10001", "10001", "10001", "10001", "10001", "01010", "00100"),
    "m": ("00000", "00000", "11010", "10101", "10101", "10101", "10101"),
    ":": ("00000", "01100", "01100", "00000", "01100", "01100", "00000"),
    ".": ("00000", "00000", "00000", "00000", "00000", "01100", "01100"),
    "-": ("00000", "00000", "00000", "11111", "00000", "00000", "00000"),
    "%": ("11001", "11010", "00010", "00100", "01000", "01011", "10011"),
    " ": ("00000",) * 7,
}
GLYPHS = {key: np.array([[c == "1" for c in row] for row in rows]) for key, rows in FONT.items()}


def draw_text(image, x, y, text, value, scale=1):
    for index, char in enumerate(text):
        glyph = np.kron(GLYPHS[char], np.ones((scale, scale), dtype=bool))
        left = x + index * 6 * scale
        height = min(glyph.shape[0], image.shape[0] - y)
        width = min(glyph.shape[1], image.shape[1] - left)
        if height <= 0 or width <= 0:
            continue
        region = image[y:y + height, left:left + width]
        region[glyph[:height, :width]] = value


def draw_line(image, x0, y0, x1, y1, value):
    steps = int(max(abs(x1 - x0), abs(y1 - y0))) + 1
    xs = np.rint(np.linspace(x0, x1, steps)).astype(int)
    ys = np.rint(np.linspace(y0, y1, steps)).astype(int)
    keep = (xs >= 0) & (xs < image.shape[1]) & (ys >= 0) & (ys < image.shape[0])
    image[ys[keep], xs[keep]] = value


def draw_circle(image, cx, cy, radius, value):
    angles = np.linspace(0, 2 * np.pi, int(8 * radius) + 8)
    xs = np.rint(cx + radius * np.cos(angles)).astype(int)
    ys = np.rint(cy + radius * np.sin(angles)).astype(int)
    keep = (xs >= 0) & (xs < image.shape[1]) & (ys >= 0) & (ys < image.shape[0])
    image[ys[keep], xs[keep]] = value


def overlay(width, height, bits, rng, background):
    """Annotation plane: text, scale bars, crosshairs and outlines."""
    maxval = (1 << bits) - 1
    if background == "black":
        image = np.zeros((height, width), dtype=np.int64)
    else:
        ramp = np.linspace(maxval // 8, maxval // 3, width)
        image = np.tile(np.rint(ramp).astype(np.int64), (height, 1))
    scale = 2 if height >= 32 else 1
    labels = ("HR 72", "SPO2 98%", "BP 120-80", "T 37.2", "LEAD II", "25 mm", "DEPTH 14", "MAP 93")
    pitch = max(6 * 10 * scale, width // 8)
    for index, left in enumerate(range(2, width - 6 * scale, pitch)):
        text = labels[index % len(labels)]
        room = (width - left) // (6 * scale)
        draw_text(image, left, 1, text[:max(room, 0)], maxval, scale)
    middle = height // 2
    for left in range(0, width, max(width // 6, 16)):
        draw_line(image, left + 2, middle, left + min(40, width // 8), middle, maxval)
        draw_line(image, left + 2, middle - 3, left + 2, middle + 3, maxval)
    for _ in range(max(2, width // 400)):
        cx = int(rng.integers(0, width))
        cy = int(rng.integers(0, height))
        radius = int(rng.integers(3, max(4, height // 3)))
        draw_circle(image, cx, cy, radius, maxval * 3 // 4)
        draw_line(image, cx - radius, cy, cx + radius, cy, maxval)
        draw_line(image, cx, cy - radius, cx, cy + radius, maxval)
    if height > 12:
        draw_line(image, 0, height - 2, width - 1, height - 2, maxval // 2)
        draw_line(image, 0, height - 8, width - 1, height - 12, maxval)
    return image


def flat(width, height, bits, value):
    return np.full((height, width), value, dtype=np.int64)


def ramp(width, height, bits, vertical):
    maxval = (1 << bits) - 1
    if vertical:
        column = np.rint(np.linspace(0, maxval, height)).astype(np.int64)
        return np.tile(column[:, None], (1, width))
    row = np.rint(np.linspace(0, maxval, width)).astype(np.int64)
    return np.tile(row, (height, 1))


def noise(width, height, bits, rng, amplitude):
    maxval = (1 << bits) - 1
    if amplitude is None:
        return rng.integers(0, maxval + 1, size=(height, width), dtype=np.int64)
    middle = maxval // 2
    values = middle + rng.normal(0.0, amplitude, size=(height, width))
    return np.clip(np.rint(values), 0, maxval).astype(np.int64)


def phantom(width, height, bits, rng):
    """Ellipses of soft tissue and bone over a noisy field, as in a fluoroscopy frame."""
    maxval = (1 << bits) - 1
    # one phantom every period columns, so a wide frame holds a row of them
    period = min(width, 2 * height)
    ys, xs = np.mgrid[0:height, 0:width].astype(np.float64)
    ys = (ys - height / 2) / (height / 2)
    xs = (xs % period - period / 2) / (period / 2)
    image = np.zeros((height, width))
    ellipses = (
        (0.0, 0.0, 0.92, 0.69 * 1.3, 0.0, 0.45),
        (0.0, -0.02, 0.87, 0.66 * 1.3, 0.0, -0.15),
        (0.22, 0.0, 0.31, 0.11 * 3, -18.0, -0.05),
        (-0.22, 0.0, 0.41, 0.16 * 3, 18.0, -0.05),
        (0.0, 0.35, 0.25, 0.21 * 2, 0.0, 0.08),
        (0.0, 0.1, 0.046, 0.046 * 4, 0.0, 0.10),
        (-0.08, -0.6, 0.046, 0.023 * 4, 0.0, 0.10),
        (0.06, -0.6, 0.023, 0.046 * 4, 0.0, 0.10),
    )
    for cx, cy, axis_x, axis_y, angle, gain in ellipses:
        theta = np.deg2rad(angle)
        u = (xs - cx) * np.cos(theta) + (ys - cy) * np.sin(theta)
        v = -(xs - cx) * np.sin(theta) + (ys - cy) * np.cos(theta)
        image[(u / axis_x) ** 2 + (v / axis_y) ** 2 <= 1.0] += gain
    image = image / max(image.max(), 1e-9)
    image = image * 0.8 * maxval + maxval * 0.05
    image += rng.normal(0.0, maxval / 400.0, size=image.shape)
    return np.clip(np.rint(image), 0, maxval).astype(np.int64)


def checkerboard(width, height, bits, cell, high):
    ys, xs = np.mgrid[0:height, 0:width]
    return np.where(((xs // cell) + (ys // cell)) % 2 == 0, 0, high).astype(np.int64)


def run_to_edge(width, height, bits, lanes, rng):
    """Rows whose run ends exactly at the stripe's last pixel, or one pixel before it."""
    maxval = (1 << bits) - 1
    stripe = width // lanes
    image = rng.integers(0, maxval + 1, size=(height, width), dtype=np.int64)
    for y in range(height):
        for s in range(lanes):
            left = s * stripe
            start = left + int(rng.integers(1, max(2, stripe - 2)))
            value = int(rng.integers(0, maxval + 1))
            image[y, start:left + stripe] = value
            if y % 3 == 1:
                # run interrupted on the last pixel of the stripe
                image[y, left + stripe - 1] = (value + maxval // 2) % (maxval + 1)
            elif y % 3 == 2:
                # the whole stripe-line is one run
                image[y, left:left + stripe] = value
    return image


def run_to_edge_smooth(width, height, bits, lanes, rng):
    """Rows of a ramp that end in a run of one value a stripe, so the lines are coded and run mode is reached."""
    maxval = (1 << bits) - 1
    stripe = width // lanes
    image = ramp(width, height, bits, False)
    for s in range(lanes):
        left = s * stripe
        value = int(rng.integers(0, maxval + 1))
        for y in range(height):
            start = left + int(rng.integers(1, max(2, stripe // 2)))
            image[y, start:left + stripe] = value
            if y % 3 == 1:
                # run interrupted on the last pixel of the stripe
                image[y, left + stripe - 1] = (value + maxval // 2) % (maxval + 1)
            elif y % 3 == 2:
                # the whole stripe-line is one run
                image[y, left:left + stripe] = value
    return image


def escape_limit(width, height, bits, rng):
    """Quiet texture that keeps k small, with sparse spikes whose codes need the escape."""
    maxval = (1 << bits) - 1
    image = maxval // 2 + rng.integers(-3, 4, size=(height, width))
    spikes = rng.random(size=(height, width)) < 0.02
    image[spikes] = np.where(rng.random(size=int(spikes.sum())) < 0.5, 0, maxval)
    return np.clip(image, 0, maxval).astype(np.int64)


def raw_then_coded(width, height, bits, rng):
    """Smooth lines with a noise line every few lines, so coded lines follow raw ones inside a band."""
    image = (ramp(width, height, bits, False) + ramp(width, height, bits, True)) // 2
    maxval = (1 << bits) - 1
    for y in range(2, height, 5):
        image[y] = rng.integers(0, maxval + 1, size=width)
    return image


def decode_loop_mix(width, height, bits, lanes, rng):
    """Stripe-lines that drive the decoder's loop to its corners at every NEAR, in bands of four lines.

    The first line of a band is texture whose amplitude, a power of two, differs from stripe to stripe and band
    to band, so k takes many values. The second and third lines lie near 0 and near MAXVAL with spikes to half
    scale, whose codes need the escape, and to the other end, whose reconstructions need the modulo wrap and
    the clamp. The fourth is a sawtooth that wraps past MAXVAL or values alternating between the two ends. A flat
    stretch on every line keeps most lines below their raw size.
    """
    maxval = (1 << bits) - 1
    half = (maxval + 1) // 2
    stripe = width // lanes
    image = np.zeros((height, width), dtype=np.int64)
    for y in range(height):
        band, step = divmod(y, 4)
        for s in range(lanes):
            spikes = rng.random(size=stripe)
            if step == 0:
                amplitude = 1 << ((4 * band + s) % bits)
                row = half + rng.integers(-amplitude, amplitude, size=stripe)
            elif step in (1, 2):
                low = rng.integers(0, 4, size=stripe)
                row = low if step == 1 else maxval - low
                row = np.where(spikes < 0.08, half + rng.integers(-2, 3, size=stripe), row)
                row = np.where(spikes > 0.92, maxval - row, row)
            elif s % 2 == 0:
                rise = int(rng.integers(1, 8)) * (maxval + 1) // 16 + int(rng.integers(0, 3))
                row = (int(rng.integers(0, maxval + 1)) + rise * np.arange(stripe)) % (maxval + 1)
            else:
                ends = rng.integers(0, 2, size=stripe)
                row = np.where(np.arange(stripe) % 2 == y % 2, maxval - ends, ends)
            flat = int(rng.integers(stripe // 4, stripe // 2))
            first = int(rng.integers(0, stripe - flat))
            row[first:first + flat] = row[first]
            image[y, s * stripe:(s + 1) * stripe] = np.clip(row, 0, maxval)
    return image


def decode_loop_k(width, height, bits, lanes, rng):
    """A ramp under noise of one amplitude a stripe, from one grey level to a quarter of full scale, and on the
    last stripe values that alternate by half scale. In one long band the contexts of each stripe settle from the
    k of their reset to the k of their noise, so k takes every value. Half of every line is flat, so the lines
    stay below their raw size.
    """
    maxval = (1 << bits) - 1
    stripe = width // lanes
    image = np.zeros((height, width), dtype=np.int64)
    for s in range(lanes):
        amplitude = 1 << (s * (bits - 2) // max(lanes - 2, 1))
        for y in range(height):
            if s == lanes - 1:
                row = maxval // 4 + ((np.arange(stripe) + y) % 2) * ((maxval + 1) // 2)
            else:
                row = maxval // 4 + 3 * (np.arange(stripe) + y) + rng.integers(-amplitude, amplitude + 1, size=stripe)
            row[stripe // 2:] = row[stripe // 2]
            image[y, s * stripe:(s + 1) * stripe] = np.clip(row, 0, maxval)
    return image


# colors by component: component 0 carries green, 1 red and 2 blue, as software places RGB for the transform
COLORS = {
    "white": (1.0, 1.0, 1.0), "yellow": (1.0, 1.0, 0.0), "cyan": (1.0, 0.0, 1.0), "magenta": (0.0, 1.0, 1.0),
    "red": (0.0, 1.0, 0.0), "green": (1.0, 0.0, 0.0), "blue": (0.0, 0.0, 1.0), "orange": (0.55, 1.0, 0.0),
}


def smooth_field(width, height, rng, slope):
    """Noise with a 1/f^slope power spectrum, scaled to [0, 1], as in natural scenes."""
    white = rng.normal(size=(height, width))
    fy = np.fft.fftfreq(height)[:, None]
    fx = np.fft.rfftfreq(width)[None, :]
    radius = np.sqrt(fx ** 2 + fy ** 2)
    radius[0, 0] = 1.0
    field = np.fft.irfft2(np.fft.rfft2(white) / radius ** (slope / 2), s=(height, width))
    field -= field.min()
    return field / max(field.max(), 1e-9)


def natural(width, height, bits, rng):
    """A scene-like background: luminance with a sky gradient, chroma that varies slowly, sensor noise."""
    maxval = (1 << bits) - 1
    sky = np.linspace(0.25, -0.1, height)[:, None]
    luminance = 0.2 + 0.55 * smooth_field(width, height, rng, 3.0) + sky
    red = luminance + 0.3 * (smooth_field(width, height, rng, 4.0) - 0.5) + 0.05
    blue = luminance + 0.3 * (smooth_field(width, height, rng, 4.0) - 0.5) + 0.4 * sky
    planes = np.stack([luminance, red, blue]) * maxval
    planes += rng.normal(0.0, maxval / 500.0, size=planes.shape)
    return np.clip(np.rint(planes), 0, maxval).astype(np.int64)


def color_overlay(width, height, bits, rng, background):
    """Colored text, scale bars, crosshairs and outlines over a scene or over black."""
    maxval = (1 << bits) - 1
    if background == "black":
        planes = np.zeros((3, height, width), dtype=np.int64)
    else:
        planes = natural(width, height, bits, rng)
    names = sorted(COLORS)

    def paint(color, draw, *args):
        for k in range(3):
            draw(planes[k], *args, int(round(COLORS[color][k] * maxval)))

    scale = 2 if height >= 32 else 1
    labels = ("HR 72", "SPO2 98%", "BP 120-80", "T 37.2", "LEAD II", "25 mm", "DEPTH 14", "MAP 93")
    pitch = max(6 * 10 * scale, width // 8)
    for index, left in enumerate(range(2, width - 6 * scale, pitch)):
        text = labels[index % len(labels)]
        room = (width - left) // (6 * scale)
        color = names[int(rng.integers(0, len(names)))]
        for k in range(3):
            draw_text(planes[k], left, 1, text[:max(room, 0)], int(round(COLORS[color][k] * maxval)), scale)
    middle = height // 2
    for left in range(0, width, max(width // 6, 16)):
        paint("yellow", draw_line, left + 2, middle, left + min(40, width // 8), middle)
        paint("yellow", draw_line, left + 2, middle - 3, left + 2, middle + 3)
    for _ in range(max(2, width // 400)):
        cx = int(rng.integers(0, width))
        cy = int(rng.integers(0, height))
        radius = int(rng.integers(3, max(4, height // 3)))
        paint(names[int(rng.integers(0, len(names)))], draw_circle, cx, cy, radius)
        paint("green", draw_line, cx - radius, cy, cx + radius, cy)
        paint("green", draw_line, cx, cy - radius, cx, cy + radius)
    if height > 12:
        paint("cyan", draw_line, 0, height - 2, width - 1, height - 2)
        paint("magenta", draw_line, 0, height - 8, width - 1, height - 12)
    return planes


def color_ramp(width, height, bits):
    """Green across, red down, blue across the other way."""
    maxval = (1 << bits) - 1
    across = ramp(width, height, bits, False)
    return np.stack([across, ramp(width, height, bits, True), maxval - across])


def color_flat(width, height, bits):
    maxval = (1 << bits) - 1
    return np.stack([flat(width, height, bits, value) for value in (maxval * 3 // 10, maxval * 7 // 10, maxval // 10)])


def color_noise(width, height, bits, rng, amplitude):
    """Independent full-range noise, or low noise shared in part by the components around an orange grey."""
    maxval = (1 << bits) - 1
    if amplitude is None:
        return rng.integers(0, maxval + 1, size=(3, height, width), dtype=np.int64)
    common = rng.normal(0.0, amplitude, size=(height, width))
    centre = np.array([0.45, 0.6, 0.35])[:, None, None] * maxval
    values = centre + common + rng.normal(0.0, amplitude / 2, size=(3, height, width))
    return np.clip(np.rint(values), 0, maxval).astype(np.int64)


def color_phantom(width, height, bits, rng):
    """A grayscale phantom tinted, so the three components follow one another."""
    maxval = (1 << bits) - 1
    base = phantom(width, height, bits, rng).astype(np.float64)
    tint = ((0.9, 0.02), (1.0, 0.06), (0.7, 0.0))
    planes = np.stack([gain * base + offset * maxval for gain, offset in tint])
    planes += rng.normal(0.0, maxval / 800.0, size=planes.shape)
    return np.clip(np.rint(planes), 0, maxval).astype(np.int64)


def color_checker(width, height, bits):
    """0 and half scale in component 0, the opposite phase in 1 and 2, so the differences alternate as well."""
    board = checkerboard(width, height, bits, 1, 1 << (bits - 1))
    return np.stack([board, (1 << (bits - 1)) - board, (1 << (bits - 1)) - board])


def color_clamp(width, height, bits, lanes, rng):
    """Blocks of component 0 at 0 under component 1 at MAXVAL and the reverse, with component 2 following
    component 1 and a little noise, so a prediction made on one block lands beyond the range on the next."""
    maxval = (1 << bits) - 1
    stripe = width // lanes
    planes = np.zeros((3, height, width), dtype=np.int64)
    for y in range(height):
        for s in range(lanes):
            x = s * stripe
            high = bool((y // 2 + s) % 2)
            while x < (s + 1) * stripe:
                length = int(rng.integers(1, max(2, stripe // 4)))
                end = min(x + length, (s + 1) * stripe)
                wobble = rng.integers(0, 3, size=end - x)
                planes[0, y, x:end] = maxval - wobble if high else wobble
                planes[1, y, x:end] = wobble if high else maxval - wobble
                planes[2, y, x:end] = planes[1, y, x:end] if y % 3 else maxval - planes[1, y, x:end]
                high = not high
                x = end
    return planes


def color_run_edge(width, height, bits, lanes, rng):
    """Component 2 equal to component 0 plus a constant from a random column to the stripe edge, so under the
    transform component 2 runs to the edge, or to one pixel before it. Components 0 and 1 are textured ramps."""
    maxval = (1 << bits) - 1
    stripe = width // lanes
    base = ramp(width, height, bits, False) // 2 + maxval // 8
    planes = np.stack([base + rng.integers(0, 9, size=(height, width)), maxval - base,
                       rng.integers(0, maxval // 2, size=(height, width))])
    for s in range(lanes):
        left = s * stripe
        offset = int(rng.integers(-maxval // 8, maxval // 8))
        for y in range(height):
            start = left + int(rng.integers(1, max(2, stripe // 2)))
            if y % 3 == 2:
                start = left
            planes[2, y, start:left + stripe] = planes[0, y, start:left + stripe] + offset
            if y % 3 == 1:
                # the run is interrupted on the stripe's last pixel
                planes[2, y, left + stripe - 1] = (planes[2, y, left + stripe - 1] + maxval // 3) % (maxval + 1)
    return np.clip(planes, 0, maxval)


def color_edges(width, height, bits, lanes, rng):
    """A scene with colored columns on the first two and last two pixels of every stripe, whose components
    differ strongly from one another, so the transform's edge rules decide the predictions there."""
    maxval = (1 << bits) - 1
    planes = natural(width, height, bits, rng)
    stripe = width // lanes
    names = sorted(COLORS)
    for s in range(lanes):
        for column in (0, 1, stripe - 2, stripe - 1):
            x = s * stripe + column
            for y in range(height):
                color = COLORS[names[int(rng.integers(0, len(names)))]]
                for k in range(3):
                    planes[k, y, x] = int(round(color[k] * maxval)) ^ int(rng.integers(0, 4))
    return np.clip(planes, 0, maxval)


def color_raw_one(width, height, bits, lanes, rng):
    """Smooth components with full-range noise in one component-line only, component 1 of the last line in
    stripe lanes // 2, which alone exceeds its raw size, since no line is coded against it."""
    maxval = (1 << bits) - 1
    planes = color_ramp(width, height, bits)
    stripe = width // lanes
    left = (lanes // 2) * stripe
    planes[1, height - 1, left:left + stripe] = rng.integers(0, maxval + 1, size=stripe)
    return planes


# color classes as builders of (rng, width, height, bits, lanes) returning three planes. They are kept apart
# from CLASSES, so that the grayscale random draws stay as they were
COLOR_CLASSES = {
    "color_overlay": lambda rng, w, h, b, n: color_overlay(w, h, b, rng, "scene"),
    "color_overlay_black": lambda rng, w, h, b, n: color_overlay(w, h, b, rng, "black"),
    "color_ramp": lambda rng, w, h, b, n: color_ramp(w, h, b),
    "color_flat": lambda rng, w, h, b, n: color_flat(w, h, b),
    "color_noise_full": lambda rng, w, h, b, n: color_noise(w, h, b, rng, None),
    "color_noise_low": lambda rng, w, h, b, n: color_noise(w, h, b, rng, 4.0 * (1 << (b - 8))),
    "color_phantom": lambda rng, w, h, b, n: color_phantom(w, h, b, rng),
    "color_checker": lambda rng, w, h, b, n: color_checker(w, h, b),
}
# directed color frames, whose content depends on the lane count
COLOR_DIRECTED = {
    "color_clamp": color_clamp,
    "color_runedge": color_run_edge,
    "color_edges": color_edges,
    "color_rawone": color_raw_one,
}


# every class as a builder of (rng, width, height, bits, lanes)
CLASSES = {
    "overlay_black": lambda rng, w, h, b, n: overlay(w, h, b, rng, "black"),
    "overlay_ramp": lambda rng, w, h, b, n: overlay(w, h, b, rng, "ramp"),
    "flat_zero": lambda rng, w, h, b, n: flat(w, h, b, 0),
    "flat_mid": lambda rng, w, h, b, n: flat(w, h, b, 1 << (b - 1)),
    "flat_max": lambda rng, w, h, b, n: flat(w, h, b, (1 << b) - 1),
    "ramp_h": lambda rng, w, h, b, n: ramp(w, h, b, False),
    "ramp_v": lambda rng, w, h, b, n: ramp(w, h, b, True),
    "noise_full": lambda rng, w, h, b, n: noise(w, h, b, rng, None),
    "noise_low": lambda rng, w, h, b, n: noise(w, h, b, rng, 4.0 * (1 << (b - 8))),
    "phantom": lambda rng, w, h, b, n: phantom(w, h, b, rng),
    # 0 and half scale: modulo reduction would turn 0 and MAXVAL into errors of one, and only half scale keeps
    # every line above its raw size
    "checker": lambda rng, w, h, b, n: checkerboard(w, h, b, 1, 1 << (b - 1)),
    "checker_full_scale": lambda rng, w, h, b, n: checkerboard(w, h, b, 1, (1 << b) - 1),
    "rawmix": lambda rng, w, h, b, n: raw_then_coded(w, h, b, rng),
    "checker8": lambda rng, w, h, b, n: checkerboard(w, h, b, 8, (1 << b) - 1),
    "runedge": lambda rng, w, h, b, n: run_to_edge(w, h, b, n, rng),
    "escape": lambda rng, w, h, b, n: escape_limit(w, h, b, rng),
}
DEPTH_CLASSES = [name for name in CLASSES if name not in ("runedge", "escape")]


def builder(kind, width, height, bits, lanes=8):
    return lambda rng: CLASSES[kind](rng, width, height, bits, lanes)


def catalogue():
    """Every frame as (name, width, height, bits, builder taking a generator)."""
    frames = []
    sizes = [(FULL_WIDTH, FULL_HEIGHT, "full"), (64, 16, "s64"), (32, 16, "s32"), (128, 16, "s128"),
             (960, 16, "s960")]
    for width, height, tag in sizes:
        for bits in DEPTHS:
            frames += [(f"{kind}_{tag}_b{bits}", width, height, bits, builder(kind, width, height, bits))
                       for kind in DEPTH_CLASSES]
        for lanes in (1, 2, 4, 8):
            if width % (8 * lanes) or width // lanes > 480:
                continue
            for bits in (8, 16):
                frames.append((f"runedge_{tag}_b{bits}_l{lanes}", width, height, bits,
                               builder("runedge", width, height, bits, lanes)))
        frames.append((f"escape_{tag}_b16", width, height, 16, builder("escape", width, height, 16)))
        if tag == "s128":
            # kept out of the classes, so that the random draws stay as they were
            frames += [(f"runedge_smooth_{tag}_b{bits}_l8", width, height, bits,
                        lambda rng, w=width, h=height, b=bits: run_to_edge_smooth(w, h, b, 8, rng)) for bits in (8, 16)]
    # the decoder loop's corners at 8 and 16 bits, kept out of the classes as well
    frames += [(f"loop_mix_s256_b{bits}", 256, 16, bits,
                lambda rng, b=bits: decode_loop_mix(256, 16, b, 8, rng)) for bits in (8, 16)]
    frames += [(f"loop_k_s256_b{bits}", 256, 16, bits,
                lambda rng, b=bits: decode_loop_k(256, 16, b, 8, rng)) for bits in (8, 16)]
    frames += [(f"loop_mix_tall_s256_b{bits}", 256, 48, bits,
                lambda rng, b=bits: decode_loop_mix(256, 48, b, 8, rng)) for bits in (8, 16)]
    return frames


def color_builder(kind, width, height, bits, lanes=8):
    if kind in COLOR_DIRECTED:
        return lambda rng: COLOR_DIRECTED[kind](width, height, bits, lanes, rng)
    return lambda rng: COLOR_CLASSES[kind](rng, width, height, bits, lanes)


def color_catalogue():
    """Every color frame as (name, width, height, bits, builder taking a generator and giving three planes)."""
    frames = []
    sizes = [(FULL_WIDTH, FULL_HEIGHT, "full"), (64, 16, "s64"), (32, 16, "s32"), (128, 16, "s128"),
             (960, 16, "s960")]
    for width, height, tag in sizes:
        for bits in DEPTHS:
            frames += [(f"{kind}_{tag}_b{bits}", width, height, bits, color_builder(kind, width, height, bits))
                       for kind in COLOR_CLASSES]
        for lanes in (1, 2, 4, 8):
            if width % (8 * lanes) or width // lanes > 480:
                continue
            for bits in (8, 16):
                frames += [(f"{kind}_{tag}_b{bits}_l{lanes}", width, height, bits,
                            color_builder(kind, width, height, bits, lanes)) for kind in COLOR_DIRECTED]
    return frames


def is_color(name):
    return name.startswith("color_")


def drawn_name(kind, width, height, bits, lanes):
    """Name of a frame of any size, whose seed follows from the name as in the catalogue."""
    return f"{kind}_{width}x{height}_b{bits}_l{lanes}"


def write_drawn(directory, kind, width, height, bits, lanes):
    name = drawn_name(kind, width, height, bits, lanes)
    directory = pathlib.Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    if kind in COLOR_CLASSES:
        planes = COLOR_CLASSES[kind](np.random.default_rng(seed_of(name)), width, height, bits, lanes)
        write_color_frame(directory, name, planes, bits)
        return name
    image = CLASSES[kind](np.random.default_rng(seed_of(name)), width, height, bits, lanes)
    write_frame(directory, name, image, bits)
    return name


def seed_of(name):
    """Fixed seed from the name, independent of the catalogue order."""
    value = 2166136261
    for char in name.encode():
        value = ((value ^ char) * 16777619) & 0xFFFFFFFF
    return value


def write_frame(directory, name, image, bits):
    height, width = image.shape
    maxval = (1 << bits) - 1
    assert image.min() >= 0 and image.max() <= maxval, name
    header = f"P5\n{width} {height}\n{maxval}\n".encode()
    if maxval > 255:
        body = image.astype(">u2").tobytes()
    else:
        body = image.astype(np.uint8).tobytes()
    (directory / f"{name}.pgm").write_bytes(header + body)
    digits = (bits + 3) // 4
    lines = [f"{width} {height} {bits}"]
    lines += [format(int(value), f"0{digits}x") for value in image.reshape(-1)]
    (directory / f"{name}.hex").write_text("\n".join(lines) + "\n")


def write_color_frame(directory, name, planes, bits):
    """A color frame as one grayscale frame a component, NAME_c0 to NAME_c2."""
    assert planes.shape[0] == 3, name
    for component in range(3):
        write_frame(directory, f"{name}_c{component}", planes[component], bits)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", help="output folder")
    parser.add_argument("--only", nargs="*", help="frame names to write (all when absent)")
    parser.add_argument("--list", action="store_true", help="print the frame names and stop")
    args = parser.parse_args()

    frames = catalogue() + color_catalogue()
    if args.list:
        for name, width, height, bits, _ in frames:
            print(f"{name} {width} {height} {bits}")
        return 0
    if not args.out:
        parser.error("--out is needed unless --list is given")
    wanted = set(args.only) if args.only else None
    known = {frame[0] for frame in frames}
    if wanted and not wanted <= known:
        print("unknown frames: " + " ".join(sorted(wanted - known)), file=sys.stderr)
        return 1
    directory = pathlib.Path(args.out)
    directory.mkdir(parents=True, exist_ok=True)
    for name, width, height, bits, build in frames:
        if wanted and name not in wanted:
            continue
        image = build(np.random.default_rng(seed_of(name)))
        if is_color(name):
            write_color_frame(directory, name, image, bits)
        else:
            write_frame(directory, name, image, bits)
    return 0


if __name__ == "__main__":
    sys.exit(main())
