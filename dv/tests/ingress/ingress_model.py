"""Reference figures and models for the ingress unit, written from its specification."""

import numpy as np
from scipy.stats import binom

NUM_OUTPUTS = 4
FRAC = 1 << 16
TICK_AHEAD = 63

DROP_POLICE = 0
DROP_RANGE = 1
DROP_DISABLED = 2


def knockout_holdback(p, inputs, outputs=NUM_OUTPUTS):
    """Expected fraction of offers beyond `outputs` when each of `inputs` offers with probability p."""
    k = np.arange(inputs + 1)
    pmf = binom.pmf(k, inputs, p)
    return float((np.maximum(k - outputs, 0) * pmf).sum() / (inputs * p))


class Bucket:
    """One token bucket with 16 fractional bits: take, refill, then cap."""

    def __init__(self, width):
        self.level = (1 << width) - 1

    def conforms(self):
        return self.level >= FRAC

    def step(self, enable, rate, depth, take):
        cap = depth * FRAC
        if not enable:
            self.level = cap
        else:
            self.level = min(self.level - (FRAC if take else 0) + rate, cap)


class Policer:
    """Both buckets of one core. A rate counts from the cycle after it is written."""

    def __init__(self):
        self.peak = Bucket(8 + 16)
        self.sustained = Bucket(12 + 16)
        self.rates = (0, 0)

    def conforms(self, cfg):
        return (not cfg["enable"]) or (self.peak.conforms() and self.sustained.conforms())

    def step(self, cfg, take):
        peak_rate, sustained_rate = self.rates
        self.peak.step(cfg["enable"], peak_rate, cfg["peak_depth"], take)
        self.sustained.step(cfg["enable"], sustained_rate, cfg["burst"], take)
        self.rates = (cfg["peak_rate"], cfg["sustained_rate"])


def check_event(enabled, ev_tick, stamp, conform):
    """Outcome of one accepted event: None when stored, else the drop cause."""
    if not enabled:
        return DROP_DISABLED
    ahead = (ev_tick - stamp) & 0xFFFF
    if not 1 <= ahead <= TICK_AHEAD:
        return DROP_RANGE
    if not conform:
        return DROP_POLICE
    return None


# event fields, most significant first
EVENT_FIELDS = (("chip", 4), ("core", 7), ("neuron", 14), ("tick", 16), ("payload", 8), ("flags", 15))


def pack_event(ev):
    value = 0
    for name, width in EVENT_FIELDS:
        value = (value << width) | (ev[name] & ((1 << width) - 1))
    return value


def unpack_event(value):
    ev = {}
    for name, width in reversed(EVENT_FIELDS):
        ev[name] = value & ((1 << width) - 1)
        value >>= width
    return ev
