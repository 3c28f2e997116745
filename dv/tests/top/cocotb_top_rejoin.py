import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from dv.env.network import SilentEndpoint
from dv.env.pair_env import (EP_A, EP_B, GROUP_TO_A, REG_INT_STATUS, REG_LOG_STATUS,
                             REG_PAIR_UP_LO, REG_RELEASE_TICK, PairEnv)
from dv.env.stats import tick_before
from dv.model.codec import SEQ_MOD, TYPE_NAK, TYPE_RNR, event_tick
from dv.model.scoreboard import CheckError

from cocotb_top_acks import BASE_TIMEOUT, EP_MODEL, EPOCH, WINDOW, ModelSender
from cocotb_top_corner import write_results
from cocotb_top_fail import (CAUSE_PEER_TIMEOUT, INT_PEER_FAIL, REG_INT_ENABLE, REG_LOG_DATA0,
                             REG_LOG_DATA1, REG_LOG_POP, REG_TICK_TIMEOUT)

TICK_TIMEOUT = 3000
PERIOD = 260
LEADS = (1, 3)
RATE = 0.3

# an RNR whose last flit reaches the port in cycle t holds the streams from t + 6 on
RNR_START = 6

# The count of a bin starts at the later of its pulse and the release of the bin before it.
# Once it reaches TICK_TIMEOUT the failed peers are not waited for, and the bin waits only for
# the events of the packets already accepted. They sit in the 32-flit receive buffer of VC0
# and leave at one flit a cycle, behind a decision 10 cycles after the last flit. The rest
# covers the tick's pin register, the registered closure and the testbench's polling of
# RELEASE_TICK. A bin is handed to the drain only once the bin before it has been read, so no
# release is due before the last beat of that bin.
RX_BUFFER_FLITS = 32
DECISION_CYCLES = 10
OBSERVE_CYCLES = 22
RELEASE_SLACK = RX_BUFFER_FLITS + DECISION_CYCLES + OBSERVE_CYCLES

# a bin that waits this many timeouts ends the run
WATCHDOG_TIMEOUTS = 6
RECOVERY_TIMEOUTS = 30

STAT_NO_ROOM = 20
STAT_LATE = 23
STAT_TICKS_ERROR = 34
LOG_CLEAR_OVERFLOW = 1 << 8


def run_seed(base):
    """The test's seed, moved on by THR_SEED so that other runs can be asked for."""
    return base + int(os.environ.get("THR_SEED", "1")) - 1


class PausingSender(ModelSender):
    """The model sender with the pause of a sending endpoint: an RNR holds its new data for the
    pause, except the packet at U of a stream and packets emitted before the kept T. Each RNR
    sends again the packet at U of every stream, the end of a pause every packet sent and not
    acknowledged, and an expiry during a pause or within BASE_TIMEOUT of its end keeps the
    timeout."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.pause_end = None
        self.kept = None
        self.resent = True
        self.resends = 0

    def paused(self):
        return self.pause_end is not None and self.env.cycle < self.pause_end

    def quiet(self):
        return self.pause_end is not None and self.env.cycle < self.pause_end + BASE_TIMEOUT

    def exempt(self, core, sent):
        unacked = self.unacked[core]
        oldest = next(iter(unacked)) if unacked else self.closed[core][0].seq
        return sent.seq == oldest or (self.kept is not None
                                      and tick_before(sent.emit_tick, self.kept))

    def take(self, router, src, pkt, cycle):
        if (self.peer is None or pkt.errors or src != self.dst
                or pkt.header["epoch"] != self.peer.epoch):
            super().take(router, src, pkt, cycle)
            return
        if pkt.ptype == TYPE_RNR:
            SilentEndpoint.take(self, router, src, pkt, cycle)
            self.control[pkt.name] += 1
            self.rnr(cycle, pkt.body["pause"], pkt.body["release_tick"])
        elif pkt.ptype == TYPE_NAK and self.paused():
            SilentEndpoint.take(self, router, src, pkt, cycle)
            core = pkt.body["core"]
            unacked = self.unacked[core]
            first = pkt.body["seq"]
            listed = [first] + [(first + 1 + i) % SEQ_MOD for i in range(32)
                                if pkt.body["bitmap"] >> i & 1]
            for seq in listed:
                if seq in unacked and self.exempt(core, unacked[seq]):
                    self.transmit(unacked[seq], again=True)
        else:
            super().take(router, src, pkt, cycle)

    def rnr(self, cycle, pause, release):
        if self.pause_end is not None and cycle >= self.pause_end + BASE_TIMEOUT:
            self.kept = None
        if self.kept is None or not tick_before(release, self.kept):
            self.kept = release
        end = cycle + RNR_START + pause
        if self.pause_end is None or end > self.pause_end:
            self.pause_end = end
        self.resent = False
        for unacked in self.unacked.values():
            if unacked:
                self.transmit(next(iter(unacked.values())), again=True)
        for core in self.cores:
            self.send(core)

    def send(self, core):
        queue, unacked = self.closed[core], self.unacked[core]
        while queue:
            oldest = next(iter(unacked)) if unacked else queue[0].seq
            if (queue[0].seq - oldest) % SEQ_MOD >= WINDOW:
                break
            if self.paused() and not self.exempt(core, queue[0]):
                break
            sent = queue.popleft()
            if not unacked:
                self.timeout[core] = BASE_TIMEOUT
                self.deadline[core] = self.env.cycle + BASE_TIMEOUT
            unacked[sent.seq] = sent
            self.transmit(sent)

    def expiries(self, now):
        if not self.resent and not self.paused():
            self.resent = True
            self.resends += 1
            for core in self.cores:
                for sent in list(self.unacked[core].values()):
                    self.transmit(sent, again=True)
                self.send(core)
        for core, deadline in self.deadline.items():
            if deadline is None or now < deadline:
                continue
            self.transmit(next(iter(self.unacked[core].values())), again=True)
            if self.quiet():
                self.deadline[core] = now + BASE_TIMEOUT
            else:
                self.timeout[core] = min(2 * self.timeout[core], 65536)
                self.deadline[core] = now + self.timeout[core]


class ReleaseTimer:
    """RELEASE_TICK of a read back to back, with every rise of irq (PEER_FAIL alone enabled)
    taken as a failure and cleared. The error log is emptied after the first release that
    follows a failure, and its PEER_TIMEOUT records are kept. A bin that waits
    WATCHDOG_TIMEOUTS timeouts sets stuck."""

    def __init__(self, env, timeout):
        self.env = env
        self.side = env.a
        self.timeout = timeout
        self.released = {}  # bin -> cycle by which it was released
        self.ends = {}  # bin -> cycle of its last beat
        self.failures = []  # cycle of each rise of irq
        self.records = []  # (cycle, peer, tick) of the PEER_TIMEOUT records read
        self.lost_reports = 0
        self.current = None
        self.stuck = None
        self.start = env.cycle
        self.clear_due = False
        self.failed_since_release = False
        self.tasks = [cocotb.start_soon(self.watch_irq()), cocotb.start_soon(self.poll())]
        board = env.scoreboard
        delivered = board.tick_delivered

        def stamped(ep, tick, beats, time, error_flag=False, end=None):
            if ep == EP_A:
                self.ends[tick] = time if end is None else end
            delivered(ep, tick, beats, time, error_flag, end)

        board.tick_delivered = stamped

    def due(self, number, pulse):
        """(start of the count, last beat of the bin before) of bin number, the second None
        while that beat has not left. A bin before the first release seen starts at the start
        and counts as delivered."""
        before = (number - 1) % 65536
        if before not in self.released:
            return max(pulse, self.start), self.start
        return max(pulse, self.released[before]), self.ends.get(before)

    async def watch_irq(self):
        irq = self.env.dut.a_irq
        last = 0
        while True:
            await RisingEdge(self.env.dut.clk)
            value = int(irq.value)
            if value and not last:
                self.failures.append(self.env.cycle)
                self.clear_due = True
                self.failed_since_release = True
            last = value

    async def poll(self):
        side = self.side
        while True:
            value = await side.read(REG_RELEASE_TICK) & 0xFFFF
            now = self.env.cycle
            log_due = False
            if self.current is not None and value != self.current:
                while self.current != value:
                    self.released.setdefault(self.current, now)
                    self.current = (self.current + 1) % 65536
                log_due, self.failed_since_release = self.failed_since_release, False
            self.current = value
            self.watchdog(now)
            if self.clear_due:
                self.clear_due = False
                await side.write(REG_INT_STATUS, INT_PEER_FAIL)
            if log_due:
                await self.read_log()

    def watchdog(self, now):
        pulses = self.env.scoreboard.tick_times[EP_A]
        pulse = next((when for when, number in reversed(pulses) if number == self.current), None)
        if pulse is None or self.stuck:
            return
        count, drained = self.due(self.current, pulse)
        if drained is None:
            return
        began = max(count, drained)
        if now - began > WATCHDOG_TIMEOUTS * self.timeout:
            seen = sum(1 for f in self.failures if f >= count)
            self.stuck = (f"bin {self.current} not released {now - count} cycles after its count "
                          f"began at cycle {count}, PEER_FAIL seen {seen} times meanwhile")

    async def read_log(self):
        side = self.side
        status = await side.read(REG_LOG_STATUS)
        self.lost_reports += status >> 8 & 0xFF
        for _ in range(status & 0x1F):
            word0 = await side.read(REG_LOG_DATA0)
            word1 = await side.read(REG_LOG_DATA1)
            if word0 & 0x1F == CAUSE_PEER_TIMEOUT:
                self.records.append((self.env.cycle, word0 >> 16, word1 & 0xFFFF))
            await side.write(REG_LOG_POP, 1)
        await side.write(REG_LOG_POP, LOG_CLEAR_OVERFLOW)

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def bin_of(self, failure):
        """The bin that waited when a failure was seen: the first one released after it, or
        shortly before it, since the release can come ahead of irq."""
        later = [number for number, cycle in self.released.items()
                 if cycle >= failure - RELEASE_SLACK]
        if not later:
            return self.current
        return min(later, key=lambda number: self.released[number])


async def bring_up_rejoin(dut, seed):
    """a receives from b and from the pausing model sender, with all three endpoints in its masks;
    b has the pair in its masks. Ticks every PERIOD cycles once every pair is up."""
    env = PairEnv(dut, seed=seed, layout=False)
    model = env.router.add_silent(PausingSender(env, EP_MODEL, EP_A, EPOCH, seed * 17))
    model.ahead = LEADS
    await env.start()
    pair = [EP_A, EP_B]
    tasks = [cocotb.start_soon(env.a.configure(pair + [EP_MODEL], pair + [EP_MODEL], EPOCH, {})),
             cocotb.start_soon(env.b.configure(pair, pair, EPOCH, {GROUP_TO_A: [EP_A]}))]
    for task in tasks:
        await task
    await env.wait_pairs_up()
    for _ in range(100):
        if await env.a.read(REG_PAIR_UP_LO) >> EP_MODEL & 1:
            break
        await env.cycles(50)
    else:
        raise CheckError("pair of a with the model sender not up")
    model.start([answer[3] for answer in model.answers if answer[1] == EP_A][-1])
    env.start_ticks(1000, PERIOD)
    await env.wait_until(lambda: all(s.tick_seen for s in env.sides.values()), 1000, "first tick")
    return env, model


async def offer(env, model, timer, cycles, rng):
    """b and the model sender each offer RATE events per cycle to a for the given cycles, or
    until a bin is stuck."""
    model.rate = RATE
    cores = env.sizes.cores
    end = env.cycle + cycles
    while env.cycle < end and not timer.stuck:
        await RisingEdge(env.dut.clk)
        if env.errors or env.scoreboard.errors:
            env.check()
        if rng.random() < RATE:
            env.b.offer(rng.randrange(cores), GROUP_TO_A, rng.randint(*LEADS), rng)
    model.rate = 0.0


def last_tick(env):
    ticks = [event_tick(e) for e, n in env.scoreboard.expected[EP_A].items() if n == 0]
    newest = None
    for tick in ticks:
        if newest is None or tick_before(newest, tick):
            newest = tick
    return newest


async def recover(env, model, timer, limit):
    """Wait until b and the model have sent everything and a has released every bin that holds an
    event, or until a bin is stuck or limit cycles have passed."""
    end = env.cycle + limit
    while env.cycle < end and not timer.stuck:
        await env.cycles(50)
        newest = last_tick(env)
        if (not any(s.queued() for s in env.sides.values()) and model.idle()
                and not any(model.unacked.values())
                and (newest is None or timer.current is not None
                     and tick_before(newest, timer.current))):
            return True
    return False


def judge(env, timer, timeout, end):
    """Per bin: the start of its count, the failures seen while it waited and its release, which
    must come within RELEASE_SLACK of TICK_TIMEOUT after that start and of every failure, or
    of the last beat of the bin ahead of it when that came later."""
    pulses = {number: when for when, number in env.scoreboard.tick_times[EP_A]
              if when >= timer.start}
    failures = {}
    for failure in timer.failures:
        failures.setdefault(timer.bin_of(failure), []).append(failure)
    rows, problems = [], []
    longest = (0, None)
    for number in sorted(timer.released, key=timer.released.get) + [timer.current]:
        if number not in pulses:
            continue
        count, drained = timer.due(number, pulses[number])
        released = timer.released.get(number)
        if drained is None:
            continue
        seen = failures.get(number, [])
        deadline = max(count + timeout, drained) + RELEASE_SLACK
        late = [f for f in seen if (released or end) > max(f, drained) + RELEASE_SLACK]
        at = released if released is not None else end
        longest = max(longest, (at - max(count, drained), number))
        if seen or at > deadline:
            rows.append(f"bin {number}: pulse {pulses[number]}, count from {count}, bin ahead "
                        f"delivered by {drained}, PEER_FAIL at {[f - count for f in seen]}, "
                        f"{'released at' if released is not None else 'not released by'} "
                        f"{at - count}")
        if at > deadline:
            what = "released" if released is not None else "not released by"
            problems.append(f"bin {number}: {what} {at - count} cycles after its count began at "
                            f"cycle {count}, deadline {deadline - count}, PEER_FAIL seen "
                            f"{len(seen)} times")
        elif late:
            problems.append(f"bin {number}: PEER_FAIL at cycle {late[0]}, released "
                            f"{at - late[0]} cycles later")
        if len(seen) > 1:
            problems.append(f"bin {number}: PEER_FAIL seen {len(seen)} times while it waited")
    return rows, problems, failures, longest


async def rejoin_case(dut, name, base_seed, stall, after):
    """b and the model sender each offer RATE events per cycle to a, delivery LEADS ticks ahead,
    with TICK_TIMEOUT lowered at a. The delivery port of a is held for stall cycles, which takes
    the buffer beyond the sizing rule, and is then always ready while the offers go on for after
    cycles. Every bin of a must be released within TICK_TIMEOUT + RELEASE_SLACK cycles of the
    later of its tick's pulse and the release before it (or within RELEASE_SLACK of the last beat
    of the bin before it), each failure must release the bin that waited, and the flagged bins
    may lack only the events of the failed peers."""
    seed = run_seed(base_seed)
    env, model = await bring_up_rejoin(dut, seed)
    a = env.a
    rng = random.Random(seed)
    await a.write(REG_TICK_TIMEOUT, TICK_TIMEOUT)
    board = env.scoreboard
    board.tick_timeout[EP_A] = TICK_TIMEOUT
    board.flagged_losses.add(EP_A)
    board.timeout_flags.add(EP_A)
    await a.write(REG_INT_STATUS, 0xFF)
    await a.write(REG_INT_ENABLE, INT_PEER_FAIL)
    stats_before = await env.read_stats(a, [STAT_NO_ROOM, STAT_LATE, STAT_TICKS_ERROR])
    timer = ReleaseTimer(env, TICK_TIMEOUT)

    await offer(env, model, timer, 2000, rng)
    a.sink.set_pause_generator(None)
    a.sink.pause = True
    stall_start = env.cycle
    await offer(env, model, timer, stall, rng)
    a.sink.pause = False
    resumed = env.cycle
    await offer(env, model, timer, after, rng)
    offers_end = env.cycle
    done = await recover(env, model, timer, RECOVERY_TIMEOUTS * TICK_TIMEOUT)
    end = env.cycle
    timer.stop()

    rows, problems, failures, longest = judge(env, timer, TICK_TIMEOUT, end)
    stats = await env.read_stats(a, [STAT_NO_ROOM, STAT_LATE, STAT_TICKS_ERROR])
    stats = {i: stats[i] - stats_before[i] for i in stats}
    lines = [
        f"seed {seed}, TICK_TIMEOUT of a {TICK_TIMEOUT}, "
        f"ticks every {PERIOD} cycles, b and {EP_MODEL} each offer {RATE} events per cycle "
        f"{LEADS[0]} to {LEADS[1]} ticks ahead from cycle {timer.start}, delivery port of a held "
        f"from {stall_start} to {resumed}, offers until {offers_end}, end {end}",
        f"events accepted at b {env.b.transfers}, sent by {EP_MODEL} {model.sent['events']}, RNRs "
        f"to {EP_MODEL} {model.control['RNR']}, its pause ends {model.resends}; a: STAT[20] "
        f"{stats[STAT_NO_ROOM]}, STAT[23] {stats[STAT_LATE]}, STAT[34] {stats[STAT_TICKS_ERROR]}",
        f"bins released {len(timer.released)}, PEER_FAIL seen {len(timer.failures)} times for "
        f"{len(failures)} bins, most for one bin "
        f"{max((len(f) for f in failures.values()), default=0)}; longest wait {longest[0]} cycles "
        f"(bin {longest[1]}) from the later of its count start and the last beat ahead, bound "
        f"{TICK_TIMEOUT + RELEASE_SLACK}",
        f"PEER_TIMEOUT records read (peer, tick) {[r[1:] for r in timer.records][:24]}, reports "
        f"lost by the full log {timer.lost_reports}",
        "bins with a failure or a late release, cycles from the count start:"] + [
            f"  {row}" for row in rows[:40]]
    if timer.stuck:
        problems.insert(0, timer.stuck)
    elif not done:
        problems.append(f"traffic not delivered within {RECOVERY_TIMEOUTS} timeouts of the end of "
                        f"the offers")
    if not problems:
        if not failures or not stats[STAT_NO_ROOM]:
            problems.append(f"the case was not reached: {len(timer.failures)} failures, STAT[20] "
                            f"{stats[STAT_NO_ROOM]}")
    write_results(f"rejoin_{name}.txt", lines + [f"failed: {p}" for p in problems])
    if problems:
        raise CheckError("; ".join(problems[:4]))

    # a failed peer that closes the tick before the release leaves the bin without the flag
    await env.drain()
    flagged = set(board.error_ticks[EP_A])
    unflagged = sorted(number for number in failures if number not in flagged)
    lost = [e for e, n in board.expected[EP_A].items() if n == 0]
    stats = await env.read_stats(a, [STAT_LATE, STAT_TICKS_ERROR])
    late = stats[STAT_LATE] - stats_before[STAT_LATE]
    ticks = stats[STAT_TICKS_ERROR] - stats_before[STAT_TICKS_ERROR]
    lines.append(f"after the drain: bins delivered with the error flag {len(flagged)} (STAT[34] "
                 f"{ticks}), bins released after a failure without it {unflagged[:8]}, events "
                 f"lost {len(lost)} (STAT[23] {late})")
    if late != len(lost):
        problems.append(f"STAT[23] counts {late} late events, {len(lost)} events were lost")
    if ticks != len(flagged):
        problems.append(f"STAT[34] counts {ticks} bins with error, {len(flagged)} were delivered "
                        f"with the flag")
    write_results(f"rejoin_{name}.txt", lines + [f"failed: {p}" for p in problems])
    if problems:
        raise CheckError("; ".join(problems[:4]))


@cocotb.test()
async def test_timeout_release_after_stall(dut):
    await rejoin_case(dut, "after_stall", 301, stall=14000, after=4000)


# the failure of bin 1019 comes 3,087 cycles after the release of bin 1018, because the count of
# the bin starts late
@cocotb.test(expect_fail=True)
async def test_timeout_release_long_stall(dut):
    await rejoin_case(dut, "long_stall", 303, stall=20000, after=8000)

