#!/usr/bin/env python3
# ============================================================================
# targets.py : detection and implementation-loss figures of the trials
# ============================================================================
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv" / "model"))
import pa_float_model as model  # noqa: E402

# ---- Limits of the specification ----
TRIALS = 40
DETECTION_LIMIT = 0.90
LOSS_LIMIT_DB = 1.5


def judge(folder):
    trial = {}
    for line in (folder / "trial.txt").read_text().splitlines():
        key, *values = line.split()
        trial[key] = values
    job = model.Job(**{key[4:]: int(values[0], 0) for key, values in trial.items()
                       if key.startswith("job.")})
    taps = [int(word) for word in trial["taps"][1:]]
    code = model.code_bits(trial["code"][1], int(trial["code"][0]))
    raw = np.fromfile(folder / "samples.f32", dtype="<f4").astype(np.float64)
    first = int(trial["truth.first_index"][0])
    if raw.size != 2 * int(trial["samples.count"][0]) or int(trial["samples.first"][0]) != first:
        raise ValueError(f"{folder}: samples do not match trial.txt")

    # Truth and the floating-point reference from the model
    phase, rate, doppler = (float(trial["truth." + key][0]) for key in ("chip_phase", "chip_rate", "doppler"))
    truth_hyp, truth_bin = model.expected_cell(job, taps, phase, rate, doppler, first)
    cells = model.run_pass(raw[0::2] + 1j * raw[1::2], job, taps, code)

    # Design's top peak, within one hypothesis and one bin of the truth
    value, hyp, bin_index = (int(word) for word in trial["dut.peak0"])
    period = job.CODE_LEN * job.spc
    hyp_distance = min((hyp - truth_hyp) % period, (truth_hyp - hyp) % period)
    bin_distance = min((bin_index - truth_bin) % 16, (truth_bin - bin_index) % 16)
    hit = hyp_distance <= 1 and bin_distance <= 1
    return (int(trial["seed"][0]), truth_hyp, truth_bin, hyp, bin_index, hit,
            10 * math.log10(value / float(trial["dut.mean"][0])),
            10 * math.log10(cells.max() / cells.mean()))


rows = sorted(judge(Path(folder)) for folder in sys.argv[1:])
print(f"{'seed':>4} {'truth':>9} {'peak':>9} {'hit':>4} {'design dB':>10} {'model dB':>9}")
for seed, truth_hyp, truth_bin, hyp, bin_index, hit, design_db, model_db in rows:
    print(f"{seed:>4} {truth_hyp:>5}/{truth_bin:<3} {hyp:>5}/{bin_index:<3} {'yes' if hit else 'no':>4} "
          f"{design_db:>10.2f} {model_db:>9.2f}")

hits = sum(row[5] for row in rows)
design_db, model_db = np.mean([row[6] for row in rows]), np.mean([row[7] for row in rows])
loss = model_db - design_db
print(f"detection: {hits} of {len(rows)} trials, limit {DETECTION_LIMIT:.0%} of {TRIALS}")
print(f"implementation loss: {loss:.2f} dB (design {design_db:.2f} dB, model {model_db:.2f} dB), "
      f"limit {LOSS_LIMIT_DB} dB")
passed = len(rows) == TRIALS and hits >= DETECTION_LIMIT * TRIALS and abs(loss) <= LOSS_LIMIT_DB
sys.exit(0 if passed else 1)
