"""Top-level functional tests of Amber-T2T against the reference model."""

import random
import struct

import cocotb
from cocotb.triggers import RisingEdge

from tb import frames as F
from tb import tables as T
from tb.env import (REG_ID, REG_LAST_RX_TS_LO, REG_LAST_TX_TS_LO, REG_MAX_FRAME, REG_STATUS,
                    REG_TBL_CMD, REG_VERSION, Feed, start_env)
from tb.scenario import (FEED_A, FEED_B, FEED_C, SPACE_A, SPACE_B, Instrument, always_rule,
                         make_instruments, random_message, random_rule, send_checked, standard)
from tb.xgmii import ERROR, IDLE, START, cycle_now


@cocotb.test()
async def smoke(dut):
    env = await start_env(dut, seed=11, watchdog_cycles=60000)
    assert await env.reg_read(REG_ID) == 0x414D4254
    assert await env.reg_read(REG_VERSION) == 0x00010000
    assert await env.reg_read(REG_STATUS) & 1, "INIT_DONE clear"
    for addr in (0x05C, 0x0C0, 0x174, 0x200, 0xFFFC):
        value, err = await env.apb.read(addr)
        assert err == 1, "read of unmapped 0x%x gave no pslverr" % addr
    await env.reg_write(REG_ID, 0x1234, expect_err=1)

    instr = Instrument(77, 0x1122334455667788, 0x99)
    feeds = await standard(env, [instr], {77: always_rule()}, feeds=(FEED_A,))
    rx = await send_checked(env, feeds[0].frame([F.quote(instr.value_a, 990, 100, 1010, 200)]))
    assert [o.outcome for o in rx.outcome.orders] == ["queued"], "model predicts no fire"
    await env.wait_tx_idle()
    assert len(env.monitor.frames) == 1, "%d orders sent" % len(env.monitor.frames)
    order = env.monitor.frames[0]
    assert order.data[50:58] == struct.pack(">q", 1010), "order price bytes"

    # Timestamps are one counter, so their difference is the pin-to-pin time
    rx_ts = await env.read64(REG_LAST_RX_TS_LO)
    tx_ts = await env.read64(REG_LAST_TX_TS_LO)
    assert tx_ts - rx_ts == order.start_cycle - rx.start_cycle, (
        "LAST_TX_TS - LAST_RX_TS = %d, pins say %d" % (tx_ts - rx_ts,
                                                        order.start_cycle - rx.start_cycle))
    await env.finish()


@cocotb.test()
async def random_traffic(dut):
    rng = random.Random(202)
    env = await start_env(dut, seed=202, watchdog_cycles=400000)
    instruments = make_instruments(rng, 24)
    rules = {i.index: random_rule(rng) for i in instruments}
    feeds = await standard(env, instruments, rules)
    centers = {0: (3000, 300), 1: (30, 3), 5: (1000, 100)}
    hot = instruments[:8]
    fires = 0
    sides = set()
    for n in range(70):
        feed = rng.choice(feeds)
        center, spread = centers[feed.index]
        messages = []
        for _ in range(rng.randint(1, 6)):
            instr = rng.choice(hot if rng.random() < 0.6 else instruments)
            space = SPACE_B if feed.index == 1 else SPACE_A
            px_msg = random_message(rng, instr, space, center)
            messages.append(px_msg)
        roll = rng.random()
        kwargs = {}
        if feed.index == 5:
            kwargs["vlan"] = 100 + n
        packet = feed.packet(messages, **kwargs)
        if roll < 0.05:
            # Wrong port, so no feed matches
            packet = F.packet(feed.group, feed.port + 1000, 1, messages)
        frame = F.with_fcs(packet, bad=0.05 <= roll < 0.12)
        rx = await send_checked(env, frame, gap_words=rng.randint(1, 3))
        fires += len(rx.outcome.fires)
        sides.update(f.side for f in rx.outcome.fires)
        await env.wait_tx_idle(quiet=40)
    dut._log.info("random traffic: %d fires, %d orders seen", fires, len(env.monitor.frames))
    assert fires > 20 and len(sides) == 2, "too few fires to mean anything"
    await env.finish()


@cocotb.test()
async def failed_frames(dut):
    env = await start_env(dut, seed=31, watchdog_cycles=200000)
    x = Instrument(100, 0xABCDEF0012345678, 0x5A5A, small=0x21)
    y = Instrument(200, 0x0102030405060708, 0x7777, small=0x22)
    feeds = await standard(env, [x, y], {100: always_rule(), 200: always_rule(short=True)})
    fa, fb = feeds[0], feeds[1]

    # Bad FCS
    rx = await send_checked(env, fa.frame([F.quote(x.value_a, 10, 5, 20, 6),
                                           F.quote(x.value_a, 11, 5, 21, 6)], bad_fcs=True))
    assert all(o.fate == "poisoned" for o in rx.outcome.orders) and rx.outcome.orders
    await env.wait_tx_idle()

    # Abort after the order has started, by /E/, by idle and by /S/
    filler = [F.heartbeat() for _ in range(45)]
    for char in (ERROR, IDLE):
        count = len(env.monitor.frames)
        frame = fa.frame([F.quote(x.value_a, 30, 5, 40, 6)] + filler)
        rx = await send_checked(env, frame, abort_at=320, abort_char=char)
        assert all(o.fate == "poisoned" for o in rx.outcome.orders) and rx.outcome.orders
        await env.wait_tx_idle()
        sent = env.monitor.frames[count:]
        assert len(sent) == 1 and sent[0].fcs_state() == "inverted", (
            "an order started before the abort must end with an inverted FCS")
        assert sent[0].start_cycle < rx.byte_cycle(320), "order started after the abort"
    frame = fa.frame([F.quote(x.value_a, 50, 5, 60, 6)] + filler)
    rx = env.send(frame, abort_at=320, abort_char=START)
    rx2 = env.send(fa.frame([F.quote(y.value_a, 70, 5, 80, 6)]))
    await env.wait_verdict(rx2)
    await env.check_state([x.index, y.index])
    await env.wait_tx_idle()
    first_starts = [f.start_cycle for f in env.monitor.frames]
    assert first_starts, "no order sent"

    # Runt with a message that fires
    runt = F.raw_with_fcs(fa.packet([F.bid8(x.small, 77)]))
    assert len(runt) < 64
    await send_checked(env, runt)
    await env.wait_tx_idle()

    # Over MAX_FRAME
    await env.reg_write(REG_MAX_FRAME, 120)
    await send_checked(env, fa.frame([F.quote(x.value_a, 90, 5, 91, 6)] + filler[:20]))
    await env.wait_tx_idle()
    await env.reg_write(REG_MAX_FRAME, 1522)

    # Wait-for-check feed: a failed frame sends nothing
    rx = await send_checked(env, fb.frame([F.quote(x.value_b, 1, 5, 2, 6)], bad_fcs=True))
    assert all(o.fate == "check_failed" for o in rx.outcome.orders) and rx.outcome.orders
    await send_checked(env, fb.frame([F.quote(x.value_b, 3, 5, 4, 6)]))
    await env.wait_tx_idle()
    good = [f for f in env.monitor.frames if f.fcs_state() == "good"]
    assert len(good) == 2, "%d orders with a good FCS, expected 2" % len(good)
    await env.finish()


@cocotb.test()
async def same_instrument(dut):
    env = await start_env(dut, seed=41, watchdog_cycles=200000)
    x = Instrument(300, 0x5555AAAA5555AAAA, 0x1, small=0x31)
    y = Instrument(301, 0x6666, 0x2, small=0x32)
    spread = T.rule_entry(buy_en=True, sell_en=True, spread_en=True, buy_limit=1000,
                          sell_limit=900, max_spread=5, order_qty=7, buy_tmpl=0, sell_tmpl=1)
    feeds = await standard(env, [x, y], {300: always_rule(buy=True, sell=True), 301: spread})
    fa = feeds[0]

    # Four quotes on one instrument back to back, each firing on its own prices
    await send_checked(env, fa.frame([F.quote(x.value_a, 100 + i, 10, 200 + i, 20 + i)
                                      for i in range(4)]))
    await env.wait_tx_idle()

    # Six 8-byte messages on one instrument, every one a trigger
    await send_checked(env, fa.frame([F.bid8(x.small, 150 + 3 * i) for i in range(6)]))
    await env.wait_tx_idle()

    # Two triggers for one instrument in one packet, and the spread rule
    await send_checked(env, fa.frame([
        F.side_msg(x.value_a, F.SIDE_ASK, 400, 9),
        F.quote(y.value_a, 950, 4, 953, 4),
        F.trade(x.value_a, 401, 1),
        F.quote(y.value_a, 950, 4, 960, 4),
        F.side_msg(y.value_a, F.SIDE_BID, 956, 3),
    ]))
    await env.wait_tx_idle()
    await env.check_state([x.index, y.index])
    await env.finish()


@cocotb.test()
async def cut_messages(dut):
    env = await start_env(dut, seed=51, watchdog_cycles=200000)
    x = Instrument(400, 0x1111222233334444, 0x3)
    y = Instrument(401, 0x4444333322221111, 0x4)
    feeds = await standard(env, [x, y], {400: always_rule(), 401: always_rule(sell=True)})
    fa = feeds[0]
    await send_checked(env, fa.frame([F.quote(x.value_a, 5, 5, 6, 6)]))
    await env.wait_tx_idle()

    # Truncated inside a quote after its instrument went out
    packet = fa.packet([F.heartbeat(), F.quote(x.value_a, 7, 7, 8, 8)])
    cut = packet[:F.payload_offset() + 8 + 8 + 16]
    rx = await send_checked(env, F.raw_with_fcs(cut))
    assert not rx.outcome.verdict_pass
    await send_checked(env, fa.frame([F.quote(y.value_a, 20, 20, 21, 21)]))
    await env.wait_tx_idle()

    # Aborted inside a quote after its instrument went out
    frame = fa.frame([F.heartbeat(), F.quote(x.value_a, 9, 9, 10, 10)])
    await send_checked(env, frame, abort_at=F.payload_offset() + 8 + 8 + 17)
    await send_checked(env, fa.frame([F.quote(y.value_a, 22, 20, 23, 21)]))
    await env.wait_tx_idle()

    # Both back to back with the minimum gap
    env.send(F.raw_with_fcs(cut))
    env.send(frame, abort_at=F.payload_offset() + 8 + 8 + 17)
    rx = env.send(fa.frame([F.quote(y.value_a, 24, 20, 25, 21), F.quote(x.value_a, 1, 1, 2, 2)]))
    await env.wait_verdict(rx)
    await env.check_state([x.index, y.index])
    await env.finish()


async def _timed_state_write(env, rx, delay, index, entry):
    """Issue a STATE write command delay cycles after the frame's /S/ (staging already set)."""
    await rx.started.wait()
    while cycle_now() < rx.start_cycle + delay:
        await RisingEdge(env.dut.clk)
    err = await env.apb.write(REG_TBL_CMD, T.STATE | (1 << 8))
    assert not err


@cocotb.test()
async def host_state_race(dut):
    env = await start_env(dut, seed=61, watchdog_cycles=300000)
    x = Instrument(500, 0x0BADC0DE0BADC0DE, 0x5)
    feeds = await standard(env, [x], {})
    fa = feeds[0]
    rng = random.Random(61)
    orderings = [0, 0]
    cases = []
    for long_msg in (False, True):
        delays = (4, 14, 18, 22, 30) if not long_msg else (4, 18, 60, 135, 142, 150, 170)
        for bad in (False, True):
            for delay in delays:
                cases.append((long_msg, bad, delay))
    for long_msg, bad, delay in cases:
        px = rng.randint(-1000, 1000)
        if long_msg:
            msg = F.long_quote(x.value_a, px, 3)
        else:
            msg = F.quote(x.value_a, px, 3, px + 1, 4)
        frame = fa.frame([msg], bad_fcs=bad)
        written = T.state_entry(bid_px=delay, bid_qty=1, ask_px=-delay, ask_qty=2,
                                trade_px=77, trade_qty=7, bid_valid=True, trade_valid=True)
        await env._stage(written, T.ENTRY_WORDS[T.STATE])
        await env._index(x.index)
        before = env.snapshot()
        rx = env.send(frame, model=False)
        await _timed_state_write(env, rx, delay, x.index, written)
        await env.wait_verdict(rx)
        await env.wait_table()

        # Either ordering is allowed, and the block must match one of them
        frame_first = env.snapshot()
        frame_first.rx_frame(frame)
        frame_first.reg_write(REG_TBL_CMD, T.STATE | (1 << 8))
        write_first = before
        write_first.reg_write(REG_TBL_CMD, T.STATE | (1 << 8))
        write_first.rx_frame(frame)
        entry = await env.raw_table_read(T.STATE, x.index)
        got = T.state_fields(entry)
        matches = [m for m in (write_first, frame_first)
                   if all(got[k] == v for k, v in m.state(x.index).items() if k in got)]
        assert matches, "long=%d bad=%d delay=%d: state %s is neither ordering (%s, %s)" % (
            long_msg, bad, delay, got, write_first.state(x.index), frame_first.state(x.index))
        env.model = matches[0]
        orderings[0 if matches[0] is write_first else 1] += 1
        env.model.reg_write(REG_TBL_CMD, T.STATE)
    dut._log.info("host write first %d times, frame first %d times", *orderings)
    await env.finish()


@cocotb.test()
async def multipliers(dut):
    env = await start_env(dut, seed=71, watchdog_cycles=200000)
    x = Instrument(600, 0xFEEDFACECAFEBEEF, 0x600)
    big = dict(index=7, group=0xE0000107, port=20007, policy=0, key_space=SPACE_A,
               multiplier=0xFFFF)
    feeds = await standard(env, [x], {600: always_rule(buy=True, sell=True, order_qty=3)},
                           feeds=(FEED_A, FEED_B, FEED_C, big))
    by_index = {f.index: f for f in feeds}
    raw = 1234
    for index, value in ((0, x.value_a), (1, x.value_b), (5, x.value_a)):
        feed = by_index[index]
        count = len(env.monitor.frames)
        await send_checked(env, feed.frame([F.side_msg(value, F.SIDE_ASK, raw, 50)]))
        await env.wait_tx_idle()
        assert len(env.monitor.frames) == count + 1, "feed %d sent no order" % index
        got = struct.unpack(">q", env.monitor.frames[-1].data[50:58])[0]
        assert got == raw * feed.multiplier, "feed %d price %d, want %d" % (
            index, got, raw * feed.multiplier)

    # Saturation at both ends of the signed range
    await send_checked(env, by_index[7].frame([F.side_msg(x.value_a, F.SIDE_ASK, 1 << 62, 50)]))
    await env.wait_tx_idle()
    got = struct.unpack(">q", env.monitor.frames[-1].data[50:58])[0]
    assert got == (1 << 63) - 1, "saturated price %d" % got
    await send_checked(env, by_index[7].frame([F.quote(x.value_a, -(1 << 62), 9, -5, 9)]))
    entry = await env.raw_table_read(T.STATE, x.index)
    assert T.state_fields(entry)["bid_px"] == -(1 << 63), "bid price not saturated"
    await env.wait_tx_idle()
    await env.finish()


@cocotb.test()
async def max_frame_cap(dut):
    env = await start_env(dut, seed=81, watchdog_cycles=200000)
    x = Instrument(700, 0x0707070707070707, 0x7)
    feeds = await standard(env, [x], {700: always_rule()}, feeds=(FEED_A,))
    await env.reg_write(REG_MAX_FRAME, 0xFFFFFFFF)
    assert await env.reg_read(REG_MAX_FRAME) == 16383
    messages = [F.quote(x.value_a, 1, 1, 2, 2)] + [F.heartbeat() for _ in range(370)]
    frame = feeds[0].frame(messages)
    assert len(frame) > 3000
    rx = env.send(frame, capped=True)
    assert rx.outcome.verdict_pass and len(rx.outcome.orders) == 1
    await env.wait_verdict(rx)
    await env.check_state([x.index])
    await env.wait_tx_idle()
    assert len(env.monitor.frames) == 1
    assert len(env.monitor.frames[0].raw) - 7 == 1518
    env.adjust["ORD_SENT"] -= 1
    env.adjust["ORD_POISONED"] += 1
    await env.finish()


def _with_bytes(packet, offset, data):
    return packet[:offset] + bytes(data) + packet[offset + len(data):]


@cocotb.test()
async def header_counters_of_cut_frames(dut):
    """A header byte that lies among the FCS bytes of a cut frame is absent, so it fails no
    header check. Each cut frame is followed at the minimum gap by a good one."""
    env = await start_env(dut, seed=85, watchdog_cycles=400000)
    x = Instrument(800, 0x0808080808080808, 0x8)
    fa = (await standard(env, [x], {800: always_rule()}, feeds=(FEED_A,)))[0]
    packet = fa.packet([F.quote(x.value_a, 1, 1, 2, 2)], seq=1)
    tagged = fa.packet([F.quote(x.value_a, 1, 1, 2, 2)], seq=1, vlan=12)
    not_udp = _with_bytes(packet, 23, [6])
    not_ipv4 = _with_bytes(packet, 12, [0x08, 0x06])

    # Runts with a good FCS over the first n bytes, and aborts whose last forwarded word
    # holds the FCS, as (frame bytes, cut, abort position)
    cases = [(packet, 18, None), (packet, 12, None), (packet, 36, None),
             (F.with_fcs(packet), None, 40)]
    cases += [(packet, end, None) for end in range(10, 46)]
    cases += [(F.with_fcs(packet), None, at) for at in range(14, 52)]
    cases += [(not_udp, 23, None), (not_udp, 24, None), (not_ipv4, 13, None),
              (not_ipv4, 14, None), (F.with_fcs(not_udp), None, 28)]
    cases += [(tagged, end, None) for end in (16, 17, 18, 27, 28, 40, 41, 44)]
    for number, (data, end, abort_at) in enumerate(cases):
        if abort_at is None:
            rx = env.send(F.raw_with_fcs(data[:end]))
        else:
            rx = env.send(data, abort_at=abort_at)
        if number < 4:
            mac = "RX_RUNT" if abort_at is None else "RX_ABORT"
            assert rx.outcome.mac_result == mac and rx.outcome.header_result is None, (
                "model counts header check %s" % rx.outcome.header_result)
        good = env.send(fa.frame([F.heartbeat()]))
        await env.wait_verdict(good)
        try:
            await env.check_counters()
        except AssertionError as error:
            raise AssertionError("after a frame cut at %s, aborted at %s (model: %s): %s" % (
                end, abort_at, rx.outcome.header_result, error)) from None
    await env.finish()


async def _write_at(env, cycle, addr, value):
    """APB write with its access cycle in cycle, the model not told."""
    while cycle_now() < cycle - 1:
        await RisingEdge(env.dut.clk)
    assert cycle_now() == cycle - 1, "too late for an access in cycle %d" % cycle
    assert not await env.apb.write(addr, value, setup_now=True)
    assert env.apb.last_access_cycle == cycle


@cocotb.test()
async def max_frame_write_during_a_frame(dut):
    """A MAX_FRAME write in the /S/ cycle of a 286-byte frame or up to 40 cycles after it
    leaves that frame's limit alone. The frame right behind gets the new limit, and so
    does one whose /S/ follows the access cycle directly."""
    env = await start_env(dut, seed=86, watchdog_cycles=300000)
    x = Instrument(900, 0x0909090909090909, 0x9)
    fa = (await standard(env, [x], {900: always_rule()}, feeds=(FEED_A,)))[0]

    def frame():
        data = fa.frame([F.quote(x.value_a, 1, 1, 2, 2), F.side_msg(x.value_a, 0x1234, 3, 3)]
                        + [F.heartbeat()] * 21)
        assert len(data) == 286
        return data

    for old, new in ((1522, 200), (200, 1522)):
        for offset in (-1, 0, 1, 5, 20, 40):
            await env.reg_write(REG_MAX_FRAME, old)
            start = cycle_now() + 8
            if offset < 0:
                env.model.reg_write(REG_MAX_FRAME, new)
            rx = env.send(frame(), start_at=start)
            await _write_at(env, start + offset, REG_MAX_FRAME, new)
            if offset >= 0:
                env.model.reg_write(REG_MAX_FRAME, new)
            behind = env.send(frame())
            limit = new if offset < 0 else old
            assert rx.outcome.verdict_pass == (limit >= 286)
            assert behind.outcome.verdict_pass == (new >= 286)
            await rx.started.wait()
            assert rx.start_cycle == start
            await env.wait_verdict(behind)
            try:
                await env.check_counters()
                await env.check_state([x.index])
            except AssertionError as error:
                raise AssertionError("MAX_FRAME %d to %d written %d cycles after /S/: %s" % (
                    old, new, offset, error)) from None
            await env.wait_tx_idle()
    await env.reg_write(REG_MAX_FRAME, 1522)
    await env.finish()


@cocotb.test()
async def abort_after_max_frame(dut):
    """A frame aborted after its length passed MAX_FRAME counts in RX_OVERSIZE, not in
    RX_ABORT, and one aborted before it counts in RX_ABORT."""
    env = await start_env(dut, seed=87, watchdog_cycles=200000)
    x = Instrument(950, 0x0950095009500950, 0x95)
    fa = (await standard(env, [x], {950: always_rule()}, feeds=(FEED_A,)))[0]
    await env.reg_write(REG_MAX_FRAME, 200)
    frame = fa.frame([F.quote(x.value_a, 1, 1, 2, 2)] + [F.heartbeat()] * 21)
    for abort_at, counter in ((260, "RX_OVERSIZE"), (180, "RX_ABORT")):
        rx = env.send(frame, abort_at=abort_at)
        assert rx.outcome.mac_result == counter
        assert not rx.outcome.verdict_pass
        await env.wait_verdict(rx)
        await env.check_counters()
        await env.wait_tx_idle()
    await env.reg_write(REG_MAX_FRAME, 1522)
    await env.finish()
