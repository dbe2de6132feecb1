# ============================================================================
# pa_trk_float_model.py : double-precision correlator of the tracker
# ============================================================================
"""Double-precision reference of the tracker's channels.

The channel model of the interface specification (sections 4.1 to 4.6) is
applied to the unquantized port samples: the same code and carrier NCOs, taps,
primary and secondary codes and interval ends, with the carrier wiped off by
exp(-j 2 pi Theta / 2^32) and the sums kept in double precision. The combining
of section 6.1 follows without scaling or saturation. The NCO words stay those
of the configuration for the whole run, so a channel that received commits is
outside this model.
"""

from functools import lru_cache

import numpy as np

# ---- Constants ----
WORD = 1 << 32
CODE_WORDS = 4096
NUM_FAMILIES = 8


def field(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


class Component:
    """Words 8 to 11 (data) or 12 to 15 (pilot) of a channel configuration."""

    def __init__(self, words):
        code, init, sec, spacing = words
        self.memory = field(code, 0, 0)
        self.family = field(code, 6, 4)
        self.base = field(code, 27, 16)
        self.init_a = field(init, 13, 0)
        self.init_b = field(init, 29, 16)
        self.sec_base = field(sec, 11, 0)
        self.sec_len = field(sec, 23, 16)
        self.sec_start = field(sec, 30, 24)
        self.spacing = field(spacing, 15, 0)


class Channel:
    """One channel configuration, as the 16 words of section 7.8."""

    def __init__(self, words):
        if len(words) != 16:
            raise ValueError(f"{len(words)} configuration words, 16 expected")
        ctrl, interval = words[0], words[1]
        self.port = field(ctrl, 0, 0)
        self.enabled = (field(ctrl, 1, 1), field(ctrl, 2, 2))
        self.boc = field(ctrl, 3, 3)
        self.combine = field(ctrl, 4, 4)
        self.rotation = field(ctrl, 9, 8)
        self.code_len = field(ctrl, 29, 16)
        self.n = field(interval, 5, 0)
        self.tag = field(interval, 19, 16)
        self.start = words[2]
        self.start_epoch = field(words[3], 15, 0)
        self.code_frac = words[4]
        self.carr_frac = words[5]
        self.carr_word = words[6] - WORD if words[6] & (1 << 31) else words[6]
        self.code_rate = words[7]
        self.components = (Component(words[8:12]), Component(words[12:16]))


# ---- Codes ----
def lfsr_step(state, taps, stages):
    mask = (1 << stages) - 1
    feedback = bin(state & taps & mask).count("1") & 1
    return ((state << 1) | feedback) & mask


@lru_cache(maxsize=None)
def generator_code(family, init_a, init_b, length):
    """Chips 0 to length - 1 of a family code (section 4.5)."""
    taps_a, taps_b, stages, short_a = family
    if not 1 <= stages <= 14:
        raise ValueError(f"family with {stages} stages")
    mask = (1 << stages) - 1
    register_a, register_b = init_a & mask, init_b & mask
    chips = np.zeros(length, dtype=np.uint8)
    for i in range(length):
        chips[i] = ((register_a >> (stages - 1)) ^ (register_b >> (stages - 1))) & 1
        register_b = lfsr_step(register_b, taps_b, stages)
        if short_a and (i + 1) % short_a == 0:
            register_a = init_a & mask
        else:
            register_a = lfsr_step(register_a, taps_a, stages)
    return chips


def ram_bits(code_ram, base, count):
    """Bits 0 to count - 1 from code RAM word base on, 32 a word."""
    words = []
    for w in range((count + 31) // 32):
        address = (base + w) % CODE_WORDS
        if address not in code_ram:
            raise ValueError(f"code RAM word {address} was never written")
        words.append(code_ram[address])
    return np.array([(words[i // 32] >> (i % 32)) & 1 for i in range(count)], dtype=np.uint8)


def component_codes(channel, component, families, code_ram):
    """Primary and secondary chips of one component (sections 4.5 and 4.6)."""
    if component.memory:
        primary = ram_bits(code_ram, component.base, channel.code_len)
    else:
        primary = generator_code(tuple(families[component.family]), component.init_a,
                                 component.init_b, channel.code_len)
    if component.sec_len:
        secondary = ram_bits(code_ram, component.sec_base, component.sec_len)
    else:
        secondary = np.zeros(1, dtype=np.uint8)
    return primary, secondary


# ---- Correlator ----
def interval_ends(channel, count):
    """Sample m_e + 1 of the first `count` intervals, counted from S."""
    span = channel.n * channel.code_len * WORD
    return [-(-((i + 1) * span - channel.code_frac) // channel.code_rate) for i in range(count)]


def replica(channel, component, primary, secondary, phase):
    """+-1 replica at the code phases `phase` (units of 2^-32 chip, int64)."""
    chip = phase >> 32
    fraction = phase & (WORD - 1)
    length = channel.code_len
    index = chip % length
    epoch = chip // length
    bits = primary[index].copy()
    if not component.memory:
        bits[chip < 0] = 0
    if component.sec_len:
        bits ^= secondary[(component.sec_start + epoch) % component.sec_len]
    if channel.boc:
        bits ^= (fraction >> 31).astype(np.uint8)
    return 1.0 - 2.0 * bits


def correlate(channel, families, code_ram, samples, first, count):
    """Sums of the first `count` intervals of a channel.

    samples holds the complex port samples from sample index `first` on.
    Returns the interval ends (sample index of each interval's last sample
    plus one) and an array of shape (count, 3, 3): data, pilot and combined,
    then early, prompt and late. The data sums are rotated as the record
    gives them.
    """
    ends = interval_ends(channel, count)
    offset = channel.start - first
    if offset < 0 or offset + ends[-1] > len(samples):
        raise ValueError(f"samples {first} to {first + len(samples) - 1} do not cover the "
                         f"channel's {count} intervals from {channel.start}")
    m = np.arange(ends[-1], dtype=np.int64)
    theta = (channel.carr_frac + m * channel.carr_word) & (WORD - 1)
    wiped = samples[offset:offset + ends[-1]] * np.exp(-2j * np.pi * theta / WORD)
    code_phase = channel.code_frac + m * channel.code_rate
    bounds = np.array([0] + ends[:-1])

    sums = np.zeros((count, 3, 3), dtype=np.complex128)
    for c, component in enumerate(channel.components):
        if not channel.enabled[c]:
            continue
        primary, secondary = component_codes(channel, component, families, code_ram)
        step = component.spacing << 16
        for t, shift in enumerate((step, 0, -step)):
            chips = replica(channel, component, primary, secondary, code_phase + shift)
            sums[:, c, t] = np.add.reduceat(wiped * chips, bounds)

    # Rotation and combining of section 6.1, exact
    sums[:, 0, :] *= 1j ** channel.rotation
    if channel.combine:
        x = (sums[:, 0, 1] * np.conj(sums[:, 1, 1])).real
        sign = np.where(x >= 0, 1.0, -1.0)
        sums[:, 2, :] = sums[:, 1, :] + sign[:, None] * sums[:, 0, :]
    return np.array(ends, dtype=np.int64) + channel.start, sums
