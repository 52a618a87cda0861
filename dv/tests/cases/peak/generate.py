#!/usr/bin/env python3
"""Writes the peak test frames of this folder: RGB frames whose chroma drives one deep HH
coefficient to the largest magnitude the reversible path can reach (15 of the 16 planes
that Mb allows at 12 bits with RCT), beside flat areas whose blocks are all zero."""

import argparse
import pathlib

import numpy as np

# name, width, height, bits, (level, band) of the driven coefficient, its position in the frame
FRAMES = [
    ("peak_256x128_rgb12", 256, 128, 12, (5, "HH"), (176, 64)),
    ("peak_97x65_rgb12", 97, 65, 12, (4, "HH"), (48, 32)),
]


def lift_53(signal):
    """One level of the linear 5/3 analysis along axis 0, symmetric extension."""
    n = signal.shape[0]
    x = np.concatenate([signal, signal[-2:-n - 1:-1] if n > 1 else signal])
    odd = x[1:n:2]
    even = x[0:n + 1:2]
    detail = odd - 0.5 * (even[: odd.shape[0]] + even[1 : odd.shape[0] + 1])
    padded = np.concatenate([detail[:1], detail, detail[-1:]]) if detail.shape[0] else np.zeros((1,) + signal.shape[1:])
    low = x[0:n:2] + 0.25 * (padded[: (n + 1) // 2] + padded[1 : (n + 1) // 2 + 1])
    return low, detail


def response(length, level, high, index):
    """Weights of input samples on coefficient index of the level's low or high band."""
    weights = np.eye(length)
    for step in range(level):
        low, detail = lift_53(weights)
        weights = detail if (step == level - 1 and high) else low
    return weights[index]


def frame(width, height, bits, level, band, centre):
    maxval = (1 << bits) - 1
    x_high = band in ("HL", "HH")
    y_high = band in ("LH", "HH")
    cx, cy = centre
    wx = response(width, level, x_high, cx >> level)
    wy = response(height, level, y_high, cy >> level)
    sign = np.sign(np.outer(wy, wx))

    # chroma +max where the weight is positive, -max where negative, flat mid grey elsewhere
    mid = 1 << (bits - 1)
    red = np.full((height, width), mid, dtype=np.int64)
    green = red.copy()
    blue = red.copy()
    positive = sign > 0
    negative = sign < 0
    red[positive] = maxval
    blue[positive] = maxval
    green[positive] = 0
    red[negative] = 0
    blue[negative] = 0
    green[negative] = maxval
    return [red, green, blue]


def write_pgm(path, plane, bits):
    maxval = (1 << bits) - 1
    height, width = plane.shape
    with open(path, "wb") as out:
        out.write(f"P5\n{width} {height}\n{maxval}\n".encode())
        out.write(plane.astype(">u2").tobytes())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(pathlib.Path(__file__).resolve().parent))
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    lines = ["# frames.txt, written by generate.py of this folder",
             "# name width height components format bits source"]
    for name, width, height, bits, (level, band), centre in FRAMES:
        planes = frame(width, height, bits, level, band, centre)
        for c, plane in enumerate(planes):
            write_pgm(out / f"{name}_c{c}.pgm", plane, bits)
        lines.append(f"{name} {width} {height} 3 444 {bits} RGB; chroma at +-(2^B-1) by the sign of the 5/3 weights "
                     f"of the level-{level} {band} coefficient at ({centre[0]}, {centre[1]}), mid grey elsewhere")
    (out / "frames.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
