#!/usr/bin/env python3
# ============================================================================
# targets.py : detection and implementation-loss figures of the trials
# ============================================================================
"""Reads the folders of the detection trials and prints the two figures.

Usage: targets.py TRIAL_DIR...

Each folder holds trial.txt and samples.f32 (and cells.u16 when the test
captured the final cells). The exit status is 0 when both targets are met,
1 when one is missed and 2 when a figure cannot be computed.
"""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "model"))
import pa_float_model as model  # noqa: E402

# ---- Limits of the specification ----
DETECTION_LIMIT = 0.90
LOSS_LIMIT_DB = 1.5
TRIALS = 40
HYP_TOLERANCE = 1
BIN_TOLERANCE = 1


class TrialError(Exception):
    pass


# ---- Trial folder ----
SCALAR_KEYS = {
    "seed": int,
    "taps": None,
    "code": None,
    "truth.chip_phase": float,
    "truth.chip_rate": float,
    "truth.doppler": float,
    "truth.first_index": int,
    "truth.hyp": int,
    "truth.bin": int,
    "dut.start": int,
    "dut.flags": None,
    "dut.npeaks": int,
    "dut.noise": int,
    "dut.mean": float,
    "dut.ratio": float,
    "samples.first": int,
    "samples.count": int,
}
PEAK_KEYS = [f"dut.peak{p}" for p in range(4)]
FLAG_NAMES = ("overrun", "acc_sat", "dump_clip", "nc_sat")


def read_trial(folder):
    path = os.path.join(folder, "trial.txt")
    if not os.path.isfile(path):
        raise TrialError(f"{path} is missing")
    values = {}
    job = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            key, rest = words[0], words[1:]
            try:
                if key.startswith("job."):
                    name = key[4:]
                    if name not in model.Job.FIELDS or len(rest) != 1:
                        raise ValueError
                    job[name] = int(rest[0], 0)
                elif key == "taps":
                    count = int(rest[0])
                    if len(rest) != count + 1:
                        raise ValueError
                    values[key] = [int(word) for word in rest[1:]]
                elif key == "code":
                    values[key] = (int(rest[0]), rest[1])
                    int(rest[1], 16)
                elif key == "dut.flags":
                    if len(rest) != len(FLAG_NAMES):
                        raise ValueError
                    values[key] = dict(zip(FLAG_NAMES, (int(word) for word in rest)))
                elif key in PEAK_KEYS:
                    if len(rest) != 3:
                        raise ValueError
                    values[key] = tuple(int(word) for word in rest)
                elif key in SCALAR_KEYS and len(rest) == 1:
                    values[key] = SCALAR_KEYS[key](rest[0])
                else:
                    raise ValueError
            except (ValueError, IndexError):
                raise TrialError(f"{path}:{number}: cannot parse '{line.strip()}'")
    missing = [key for key in list(SCALAR_KEYS) + PEAK_KEYS if key not in values]
    if missing:
        raise TrialError(f"{path}: no line for " + ", ".join(missing))
    try:
        values["job"] = model.Job(**job)
    except ValueError as error:
        raise TrialError(f"{path}: {error}")
    return values


def read_samples(folder, count):
    path = os.path.join(folder, "samples.f32")
    if not os.path.isfile(path):
        raise TrialError(f"{path} is missing")
    raw = np.fromfile(path, dtype="<f4")
    if raw.size != 2 * count:
        raise TrialError(f"{path}: {raw.size // 2} samples, trial.txt gives {count}")
    return raw[0::2].astype(np.float64) + 1j * raw[1::2].astype(np.float64)


def read_cells(folder):
    path = os.path.join(folder, "cells.u16")
    if not os.path.isfile(path):
        return None
    cells = np.fromfile(path, dtype="<u2")
    if cells.size != model.NUM_HYP * model.NUM_BINS:
        raise TrialError(f"{path}: {cells.size} cells")
    return cells.reshape(model.NUM_HYP, model.NUM_BINS).astype(np.float64)


# ---- One trial ----
def near(hyp, bin_index, truth_hyp, truth_bin, period):
    hyp_distance = min((hyp - truth_hyp) % period, (truth_hyp - hyp) % period)
    bin_distance = min((bin_index - truth_bin) % 16, (truth_bin - bin_index) % 16)
    return hyp_distance <= HYP_TOLERANCE and bin_distance <= BIN_TOLERANCE


def evaluate(folder):
    trial = read_trial(folder)
    job = trial["job"]
    taps = trial["taps"]
    if not 1 <= len(taps) <= 32:
        raise TrialError(f"{folder}: {len(taps)} taps")
    length, code_hex = trial["code"]
    if length != job.CODE_LEN:
        raise TrialError(f"{folder}: code of {length} chips, CODE_LEN {job.CODE_LEN}")
    if trial["samples.first"] != trial["truth.first_index"]:
        raise TrialError(f"{folder}: samples do not start at the job's first input sample")
    code = model.code_bits(code_hex, length)
    samples = read_samples(folder, trial["samples.count"])

    # truth, again from the plant's values
    hyp, bin_index = model.expected_cell(
        job, taps, trial["truth.chip_phase"], trial["truth.chip_rate"], trial["truth.doppler"],
        trial["truth.first_index"])
    if (hyp, bin_index) != (trial["truth.hyp"], trial["truth.bin"]):
        raise TrialError(
            f"{folder}: truth ({trial['truth.hyp']}, {trial['truth.bin']}) in trial.txt, "
            f"({hyp}, {bin_index}) from the plant's values")
    period = job.CODE_LEN * job.spc

    # design under test
    dut_value, dut_hyp, dut_bin = trial["dut.peak0"]
    if trial["dut.npeaks"] < 1 or trial["dut.mean"] <= 0:
        raise TrialError(f"{folder}: the report has no peak or a zero mean")
    dut_ratio = dut_value / trial["dut.mean"]
    if not math.isclose(dut_ratio, trial["dut.ratio"], rel_tol=1e-4):
        raise TrialError(f"{folder}: dut.ratio {trial['dut.ratio']} against {dut_ratio:.6g}")
    cells = read_cells(folder)
    if cells is not None:
        if cells.max() != dut_value or cells.sum() != trial["dut.noise"]:
            raise TrialError(f"{folder}: captured cells disagree with the report")

    # reference model
    reference = model.run_pass(samples, job, taps, code)
    model_hyp, model_bin = np.unravel_index(int(np.argmax(reference)), reference.shape)
    model_ratio = reference.max() / reference.mean()

    return {
        "seed": trial["seed"],
        "truth": (hyp, bin_index),
        "dut": (dut_hyp, dut_bin),
        "dut_hit": near(dut_hyp, dut_bin, hyp, bin_index, period),
        "dut_db": 10 * math.log10(dut_ratio),
        "model": (int(model_hyp), int(model_bin)),
        "model_hit": near(model_hyp, model_bin, hyp, bin_index, period),
        "model_db": 10 * math.log10(model_ratio),
        "flags": [name for name, value in trial["dut.flags"].items() if value],
    }


# ---- Figures ----
def main(folders):
    if not folders:
        print("error: no trial folders given", file=sys.stderr)
        return 2
    results = []
    problems = []
    for folder in folders:
        try:
            results.append(evaluate(folder))
        except TrialError as error:
            problems.append(str(error))

    print(f"{'seed':>4}  {'truth':>10}  {'design':>10}  {'hit':>3}  {'dB':>6}  "
          f"{'model':>10}  {'hit':>3}  {'dB':>6}  flags")
    for row in sorted(results, key=lambda row: row["seed"]):
        print(f"{row['seed']:>4}  {'%d/%d' % row['truth']:>10}  {'%d/%d' % row['dut']:>10}  "
              f"{'yes' if row['dut_hit'] else 'no':>3}  {row['dut_db']:6.2f}  "
              f"{'%d/%d' % row['model']:>10}  {'yes' if row['model_hit'] else 'no':>3}  "
              f"{row['model_db']:6.2f}  {' '.join(row['flags'])}")
    for problem in problems:
        print(f"error: {problem}", file=sys.stderr)
    if problems or len(results) != TRIALS:
        print(f"error: {len(results)} of {TRIALS} trials could be read, no figure is given",
              file=sys.stderr)
        return 2

    hits = sum(row["dut_hit"] for row in results)
    model_hits = sum(row["model_hit"] for row in results)
    detection = hits / len(results)
    dut_db = float(np.mean([row["dut_db"] for row in results]))
    model_db = float(np.mean([row["model_db"] for row in results]))
    loss = model_db - dut_db
    detection_ok = detection >= DETECTION_LIMIT
    loss_ok = abs(loss) <= LOSS_LIMIT_DB

    print()
    print(f"Detection            {hits} of {len(results)} trials ({100 * detection:.1f}%), "
          f"limit {100 * DETECTION_LIMIT:.0f}%: {'PASS' if detection_ok else 'FAIL'}"
          f"  (model {model_hits} of {len(results)})")
    print(f"Implementation loss  {loss:.2f} dB (design {dut_db:.2f} dB, model {model_db:.2f} dB "
          f"mean peak-to-mean), limit {LOSS_LIMIT_DB} dB: {'PASS' if loss_ok else 'FAIL'}")
    return 0 if detection_ok and loss_ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
