#!/usr/bin/env python3
"""Double-precision 9/7 lifting DWT of a tile-component (the coefficient-accuracy reference)."""

import argparse
import pathlib
import sys

import numpy as np

ALPHA = -1.586134342059924
BETA = -0.052980118572961
GAMMA = 0.882911075530934
DELTA = 0.443506852043971
K = 1.230174104914001

# The four lifting steps reach four samples beyond each end.
MARGIN = 4

BANDS = ("LL", "HL", "LH", "HH")
FRAMES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "frames"


def ceil_div(a, b):
    return -((-a) // b)


def reflect(positions, count):
    period = 2 * (count - 1)
    k = np.mod(positions, period)
    return np.where(k >= count, period - k, k)


def lift(signal, start, steps):
    """Run lifting steps over the last axis of an extended signal.

    signal covers coordinates [start - MARGIN, start + count + MARGIN). Each step is
    (parity, coefficient, reach): samples of that parity within reach of the signal
    take coefficient times the sum of their two neighbours.
    """
    count = signal.shape[-1] - 2 * MARGIN
    coordinates = np.arange(start - MARGIN, start + count + MARGIN)
    for parity, coefficient, reach in steps:
        lo = start - reach
        hi = start + count + reach
        targets = np.nonzero((coordinates % 2 == parity) & (coordinates >= lo) & (coordinates < hi))[0]
        signal[..., targets] += coefficient * (signal[..., targets - 1] + signal[..., targets + 1])
    return signal


def forward_1d(values, start):
    """9/7 analysis along the last axis; the result stays interleaved."""
    count = values.shape[-1]
    if count == 0:
        return values.copy()
    if count == 1:
        return values * (2.0 if start % 2 else 1.0)

    extended = values[..., reflect(np.arange(-MARGIN, count + MARGIN), count)].astype(np.float64)
    lift(extended, start, [(1, ALPHA, 3), (0, BETA, 2), (1, GAMMA, 1), (0, DELTA, 0)])
    result = extended[..., MARGIN:MARGIN + count]
    odd = (np.arange(start, start + count) % 2) == 1
    result[..., odd] *= K
    result[..., ~odd] /= K
    return result


def inverse_1d(values, start):
    count = values.shape[-1]
    if count == 0:
        return values.copy()
    if count == 1:
        return values / (2.0 if start % 2 else 1.0)

    scaled = values.astype(np.float64).copy()
    odd = (np.arange(start, start + count) % 2) == 1
    scaled[..., odd] /= K
    scaled[..., ~odd] *= K
    extended = scaled[..., reflect(np.arange(-MARGIN, count + MARGIN), count)]
    lift(extended, start, [(0, -DELTA, 3), (1, -GAMMA, 2), (0, -BETA, 1), (1, -ALPHA, 0)])
    return extended[..., MARGIN:MARGIN + count]


def band_area(area, band):
    x0, y0, x1, y1 = area
    xob = 1 if band in ("HL", "HH") else 0
    yob = 1 if band in ("LH", "HH") else 0
    return (ceil_div(x0 - xob, 2), ceil_div(y0 - yob, 2), ceil_div(x1 - xob, 2), ceil_div(y1 - yob, 2))


def forward_2d(samples, area, levels):
    """Subbands in geometric order: (resolution, band, level, area, values)."""
    current = samples.astype(np.float64)
    details = []
    for level in range(1, levels + 1):
        x0, y0, x1, y1 = area
        if current.size:
            # columns, then rows
            current = forward_1d(current.T, y0).T
            current = forward_1d(current, x0)
        odd_x, odd_y = x0 % 2, y0 % 2
        parts = {
            "LL": current[odd_y::2, odd_x::2],
            "HL": current[odd_y::2, 1 - odd_x::2],
            "LH": current[1 - odd_y::2, odd_x::2],
            "HH": current[1 - odd_y::2, 1 - odd_x::2],
        }
        resolution = levels - level + 1
        details.append([(resolution, band, level, band_area(area, band), parts[band]) for band in BANDS[1:]])
        area = band_area(area, "LL")
        current = parts["LL"]
    result = [(0, "LL", levels, area, current)]
    for level_bands in reversed(details):
        result.extend(level_bands)
    return result


def inverse_2d(subbands, area, levels):
    current = subbands[0][4]
    for level in range(levels, 0, -1):
        scale = 1 << (level - 1)
        level_area = tuple(ceil_div(v, scale) for v in area)
        x0, y0, x1, y1 = level_area
        first = 1 + 3 * (levels - level)
        parts = {"LL": current, "HL": subbands[first][4], "LH": subbands[first + 1][4], "HH": subbands[first + 2][4]}
        merged = np.zeros((y1 - y0, x1 - x0))
        odd_x, odd_y = x0 % 2, y0 % 2
        merged[odd_y::2, odd_x::2] = parts["LL"]
        merged[odd_y::2, 1 - odd_x::2] = parts["HL"]
        merged[1 - odd_y::2, odd_x::2] = parts["LH"]
        merged[1 - odd_y::2, 1 - odd_x::2] = parts["HH"]
        if merged.size:
            merged = inverse_1d(merged, x0)
            merged = inverse_1d(merged.T, y0).T
        current = merged
    return current


# ICT with the standard's real matrix
def forward_ict(red, green, blue):
    return (0.299 * red + 0.587 * green + 0.114 * blue,
            -0.16875 * red - 0.33126 * green + 0.5 * blue,
            0.5 * red - 0.41869 * green - 0.08131 * blue)


def read_pgm(path):
    data = pathlib.Path(path).read_bytes()
    fields = []
    position = 0
    while len(fields) < 4:
        while data[position:position + 1].isspace():
            position += 1
        if data[position:position + 1] == b"#":
            position = data.index(b"\n", position) + 1
            continue
        end = position
        while not data[end:end + 1].isspace():
            end += 1
        fields.append(data[position:end])
        position = end
    if fields[0] != b"P5":
        sys.exit(f"{path}: not a binary PGM")
    width, height, maxval = int(fields[1]), int(fields[2]), int(fields[3])
    raw = data[position + 1:]
    dtype = np.uint8 if maxval < 256 else np.dtype(">u2")
    plane = np.frombuffer(raw, dtype=dtype, count=width * height).reshape(height, width).astype(np.int64)
    return plane, maxval.bit_length()


def write_subbands(path, subbands, header):
    with open(path, "w", encoding="ascii") as out:
        out.write(f"# {header}\n")
        out.write("# subband resolution band level x0 y0 x1 y1, then one line of values per row\n")
        for resolution, band, level, (x0, y0, x1, y1), values in subbands:
            out.write(f"subband {resolution} {band} {level} {x0} {y0} {x1} {y1}\n")
            for row in values:
                out.write(" ".join(f"{value:.17g}" for value in row) + "\n")


def batch(source, destination):
    """Transforms every tile-component of a batch file.

    Each entry is a line "tile name x0 y0 x1 y1 levels" followed by one line of
    integer samples per row. The answer gives "tile name" and its subbands for
    each entry, in the format of write_subbands.
    """
    lines = pathlib.Path(source).read_text(encoding="ascii").splitlines()
    position = 0
    with open(destination, "w", encoding="ascii") as out:
        while position < len(lines):
            words = lines[position].split()
            position += 1
            if not words:
                continue
            if words[0] != "tile" or len(words) != 7:
                sys.exit(f"{source}:{position}: expected a tile line")
            name = words[1]
            x0, y0, x1, y1, levels = (int(v) for v in words[2:])
            rows = [[float(v) for v in lines[position + y].split()] for y in range(y1 - y0)]
            position += y1 - y0
            samples = np.array(rows, dtype=np.float64).reshape(y1 - y0, x1 - x0)
            out.write(f"tile {name}\n")
            for resolution, band, level, (bx0, by0, bx1, by1), values in forward_2d(samples, (x0, y0, x1, y1), levels):
                out.write(f"subband {resolution} {band} {level} {bx0} {by0} {bx1} {by1}\n")
                for row in values:
                    out.write(" ".join(f"{value:.17g}" for value in row) + "\n")


def selftest(seed):
    rng = np.random.default_rng(seed)
    worst = 0.0
    for trial in range(400):
        width, height = rng.integers(1, 70, size=2)
        x0, y0 = rng.integers(0, 1024, size=2)
        levels = int(trial % 6)
        area = (int(x0), int(y0), int(x0 + width), int(y0 + height))
        samples = rng.uniform(-2048, 2048, size=(height, width))
        subbands = forward_2d(samples, area, levels)
        total = sum(values.size for *_, values in subbands)
        if total != samples.size:
            return f"subband sizes for {area}"
        for _, band, _, band_rect, values in subbands:
            if values.shape != (band_rect[3] - band_rect[1], band_rect[2] - band_rect[0]):
                return f"{band} shape for {area}"
        worst = max(worst, float(np.max(np.abs(inverse_2d(subbands, area, levels) - samples))))
    if worst > 1e-9:
        return f"reconstruction error {worst}"

    # lowpass DC gain 1, highpass Nyquist gain 2
    flat = forward_1d(np.full(32, 100.0), 0)
    alternating = forward_1d(np.array([100.0 if i % 2 == 0 else -100.0 for i in range(32)]), 0)
    if not (np.allclose(flat[0::2], 100.0) and np.allclose(flat[1::2], 0.0, atol=1e-9)):
        return "DC response"
    if not (np.allclose(alternating[0::2], 0.0, atol=1e-9) and np.allclose(alternating[1::2][1:-1], -200.0)):
        return "Nyquist response"
    if forward_1d(np.array([3.0]), 5)[0] != 6.0 or forward_1d(np.array([3.0]), 4)[0] != 3.0:
        return "one-sample signals"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    source = parser.add_mutually_exclusive_group()
    source.add_argument("--frame", help="frame name from frames.txt")
    source.add_argument("--pgm", help="one plane as a PGM file")
    parser.add_argument("--frames", type=pathlib.Path, default=FRAMES, help="frame folder")
    parser.add_argument("--component", type=int, default=0)
    parser.add_argument("--origin", default="0,0", help="component coordinates of the plane's first sample")
    parser.add_argument("--tile", help="x0,y0,x1,y1 in component coordinates (default: the whole plane)")
    parser.add_argument("--levels", type=int, default=5)
    parser.add_argument("--ict", action="store_true", help="apply the ICT to a three-component 4:4:4 frame")
    parser.add_argument("--no-shift", action="store_true", help="skip the DC level shift")
    parser.add_argument("--out", type=pathlib.Path, help="subband file to write")
    parser.add_argument("--selftest", type=int, metavar="SEED", help="run the self-checks and exit")
    parser.add_argument("--batch", type=pathlib.Path, help="tile-components to transform, answered in --out")
    args = parser.parse_args()

    if args.batch is not None:
        if not args.out:
            parser.error("--batch needs --out")
        batch(args.batch, args.out)
        return

    if args.selftest is not None:
        problem = selftest(args.selftest)
        print(f"FAIL dwt97 seed={args.selftest}: {problem}" if problem else f"PASS dwt97 seed={args.selftest}")
        sys.exit(1 if problem else 0)
    if not (args.frame or args.pgm) or not args.out:
        parser.error("give --frame or --pgm, and --out")
    if not 0 <= args.levels <= 5:
        parser.error("levels must be 0 to 5")

    if args.pgm:
        planes = [read_pgm(args.pgm)]
        component = 0
    else:
        planes = [read_pgm(args.frames / f"{args.frame}_c{c}.pgm") for c in range(3)] \
            if (args.frames / f"{args.frame}_c1.pgm").exists() else [read_pgm(args.frames / f"{args.frame}_c0.pgm")]
        component = args.component

    shifted = [plane - (0 if args.no_shift else 1 << (bits - 1)) for plane, bits in planes]
    values = shifted[component].astype(np.float64)
    if args.ict:
        if len(shifted) != 3 or any(p.shape != shifted[0].shape for p in shifted):
            sys.exit("the ICT needs three 4:4:4 components")
        values = forward_ict(*(p.astype(np.float64) for p in shifted))[component]

    origin_x, origin_y = (int(v) for v in args.origin.split(","))
    height, width = values.shape
    tile = tuple(int(v) for v in args.tile.split(",")) if args.tile else \
        (origin_x, origin_y, origin_x + width, origin_y + height)
    x0, y0, x1, y1 = tile
    if not (origin_x <= x0 < x1 <= origin_x + width and origin_y <= y0 < y1 <= origin_y + height):
        sys.exit(f"tile {tile} is outside the plane")
    samples = values[y0 - origin_y:y1 - origin_y, x0 - origin_x:x1 - origin_x]

    subbands = forward_2d(samples, tile, args.levels)
    source = args.frame or args.pgm
    write_subbands(args.out, subbands, f"dwt97 {source} component {component} tile {x0},{y0},{x1},{y1} "
                                       f"levels {args.levels}{' ict' if args.ict else ''}")


if __name__ == "__main__":
    main()
