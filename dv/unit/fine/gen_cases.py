#!/usr/bin/env python3
"""Writes fine estimator test pixels in the case file format of doc/fine.rst."""

import argparse
import math

import numpy as np

BUILDS = {
    "default": {"pixels": 128, "fine_bins": 128, "counter_bits": 12, "fine_bin_ticks": 1},
    "small": {"pixels": 32, "fine_bins": 64, "counter_bits": 10, "fine_bin_ticks": 4},
    "wide": {"pixels": 128, "fine_bins": 128, "counter_bits": 14, "fine_bin_ticks": 1},
}

WALK_ENTRIES = 64
TIME_MAX = 1 << 14
CAUSE_NONE, CAUSE_ECC, CAUSE_SEQUENCE, CAUSE_WATCHDOG = 0, 1, 3, 4


def pulse_shape(rng, bins, position, sigma=None):
    """Expected share of a pulse per bin, either Gaussian or a laser shape with a slow tail."""
    edges = np.arange(bins + 1, dtype=float)
    if sigma is not None or rng.random() < 0.5:
        if sigma is None:
            sigma = rng.uniform(0.5, 2.5)
        cdf = 0.5 * (1.0 + np.vectorize(math.erf)((edges - position) / (sigma * math.sqrt(2.0))))
    else:
        rise = rng.uniform(0.3, 1.0)
        tail = rng.uniform(0.8, 3.0)
        fine = np.linspace(-8.0 * rise, 12.0 * tail, 4000)
        weight = np.where(fine < 0.0, np.exp(-0.5 * (fine / rise) ** 2), np.exp(-fine / tail))
        cdf_fine = np.cumsum(weight)
        cdf_fine /= cdf_fine[-1]
        cdf = np.interp(edges - position, fine, cdf_fine, left=0.0, right=1.0)
    return np.diff(cdf)


class Generator:
    def __init__(self, build, rng):
        self.rng = rng
        self.bins = build["fine_bins"]
        self.bin_ticks = build["fine_bin_ticks"]
        self.pixels = build["pixels"]
        self.count_max = (1 << build["counter_bits"]) - 1
        self.fine_k = int(rng.integers(40, 97))
        self.fine_scale = int(rng.integers(2048, 6145))
        self.fine_span = int(rng.integers(2, 5))
        self.header = [build["counter_bits"], self.bins, self.fine_k, self.fine_scale,
                       self.fine_span]
        self.walk = [int(v) for v in rng.integers(-512, 513, WALK_ENTRIES)]

    def background(self, ambient_q8):
        return ambient_q8 * self.fine_scale / float(1 << 24)

    def window_counts(self, ambient_q8, targets, sigma=None):
        rate = np.full(self.bins, self.background(ambient_q8))
        for position, photons in targets:
            rate += photons * pulse_shape(self.rng, self.bins, position, sigma)
        counts = self.rng.poisson(rate)
        return np.minimum(counts, self.count_max)

    def random_ambient(self):
        if self.rng.random() < 0.05:
            return 0
        counts = math.exp(self.rng.uniform(math.log(0.5), math.log(1500.0)))
        return int(counts * 256)

    def random_base(self):
        return int(self.rng.integers(0, TIME_MAX - self.bins * self.bin_ticks + 1))

    def random_photons(self):
        return math.exp(self.rng.uniform(math.log(40.0), math.log(4000.0)))

    def line(self, pixel, ambient, cause, saturated, valid, base, offset, windows):
        values = [pixel, ambient, cause, saturated, valid[0], valid[1], base[0], base[1], offset]
        for window in windows:
            values.extend(int(v) for v in window)
        return " ".join(str(v) for v in values)

    def single_target(self, pixel):
        rng = self.rng
        ambient = self.random_ambient()
        cause = CAUSE_NONE
        if rng.random() < 0.01:
            cause = int(rng.choice([CAUSE_ECC, CAUSE_SEQUENCE, CAUSE_WATCHDOG]))
        saturated = int(rng.random() < 0.02)
        offset = int(rng.integers(-1024, 1025))
        base = [self.random_base(), self.random_base()]
        target_window = int(rng.integers(0, 2))
        valid = [0, 0]
        valid[target_window] = 1
        if rng.random() < 0.6:
            valid[1 - target_window] = 1
        if rng.random() < 0.01:
            valid = [0, 0]
        windows = []
        for window in range(2):
            if not valid[window]:
                windows.append(np.zeros(self.bins, dtype=int))
            elif window == target_window:
                position = rng.uniform(0.0, float(self.bins))
                windows.append(self.window_counts(ambient, [(position, self.random_photons())]))
            else:
                windows.append(self.window_counts(ambient, []))
        return self.line(pixel, ambient, cause, saturated, valid, base, offset, windows)

    def directed(self, pixel):
        """Pixels 0 to 8 each hold one corner case, the rest are ordinary single targets."""
        span = self.fine_span
        centre = self.bins / 2.0
        ambient = 64 * 256
        strong = 3000.0
        empty = np.zeros(self.bins, dtype=int)
        base = [1000, 5000]
        if pixel == 0:
            # two targets in one coarse bin, closer than twice the span: one merged return
            apart = max(span + 1, round(1.5 * span))
            targets = [(centre + 0.5, strong), (centre + 0.5 + apart, strong * 0.6)]
            windows = [self.window_counts(ambient, targets, sigma=0.7), empty]
            return self.line(pixel, ambient, 0, 0, [1, 0], base, 0, windows)
        if pixel == 1:
            # two targets in one coarse bin, farther than twice the span: two returns
            targets = [(centre - 2.0 * span, strong), (centre + 2.0 * span + 1.0, strong * 0.6)]
            windows = [self.window_counts(ambient, targets, sigma=0.7), empty]
            return self.line(pixel, ambient, 0, 0, [1, 0], base, 0, windows)
        if pixel == 2:
            # retroreflector: the peak bin saturates
            windows = [self.window_counts(ambient, [(centre, 40.0 * self.count_max)]), empty]
            return self.line(pixel, ambient, 0, 0, [1, 0], base, 0, windows)
        if pixel == 3:
            # the testbench sets the error flag on one of this pixel's words
            windows = [self.window_counts(ambient, [(centre, strong)]), empty]
            return self.line(pixel, ambient, 0, 0, [1, 0], base, 0, windows)
        if pixel == 4:
            return self.line(pixel, ambient, 0, 0, [0, 0], base, 0, [empty, empty])
        if pixel == 5:
            windows = [self.window_counts(ambient, [(0.3, strong)]), empty]
            return self.line(pixel, ambient, 0, 0, [1, 0], base, 0, windows)
        if pixel == 6:
            windows = [empty, self.window_counts(ambient, [(self.bins - 0.4, strong)])]
            return self.line(pixel, ambient, 0, 0, [0, 1], base, 0, windows)
        if pixel == 7:
            windows = [self.window_counts(ambient, [(centre, strong)]), empty]
            return self.line(pixel, ambient, CAUSE_SEQUENCE, 0, [1, 0], base, 0, windows)
        if pixel == 8:
            windows = [self.window_counts(ambient, [(centre, strong * 0.5)]),
                       self.window_counts(ambient, [(centre, strong)])]
            return self.line(pixel, ambient, 0, 0, [1, 1], base, 0, windows)
        return self.single_target(pixel)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), default="default")
    parser.add_argument("--count", type=int, default=10000)
    parser.add_argument("--seed-file", required=True)
    parser.add_argument("--seed-offset", type=int, default=0)
    parser.add_argument("--directed", action="store_true")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.seed_file) as handle:
        seed = int(handle.read().split()[0]) + args.seed_offset
    rng = np.random.default_rng(seed)
    build = BUILDS[args.build]
    generator = Generator(build, rng)

    # Whole frames only, so the count is rounded up to a multiple of the pixel count
    pixels = build["pixels"]
    count = pixels if args.directed else -(-args.count // pixels) * pixels
    with open(args.out, "w") as out:
        header = generator.header + generator.walk + [generator.bin_ticks]
        out.write(" ".join(str(v) for v in header) + "\n")
        for index in range(count):
            pixel = index % pixels
            if args.directed:
                out.write(generator.directed(pixel) + "\n")
            else:
                out.write(generator.single_target(pixel) + "\n")


if __name__ == "__main__":
    main()
