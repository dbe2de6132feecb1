# ============================================================================
# pa_float_model.py : double-precision reference of one acquisition pass
# ============================================================================
"""Double-precision model of one pass on unquantized samples.

It assumes that no pass of the job waited for a result entry, so that pass p
starts at sample p K N_I.
"""

import numpy as np

# ---- Constants ----
WORD = 1 << 32
NUM_HYP = 1024
NUM_BINS = 16
ADC_RATE = 81.84e6

MODE_BPSK10 = 0
MODE_BPSK1 = 1
MODE_BOC_DIRECT = 2
MODE_BOC_SIDE = 3


class Job:
    """Job staging fields, named as the JOB_* register fields."""

    FIELDS = (
        "TAG", "PORT", "MODE", "CODE_BUF", "PERIODS", "NPART", "K", "TAP_BANK",
        "PRESUM", "OUT_SHIFT", "DUMP_SHIFT", "MAG_SHIFT", "EXCL", "CODE_LEN",
        "START_CHIP", "START_SAMPLE", "CODE_STEPS", "DOPP_STEPS", "SEC_CODE",
        "SEC_LEN", "SEC_START", "CARR_START", "CARR_STEP", "RATE",
        "CDOPP_START", "CDOPP_STEP", "LOBE",
    )

    def __init__(self, **fields):
        missing = [name for name in self.FIELDS if name not in fields]
        if missing:
            raise ValueError("job fields missing: " + ", ".join(missing))
        for name in self.FIELDS:
            setattr(self, name, int(fields[name]))

    @property
    def spc(self):
        return 6 if self.MODE == MODE_BOC_DIRECT else 2

    @property
    def interval_length(self):
        return (self.PERIODS + 1) * self.CODE_LEN * self.spc

    @property
    def intervals_per_pass(self):
        return self.K + 1

    @property
    def code_steps(self):
        return self.CODE_STEPS + 1

    def pass_steps(self, pass_index):
        return pass_index // self.code_steps, pass_index % self.code_steps

    def code_offset(self, pass_index):
        _, code_step = self.pass_steps(pass_index)
        period = self.CODE_LEN * self.spc
        start = self.START_CHIP * self.spc + self.START_SAMPLE
        return (start + NUM_HYP * code_step) % period

    def words(self, pass_index, interval):
        """Carrier and code words of one interval of a pass."""
        doppler_step, _ = self.pass_steps(pass_index)
        carrier = (self.CARR_START + doppler_step * self.CARR_STEP) % WORD
        if self.MODE == MODE_BOC_SIDE:
            lobe = self.LOBE if interval % 2 == 0 else -self.LOBE
            carrier = (carrier + lobe) % WORD
        code = (self.RATE + self.CDOPP_START + doppler_step * self.CDOPP_STEP) % WORD
        return carrier, code


# ---- Schedule ----
def partial_bounds(interval_length, partials):
    """First sample of each partial and the end, local to the interval."""
    index = np.arange(partials + 1, dtype=np.int64)
    return -((-index * interval_length) // partials)


def selections(job, last_pass):
    """Resampler decisions from the job start to the end of last_pass.

    Returns the pre-summed index of every selection and, per interval, the
    words in force with the first input and pre-summed sample they apply from
    and the carrier phase there.
    """
    group = 1 << job.PRESUM
    interval_length = job.interval_length
    selected = []
    segments = []
    resampler = 0x8000_0000
    carrier_phase = 0
    first_group = 0
    for pass_index in range(last_pass + 1):
        for interval in range(job.intervals_per_pass):
            carrier, code = job.words(pass_index, interval)
            if code == 0:
                raise ValueError("code word is zero, the resampler never selects")
            segments.append((first_group * group, first_group, carrier, carrier_phase))

            # selection n (1-based) is the first m whose step carries n times
            count = np.arange(1, interval_length + 1, dtype=np.int64)
            steps = (count * WORD - resampler + code - 1) // code
            selected.append(first_group - 1 + steps)

            total_steps = int(steps[-1])
            resampler = (resampler + total_steps * code) % WORD
            carrier_phase = (carrier_phase + total_steps * group * carrier) % WORD
            first_group += total_steps
    return np.concatenate(selected), segments


# ---- Front end ----
def wipe_off(samples, segments, last_input):
    """Carrier wipe-off of input samples 0 .. last_input with exact phases."""
    wiped = np.empty(last_input + 1, dtype=np.complex128)
    bounds = [segment[0] for segment in segments] + [last_input + 1]
    for (first, _, carrier, phase), end in zip(segments, bounds[1:]):
        if end <= first:
            continue
        offset = np.arange(end - first, dtype=np.int64)
        theta = (phase + ((offset * carrier) & (WORD - 1))) & (WORD - 1)
        wiped[first:end] = samples[first:end] * np.exp(-2j * np.pi * theta / WORD)
    return wiped


def front_end(samples, job, taps, selected, segments):
    group = 1 << job.PRESUM
    groups = int(selected[-1]) + 1
    last_input = groups * group - 1
    if len(samples) <= last_input:
        raise ValueError(f"{len(samples)} input samples, the pass needs {last_input + 1}")
    wiped = wipe_off(np.asarray(samples, dtype=np.complex128), segments, last_input)
    presummed = wiped.reshape(groups, group).sum(axis=1)

    taps = np.asarray(taps, dtype=np.float64)
    history = np.concatenate([np.zeros(len(taps) - 1, dtype=np.complex128), presummed])
    output = np.zeros(len(selected), dtype=np.complex128)
    for t, tap in enumerate(taps):
        if tap != 0.0:
            output += tap * history[selected + len(taps) - 1 - t]
    return output


# ---- Replica ----
def replica(job, code, secondary, first, count):
    """+-1 replica samples first .. first + count - 1."""
    spc = job.spc
    length = job.CODE_LEN
    r = np.arange(first, first + count, dtype=np.int64)
    chip = (r // spc) % length
    period = r // (spc * length)
    sec_index = (job.SEC_START + period) % (job.SEC_LEN + 1)
    bit = code[chip] ^ secondary[sec_index]
    if job.MODE == MODE_BOC_DIRECT:
        bit ^= ((r % 6) >= 3).astype(np.uint8)
    return 1.0 - 2.0 * bit


def correlate(samples, first_sample, bounds, job, code, secondary, offset):
    """Partial sums of every hypothesis, shape (1024, P).

    Each partial is a circular correlation of its samples with the replica
    stretch under it. The FFT length covers the samples plus 1,023 lags, so
    no lag wraps.
    """
    partials = len(bounds) - 1
    lengths = np.diff(bounds)
    size = 1 << int(np.ceil(np.log2(int(lengths.max()) + NUM_HYP)))
    sample_block = np.zeros((partials, size), dtype=np.complex128)
    replica_block = np.zeros((partials, size), dtype=np.float64)
    for p in range(partials):
        start, end = int(bounds[p]), int(bounds[p + 1])
        sample_block[p, : end - start] = samples[start:end]
        replica_block[p, : end - start + NUM_HYP - 1] = replica(
            job, code, secondary, first_sample + start + offset, end - start + NUM_HYP - 1
        )
    spectrum = np.conj(np.fft.fft(sample_block, axis=1)) * np.fft.fft(replica_block, axis=1)
    sums = np.conj(np.fft.ifft(spectrum, axis=1)[:, :NUM_HYP])
    return sums.T


# ---- Search ----
def doppler_bins(partial_sums):
    """16-point FFT across the partials, zero-padded, one row per hypothesis."""
    return np.fft.fft(partial_sums, n=NUM_BINS, axis=1)


def code_bits(code_hex, length):
    """Chips from the hex string of the code buffer words, chip 0 first."""
    value = int(code_hex, 16)
    bits = np.array([(value >> i) & 1 for i in range(length)], dtype=np.uint8)
    return bits


def secondary_bits(job):
    length = job.SEC_LEN + 1
    return np.array([(job.SEC_CODE >> s) & 1 for s in range(length)], dtype=np.uint8)


def run_pass(samples, job, taps, code, pass_index=0):
    """Cells of one pass, shape (1024, 16), from the job's input samples.

    samples holds complex input samples from the job's first input sample
    j = 0, code holds the primary chips (0 or 1) and taps the first NTAPS + 1
    taps of the bank.
    """
    code = np.asarray(code, dtype=np.uint8)
    if len(code) < job.CODE_LEN:
        raise ValueError(f"{len(code)} chips, CODE_LEN is {job.CODE_LEN}")
    secondary = secondary_bits(job)
    selected, segments = selections(job, pass_index)
    resampled = front_end(samples, job, taps, selected, segments)

    interval_length = job.interval_length
    bounds = partial_bounds(interval_length, job.NPART)
    offset = job.code_offset(pass_index)
    first_interval = pass_index * job.intervals_per_pass
    cells = np.zeros((NUM_HYP, NUM_BINS), dtype=np.float64)
    for interval in range(job.intervals_per_pass):
        first_sample = (first_interval + interval) * interval_length
        block = resampled[first_sample : first_sample + interval_length]
        sums = correlate(block, first_sample, bounds, job, code, secondary, offset)
        cells += np.abs(doppler_bins(sums)) ** 2
    return cells


def selected_inputs(job, pass_index=0):
    """Pre-summed index of every selection of the pass, and the last input sample."""
    selected, _ = selections(job, pass_index)
    first = pass_index * job.intervals_per_pass * job.interval_length
    group = 1 << job.PRESUM
    return selected[first:], (int(selected[-1]) + 1) * group - 1


# ---- Expected cell ----
def expected_cell(job, taps, chip_phase, chip_rate, doppler, first_index=0, pass_index=0):
    """Nearest hypothesis and bin of a signal, from its code phase and Doppler.

    chip_phase is the signal's chip count at input index 0 of the port,
    first_index the input index of the job's sample j = 0. Each resampled
    sample is placed at the middle of its group, less the delay of the taps'
    centroid, and the hypothesis is the mean alignment over the pass. The
    replica sample r stands for the chip time from r to r + 1 samples, so
    the best hypothesis leaves the signal half a sample into it.
    """
    selected, _ = selected_inputs(job, pass_index)
    group = 1 << job.PRESUM
    taps = np.asarray(taps, dtype=np.float64)
    weight = taps.sum()
    centroid = (np.arange(len(taps)) * taps).sum() / weight if weight != 0 else (len(taps) - 1) / 2
    instant = first_index + selected * group + (group - 1) / 2 - centroid * group
    phase = chip_phase + chip_rate * instant / ADC_RATE
    first = pass_index * job.intervals_per_pass * job.interval_length
    n = first + np.arange(len(selected), dtype=np.float64)
    period = job.CODE_LEN * job.spc
    alignment = np.mean(job.spc * phase - n) - 0.5 - job.code_offset(pass_index)
    hypothesis = int(np.floor(alignment + 0.5)) % period

    carrier, code = job.words(pass_index, 0)
    residual = doppler - carrier * ADC_RATE / WORD
    residual = (residual + ADC_RATE / 2) % ADC_RATE - ADC_RATE / 2
    resampled_rate = ADC_RATE * code / WORD / group
    partial_time = job.interval_length / (job.NPART * resampled_rate)
    bin_index = int(np.floor(residual * NUM_BINS * partial_time + 0.5)) % NUM_BINS
    return hypothesis, bin_index
