import random

import cocotb

from dv.model import codec
from dv.rxmodel.scoreboard import (ERR_CRC, ERR_DEST, ERR_FIELD, ERR_LENGTH, ERR_ROB_FULL,
                                   ERR_SOURCE, ERR_TYPE)
from rxpath_env import Item, RxPathEnv, pause_alternate, pause_long, pause_random

PEERS = {1: [0, 1, 2], 9: [0, 3], 17: [1, 2, 7]}
SUBS = (1, 9, 17, 22)


async def bring_up(dut, seed, peers=PEERS, first_tick=100, **settings):
    env = RxPathEnv(dut, seed, peers, subs=SUBS, **settings)
    await env.start()
    env.first_tick(first_tick)
    await env.wait(70)
    return env


def random_traffic(env, count, spread=4, sizes=(1, 14)):
    for _ in range(count):
        ep = env.rng.choice(sorted(env.peers))
        core = env.rng.choice(env.peer_cores[ep])
        env.send(env.produce(ep, core, count=env.rng.randint(*sizes), spread=spread))


async def run_ticks(env, ticks, per_tick, period, **traffic):
    for _ in range(ticks):
        random_traffic(env, per_tick, **traffic)
        await env.wait(period)
        env.next_tick()


@cocotb.test()
async def exactly_once(dut):
    env = await bring_up(dut, 11, first_tick=65510)
    env.sink.set_pause_generator(pause_random(random.Random(12), 0.3))
    env.reorder_depth = 4
    await run_ticks(env, 40, 14, 300)
    await env.finish()
    env.result()


@cocotb.test()
async def sequence_wrap(dut):
    peers = {1: [0, 4], 9: [2]}
    env = await bring_up(dut, 21, peers=peers)
    await env.walk(1, 0, 65500)
    env.reorder_depth = 6
    env.drop_p = 0.05
    env.dup_p = 0.1
    env.retx_after = 400
    env.sink.set_pause_generator(pause_random(random.Random(22), 0.2))
    for _ in range(12):
        for _ in range(6):
            env.send(env.produce(1, 0, spread=3))
        random_traffic(env, 3, spread=3)
        await env.wait(250)
        env.next_tick()
    await env.finish()
    ctx = env.model.context(1, 0)
    if ctx.expected >= 65500 or ctx.expected < 16:
        env.fail(f"context (1, 0) ended at {ctx.expected}, the wrap was not crossed")
    if not ctx.duplicates:
        env.fail("no duplicate reached context (1, 0) across the wrap")
    env.result()


@cocotb.test()
async def old_tick_close(dut):
    peers = {1: [0, 1], 9: [3]}
    env = await bring_up(dut, 31, peers=peers, tc_resend=400)
    peer = env.peers[1]
    for _ in range(2):
        env.send(env.produce(1, 0, spread=1), network=False)
    env.send(env.produce(9, 3, spread=1), network=False)
    await env.wait(200)
    ended = env.next_tick(close=False)
    old = env.send_close(peer, ended)
    env.send_close(env.peers[9], ended)
    await env.wait(200)

    held = [env.produce(1, 0, spread=1) for _ in range(2)]
    for sent in held:
        sent.hold = True
    await env.wait(100)
    ended = env.next_tick(close=False)
    env.send_close(peer, ended)
    env.send_close(env.peers[9], ended)
    await env.wait(100)
    env.queue(rxpath_item(old))
    await env.wait(600)
    if env.model.next_delivery != (ended + 1) % 65536:
        env.fail(f"after an old tick-close the next delivery is {env.model.next_delivery}, "
                 f"expected {(ended + 1) % 65536}")
    if env.rel_tick != (ended + 1) % 65536:
        env.fail(f"release tick {env.rel_tick} after an old tick-close, expected {(ended + 1) % 65536}")
    for sent in held:
        sent.hold = False
        env.send(sent, network=False)
    await env.wait_until(lambda: env.model.next_delivery == (ended + 2) % 65536, 3000,
                         "release once the held packets arrive")

    # a lost tick-close is sent again from current state by the peer timer
    env.tc_drop_p = 1.0
    random_traffic(env, 6, spread=2)
    await env.wait(200)
    env.next_tick()
    env.tc_drop_p = 0.0
    await env.finish()
    env.result()


@cocotb.test()
async def tick_close_waits_for_release(dut):
    """The tick-close for t + 1 arrives before bin t + 1 is released, and a packet of t + 1 is
    missing: bin t + 1 waits only for the missing packet of t."""
    peers = {1: [0, 1], 9: [3]}
    env = await bring_up(dut, 61, peers=peers)
    missing_first = env.produce(1, 0, spread=1)
    missing_first.hold = True
    env.send(env.produce(1, 1, spread=1), network=False)
    env.send(env.produce(9, 3, spread=1), network=False)
    await env.wait(200)
    first = env.next_tick()
    env.send(env.produce(1, 0, spread=1), network=False)
    missing_next = env.produce(1, 1, spread=1)
    missing_next.hold = True
    env.send(env.produce(9, 3, spread=1), network=False)
    await env.wait(200)
    env.next_tick()
    await env.wait(300)
    if env.rel_tick != (first + 1) % 65536:
        env.fail(f"release tick {env.rel_tick} with a packet of tick {first} missing")
    if newest_of(env, 1) != first % 65536:
        env.fail(f"newest tick-close of peer 1 is {newest_of(env, 1)} before bin {first + 1} was "
                 f"released, expected {first}")

    missing_first.hold = False
    env.send(missing_first, network=False)
    await env.wait_until(lambda: env.rel_tick == (first + 2) % 65536, 1000,
                         f"release of bin {first + 1} with a packet of tick {first + 1} missing")
    await env.wait(300)
    if env.rel_tick != (first + 2) % 65536:
        env.fail(f"release tick {env.rel_tick} with a packet of tick {first + 1} missing")
    missing_next.hold = False
    env.send(missing_next, network=False)
    await env.wait_until(lambda: env.rel_tick == (first + 3) % 65536, 1000,
                         f"release of bin {first + 2} once the last packet arrives")
    await env.finish()
    env.result()


def rxpath_item(packet):
    return Item(packet, "tclose")


@cocotb.test()
async def lost_ack_after_release(dut):
    env = await bring_up(dut, 41)
    first = env.produce(1, 0, count=3, spread=1)
    second = env.produce(1, 0, count=2, spread=2)
    env.send(first, network=False)
    env.send(second, network=False)
    random_traffic(env, 4, spread=1)
    await env.wait(200)
    env.next_tick()
    await env.wait_until(lambda: env.model.next_delivery == (env.tick + 1) % 65536, 3000,
                         "release of the first tick")
    duplicates = env.model.context(1, 0).duplicates
    env.send(first, network=False)
    await env.wait(100)
    env.send(second, network=False)
    await env.settle()
    if env.model.context(1, 0).duplicates != duplicates + 2:
        env.fail("the late copies were not classed as duplicates")
    random_traffic(env, 4, spread=2)
    await env.wait(200)
    env.next_tick()
    await env.finish()
    env.result()


@cocotb.test()
async def delivery_backpressure(dut):
    env = await bring_up(dut, 51)
    env.reorder_depth = 3
    env.sink.set_pause_generator(pause_long(random.Random(52)))
    await run_ticks(env, 14, 12, 300)
    env.sink.set_pause_generator(pause_alternate())
    await run_ticks(env, 6, 12, 300)
    env.sink.set_pause_generator(pause_random(random.Random(53), 0.9))
    await run_ticks(env, 4, 10, 300)
    env.sink.set_pause_generator(pause_random(random.Random(54), 0.5))
    await env.finish()
    env.result()


async def fill_reorder(env, peer_ep, emit):
    """Send far-future events until the reorder buffer refuses one."""
    cores = env.peer_cores[peer_ep]
    spent = 0
    while not env.model.counts[ERR_ROB_FULL] and spent < 800:
        if len(env.queues[codec.VC_DATA]) < 3:
            core = cores[spent % len(cores)]
            ticks = [emit + 1 + env.rng.randrange(env.rel_tick - emit % 65536 + 62) for _ in range(14)]
            env.send(env.produce_at(peer_ep, core, ticks, emit), network=False)
            spent += 1
        await env.wait(8)
    await env.settle(100)
    return spent


@cocotb.test()
async def full_reorder_retransmission(dut):
    peers = {1: [0, 1, 2, 3], 9: [0]}
    env = await bring_up(dut, 61, peers=peers)
    env.model.check_rnr = False
    env.retx_after = 10**9
    gating = env.produce_at(9, 0, [env.tick + 4, env.tick + 5, env.tick + 5, env.tick + 6])
    gating.hold = True
    await env.wait(100)
    env.next_tick()
    await env.wait(100)
    env.next_tick()
    await env.wait(300)
    blocked = env.rel_tick
    filled = await fill_reorder(env, 1, env.tick)
    free = int(dut.rob_free_o.value)
    env.log.info("%d packets sent, %d refused, %d blocks free, release tick %d", filled,
                 env.model.counts[ERR_ROB_FULL], free, env.rel_tick)
    if not env.model.counts[ERR_ROB_FULL]:
        env.fail("the reorder buffer never refused a packet")
    if env.rel_tick != blocked:
        env.fail(f"tick {blocked} released before its gating packet arrived")
    accepted = env.model.counts["accepted"]
    gating.hold = False
    env.send(gating, network=False)
    await env.settle(100)
    if env.model.counts["accepted"] != accepted + 1 or not gating.accepted:
        env.fail(f"gating packet refused with {free} blocks free and reserve "
                 f"{env.settings['rob_reserve']}")
    else:
        await env.wait_until(lambda: env.rel_tick != blocked, 3000, "release after the gating packet")
    env.retx_after = 300
    await env.finish(period=150, limit_ticks=90)
    env.result()


@cocotb.test()
async def rnr_on_refusal(dut):
    peers = {1: [0, 1, 2, 3], 9: [0]}
    env = await bring_up(dut, 71, peers=peers, rnr_pause=300)
    env.retx_after = 10**9
    gating = env.produce(9, 0, count=2, spread=6)
    gating.hold = True
    await env.wait(100)
    env.next_tick()
    await env.wait(100)
    env.next_tick()
    await env.wait(300)
    await fill_reorder(env, 1, env.tick)
    await env.wait(400)
    if not env.model.rnr_seen[1]:
        env.fail("no RNR offered to the sender of a refused packet")
    gating.hold = False
    env.send(gating, network=False)
    env.retx_after = 300
    await env.finish(period=150, limit_ticks=90)
    env.result()


def bad_packets(env):
    """One packet for each parser cause, and a few second forms."""
    local = env.local_ep
    epoch = env.epoch
    peer = 1
    emit = env.tick % 65536

    def events(count, ahead=1):
        return [codec.make_event(peer >> 2, (peer & 3) << 5, 7, (emit + ahead) % 65536, index, 0x5A5A)
                for index in range(count)]

    cases = []
    crc = codec.data_packet(local, peer, epoch, 0, 3, emit, events(3))
    crc.flits[0] ^= 1 << 100
    cases.append((crc, ERR_CRC))
    short = codec.data_packet(local, peer, epoch, 0, 3, emit, events(3))
    short.flits = short.flits[:-1]
    cases.append((codec.reseal(short), ERR_LENGTH))
    sack = codec.ack_packet(codec.TYPE_SACK, local, 9, epoch, 1, 0, 0)
    sack.flits.append(0x1234)
    cases.append((codec.reseal(sack), ERR_LENGTH))
    unknown = codec.ack_packet(codec.TYPE_SACK, local, 9, epoch, 1, 0, 0)
    unknown.flits[0] = codec.put_bits(unknown.flits[0], 0, 4, 12)
    cases.append((codec.reseal(unknown), ERR_TYPE))
    on_ctrl = codec.data_packet(local, peer, epoch, 0, 3, emit, events(2), vc=codec.VC_CTRL)
    cases.append((on_ctrl, ERR_TYPE))
    reserved = codec.data_packet(local, peer, epoch, 0, 3, emit, events(2))
    reserved.flits[0] = codec.put_bits(reserved.flits[0], 90, 1, 1)
    cases.append((codec.reseal(reserved), ERR_FIELD))
    core = codec.data_packet(local, peer, epoch, env.num_cores, 3, emit, events(2))
    cases.append((core, ERR_FIELD))
    same_tick = codec.data_packet(local, peer, epoch, 0, 3, emit, events(2, ahead=0))
    cases.append((same_tick, ERR_FIELD))
    dest = codec.data_packet(local + 1, peer, epoch, 0, 3, emit, events(2))
    cases.append((dest, ERR_DEST))
    stranger = codec.data_packet(local, 22, epoch, 0, 3, emit, events(2))
    cases.append((stranger, ERR_SOURCE))
    bad_tclose = codec.tclose_packet(local, 9, epoch, (emit + 5) % 65536, {0: 40})
    bad_tclose.flits[0] ^= 1 << 120
    cases.append((bad_tclose, ERR_CRC))
    if env.num_endpoints < 64:
        far = codec.data_packet(local, env.num_endpoints + 3, epoch, 0, 3, emit, events(2))
        cases.append((far, ERR_SOURCE))
    return cases


@cocotb.test()
async def parser_errors(dut):
    env = await bring_up(dut, 81)
    env.reorder_depth = 2
    await run_ticks(env, 2, 8, 250)
    cases = bad_packets(env)
    env.rng.shuffle(cases)
    for packet, cause in cases:
        random_traffic(env, 2, spread=3)
        env.queue_bad(packet, cause)
        random_traffic(env, 1, spread=3)
        await env.wait(60)
    await env.wait(200)
    env.next_tick()
    await run_ticks(env, 2, 8, 250)
    await env.finish()
    for cause in (ERR_CRC, ERR_LENGTH, ERR_TYPE, ERR_FIELD, ERR_DEST, ERR_SOURCE):
        if not env.model.counts[cause]:
            env.fail(f"no packet of cause {cause} was sent")
        if env.model.dut_counts[cause] != env.model.counts[cause]:
            env.fail(f"cause {cause}: {env.model.dut_counts[cause]} drops, expected {env.model.counts[cause]}")
    env.result()


@cocotb.test()
async def control_requests(dut):
    env = await bring_up(dut, 91, ack_count=4, ack_age=64, nak_holdoff=400)
    env.ctrl_ready_p = 1.0
    env.ack_ready_p = 0.7
    for _ in range(4):
        env.send(env.produce(1, 0, count=2, spread=2), network=False)
    await env.wait(300)
    env.send(env.produce(1, 1, count=1, spread=2), network=False)
    await env.wait(400)

    gap = [env.produce(9, 0, count=1, spread=2) for _ in range(6)]
    env.send(gap[0], network=False)
    env.send(gap[2], network=False)
    await env.wait(40)
    env.send(gap[3], network=False)
    await env.wait(500)
    env.send(gap[4], network=False)
    await env.wait(60)
    env.send(gap[1], network=False)
    env.send(gap[5], network=False)
    env.send(gap[2], network=False)
    await env.wait(200)

    env.queue(control_item(codec.ack_packet(codec.TYPE_SACK, env.local_ep, 22, env.epoch, 2, 700,
                                            0x5, tc_ack=17)))
    env.queue(control_item(codec.ack_packet(codec.TYPE_NAK, env.local_ep, 9, env.epoch, 1, 33, 0x3)))
    env.queue(control_item(codec.rnr_packet(env.local_ep, 17, env.epoch, 200)))
    env.queue(control_item(codec.tc_ack_packet(env.local_ep, 1, env.epoch, 99)))
    await env.wait(300)
    env.next_tick()
    await env.finish()
    model = env.model
    if model.context(1, 0).sack_index < 0 or model.context(1, 1).sack_index < 0:
        env.fail("no SACK seen for the count or the age case")
    if 1 not in model.context(9, 0).nak_seen:
        env.fail("no NAK seen for the gap at sequence 1")
    if not model.context(9, 0).duplicates:
        env.fail("the copy of sequence 2 was not a duplicate")
    env.result()


def control_item(packet):
    return Item(packet, "ctrl")


@cocotb.test()
async def reset_in_traffic(dut):
    env = await bring_up(dut, 101)
    env.reorder_depth = 3
    await run_ticks(env, 4, 12, 300)
    random_traffic(env, 12)
    await env.wait(30)
    if env.idle():
        env.fail("the link was idle when the reset came")
    await env.reset()
    env.first_tick(700)
    env.send(env.produce(9, 3, count=3, spread=2), network=False)
    await env.link_up()
    if env.first_flit is None or env.first_credit is None or env.first_flit != env.first_credit + 1:
        env.fail(f"first flit at cycle {env.first_flit}, first credit at cycle {env.first_credit}")
    await run_ticks(env, 4, 12, 300)
    await env.finish()
    env.result()


ERR_CTX_ECC = 19
ERR_PEER_TIMEOUT = 20


def close_only(env, eps):
    """The tick pulse, with tick-closes from the listed peers only."""
    ended = env.next_tick(close=False)
    for ep in eps:
        env.send_close(env.peers[ep], ended)
    return ended


def newest_of(env, ep):
    opt = (int(env.dut.tc_newest_o.value) >> (17 * ep)) & ((1 << 17) - 1)
    return opt & 0xFFFF if opt >> 16 else None


@cocotb.test()
async def peer_timeout_and_rejoin(dut):
    peers = {1: [0, 1], 9: [0, 3]}
    timeout = 1500
    env = await bring_up(dut, 111, peers=peers, tick_timeout=timeout)
    env.allow_failure = True
    await run_ticks(env, 2, 6, 300)

    # peer 9 stops closing ticks
    env.ignore_peers = {9}
    silent = start = None
    for _ in range(7):
        for _ in range(4):
            env.send(env.produce(1, env.rng.choice(peers[1]), spread=3), network=False)
        await env.wait(300)
        ended = close_only(env, [1])
        if silent is None:
            silent, start = ended, env.cycle()
    if len(env.peer_fails) != 1:
        env.fail(f"{len(env.peer_fails)} failure pulses, expected 1")
    elif not timeout <= env.peer_fails[0] - start <= timeout + 20:
        env.fail(f"peer failed {env.peer_fails[0] - start} cycles after tick {silent + 1} began, "
                 f"timeout {timeout}")
    timeouts = [record for record in env.rx_records if record[1] == ERR_PEER_TIMEOUT]
    if [(ident, tick) for _, _, ident, tick in timeouts] != [(9, silent % 65536)]:
        env.fail(f"timeout records {timeouts}, expected peer 9 tick {silent}")
    await env.wait_until(lambda: env.rel_tick == (env.tick + 1) % 65536, 1000,
                         "releases without the failed peer")

    # the failed peer's packets are taken, for an open tick and for released ones
    env.send(env.produce(9, 0, count=3, spread=2), network=False)
    env.send(env.produce_at(9, 3, [env.tick - 3, env.tick - 2], emit=env.tick - 4), network=False)
    await env.settle(100)
    if env.failed_accepts != 2:
        env.fail(f"{env.failed_accepts} packets counted from the failed peer, expected 2")

    # peer 9 catches up with a tick-close and is waited for again
    await env.wait(200)
    rejoin = close_only(env, [1, 9])
    env.ignore_peers = set()
    await run_ticks(env, 4, 6, 300)
    await env.finish()
    env._drain_sink()
    flagged = {env._unwrap(tick) for tick in env.flagged_ticks}
    if silent + 1 not in flagged:
        env.fail(f"tick {silent + 1} released without the error flag, flagged {sorted(flagged)}")
    stray = [tick for tick in flagged if not silent < tick <= rejoin + 1]
    if stray:
        env.fail(f"ticks {stray} flagged outside the failure from {silent + 1} to {rejoin + 1}")
    if len(env.peer_fails) != 1:
        env.fail("the peer failed again after it rejoined")
    env.result()


@cocotb.test()
async def timeout_lowered_while_waiting(dut):
    peers = {1: [0, 1], 9: [0, 3]}
    env = await bring_up(dut, 141, peers=peers, tick_timeout=65536)
    env.allow_failure = True
    await run_ticks(env, 2, 6, 300)
    silent_ticks = []

    # reset value first, then 0, each lowered below the wait of the bin
    for setting, waited, lowered in ((65536, 1500, 600), (0, 1000, 400)):
        dut.tick_timeout_i.value = setting
        env.ignore_peers = {9}
        env.send(env.produce(1, 0, spread=2), network=False)
        await env.wait(300)
        silent = close_only(env, [1])
        silent_ticks.append(silent)
        fails = len(env.peer_fails)
        await env.wait(waited)
        if len(env.peer_fails) != fails:
            env.fail(f"peer failed after {waited} cycles with a timeout of {setting}")
        dut.tick_timeout_i.value = lowered
        written = env.cycle()
        await env.wait(20)
        if len(env.peer_fails) != fails + 1:
            env.fail(f"{len(env.peer_fails) - fails} failure pulses after the timeout went from "
                     f"{setting} to {lowered} at {waited} cycles of wait, expected 1")
            raise AssertionError(env.model.errors[-1])
        if env.peer_fails[-1] - written > 4:
            env.fail(f"failure pulse {env.peer_fails[-1] - written} cycles after the write")
        await env.wait_until(lambda: env.rel_tick == (env.tick + 1) % 65536, 200,
                             "release without the failed peer")

        # peer 9 rejoins before the next round
        await env.wait(200)
        close_only(env, [1, 9])
        env.ignore_peers = set()
        await run_ticks(env, 2, 6, 300)

    await env.finish()
    env._drain_sink()
    timeouts = [(ident, tick) for _, cause, ident, tick in env.rx_records
                if cause == ERR_PEER_TIMEOUT]
    if timeouts != [(9, tick % 65536) for tick in silent_ticks]:
        env.fail(f"timeout records {timeouts}, expected peer 9 at ticks {silent_ticks}")
    flagged = {env._unwrap(tick) for tick in env.flagged_ticks}
    missing = [tick + 1 for tick in silent_ticks if tick + 1 not in flagged]
    if missing:
        env.fail(f"ticks {missing} released without the error flag, flagged {sorted(flagged)}")
    env.result()


@cocotb.test()
async def restart_clears_tick_state(dut):
    peers = {1: [0], 9: [0]}
    env = await bring_up(dut, 121, peers=peers, tick_timeout=1200)
    env.allow_failure = True
    # peer 9 sends no data, so its sequences stay at 0 across the restart of the contexts
    for _ in range(2):
        for _ in range(4):
            env.send(env.produce(1, 0, spread=2), network=False)
        await env.wait(300)
        env.next_tick()
    env.ignore_peers = {9}
    for _ in range(6):
        env.send(env.produce(1, 0, spread=2), network=False)
        await env.wait(300)
        close_only(env, [1])
    if len(env.peer_fails) != 1:
        env.fail(f"{len(env.peer_fails)} failure pulses before the restart, expected 1")

    # a restart of peer 9 clears its newest tick and its failure
    dut.restart_peer_i.value = 9
    dut.restart_valid_i.value = 1
    await env.wait(1)
    dut.restart_valid_i.value = 0
    await env.wait(10)
    if newest_of(env, 9) is not None:
        env.fail(f"newest tick-close of peer 9 is {newest_of(env, 9)} after the restart")
    held = env.rel_tick
    env.send(env.produce(1, 0, spread=2), network=False)
    await env.wait(300)
    ended = close_only(env, [1])
    await env.wait(600)
    if env.rel_tick != held:
        env.fail(f"release tick moved from {held} to {env.rel_tick} before the restarted peer closed a tick")
    env.ignore_peers = set()
    env.send_close(env.peers[9], ended)
    await env.wait_until(lambda: env.rel_tick != held, 2000, "release after the restarted peer's tick-close")
    for _ in range(3):
        env.send(env.produce(1, 0, spread=2), network=False)
        await env.wait(300)
        env.next_tick()
    await env.finish()
    if len(env.peer_fails) != 1:
        env.fail("the restarted peer failed again")
    env.result()


@cocotb.test()
async def tick_close_record_ecc(dut):
    peers = {1: [0, 1], 9: [0]}
    env = await bring_up(dut, 131, peers=peers, tc_resend=500)
    env.allow_failure = True
    await run_ticks(env, 2, 6, 300)

    # one bit flipped in the rows of peer 1's tick-close: corrected
    for _ in range(4):
        env.send(env.produce(1, env.rng.choice(peers[1]), spread=2), network=False)
    await env.wait(300)
    dut.tc_inj_mask_i.value = 0b1
    dut.tc_inj_enable_i.value = 1
    env.next_tick()
    await env.wait(150)
    dut.tc_inj_enable_i.value = 0
    if env.rx_records:
        env.fail(f"records after a single-bit error: {env.rx_records}")

    # two bits flipped: the record is dropped and applied when the peer sends it again
    for _ in range(4):
        env.send(env.produce(1, env.rng.choice(peers[1]), spread=2), network=False)
    await env.wait(300)
    dut.tc_inj_mask_i.value = 0b11
    dut.tc_inj_enable_i.value = 1
    ended = env.next_tick()
    await env.wait(150)
    dut.tc_inj_enable_i.value = 0
    if newest_of(env, 1) == ended % 65536:
        env.fail("a tick-close with an uncorrectable row was applied")
    if env.rel_tick != (ended + 1) % 65536:
        env.fail(f"release tick {env.rel_tick} before the damaged tick-close was sent again")
    records = [(cause, ident) for _, cause, ident, _ in env.rx_records]
    if records != [(ERR_CTX_ECC, 1)]:
        env.fail(f"records {records}, expected one CTX_ECC for peer 1")
    await env.wait_until(lambda: newest_of(env, 1) == ended % 65536, 1500, "tick-close sent again and applied")
    await run_ticks(env, 2, 6, 300)
    await env.finish()
    env.result()
