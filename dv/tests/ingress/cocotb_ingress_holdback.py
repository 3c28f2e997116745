import os

import cocotb
from cocotb.triggers import RisingEdge, Timer

from ingress_model import knockout_holdback

# Cycles per load, for a statistical error of about 3% of the figure at p = 0.025, 2% at 0.035
# and 0.045, and 1% at 0.055, where the figure lies closest to its limit. THR_HOLDBACK_SCALE
# multiplies them.
LOADS = ((0.025, 1_000_000), (0.035, 600_000), (0.045, 300_000), (0.055, 800_000))
TOLERANCE = 0.10
FLOOR = 0.001


# held back at the ports as a 32-to-2 concentrator would (README, Known issues)
@cocotb.test(expect_fail=True)
async def holdback_against_binomial(dut):
    """Share of events held back at the event ports against the knockout binomial figure."""
    scale = float(os.environ.get("THR_HOLDBACK_SCALE", "1"))
    warmup = 2000
    inputs = len(dut.u_dut.ev_ready_o)
    rows = []
    for index, (p, base_cycles) in enumerate(LOADS):
        cycles = int(base_cycles * scale)
        dut.start_i.value = 0
        dut.threshold_i.value = int(round(p * (1 << 32)))
        dut.seed_i.value = 0x1234567 + 7919 * index
        dut.warmup_i.value = warmup
        dut.cycles_i.value = cycles
        dut.rst_ni.value = 0
        await Timer(5, unit="ns")
        dut.rst_ni.value = 1
        await Timer(5, unit="ns")
        dut.start_i.value = 1
        await RisingEdge(dut.done_o)

        offers = int(dut.offers_o.value)
        events = int(dut.events_o.value)
        held = int(dut.held_o.value)
        popped = int(dut.popped_o.value)
        # no ready may return sooner than that of an event taken at once
        assert int(dut.early_o.value) == 0, (p, int(dut.early_o.value))
        assert events > 0 and held < events, (p, events, held)
        measured = held / events
        expected = knockout_holdback(p, inputs)
        rows.append((p, expected, measured, offers / (inputs * cycles), popped, offers, cycles))

    dut._log.info("events held back at %d ports", inputs)
    dut._log.info("%8s %10s %12s %12s %8s %10s", "p", "cycles", "binomial", "measured", "ratio", "offer rate")
    for p, expected, measured, rate, _, _, cycles in rows:
        dut._log.info(
            "%8.3f %10d %12.5f %12.5f %8.3f %10.5f", p, cycles, expected, measured, measured / expected, rate
        )

    failures = []
    for p, expected, measured, _, popped, offers, _ in rows:
        # every event accepted must come out of the queue, a few cycles later at most
        assert abs(popped - offers) <= 2 * inputs, (p, popped, offers)
        if expected >= FLOOR and abs(measured / expected - 1.0) > TOLERANCE:
            failures.append(f"p={p}: binomial {expected:.5f} measured {measured:.5f}")
    assert not failures, "; ".join(failures)
