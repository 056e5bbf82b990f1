#!/usr/bin/env python3
"""Compares full-block records against the double-precision fine estimator model."""
import argparse
import importlib.util
import math
import pathlib
import sys

RANGE_LIMIT_MM = 2.0


def load_model(root):
    path = root / "dv" / "model" / "bmb_fine_model.py"
    spec = importlib.util.spec_from_file_location("bmb_fine_model", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def read_cases(path):
    params = None
    pairs = []
    pixel_line = None
    for line in pathlib.Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "P":
            values = [int(x) for x in fields[1:]]
            params = {
                "counter_bits": values[0],
                "fine_bins": values[1],
                "fine_k": values[2],
                "fine_scale": values[3],
                "fine_span": values[4],
                "walk": values[5:69],
            }
            # The top-level tests add the fine bin width in ticks after the walk table
            if len(values) > 69:
                params["fine_bin_ticks"] = values[69]
        elif fields[0] == "R":
            if pixel_line is None:
                raise ValueError("record line without a pixel line")
            pairs.append((pixel_line, [int(x) for x in fields[1:]]))
            pixel_line = None
        else:
            pixel_line = [int(x) for x in fields]
    if params is None or len(params["walk"]) != 64:
        raise ValueError("missing or short parameter line")
    return params, pairs


def returns_of(record):
    found = []
    for offset in (6, 11):
        valid, merged, range_mm, intensity, confidence = record[offset:offset + 5]
        if valid:
            found.append({"merged": bool(merged), "range_mm": range_mm,
                          "intensity": intensity, "confidence": confidence})
    return found


def mismatch_field(model_returns, hw_returns):
    """Name of the first field that differs, or None."""
    if len(model_returns) != len(hw_returns):
        return "returns"
    for model, hw in zip(model_returns, hw_returns):
        if model["merged"] != hw["merged"]:
            return "merged"
        if model["confidence"] != hw["confidence"]:
            return "confidence"
        if abs(model["intensity"] - hw["intensity"]) > 1.0:
            return "intensity"
        if abs(model["range_mm"] - hw["range_mm"]) > RANGE_LIMIT_MM:
            return "range"
    return None


def walk_index(model, intensity):
    return min(model.log_index(min(int(math.floor(intensity)), 8191)), model.WALK_ENTRIES - 1)


def decisions_agree(model, model_returns, hw_returns):
    """Every field but the range matches, and so does the walk index taken from the intensity."""
    if len(model_returns) != len(hw_returns):
        return False
    for expected, hw in zip(model_returns, hw_returns):
        if expected["merged"] != hw["merged"] or expected["confidence"] != hw["confidence"]:
            return False
        if abs(expected["intensity"] - hw["intensity"]) > 1.0:
            return False
        if walk_index(model, expected["intensity"]) != walk_index(model, hw["intensity"]):
            return False
    return True


def range_error(model_returns, hw_returns):
    return max([abs(m["range_mm"] - h["range_mm"]) for m, h in zip(model_returns, hw_returns)],
               default=0.0)


def matches(model_returns, hw_returns):
    if mismatch_field(model_returns, hw_returns) is not None:
        return None
    return max([abs(m["range_mm"] - h["range_mm"]) for m, h in zip(model_returns, hw_returns)],
               default=0.0)


def by_range(returns):
    """Returns in range order: equal intensities may come in either order."""
    return sorted(returns, key=lambda r: r["range_mm"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("cases")
    parser.add_argument("--root", default=str(pathlib.Path(__file__).resolve().parents[2]))
    parser.add_argument("--min-pixels", type=int, default=100)
    parser.add_argument("--two-returns", default="",
                        help="comma-separated pixels whose records must hold two separate returns")
    parser.add_argument("--every-record", type=int, default=0,
                        help="exactly this many records, each compared however many returns it "
                             "holds")
    parser.add_argument("--need-return", action="store_true",
                        help="with --every-record, a record without a return fails")
    args = parser.parse_args()
    two_return_pixels = {int(p) for p in args.two_returns.split(",") if p}

    model = load_model(pathlib.Path(args.root))
    params, pairs = read_cases(args.cases)
    compared = 0
    nudged = 0
    nudged_returns = 0
    worst_nudged = 0.0
    agreeing = 0
    worst_agreeing = 0.0
    first_misses = {}
    failures = 0
    worst = 0.0
    two_compared = 0
    worst_two = 0.0
    for pixel_line, record in pairs:
        if record[5] != 0:
            if args.every_record:
                failures += 1
                print(f"pixel {record[0]} frame {record[1]}: cause {record[5]}, no estimate")
            continue
        hw_returns = returns_of(record)
        model_returns = model.estimate_pixel(params, pixel_line)
        by_range_order = record[0] in two_return_pixels
        if record[0] in two_return_pixels:
            # Both returns must be there, separate, in the model and in the block
            two_compared += 1
            separate = [r for r in model_returns if not r["merged"]]
            if len(separate) != 2 or len(hw_returns) != 2 or any(r["merged"] for r in hw_returns):
                failures += 1
                print(f"two returns expected for pixel {record[0]} frame {record[1]}: block "
                      f"{hw_returns}, model {model_returns}")
                continue
            hw_returns = by_range(hw_returns)
            model_returns = by_range(model_returns)
        elif args.every_record:
            if args.need_return and not hw_returns:
                failures += 1
                print(f"pixel {record[0]} frame {record[1]}: no return, model {model_returns}")
                continue
            by_range_order = True
            hw_returns = by_range(hw_returns)
            model_returns = by_range(model_returns)
        # Otherwise single-target pixels: the model and the block both see at most one return
        elif len(model_returns) > 1 or len(hw_returns) > 1:
            continue
        # Range error against the unmoved model wherever its decisions agree, also when the
        # pixel then passes only with the moved ambient
        if decisions_agree(model, model_returns, hw_returns):
            agreeing += 1
            worst_agreeing = max(worst_agreeing, range_error(model_returns, hw_returns))
        result = matches(model_returns, hw_returns)
        if result is None:
            field = mismatch_field(model_returns, hw_returns)
            first_misses[field] = first_misses.get(field, 0) + 1
            # The block floors the background to a Q.8 step (Fine estimator, Comparison)
            step = math.ceil(65536 / max(params["fine_scale"], 1))
            for delta in (-step, step):
                moved = list(pixel_line)
                moved[1] = max(moved[1] + delta, 0)
                moved_returns = model.estimate_pixel(params, moved)
                if by_range_order:
                    moved_returns = by_range(moved_returns)
                result = matches(moved_returns, hw_returns)
                if result is not None:
                    nudged += 1
                    nudged_returns += len(hw_returns)
                    worst_nudged = max(worst_nudged, result)
                    break
        compared += 1
        if result is None:
            failures += 1
            if failures <= 10:
                print(f"mismatch pixel {record[0]} frame {record[1]}: block {hw_returns}, "
                      f"model {model_returns}")
        else:
            worst = max(worst, result)
            if record[0] in two_return_pixels:
                worst_two = max(worst_two, result)
    print(f"FIGURE model pixels {compared} nudged {nudged} mismatches {failures} "
          f"worst_range_error_mm {worst:.3f} (limit {RANGE_LIMIT_MM})")
    print(f"FIGURE model fields that differed before the retry: {first_misses}")
    print(f"FIGURE model moved ambient only: pixels {nudged} returns {nudged_returns} "
          f"worst_range_error_mm {worst_nudged:.3f} against the moved model")
    print(f"FIGURE model decisions as the unmoved model: pixels {agreeing} "
          f"worst_range_error_mm {worst_agreeing:.3f} against it (limit {RANGE_LIMIT_MM})")
    if worst_agreeing > RANGE_LIMIT_MM:
        failures += 1
        print(f"range error {worst_agreeing:.3f} mm against the unmoved model on a pixel that "
              f"shares its decisions")
    if two_return_pixels:
        print(f"FIGURE model two-return records {two_compared} worst_range_error_mm "
              f"{worst_two:.3f} (limit {RANGE_LIMIT_MM})")
        if two_compared == 0:
            print("FAIL model: no record of the two-return pixels")
            return 1
    if args.every_record and len(pairs) != args.every_record:
        print(f"FAIL model: {len(pairs)} records, expected {args.every_record}")
        return 1
    if compared < args.min_pixels:
        print(f"FAIL model: only {compared} single-target pixels compared")
        return 1
    print("PASS model" if failures == 0 else "FAIL model")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
