#!/usr/bin/env python3
# ============================================================================
# trk_targets.py : loss, combining gain and closed-loop figures of the tracker
# ============================================================================
"""Judges the tracker's trial folders against the limits of its targets.

Prompt SNR. For one sum (data, pilot or combined prompt) of channel c over
intervals k = 1..K, the in-phase prompt is i_ck = Re(z_ck exp(-j phi_c)),
where phi_c is the angle of the sum of z_ck over the intervals. With m_c and
v_c the mean and the variance (K - 1 degrees of freedom) of i_ck,

    SNR = sum_c (m_c^2 - v_c / K) / sum_c v_c

which pools the channels of a trial and removes the bias of the squared
mean. The same estimator is applied to the design's records and to the
double-precision correlator on the same samples and intervals. The plant
sends no data symbols in these trials, so the data prompt keeps its sign.
The combined sum takes its sign from the sums alone, so its statistics do
not depend on the symbols.

Counts and spread. A trial has 48 channels, 24 on each port, of 10
intervals of 1 ms (C/A, L5, E5a) or 6 of 4 ms (E1). Every figure is
recomputed on 300 bootstrap draws of the intervals (per channel, one draw
for the design, the correlator and every sum), and the spread printed is
the standard deviation of those draws: about 0.05 to 0.07 dB on a loss
and on the gain difference, 0.3 to 0.4 dB on a gain from one side alone.

Implementation loss is the correlator's SNR less the design's, in dB, for
each sum. Combining gain is the combined SNR less the pilot SNR. Judged on
the design's records alone, its spread would be too wide for the 2.5 dB
limit, so the judged figure is the correlator's gain from 2,000 draws of
Gaussian sums of the trial's size at the expected component SNR, plus the
difference between the design's and the correlator's gain on the trial's
own samples. The expected component SNR is 2 C/N0 T times the component's
share of the power, reduced by the other satellites on the port, each of
which adds 2/3 P Tc to the noise density (0.1 dB at 10.23 Mcps and 0.6 dB at
1.023 Mcps with 24 satellites on a port). The correlator's pilot SNR (data
SNR for C/A) must lie in the band of 99.8 % of those draws, which checks
that the samples are at the stated C/N0.

Closed loop. The testbench writes the carrier phase and code phase errors of
every record against the plant's truth. A channel is in lock when every
record has a carrier phase error below 45 degrees and a code error below the
channel's early-late spacing, and the records cover at least 50 ms.

Usage: trk_targets.py FOLDER... (snr_ca, snr_l5, snr_e5a, snr_e1 and
closed_loop, each folder named after the trial it holds)
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv" / "model"))
import pa_trk_float_model as model  # noqa: E402

# ---- Limits of the specification ----
LOSS_LIMIT_DB = 0.5
GAIN_LIMIT_DB = 2.5
GAIN_SIGNALS = ("l5", "e5a", "e1")
SNR_SIGNALS = ("ca", "l5", "e5a", "e1")
LOOP_CHANNELS = 8
LOOP_SECONDS = 0.050

# ---- Estimation ----
ADC_RATE = 81.84e6
BOOTSTRAP_DRAWS = 300
REFERENCE_DRAWS = 2000
PLANT_BAND = (0.1, 99.9)
PHASE_LIMIT_CYCLES = 0.125
SUMS = ("data", "pilot", "combined")
REC_SAMPLE = 3
REC_PROMPTS = (8, 11, 14)
FLAG_SATURATION = 0x7


def db(value):
    return 10.0 * math.log10(value) if value > 0 else float("-inf")


def read_trial(folder):
    """trial.txt as single values and lists of repeated keys."""
    values, lists = {}, {"truth": [], "family": [], "code": [], "channel": []}
    for number, line in enumerate((folder / "trial.txt").read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] in lists:
            lists[words[0]].append(words[1:])
        elif len(words) == 2:
            values[words[0]] = words[1]
        else:
            raise ValueError(f"{folder}/trial.txt line {number}: {line!r}")
    return values, lists


def read_records(folder):
    records = []
    for number, line in enumerate((folder / "records.txt").read_text().splitlines(), 1):
        words = [int(word, 16) for word in line.split()]
        if len(words) != 16:
            raise ValueError(f"{folder}/records.txt line {number}: {len(words)} words")
        records.append(words)
    return records


def sum_value(word):
    def signed(value):
        return value - 0x10000 if value & 0x8000 else value
    return complex(signed(word & 0xFFFF), signed(word >> 16))


# ---- SNR estimator ----
def snr(z):
    """Pooled prompt SNR of sums z with shape (channels, intervals)."""
    count = z.shape[1]
    phase = np.angle(z.sum(axis=1, keepdims=True))
    in_phase = (z * np.exp(-1j * phase)).real
    mean = in_phase.mean(axis=1)
    variance = in_phase.var(axis=1, ddof=1)
    return float(np.sum(mean ** 2 - variance / count) / np.sum(variance))


def figures(design, reference, present):
    """SNR in dB of each sum present, design and correlator, and the gains."""
    result = {}
    for s, name in enumerate(SUMS):
        if name in present:
            result[name] = (db(snr(design[s])), db(snr(reference[s])))
    if "combined" in present:
        result["gain"] = (result["combined"][0] - result["pilot"][0],
                          result["combined"][1] - result["pilot"][1])
    return result


def bootstrap(design, reference, present):
    rng = np.random.default_rng(1)
    channels, count = design.shape[1:]
    draws = []
    for _ in range(BOOTSTRAP_DRAWS):
        pick = rng.integers(0, count, (channels, count))
        draws.append(figures(np.take_along_axis(design, pick[None], axis=2),
                             np.take_along_axis(reference, pick[None], axis=2), present))
    return draws


def reference_draws(channels, count, component_snr, combined):
    """The double-precision correlator's figures on Gaussian sums of the
    trial's size, whose data and pilot each have the given SNR: the SNR in
    dB of the pilot (of the data without a pilot) and the combining gain,
    one of each per draw."""
    rng = np.random.default_rng(2)
    amplitude = math.sqrt(component_snr)
    snrs, gains = [], []
    for _ in range(REFERENCE_DRAWS):
        phase = np.exp(1j * rng.uniform(0, 2 * np.pi, (channels, 1)))
        noise = rng.normal(size=(4, channels, count))
        pilot = amplitude * phase + noise[0] + 1j * noise[1]
        snrs.append(db(snr(pilot)))
        if combined:
            data = amplitude * phase + noise[2] + 1j * noise[3]
            sign = np.where((data * np.conj(pilot)).real >= 0, 1.0, -1.0)
            gains.append(db(snr(pilot + sign * data)) - snrs[-1])
    return np.array(snrs), np.array(gains)


# ---- Prompt SNR trial ----
def judge_snr(folder):
    values, lists = read_trial(folder)
    signal = values["signal"]
    intervals = int(values["intervals"])
    cn0 = float(values["cn0"])
    first = int(values["samples.first"])
    count = int(values["samples.count"])
    families = [None] * model.NUM_FAMILIES
    for words in lists["family"]:
        word0, word1 = int(words[1], 16), int(words[2], 16)
        families[int(words[0])] = (word0 & 0x3FFF, (word0 >> 16) & 0x3FFF, word1 & 0xF,
                                   (word1 >> 16) & 0x3FFF)
    code_ram = {int(words[0]): int(words[1], 16) for words in lists["code"]}
    channels = {int(words[0]): model.Channel([int(word, 16) for word in words[1:]])
                for words in lists["channel"]}
    if not channels:
        raise ValueError(f"{folder}: no channels")

    samples = []
    for port in range(2):
        raw = np.fromfile(folder / f"samples_{port}.f64", dtype="<f8")
        if raw.size != 2 * count:
            raise ValueError(f"{folder}: port {port} holds {raw.size // 2} samples, "
                             f"trial.txt gives {count}")
        samples.append(raw[0::2] + 1j * raw[1::2])

    by_channel = {}
    for words in read_records(folder):
        by_channel.setdefault(words[0] & 0x3F, {})[words[0] >> 16] = words

    design = np.zeros((3, len(channels), intervals), dtype=np.complex128)
    reference = np.zeros_like(design)
    combined = all(channel.combine for channel in channels.values())
    pilot = all(channel.enabled[1] for channel in channels.values())
    present = ["data"] + (["pilot"] if pilot else []) + (["combined"] if combined else [])
    lengths = []
    for c, (number, channel) in enumerate(sorted(channels.items())):
        records = by_channel.get(number, {})
        missing = [seq for seq in range(intervals) if seq not in records]
        if missing:
            raise ValueError(f"{folder}: channel {number} has no record of intervals {missing}")
        ends, sums = model.correlate(channel, families, code_ram, samples[channel.port], first,
                                     intervals)
        for k in range(intervals):
            words = records[k]
            if words[REC_SAMPLE] != int(ends[k]) % model.WORD:
                raise ValueError(f"{folder}: channel {number} interval {k} ends before sample "
                                 f"{words[REC_SAMPLE]}, the correlator gives {ends[k]}")
            if (words[0] >> 8) & 0xF != channel.tag:
                raise ValueError(f"{folder}: channel {number} interval {k} has TAG "
                                 f"{(words[0] >> 8) & 0xF}, so its words were changed")
            if words[1] & FLAG_SATURATION:
                raise ValueError(f"{folder}: channel {number} interval {k} is saturated "
                                 f"(flags {words[1] & 0xFFFF:#x})")
            for s, index in enumerate(REC_PROMPTS):
                design[s, c, k] = sum_value(words[index])
            reference[:, c, k] = sums[k, :, 1]
        lengths.extend(np.diff(np.concatenate([[channel.start], ends])))

    result = figures(design, reference, present)
    draws = bootstrap(design, reference, present)
    spread = {key: (float(np.std([d[key][0] for d in draws])),
                    float(np.std([d[key][1] for d in draws])),
                    float(np.std([d[key][1] - d[key][0] for d in draws]))) for key in result}
    seconds = float(np.mean(lengths)) / ADC_RATE
    # Every other satellite on the port adds 2/3 P Tc to the noise density
    share = 0.5 if pilot else 1.0
    example = next(iter(channels.values()))
    chip_seconds = seconds / (example.n * example.code_len)
    per_port = max(sum(1 for other in channels.values() if other.port == port) for port in (0, 1))
    interference = 2.0 / 3.0 * (per_port - 1) * 10 ** (cn0 / 10) * chip_seconds
    component_snr = 2 * 10 ** (cn0 / 10) * seconds * share / (1 + interference)
    snrs, gains = reference_draws(len(channels), intervals, component_snr, combined)
    return dict(signal=signal, channels=len(channels), intervals=intervals, cn0=cn0,
                seconds=seconds, combined=combined, pilot=pilot, result=result, spread=spread,
                expected_snr=db(component_snr), interference=db(1 + interference),
                snr_band=np.percentile(snrs, PLANT_BAND),
                expected_gain=float(np.mean(gains)) if combined else None)


# ---- Closed loop ----
def judge_loop(folder):
    channels, records = {}, {}
    for number, line in enumerate((folder / "loop.txt").read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "channel" and len(words) == 8:
            channels[int(words[1])] = dict(signal=words[2].lower().replace("signal_", ""),
                                           port=int(words[3]),
                                           start=int(words[4]), spacing=float(words[5]),
                                           ramp=float(words[6]), doppler=float(words[7]))
        elif words[0] == "record" and len(words) == 7:
            records.setdefault(int(words[1]), []).append(
                (int(words[2]), int(words[3]), float(words[4]), float(words[5]), float(words[6])))
        else:
            raise ValueError(f"{folder}/loop.txt line {number}: {line!r}")
    rows = []
    for number, channel in sorted(channels.items()):
        entries = records.get(number, [])
        if not entries:
            raise ValueError(f"{folder}: channel {number} has no record")
        seqs = [entry[0] for entry in entries]
        phase = np.array([entry[2] for entry in entries])
        code = np.array([entry[3] for entry in entries])
        span = (max(entry[1] for entry in entries) - channel["start"]) / ADC_RATE
        locked = (seqs == list(range(len(seqs))) and np.all(np.abs(phase) < PHASE_LIMIT_CYCLES)
                  and np.all(np.abs(code) < channel["spacing"]) and span >= LOOP_SECONDS)
        rows.append(dict(number=number, records=len(entries), span=span, locked=locked,
                         phase_max=float(np.abs(phase).max()) * 360.0,
                         phase_rms=float(np.sqrt(np.mean(phase ** 2))) * 360.0,
                         code_max=float(np.abs(code).max()),
                         pli=float(np.mean([entry[4] for entry in entries])), **channel))
    return rows


# ---- Report ----
def run_time(folder):
    try:
        seconds = (folder / "time.txt").read_text().split()[0]
    except (OSError, IndexError):
        seconds = "?"
    cycles = "?"
    try:
        for line in (folder / "sim.log").read_text(errors="replace").splitlines():
            if "cycles simulated" in line:
                cycles = line.split()[-3]
    except OSError:
        pass
    return seconds, cycles


def main(arguments):
    folders = [Path(argument) for argument in arguments]
    failed = []
    snr_trials, loop_rows = {}, None
    for folder in folders:
        try:
            if folder.name == "closed_loop":
                loop_rows = judge_loop(folder)
            elif folder.name.startswith("snr_"):
                trial = judge_snr(folder)
                if folder.name != "snr_" + trial["signal"]:
                    raise ValueError(f"{folder}: holds signal {trial['signal']}")
                snr_trials[trial["signal"]] = trial
            else:
                raise ValueError(f"{folder}: not a trial folder")
        except (OSError, ValueError, KeyError, IndexError) as error:
            failed.append(f"{folder.name}: {error}")

    # Implementation loss
    print("Implementation loss: prompt SNR in dB, design against the double-precision "
          f"correlator, limit {LOSS_LIMIT_DB} dB")
    print(f"{'signal':<7} {'sum':<9} {'ch x int':>9} {'design':>8} {'model':>8} {'loss':>7} "
          f"{'spread':>7}  result")
    for signal in SNR_SIGNALS:
        trial = snr_trials.get(signal)
        if trial is None:
            failed.append(f"snr_{signal}: no figures")
            print(f"{signal:<7} missing")
            continue
        for name in SUMS:
            if name not in trial["result"]:
                continue
            design, reference = trial["result"][name]
            loss = reference - design
            good = abs(loss) <= LOSS_LIMIT_DB
            if not good:
                failed.append(f"loss of {signal} {name} {loss:.2f} dB")
            print(f"{signal:<7} {name:<9} {trial['channels']:>3} x {trial['intervals']:<3} "
                  f"{design:>8.2f} {reference:>8.2f} {loss:>7.3f} {trial['spread'][name][2]:>7.3f}"
                  f"  {'pass' if good else 'FAIL'}")

    # Combining gain
    print()
    print(f"Combining gain: combined prompt SNR over pilot prompt SNR in dB, limit {GAIN_LIMIT_DB} dB")
    print(f"{'signal':<7} {'T ms':>5} {'design':>13} {'model':>13} {'difference':>13} "
          f"{'reference':>9} {'judged':>7}  result")
    for signal in GAIN_SIGNALS:
        trial = snr_trials.get(signal)
        if trial is None:
            continue
        if not trial["combined"]:
            failed.append(f"snr_{signal}: combining is off")
            continue
        design, reference = trial["result"]["gain"]
        spread = trial["spread"]["gain"]
        expected = trial["expected_gain"]
        judged = expected + design - reference
        good = judged >= GAIN_LIMIT_DB
        if not good:
            failed.append(f"combining gain of {signal} {judged:.2f} dB")
        print(f"{signal:<7} {trial['seconds'] * 1e3:>5.2f} {design:>6.2f} +-{spread[0]:<4.2f} "
              f"{reference:>6.2f} +-{spread[1]:<4.2f} {design - reference:>6.3f} +-{spread[2]:<4.3f} "
              f"{expected:>9.2f} {judged:>7.2f}  {'pass' if good else 'FAIL'}")

    # C/N0 of the samples
    print()
    print("Pilot (C/A: data) prompt SNR of the correlator against 2 C/N0 T share, less the "
          "interference of the port's other satellites, and the band of "
          f"{PLANT_BAND[1] - PLANT_BAND[0]:.1f} % of Gaussian draws")
    for signal in SNR_SIGNALS:
        trial = snr_trials.get(signal)
        if trial is None:
            continue
        measured = trial["result"]["pilot" if trial["pilot"] else "data"][1]
        low, high = trial["snr_band"]
        good = low <= measured <= high
        if not good:
            failed.append(f"snr_{signal}: correlator SNR {measured:.2f} dB outside {low:.2f} "
                          f"to {high:.2f} dB")
        print(f"{signal:<7} {measured:>6.2f} dB, expected {trial['expected_snr']:.2f} dB "
              f"({trial['interference']:.2f} dB interference), band {low:.2f} to {high:.2f} dB  "
              f"{'pass' if good else 'FAIL'}")

    # Closed loop
    print()
    print(f"Closed loop: carrier phase error below {PHASE_LIMIT_CYCLES * 360:.0f} degrees and code "
          f"error below the spacing at every record, for at least {LOOP_SECONDS * 1e3:.0f} ms")
    if loop_rows is None:
        failed.append("closed_loop: no figures")
        print("missing")
    else:
        print(f"{'ch':>3} {'signal':<6} {'port':>4} {'ramp Hz/s':>9} {'records':>7} {'ms':>6} "
              f"{'phase max':>9} {'rms':>5} {'code max':>8} {'spacing':>7} {'PLI':>5}  result")
        for row in loop_rows:
            if not row["locked"]:
                failed.append(f"closed loop channel {row['number']} out of lock")
            print(f"{row['number']:>3} {row['signal']:<6} {row['port']:>4} {row['ramp']:>9.1f} "
                  f"{row['records']:>7} {row['span'] * 1e3:>6.1f} {row['phase_max']:>8.1f}d "
                  f"{row['phase_rms']:>5.1f} {row['code_max']:>8.4f} {row['spacing']:>7.4f} "
                  f"{row['pli']:>5.2f}  {'pass' if row['locked'] else 'FAIL'}")
        ports = {row["port"] for row in loop_rows}
        if len(loop_rows) < LOOP_CHANNELS or ports != {0, 1}:
            failed.append(f"closed loop: {len(loop_rows)} channels on ports {sorted(ports)}")
        if any(row["ramp"] == 0 for row in loop_rows):
            failed.append("closed loop: a channel without a Doppler ramp")

    # Run times
    print()
    print("Run times")
    for folder in folders:
        seconds, cycles = run_time(folder)
        print(f"{folder.name:<12} {seconds:>6} s {cycles:>10} cycles")

    print()
    if failed:
        for line in failed:
            print(f"failed: {line}")
        return 1
    print("every tracker target met")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
