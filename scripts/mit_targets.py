#!/usr/bin/env python3
# ============================================================================
# mit_targets.py : signal-to-noise figures of the mitigation front end
# ============================================================================
"""Judges the mitigation front end's trial folders against its targets.

Each folder holds one run of the top-level testbench: for every port the
block's output samples, the plant's unquantized signal plus noise without
interference, the pulse envelope, and the satellites, tones and pulses that
the plant drew. A trial runs twice on the same seed, with the block set for
mitigation and with it bypassed (stages OFF, blanking off), so both runs see
the same samples.

Prompt SNR. For every satellite a double-precision correlator takes the prompt
and 16 cells of the same code at offsets spread over the code, at the true
code phase and Doppler, over intervals of 1 ms. With m_s the in-phase prompt of
satellite s averaged over the K intervals (the phase taken from their sum)
and v the variance of one component of the offset cells, pooled over every
satellite of the port,

    SNR = (mean_s m_s^2 - v / K) / v

The offset cells hold the same noise and residual interference as the prompt,
so v is far better estimated than from the prompt's own K values. The
sidelobes of a code's own signal add the same small part to v in both
correlators.

Each figure is the correlator's SNR on the reference less its SNR on the
block's output, in dB, on the same noise. The reference is the plant's
unquantized signal plus noise without interference, and for pulses the same
samples zeroed wherever the pulse envelope exceeds the complex noise rms (the
ideal blanker). The spread is the standard deviation of the figure over 200
bootstrap draws of satellites and of intervals. A figure passes when it is
within its limit and its spread is smaller than its margin to the limit.

Usage: mit_targets.py FOLDER... (each folder a trial run, named after its
trial with the suffix _bypass for the bypassed run)
"""

import hashlib
import math
import sys
from pathlib import Path

import numpy as np

# ---- Limits of the specification ----
# case: (limit in dB, reference)
LIMITS = {
    "clean": (0.5, "clean"),
    "tone": (1.5, "clean"),
    "two_tones": (2.0, "clean"),
    "pulses": (1.0, "ideal blanker"),
    "pulses_tone": (2.0, "ideal blanker"),
}
# A case whose loss misses its limit for a reason that doc/known_issues.rst
# gives is reported as a known miss and does not fail the run. Its limit
# stays the specification's.
KNOWN_MISSES = {"pulses_tone"}

LOCK_LIMIT = 8184
BLANKED_SHARE = 0.10

# ---- Plant and estimation ----
ADC_RATE = 81.84e6
OFFSET_CELLS = 16
BOOTSTRAP_DRAWS = 200
SHARE_TOLERANCE = 0.01
PLANT_SPREADS = 4.0
REQUIRED = ("trial", "mode", "seed", "samples.first", "samples.count", "interval",
            "noise_sigma")


def db(value):
    return 10.0 * math.log10(value) if value > 0 else float("-inf")


# ---- Trial folder ----
def read_trial(folder):
    """trial.txt as single values and lists of repeated keys."""
    values = {}
    lists = {"port": [], "satellite": [], "tone": [], "pulses": [], "lock": [], "adc_gain": []}
    for number, line in enumerate((folder / "trial.txt").read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] in lists:
            lists[words[0]].append(words[1:])
        elif len(words) == 2 and words[0] not in values:
            values[words[0]] = words[1]
        else:
            raise ValueError(f"{folder}/trial.txt line {number}: {line!r}")
    missing = [key for key in REQUIRED if key not in values]
    if missing:
        raise ValueError(f"{folder}/trial.txt: no {', '.join(missing)}")
    return values, lists


def read_array(path, dtype, width, count):
    data = np.fromfile(path, dtype=dtype)
    if data.size != width * count:
        raise ValueError(f"{path}: {data.size // width} samples, trial.txt gives {count}")
    return data.reshape(count, width)


class Port:
    """The samples and signals of one port of a trial run."""

    def __init__(self, folder, values, lists, words):
        if len(words) != 3:
            raise ValueError(f"{folder}: port line {words}")
        self.number = int(words[0])
        self.signal = words[1]
        self.case = words[2]
        if self.case not in LIMITS:
            raise ValueError(f"{folder}: port {self.number} has unknown case {self.case}")
        self.first = int(values["samples.first"])
        self.count = int(values["samples.count"])
        self.interval = int(values["interval"])
        self.intervals = self.count // self.interval
        if self.intervals < 2:
            raise ValueError(f"{folder}: {self.count} samples make fewer than two intervals")
        self.noise_sigma = float(values["noise_sigma"])

        # Satellites: index, chip rate, chip phase, Doppler, carrier phase, C/N0
        self.satellites = []
        for entry in lists["satellite"]:
            if len(entry) != 7:
                raise ValueError(f"{folder}: satellite line {entry}")
            if int(entry[0]) != self.number:
                continue
            index = int(entry[1])
            name = f"code_{self.number}_{index}.txt"
            text = (folder / name).read_text().strip().encode()
            chips = np.frombuffer(text, dtype=np.uint8) - ord("0")
            if chips.size == 0 or np.any(chips > 1):
                raise ValueError(f"{folder}/{name} is not a line of chips")
            self.satellites.append(dict(
                index=index, sign=1.0 - 2.0 * chips, chip_rate=float(entry[2]),
                chip_phase=float(entry[3]), doppler=float(entry[4]),
                carrier_phase=float(entry[5]), cn0=float(entry[6])))
        if not self.satellites:
            raise ValueError(f"{folder}: port {self.number} has no satellite")
        self.tones = [entry for entry in lists["tone"] if int(entry[0]) == self.number]
        self.pulses = [entry for entry in lists["pulses"] if int(entry[0]) == self.number]
        self.locks = [entry for entry in lists["lock"] if int(entry[0]) == self.number]

        output = read_array(folder / f"output_{self.number}.i8", np.int8, 4, self.count)
        self.output = output[:, 0].astype(float) + 1j * output[:, 1].astype(float)
        self.blanked = output[:, 2] != 0
        reference = read_array(folder / f"reference_{self.number}.f64", "<f8", 2, self.count)
        self.reference = reference[:, 0] + 1j * reference[:, 1]
        self.envelope = read_array(folder / f"envelope_{self.number}.f64", "<f8", 1,
                                   self.count)[:, 0]

    def ideal_blanked(self):
        """Reference samples where the pulse envelope exceeds the noise rms."""
        return self.envelope > math.sqrt(2.0) * self.noise_sigma

    def reference_input(self):
        if LIMITS[self.case][1] == "ideal blanker":
            return np.where(self.ideal_blanked(), 0.0, self.reference)
        return self.reference


# ---- Correlator ----
def correlate(port, samples):
    """Prompt and offset cells of every satellite, shape (satellites, 1 +
    OFFSET_CELLS, intervals). Samples are summed per chip first, so each cell
    is a dot product with the chips."""
    count = port.intervals * port.interval
    n = port.first + np.arange(count, dtype=np.float64)
    interval = np.arange(count) // port.interval
    cells = np.zeros((len(port.satellites), 1 + OFFSET_CELLS, port.intervals), np.complex128)
    for s, satellite in enumerate(port.satellites):
        length = satellite["sign"].size
        chip = np.floor(satellite["chip_phase"] + satellite["chip_rate"] * n / ADC_RATE)
        chip = chip.astype(np.int64)
        angle = 2.0 * np.pi * satellite["doppler"] * n / ADC_RATE + satellite["carrier_phase"]
        wiped = samples[:count] * np.exp(-1j * angle)
        low = chip.min()
        span = chip.max() - low + 1
        key = interval * span + (chip - low)
        binned = (np.bincount(key, weights=wiped.real, minlength=port.intervals * span)
                  + 1j * np.bincount(key, weights=wiped.imag, minlength=port.intervals * span))
        binned = binned.reshape(port.intervals, span)
        chips = low + np.arange(span)
        offsets = [0] + [length * (j + 1) // (OFFSET_CELLS + 1) for j in range(OFFSET_CELLS)]
        for c, offset in enumerate(offsets):
            cells[s, c] = binned @ satellite["sign"][(chips + offset) % length]
    return cells


def snr(cells):
    prompt = cells[:, 0, :]
    phase = np.angle(prompt.sum(axis=1, keepdims=True))
    mean = (prompt * np.exp(-1j * phase)).real.mean(axis=1)
    offset = cells[:, 1:, :]
    variance = np.mean(offset.real ** 2 + offset.imag ** 2) / 2.0
    return (np.mean(mean ** 2) - variance / prompt.shape[1]) / variance


@np.errstate(invalid="ignore")
def loss_figures(reference, design):
    """Loss in dB, its bootstrap spread, and each SNR with its own spread. A
    design SNR at or below zero gives an infinite loss."""
    loss = db(snr(reference)) - db(snr(design))
    rng = np.random.default_rng(1)
    satellites, _, intervals = reference.shape
    draws = []
    for _ in range(BOOTSTRAP_DRAWS):
        pick_satellites = rng.integers(0, satellites, satellites)
        pick_intervals = rng.integers(0, intervals, (satellites, 1, intervals))
        a = np.take_along_axis(reference[pick_satellites], pick_intervals, axis=2)
        b = np.take_along_axis(design[pick_satellites], pick_intervals, axis=2)
        draws.append((db(snr(a)), db(snr(b))))
    draws = np.array(draws)
    # A draw whose SNR is at or below zero has an infinite loss, so the
    # spread is infinite, and not the NaN that np.std gives.
    losses = draws[:, 0] - draws[:, 1]
    spread = float(np.std(losses)) if np.all(np.isfinite(losses)) else math.inf
    return dict(loss=loss, spread=spread,
                reference=db(snr(reference)), reference_spread=float(np.std(draws[:, 0])),
                design=db(snr(design)))


def measure(folder):
    values, lists = read_trial(folder)
    if not lists["port"]:
        raise ValueError(f"{folder}: no port is measured")
    ports = {}
    for words in lists["port"]:
        port = Port(folder, values, lists, words)
        reference = correlate(port, port.reference_input())
        design = correlate(port, port.output)
        figures = loss_figures(reference, design)
        figures.update(
            signal=port.signal, case=port.case, satellites=len(port.satellites),
            intervals=port.intervals, design_blanked=float(np.mean(port.blanked)),
            ideal_blanked=float(np.mean(port.ideal_blanked())),
            cn0=port.satellites[0]["cn0"],
            expected=db(2.0 * 10 ** (port.satellites[0]["cn0"] / 10.0) * port.interval
                        / ADC_RATE),
            locks=port.locks, tones=len(port.tones), pulses=len(port.pulses),
            digest=hashlib.sha1(port.reference.tobytes()).hexdigest())
        ports[port.number] = figures
    return values, ports


# ---- Report ----
def run_time(folder):
    """CPU seconds (user and system) of the run, and the cycles it simulated."""
    try:
        words = (folder / "cpu.txt").read_text().split()
        seconds = f"{float(words[0]) + float(words[1]):.1f}"
    except (OSError, IndexError, ValueError):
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
    if not arguments:
        print("usage: mit_targets.py FOLDER...", file=sys.stderr)
        return 1
    folders = [Path(argument) for argument in arguments]
    failed = []
    known = []
    runs = {}
    for folder in folders:
        try:
            values, ports = measure(folder)
            expected = values["trial"] + ("_bypass" if values["mode"] == "bypass" else "")
            if folder.name != expected:
                raise ValueError(f"{folder}: holds trial {expected}")
            runs[(values["trial"], values["mode"])] = (values, ports)
        except (OSError, ValueError, KeyError, IndexError) as error:
            failed.append(f"{folder.name}: {error}")

    trials = sorted({trial for trial, _ in runs} | {folder.name.removesuffix("_bypass")
                                                     for folder in folders})
    print("Prompt SNR loss in dB against the double-precision correlator on the same noise")
    print(f"{'trial':<12} {'port':>4} {'signal':<6} {'case':<12} {'sats x ms':>9} "
          f"{'loss':>7} {'spread':>7} {'limit':>6} {'bypass':>7} {'spread':>7}  result")
    for trial in trials:
        mitigated = runs.get((trial, "mitigated"))
        bypass = runs.get((trial, "bypass"))
        if mitigated is None:
            failed.append(f"{trial}: no mitigated run")
            print(f"{trial:<12} missing")
            continue
        if bypass is None:
            failed.append(f"{trial}: no bypassed run")
        if bypass is not None and bypass[0]["seed"] != mitigated[0]["seed"]:
            failed.append(f"{trial}: the bypassed run has another seed")
        for number, figures in sorted(mitigated[1].items()):
            limit = LIMITS[figures["case"]][0]
            loss, spread = figures["loss"], figures["spread"]
            good = loss <= limit and spread < limit - loss
            known_miss = loss > limit and figures["case"] in KNOWN_MISSES
            if known_miss:
                known.append(f"{trial} port {number}: loss {loss:.2f} dB over {limit} dB")
            elif loss > limit:
                failed.append(f"{trial} port {number}: loss {loss:.2f} dB over {limit} dB")
            elif not good:
                failed.append(f"{trial} port {number}: spread {spread:.2f} dB not below the "
                              f"margin {limit - loss:.2f} dB")
            other = bypass[1].get(number) if bypass is not None else None
            if bypass is not None and other is None:
                failed.append(f"{trial} port {number}: not in the bypassed run")
            if other is not None and other["digest"] != figures["digest"]:
                failed.append(f"{trial} port {number}: the bypassed run has other samples")
            bypass_text = (f"{other['loss']:>7.2f} {other['spread']:>7.2f}" if other
                           else f"{'-':>7} {'-':>7}")
            print(f"{trial:<12} {number:>4} {figures['signal']:<6} {figures['case']:<12} "
                  f"{figures['satellites']:>3} x {figures['intervals']:<3} {loss:>7.2f} "
                  f"{spread:>7.2f} {limit:>6.1f} {bypass_text}  "
                  f"{'pass' if good else 'MISSED, known' if known_miss else 'FAIL'}")

    # Lock after the tone's onset
    print()
    print(f"Lock: first sample with a stage of the port locked, at most {LOCK_LIMIT} samples "
          "after the onset")
    for trial in trials:
        mitigated = runs.get((trial, "mitigated"))
        if mitigated is None:
            continue
        for number, figures in sorted(mitigated[1].items()):
            if figures["case"] != "tone":
                continue
            if len(figures["locks"]) != 1:
                failed.append(f"{trial} port {number}: {len(figures['locks'])} lock lines")
                print(f"{trial:<12} {number:>4} no lock line")
                continue
            onset, locked = int(figures["locks"][0][1]), int(figures["locks"][0][2])
            good = locked >= onset and locked - onset <= LOCK_LIMIT
            if not good:
                failed.append(f"{trial} port {number}: "
                              + ("never locked" if locked < 0 else
                                 f"locked {locked - onset} samples after the onset"))
            after = "never" if locked < 0 else f"{locked - onset} samples"
            print(f"{trial:<12} {number:>4} onset {onset}, locked after {after}  "
                  f"{'pass' if good else 'FAIL'}")

    # Plant conditions
    print()
    print("Plant: reference SNR against 2 C/N0 T within four spreads, and the share of samples "
          f"that the ideal blanker removes, {BLANKED_SHARE:.0%} +- {SHARE_TOLERANCE:.0%}")
    for (trial, mode), (_, ports) in sorted(runs.items()):
        for number, figures in sorted(ports.items()):
            text = (f"{trial:<12} {mode:<9} {number:>4} reference {figures['reference']:6.2f} dB "
                    f"+- {figures['reference_spread']:.2f}, expected {figures['expected']:.2f} dB")
            good = True
            if LIMITS[figures["case"]][1] == "clean":
                good = (abs(figures["reference"] - figures["expected"])
                        <= PLANT_SPREADS * figures["reference_spread"])
            else:
                share = figures["ideal_blanked"]
                text += f", ideal blanker {share:.2%}, block {figures['design_blanked']:.2%}"
                good = abs(share - BLANKED_SHARE) <= SHARE_TOLERANCE
            if not good:
                failed.append(f"{trial} {mode} port {number}: plant condition not met")
            print(f"{text}  {'pass' if good else 'FAIL'}")

    print()
    print("Run times")
    for folder in folders:
        seconds, cycles = run_time(folder)
        print(f"{folder.name:<20} {seconds:>6} s CPU {cycles:>10} cycles")

    print()
    for line in known:
        print(f"known miss: {line}")
    if failed:
        for line in failed:
            print(f"failed: {line}")
        return 1
    print("every mitigation target met" if not known else "every other mitigation target met")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
