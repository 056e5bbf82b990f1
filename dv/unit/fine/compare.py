#!/usr/bin/env python3
"""Checks tb_fine records against the double-precision model, as doc/fine.rst describes."""

import argparse
import importlib.util
import math
import os
import sys

RANGE_TOLERANCE_MM = 2.0
INTENSITY_TOLERANCE = 1.0
CAUSE_NONE, CAUSE_ECC, CAUSE_DEADLINE, CAUSE_WATCHDOG = 0, 1, 2, 4
RECORD_FIELDS = 16
RETURN_FIELDS = 5
FRAME_WRAP = 1 << 12
TIMESTAMP_WRAP = 1 << 16
TIMESTAMP_STEP = 40503
DEGRADED_PERIOD, DEGRADED_PHASE = 5, 3
HEADER_FIELDS = 5 + 64 + 1
PIXEL_FIELDS = 9
AMBIENT_FIELD = 1

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
DEFAULT_MODEL = os.path.join(REPO, "dv", "model", "bmb_fine_model.py")


def load_model(path):
    if not os.path.exists(path):
        sys.exit(f"compare: FAIL, model {os.path.relpath(path, REPO)} not found")
    spec = importlib.util.spec_from_file_location("bmb_fine_model", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    if not hasattr(module, "estimate_pixel"):
        sys.exit("compare: FAIL, the model has no estimate_pixel")
    return module.estimate_pixel


def read_ints(path):
    with open(path) as handle:
        return [[int(v) for v in line.split()] for line in handle if line.strip()]


def parse_params(header):
    if len(header) != HEADER_FIELDS:
        sys.exit(f"compare: FAIL, case header has {len(header)} fields, not {HEADER_FIELDS}")
    return {
        "counter_bits": header[0],
        "fine_bins": header[1],
        "fine_k": header[2],
        "fine_scale": header[3],
        "fine_span": header[4],
        "walk": list(header[5:69]),
        "fine_bin_ticks": header[69],
    }


def log_index(value):
    if value <= 0:
        return 0
    lead = value.bit_length() - 1
    return 4 * lead + (((4 * value) >> lead) & 3)


def confidence_near_floor(expected, background, span):
    """Confidences reachable when the floors of I and B move by the estimator's background step.

    The estimator floors the background to 1/256 count, so its Ssum is up to (2H+1)/256 count
    higher and its B up to that much lower than the model's. Where a floor lies that close the
    confidence can differ, so every value reachable that way is accepted.
    """
    signal = expected["signal"]
    reachable = set()
    for width in range(span + 1, 2 * span + 2):
        step = width / 256.0
        for intensity_real in (signal, signal + step):
            intensity = min(int(math.floor(intensity_real)), 8191)
            for background_real in (background * width, background * width - step):
                under = max(int(math.floor(background_real)), 0)
                value = 2 * log_index(intensity) - log_index(intensity + under)
                reachable.add(min(max(value, 0), 63))
    return reachable


def walk_index(intensity):
    return min(log_index(min(int(math.floor(intensity)), 8191)), 63)


def compare_returns(record, model, background, span, near_floor, decisions=None):
    """Returns (mismatches, range errors) of a record's two returns against the model.

    A mismatch other than the range, and a walk index that differs, also go into decisions
    when a list is given.
    """
    problems = []
    errors = []
    decisions = [] if decisions is None else decisions
    for index in range(2):
        valid, merged, range_mm, intensity, confidence = \
            record[6 + RETURN_FIELDS * index:6 + RETURN_FIELDS * (index + 1)]
        if index >= len(model):
            if (valid, merged, range_mm, intensity, confidence) != (0, 0, 0, 0, 0):
                problems.append(f"ret[{index}] present, model has none")
                decisions.append(problems[-1])
            continue
        expected = model[index]
        if valid != 1:
            problems.append(f"ret[{index}] missing")
            decisions.append(problems[-1])
            continue
        if merged != int(bool(expected["merged"])):
            problems.append(f"ret[{index}] merged {merged}, model {int(expected['merged'])}")
            decisions.append(problems[-1])
        if confidence != int(expected["confidence"]):
            reachable = confidence_near_floor(expected, background, span)
            if len(reachable) > 1 and confidence in reachable:
                near_floor.append(index)
            else:
                problems.append(f"ret[{index}] confidence {confidence}, model "
                                f"{expected['confidence']}")
                decisions.append(problems[-1])
        if abs(intensity - expected["intensity"]) > INTENSITY_TOLERANCE:
            problems.append(f"ret[{index}] intensity {intensity}, model "
                            f"{expected['intensity']:.3f}")
            decisions.append(problems[-1])
        if walk_index(intensity) != walk_index(expected["intensity"]):
            decisions.append(f"ret[{index}] walk index")
        error = abs(range_mm - expected["range_mm"])
        errors.append(error)
        if error > RANGE_TOLERANCE_MM:
            problems.append(f"ret[{index}] range {range_mm} mm, model "
                            f"{expected['range_mm']:.3f} mm")
    return problems, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True)
    parser.add_argument("--records", required=True)
    parser.add_argument("--pixels", type=int, required=True)
    parser.add_argument("--model", default=DEFAULT_MODEL)
    parser.add_argument("--ecc-line", type=int, default=-1)
    parser.add_argument("--deadline", action="store_true")
    parser.add_argument("--directed", action="store_true")
    parser.add_argument("--watchdog", type=int, default=0,
                        help="watchdog records expected in the first frame")
    parser.add_argument("--given-up",
                        help="file of the case lines whose pixels the watchdog gave up")
    args = parser.parse_args()
    given_up = None
    if args.given_up:
        given_up = {line[0] for line in read_ints(args.given_up)}
        args.watchdog = len(given_up)
        if not given_up:
            sys.exit("compare: FAIL, no given-up pixel in " + args.given_up)

    estimate_pixel = load_model(args.model)
    case_lines = read_ints(args.cases)
    params = parse_params(case_lines[0])
    cases = case_lines[1:]
    records = read_ints(args.records)
    bins = params["fine_bins"]
    count_max = (1 << params["counter_bits"]) - 1
    ambient_step = math.ceil(65536 / max(params["fine_scale"], 1))

    def background(ambient):
        return ambient * params["fine_scale"] / float(1 << 24)

    failures = []
    compared = 0
    boundary = 0
    boundary_returns = 0
    agreeing = 0
    near_floors = 0
    deadline_records = 0
    watchdog_records = 0
    worst = (0.0, -1)
    worst_agreeing = (0.0, -1)
    worst_moved = (0.0, -1)

    if len(records) != len(cases):
        failures.append(f"{len(records)} records for {len(cases)} pixels")
    for line, (case, record) in enumerate(zip(cases, records)):
        def fail(text):
            failures.append(f"line {line} pixel {case[0]}: {text}")

        if len(case) != PIXEL_FIELDS + 2 * bins:
            fail(f"case line has {len(case)} fields")
            continue
        if len(record) != RECORD_FIELDS:
            fail(f"record has {len(record)} fields")
            continue
        frame = line // args.pixels
        pixel, frame_no, timestamp, degraded, saturated, cause = record[:6]
        expected_header = (case[0], frame % FRAME_WRAP, (frame * TIMESTAMP_STEP) % TIMESTAMP_WRAP,
                           int(frame % DEGRADED_PERIOD == DEGRADED_PHASE))
        if (pixel, frame_no, timestamp, degraded) != expected_header:
            fail(f"pixel, frame, timestamp, degraded {(pixel, frame_no, timestamp, degraded)}, "
                 f"expected {expected_header}")

        # Deadline records end the frame, with no returns and no flags
        if cause == CAUSE_DEADLINE:
            deadline_records += 1
            if not args.deadline:
                fail("deadline record without a deadline")
            if saturated != 0 or any(record[6:]):
                fail("deadline record with saturation or returns")
            continue
        # A pixel given up by the watchdog has no returns and no flags. Without a list of the
        # given-up lines tb_fine checks which pixels they are.
        if given_up is not None and line in given_up:
            watchdog_records += 1
            if cause != CAUSE_WATCHDOG:
                fail(f"cause {cause} on a given-up pixel, expected {CAUSE_WATCHDOG}")
            elif saturated != 0 or any(record[6:]):
                fail("watchdog record with saturation or returns")
            continue
        if cause == CAUSE_WATCHDOG and case[2] != CAUSE_WATCHDOG:
            watchdog_records += 1
            if given_up is not None:
                fail("watchdog record on a pixel that was not given up")
            elif frame != 0 or watchdog_records > args.watchdog:
                fail("watchdog record without a pulse")
            if saturated != 0 or any(record[6:]):
                fail("watchdog record with saturation or returns")
            continue
        if deadline_records and frame == 0 and args.deadline:
            fail("ordinary record after a deadline record")

        context_cause = case[2]
        expected_cause = context_cause
        if expected_cause == CAUSE_NONE and line == args.ecc_line:
            expected_cause = CAUSE_ECC
        expected_saturated = int(case[3] != 0 or any(c == count_max for c in case[PIXEL_FIELDS:]))
        if cause != expected_cause:
            fail(f"cause {cause}, expected {expected_cause}")
        if saturated != expected_saturated:
            fail(f"saturated {saturated}, expected {expected_saturated}")
        if expected_cause != CAUSE_NONE:
            if any(record[6:]):
                fail("returns on an invalid pixel")
            continue

        # Near a decision boundary the floored background may fall either way, so the
        # record may match the model with the ambient moved by one background step
        span = min(max(params["fine_span"], 1), 8)
        floors = []
        decisions = []
        problems, errors = compare_returns(record, estimate_pixel(params, case),
                                           background(case[AMBIENT_FIELD]), span, floors,
                                           decisions)

        # Range error against the unmoved model wherever its decisions agree, whether or
        # not the pixel then needs the moved ambient, so the retry hides no range error
        if not decisions:
            agreeing += 1
            for error in errors:
                if error > worst_agreeing[0]:
                    worst_agreeing = (error, line)

        if problems:
            for shift in (-ambient_step, ambient_step):
                moved = list(case)
                moved[AMBIENT_FIELD] = max(case[AMBIENT_FIELD] + shift, 0)
                floors = []
                moved_problems, moved_errors = compare_returns(
                    record, estimate_pixel(params, moved), background(moved[AMBIENT_FIELD]),
                    span, floors)
                if not moved_problems:
                    problems, errors = [], moved_errors
                    boundary += 1
                    boundary_returns += len(moved_errors)
                    for error in moved_errors:
                        if error > worst_moved[0]:
                            worst_moved = (error, line)
                    break
        near_floors += len(floors)
        for problem in problems:
            fail(problem)
        compared += len(errors)
        for error in errors:
            if error > worst[0]:
                worst = (error, line)

    # Corner cases of the directed frame
    if args.directed:
        def check(line, condition, text):
            if line >= len(records) or not condition(records[line]):
                failures.append(f"directed pixel {line}: {text}")

        check(0, lambda r: r[6] == 1 and r[7] == 1, "two close targets not merged")
        check(1, lambda r: r[6] == 1 and r[11] == 1 and r[7] == 0 and r[12] == 0,
              "two separated targets not two returns")
        check(2, lambda r: r[4] == 1, "retroreflector not saturated")
        if not args.deadline:
            check(3, lambda r: r[5] == CAUSE_ECC and not any(r[6:]), "ECC pixel not flagged")
            check(4, lambda r: r[5] == CAUSE_NONE and not any(r[6:]), "pixel with no window")
    if worst_agreeing[0] > RANGE_TOLERANCE_MM:
        failures.append(f"pixel line {worst_agreeing[1]}: range {worst_agreeing[0]:.3f} mm off "
                        f"the unmoved model, whose decisions it shares")
    if args.deadline and deadline_records == 0:
        failures.append("no deadline record")
    if watchdog_records != args.watchdog:
        failures.append(f"{watchdog_records} watchdog records, expected {args.watchdog}")

    for failure in failures[:30]:
        print("compare:", failure)
    if len(failures) > 30:
        print(f"compare: {len(failures) - 30} more failures")
    print(f"compare: {len(records)} records, {compared} returns compared, "
          f"{boundary} pixels matched with the ambient moved by one step, "
          f"{near_floors} confidences taken at a floor of I or B, "
          f"{deadline_records} deadline records, {watchdog_records} watchdog records")
    print(f"compare: worst range error {worst[0]:.3f} mm (pixel line {worst[1]}), "
          f"limit {RANGE_TOLERANCE_MM} mm")
    print(f"compare: moved ambient only: {boundary} pixels, {boundary_returns} returns, "
          f"worst range error {worst_moved[0]:.3f} mm against the moved model "
          f"(pixel line {worst_moved[1]})")
    print(f"compare: decisions as the unmoved model: {agreeing} pixels, worst range error "
          f"{worst_agreeing[0]:.3f} mm against it (pixel line {worst_agreeing[1]}), "
          f"limit {RANGE_TOLERANCE_MM} mm")
    if failures or (compared == 0 and not args.deadline):
        print(f"compare: FAIL ({len(failures)} failures)")
        return 1
    print("compare: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
