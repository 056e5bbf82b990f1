#!/usr/bin/env python3
"""Double-precision model of the fine estimator, as the Fine estimator document specifies."""

import argparse
import sys

import numpy as np

MM_PER_TICK = 18.73702863
RANGE_MAX_MM = float((1 << 19) - 1)
INTENSITY_MAX = 8191
CONFIDENCE_MAX = 63
WALK_ENTRIES = 64
SPAN_MIN, SPAN_MAX = 1, 8
Q8 = 256.0
BACKGROUND_SCALE = float(1 << 24)
CAUSE_NONE = 0
PIXEL_FIELDS = 9


def log_index(value):
    """Quarter-octave log index L of a non-negative integer."""
    value = int(value)
    if value <= 0:
        return 0
    lead = value.bit_length() - 1
    return 4 * lead + (((4 * value) >> lead) & 3)


def span_of(params):
    return min(max(int(params["fine_span"]), SPAN_MIN), SPAN_MAX)


def background_of(params, ambient_q8):
    """Real background per fine bin in counts, A/256 * S/65536."""
    return ambient_q8 * params["fine_scale"] / BACKGROUND_SCALE


def significant_bins(counts, background, k):
    excess = counts - background
    return (excess > 0.0) & (excess * excess > k * k * background)


def bin_ticks_of(params):
    """Fine bin width in ticks, 1 unless the parameters name another."""
    return int(params.get("fine_bin_ticks", 1))


def centroid_return(counts, peak, span, base, bin_ticks, background, walk, offset, merged,
                    window):
    bins = len(counts)
    low = max(peak - span, 0)
    high = min(peak + span, bins - 1)
    net = np.maximum(counts[low:high + 1] - background, 0.0)
    signal = float(net.sum())
    moment = float((np.arange(high - low + 1) * net).sum())
    # A bin of several ticks stands for its middle, (bin_ticks - 1) / 2 ticks above its first
    # tick, and every tick for its own centre half a tick above its count
    position = base + (low + moment / signal) * bin_ticks + (bin_ticks - 1) / 2.0 + 0.5

    # Walk index and confidence from the floored intensity, as in the block
    intensity_floor = min(int(np.floor(signal)), INTENSITY_MAX)
    walk_index = min(log_index(intensity_floor), WALK_ENTRIES - 1)
    corrected = position + (walk[walk_index] + offset) / Q8
    range_mm = min(max(corrected, 0.0) * MM_PER_TICK, RANGE_MAX_MM)

    under = int(np.floor(background * (high - low + 1)))
    confidence = 2 * log_index(intensity_floor) - log_index(intensity_floor + under)
    confidence = min(max(confidence, 0), CONFIDENCE_MAX)

    return {
        "merged": bool(merged),
        "range_mm": float(range_mm),
        "intensity": min(signal, float(INTENSITY_MAX)),
        "confidence": int(confidence),
        "signal": signal,
        "window": window,
        "peak": peak,
    }


def window_returns(params, counts, base, background, offset, window):
    """Returns of one valid window: none, one (merged or not) or two."""
    span = span_of(params)
    bin_ticks = bin_ticks_of(params)
    k = params["fine_k"] / 16.0
    walk = params["walk"]
    significant = significant_bins(counts, background, k)

    first = int(np.argmax(counts))
    if not significant[first]:
        return []

    bins = len(counts)
    rising = np.ones(bins, dtype=bool)
    rising[1:] = counts[1:] >= counts[:-1]
    falling = np.ones(bins, dtype=bool)
    falling[:-1] = counts[:-1] >= counts[1:]
    index = np.arange(bins)
    candidate = (np.abs(index - first) > span) & rising & falling & significant

    if not candidate.any():
        return [centroid_return(counts, first, span, base, bin_ticks, background, walk, offset,
                                False, window)]
    second = int(index[candidate][np.argmax(counts[candidate])])
    if abs(second - first) <= 2 * span:
        return [centroid_return(counts, first, span, base, bin_ticks, background, walk, offset,
                                True, window)]
    return [centroid_return(counts, peak, span, base, bin_ticks, background, walk, offset, False,
                            window)
            for peak in (first, second)]


def estimate_pixel(params, pixel_line):
    """Returns of one case-file pixel line in record order, at most two."""
    bins = int(params["fine_bins"])
    if len(pixel_line) != PIXEL_FIELDS + 2 * bins:
        raise ValueError(f"pixel line has {len(pixel_line)} fields, expected "
                         f"{PIXEL_FIELDS + 2 * bins}")
    if len(params["walk"]) != WALK_ENTRIES:
        raise ValueError(f"walk table has {len(params['walk'])} entries")
    _pixel, ambient_q8, cause, _saturated, valid0, valid1, base0, base1, offset = \
        pixel_line[:PIXEL_FIELDS]
    if cause != CAUSE_NONE:
        return []

    count_mask = (1 << int(params["counter_bits"])) - 1
    counts = np.array(pixel_line[PIXEL_FIELDS:], dtype=np.int64) & count_mask
    counts = counts.astype(float)
    background = background_of(params, ambient_q8)

    found = []
    for window, (valid, base) in enumerate(((valid0, base0), (valid1, base1))):
        if valid:
            found += window_returns(params, counts[window * bins:(window + 1) * bins], base,
                                    background, offset, window)
    found.sort(key=lambda ret: (-ret["signal"], ret["window"], ret["peak"]))
    return found[:2]


def estimate_frame(params, pixel_lines):
    """Returns of every pixel line of a frame (or any list of lines), in line order."""
    return [estimate_pixel(params, line) for line in pixel_lines]


def read_case_file(path):
    """Parameters and pixel lines of a case file; a leading 'P' and 'R' lines are allowed."""
    params = None
    lines = []
    with open(path) as handle:
        for text in handle:
            fields = text.split()
            if not fields or fields[0] == "R":
                continue
            if fields[0] == "P":
                fields = fields[1:]
            values = [int(v) for v in fields]
            if params is None:
                params = {
                    "counter_bits": values[0],
                    "fine_bins": values[1],
                    "fine_k": values[2],
                    "fine_scale": values[3],
                    "fine_span": values[4],
                    "walk": values[5:5 + WALK_ENTRIES],
                }
                if len(values) > 5 + WALK_ENTRIES:
                    params["fine_bin_ticks"] = values[5 + WALK_ENTRIES]
            else:
                lines.append(values)
    if params is None:
        raise ValueError(f"{path}: no parameter line")
    return params, lines


def main():
    parser = argparse.ArgumentParser(description="Prints the model's returns of a case file")
    parser.add_argument("cases")
    args = parser.parse_args()
    params, lines = read_case_file(args.cases)
    for line, returns in zip(lines, estimate_frame(params, lines)):
        text = " ".join(f"[{'M' if r['merged'] else '-'} {r['range_mm']:.3f} mm "
                        f"I {r['intensity']:.2f} C {r['confidence']}]" for r in returns)
        print(f"pixel {line[0]}: {text or 'none'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
