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


class MarkerOrder:
    """Tick markers and the place of every event against them, with the merge rule.

    Events stored while k markers are owed belong to epoch k and must leave the queue after marker
    k-1 and ahead of marker k. Marker k may be merged into marker k+1, which then takes its place,
    when nothing was stamped in its tick, nothing was stamped in tick k+1 before the pulse that
    ends it, and the marker ahead of k was still waiting at that pulse. Tick-closes are
    cumulative, so the merged marker closes both ticks. An event stored in the cycle of that pulse
    is stamped with tick k+1 and comes ahead of the merged marker. Whether a permitted merge takes
    place depends on when the marker ahead enters the queue, so the checks accept either outcome.
    """

    def __init__(self):
        self.ticks = []
        self.pulse_cycle = []
        self.stamped = [0]
        self.stamped_early = [0]
        self.left = [0]
        self.store_cycle = None
        self.store_count = 0
        self.next = 0
        self.out = []
        self.merged = []

    @property
    def epoch(self):
        return len(self.ticks)

    def store(self, cycle):
        """An event stored in this cycle, returns its epoch."""
        if self.store_cycle != cycle:
            self.store_cycle = cycle
            self.store_count = 0
        self.store_count += 1
        self.stamped[self.epoch] += 1
        self.left[self.epoch] += 1
        return self.epoch

    def pulse(self, cycle, ended_tick):
        """A tick pulse after the first, after the stores of its cycle."""
        in_cycle = self.store_count if self.store_cycle == cycle else 0
        self.stamped_early[self.epoch] = self.stamped[self.epoch] - in_cycle
        self.ticks.append(ended_tick)
        self.pulse_cycle.append(cycle)
        self.stamped.append(0)
        self.stamped_early.append(0)
        self.left.append(0)

    def may_merge(self, k):
        """Marker k may have been merged into marker k+1."""
        if k + 1 >= len(self.ticks) or not self.out:
            return False
        ahead_out = self.out[-1][1]
        return self.stamped[k] == 0 and self.stamped_early[k + 1] == 0 and ahead_out > self.pulse_cycle[k + 1]

    def _skip_to(self, index, what, cycle):
        while self.next < index:
            assert self.may_merge(self.next), (
                f"{what} at cycle {cycle} passes marker {self.ticks[self.next]:#x}, which may not merge")
            self.merged.append(self.next)
            self.next += 1

    def event_out(self, epoch, cycle):
        assert epoch >= self.next, f"event of epoch {epoch} after marker {self.ticks[epoch]:#x} at cycle {cycle}"
        self._skip_to(epoch, f"event of epoch {epoch}", cycle)
        self.left[epoch] -= 1

    def marker_out(self, tick, cycle):
        index = next((i for i in range(self.next, len(self.ticks)) if self.ticks[i] == tick), None)
        assert index is not None, f"marker {tick:#x} at cycle {cycle} is not owed"
        self._skip_to(index, f"marker {tick:#x}", cycle)
        waiting = sum(self.left[: index + 1])
        assert waiting == 0, f"marker {tick:#x} ahead of {waiting} events of its tick or earlier at cycle {cycle}"
        self.out.append((index, cycle))
        self.next = index + 1

    def done(self):
        return self.next == len(self.ticks) and not any(self.left)

    def out_ticks(self):
        return [self.ticks[i] for i, _ in self.out]
