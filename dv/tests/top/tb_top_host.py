"""Host frames through APB and order queue drops at the top level."""

import random
import zlib

import cocotb
from cocotb.triggers import RisingEdge

from tb import frames as F
from tb import tables as T
from tb.env import (COUNTERS, REG_CNT_BASE, REG_CTRL, REG_HOST_TX_CTRL, REG_KILL_CLEAR,
                    REG_RATE_BURST, REG_RATE_REFILL, REG_STATUS, REG_TBL_CMD, REG_TBL_INDEX,
                    REG_TBL_STATUS, STATUS_HOST_TX_BUSY, TBL_CMD_WRITE, start_env)
from tb.scenario import FEED_A, FEED_B, Instrument, always_rule, send_checked, standard
from tb.xgmii import cycle_now

HOST_DST_MAC = bytes.fromhex("020000003001")
HOST_SRC_MAC = bytes.fromhex("020000003002")


def host_bytes(rng, length):
    """A host frame of length bytes that no order template can be mistaken for."""
    head = HOST_DST_MAC + HOST_SRC_MAC + b"\x88\xb5"
    body = head + bytes(rng.getrandbits(8) for _ in range(max(0, length - len(head))))
    return body[:length]


def wire_bytes(data):
    """What the host frame must look like after the SFD: padded to 60, then its FCS."""
    padded = bytes(data) + bytes(max(0, 60 - len(data)))
    return padded + zlib.crc32(padded).to_bytes(4, "little")


async def host_counter(env):
    value, err = await env.apb.read(REG_CNT_BASE + 4 * COUNTERS.index("TX_HOST_FRAMES"))
    assert not err
    return value


async def busy(env):
    value, err = await env.apb.read(REG_STATUS)
    assert not err
    return bool(value & STATUS_HOST_TX_BUSY)


async def wait_host_done(env, limit=4000):
    """Poll STATUS until HOST_TX_BUSY clears; return the access cycle of the clear read."""
    for _ in range(limit):
        value, err, access = await env.apb._transfer(REG_STATUS, False, 0)
        assert not err
        if not value & STATUS_HOST_TX_BUSY:
            return access
    raise AssertionError("HOST_TX_BUSY never cleared")


async def wait_tx_start(env, limit=2000):
    for _ in range(limit):
        if env.monitor.current is not None:
            return cycle_now()
        await RisingEdge(env.dut.clk)
    raise AssertionError("nothing started on the transmit pins")


def check_busy_span(cleared, frame):
    """HOST_TX_BUSY must hold until the last byte, which is in the /T/ cycle or the one before."""
    assert frame.end_cycle - 1 <= cleared <= frame.end_cycle + 4, (
        "HOST_TX_BUSY clear in cycle %d, host frame ended in cycle %d" % (cleared,
                                                                         frame.end_cycle))


def check_wire(frame, data):
    raw = bytes(frame.raw[7:])
    want = wire_bytes(data)
    assert raw == want, "host frame of %d bytes differs from byte %d" % (
        len(data), next(i for i in range(min(len(raw), len(want)) + 1)
                        if i >= len(raw) or i >= len(want) or raw[i] != want[i]))


async def setup(env):
    x = Instrument(2100, 0x2100, 0x2101, small=0x21)
    rule = always_rule(buy=True, sell=True)
    feeds = await standard(env, [x], {x.index: rule}, feeds=(FEED_A, FEED_B))
    return x, feeds[0], feeds[1]


@cocotb.test()
async def host_idle(dut):
    """Host frames of awkward lengths sent on an idle transmitter."""
    env = await start_env(dut, seed=131, watchdog_cycles=200000)
    rng = random.Random(131)
    await setup(env)

    # Every length reads from one full buffer, so bytes past LEN are never zero
    buffer = host_bytes(rng, 1600)
    await env.host_load(buffer)
    for length in (1, 14, 59, 60, 61, 64, 127, 1514, 1599):
        data = buffer[:length]
        count = len(env.scoreboard.host_sent)
        err, access = await env.host_send(length)
        assert not err
        assert await busy(env), "HOST_TX_BUSY clear right after SEND"
        assert await env.reg_read(REG_HOST_TX_CTRL) == length
        cleared = await wait_host_done(env)
        await env.cycles(4)
        assert len(env.scoreboard.host_sent) == count + 1, "host frame of %d bytes not seen" % (
            length)
        frame = env.scoreboard.host_sent[-1]
        check_wire(frame, data)
        assert frame.start_cycle > access, "host frame before its SEND"
        check_busy_span(cleared, frame)
        dut._log.info("LEN %d: SEND access %d, /S/ %d, /T/ %d, busy read clear %d", length,
                      access, frame.start_cycle, frame.end_cycle, cleared)
        assert await host_counter(env) == count + 1

    # A buffer write issued in the transfer right after SEND is already refused
    word = 0x0BADF00D
    await env._stage(word, 1)
    await env._index(3)
    err, access = await env.host_send(100)
    await env.reg_write(REG_TBL_CMD, T.HOST_TX | TBL_CMD_WRITE)
    assert env.apb.last_access_cycle == access + 2
    assert await env.wait_table() == 3, "buffer write right after SEND not refused"
    await wait_host_done(env)
    await env.cycles(4)
    check_wire(env.scoreboard.host_sent[-1], buffer[:100])
    await env.table_write(T.HOST_TX, 3, word)
    await env.host_send(100)
    await wait_host_done(env)
    await env.cycles(4)
    check_wire(env.scoreboard.host_sent[-1],
               buffer[:12] + word.to_bytes(4, "little") + buffer[16:100])
    await env.finish()


@cocotb.test()
async def host_longest(dut):
    """The 2,048-byte frame, with every refusal that applies while it is sent."""
    env = await start_env(dut, seed=132, watchdog_cycles=300000)
    rng = random.Random(132)
    await setup(env)
    data = host_bytes(rng, 2048)
    await env.host_load(data)
    await env.reg_write(REG_HOST_TX_CTRL, 100)

    # LEN 0 and anything above 2,048 are refused and leave LEN alone
    for length in (0, 2049, 3000, 0xFFF):
        err, _ = await env.host_send(length, expect_err=1)
        assert await env.reg_read(REG_HOST_TX_CTRL) == 100
    assert not await busy(env), "a refused SEND set HOST_TX_BUSY"

    err, access = await env.host_send(2048)
    await wait_tx_start(env)

    # While the frame is out: SEND refused, LEN kept, buffer writes refused
    err, _ = await env.host_send(60, expect_err=1)
    assert await env.reg_read(REG_HOST_TX_CTRL) == 2048
    assert await busy(env)
    await env.table_write(T.HOST_TX, 7, 0x12345678, expect_err=3)
    await env.table_write(T.HOST_TX, 511, 0x9ABCDEF0, expect_err=3)
    await env.table_write(T.HOST_TX, 512, 0x9ABCDEF0, expect_err=2)
    await env.reg_write(REG_HOST_TX_CTRL, 64)
    assert await env.reg_read(REG_HOST_TX_CTRL) == 64

    assert env.monitor.current is not None, "refusals ran past the frame"

    # A read is not refused, though it may wait for the buffer's port until the frame ends
    err, entry = await env.table_read(T.HOST_TX, 300)
    assert err == 0 and entry == int.from_bytes(data[1200:1204], "little")

    cleared = await wait_host_done(env)
    await env.cycles(4)
    frame = env.scoreboard.host_sent[-1]
    check_busy_span(cleared, frame)
    assert len(frame.raw) - 7 == 2052, "host frame of %d bytes" % (len(frame.raw) - 7)
    check_wire(frame, data)
    assert frame.end_cycle - frame.start_cycle >= (8 + 2052) // 4

    # The buffer kept what was written before the refusals and takes writes again
    for index in (7, 511):
        err, entry = await env.table_read(T.HOST_TX, index)
        assert err == 0 and entry == int.from_bytes(data[4 * index:4 * index + 4], "little")
    await env.table_write(T.HOST_TX, 7, 0x12345678)
    assert await host_counter(env) == 1
    await env.finish()


@cocotb.test()
async def host_send_table_busy(dut):
    """SEND is refused while a table command waits, here for the initialization sweep."""
    env = await start_env(dut, seed=133, watchdog_cycles=100000)
    rng = random.Random(133)
    data = host_bytes(rng, 80)
    await env.host_load(data)
    await env.reg_write(REG_HOST_TX_CTRL, 80)

    await env.reset(wait_init=False)
    await env.reg_write(REG_TBL_INDEX, 9)
    await env.reg_write(REG_TBL_CMD, T.STATE)
    status, _ = await env.apb.read(REG_TBL_STATUS)
    assert status & 1, "table command not busy during initialization"
    for length in (80, 2048, 1):
        await env.host_send(length, expect_err=1)
    assert await env.reg_read(REG_HOST_TX_CTRL) == 0, "refused SEND changed LEN"
    status = await env.reg_read(REG_STATUS)
    assert not status & 1 and not status & STATUS_HOST_TX_BUSY

    # Once the command has ended the same SEND goes through, from the buffer kept over reset
    await env.wait_init()
    assert await env.wait_table() == 0
    await env.host_send(80)
    await wait_host_done(env)
    await env.cycles(4)
    check_wire(env.scoreboard.host_sent[-1], data)
    assert not any(len(f.raw) != 7 + 84 for f in env.monitor.frames), "a refused frame went out"
    await env.finish()


@cocotb.test()
async def order_behind_host(dut):
    """An order that fires while a host frame is out waits for the host frame's end."""
    env = await start_env(dut, seed=134, watchdog_cycles=300000)
    rng = random.Random(134)
    x, fa, fb = await setup(env)
    data = host_bytes(rng, 1200)
    await env.host_load(data)
    for feed, value in ((fa, x.value_a), (fb, x.value_b)):
        count = len(env.monitor.frames)
        await env.host_send(len(data))
        await wait_tx_start(env)
        rx = env.send(feed.frame([F.quote(value, 5, 5, 6, 6)]))
        await env.wait_verdict(rx)
        assert await busy(env), "host frame ended before the order fired"
        await env.wait_tx_idle()
        sent = env.monitor.frames[count:]
        assert len(sent) == 2, "%d frames sent" % len(sent)
        host, order = sent
        assert host is env.scoreboard.host_sent[-1], "host frame was not first"
        assert order.start_cycle > host.end_cycle, "order cut into the host frame"
        assert rx.term_cycle < host.end_cycle, "order fired after the host frame"
    assert await host_counter(env) == 2
    await env.finish()


@cocotb.test()
async def host_behind_order(dut):
    """SEND written while an order pads for its verdict; the host frame follows the order."""
    env = await start_env(dut, seed=135, watchdog_cycles=300000)
    rng = random.Random(135)
    x, fa, fb = await setup(env)
    data = host_bytes(rng, 300)
    await env.host_load(data)
    filler = [F.heartbeat() for _ in range(120)]
    for bad in (False, True):
        count = len(env.monitor.frames)
        rx = env.send(fa.frame([F.quote(x.value_a, 7, 7, 8 + bad, 8)] + filler, bad_fcs=bad))
        await wait_tx_start(env)
        await env.cycles(20)
        assert env.monitor.current is not None, "order ended before the SEND"
        err, access = await env.host_send(len(data))
        assert await busy(env)
        await env.wait_verdict(rx)
        await env.wait_tx_idle()
        sent = env.monitor.frames[count:]
        assert len(sent) == 2, "%d frames sent" % len(sent)
        order, host = sent
        assert host is env.scoreboard.host_sent[-1], "host frame went ahead of the order"
        assert order.fcs_state() == ("inverted" if bad else "good")
        assert order.start_cycle < access < order.end_cycle
        check_wire(host, data)
    await env.finish()


@cocotb.test()
async def host_waits_for_orders(dut):
    """A waiting host frame goes out only after every queued order, across two frames."""
    env = await start_env(dut, seed=136, watchdog_cycles=300000)
    rng = random.Random(136)
    x, fa, fb = await setup(env)
    data = host_bytes(rng, 90)
    await env.host_load(data)
    count = len(env.monitor.frames)

    # Five fires, then three more from a frame right behind, with at most eight queued
    first = env.send(fa.frame([F.bid8(x.small, 100 + i) for i in range(5)]))
    second = env.send(fa.frame([F.bid8(x.small, 200 + i) for i in range(3)]), gap_words=1)
    assert len(first.outcome.orders) == 5 and len(second.outcome.orders) == 3
    await wait_tx_start(env)
    await env.cycles(2)
    err, access = await env.host_send(len(data))
    await env.wait_verdict(second)
    await env.wait_tx_idle()
    sent = env.monitor.frames[count:]
    assert len(sent) == 9, "%d frames sent" % len(sent)
    assert sent[-1] is env.scoreboard.host_sent[-1], "host frame went ahead of queued orders"
    assert sent[0].start_cycle < access
    for before, after in zip(sent, sent[1:]):
        assert after.start_cycle > before.end_cycle
    await env.finish()


@cocotb.test()
async def wait_queue_full(dut):
    """Wait-for-check frames with more fires than the queue holds.

    Every order of such a frame waits for the frame's verdict, which comes after its last
    fire, so with the queue empty at /S/ the first eight fires are queued and the rest
    count in ORD_QUEUE_FULL. The model predicts this without being told.
    """
    env = await start_env(dut, seed=137, watchdog_cycles=300000)
    x, fa, fb = await setup(env)
    filler = [F.heartbeat() for _ in range(4)]
    for fires, bad, abort in ((8, False, False), (9, False, False), (12, False, False),
                              (12, True, False), (12, False, True)):
        count = len(env.monitor.frames)
        messages = [F.quote(x.value_b, 10 + i, 5, 20 + i, 5 + i) for i in range(fires)]
        frame = fb.frame(messages + filler, bad_fcs=bad)
        abort_at = len(frame) - 20 if abort else None
        rx = await send_checked(env, frame, abort_at=abort_at)
        bad = bad or abort
        outcomes = [o.outcome for o in rx.outcome.orders]
        want = ["queued"] * 8 + ["queue_full"] * (fires - 8)
        assert outcomes == want, "model outcomes %s" % outcomes
        await env.wait_tx_idle()
        sent = env.monitor.frames[count:]
        assert len(sent) == (0 if bad else 8), "%d orders sent" % len(sent)
        await env.check_counters()

    # A fire dropped for a full queue takes no token, so two of ten are left afterwards
    await env.reg_write(REG_RATE_REFILL, 60000)
    await env.reg_write(REG_RATE_BURST, 10)
    for fires, want in ((12, ["queued"] * 8 + ["queue_full"] * 4),
                        (3, ["queued"] * 2 + ["rate_limited"])):
        messages = [F.quote(x.value_b, 60 + i, 5, 70 + i, 5) for i in range(fires)]
        rx = await send_checked(env, fb.frame(messages))
        outcomes = [o.outcome for o in rx.outcome.orders]
        assert outcomes == want, "model outcomes %s" % outcomes
        await env.wait_tx_idle()
    await env.reg_write(REG_RATE_REFILL, 0)
    await env.finish()


@cocotb.test()
async def poison_queue_full(dut):
    """Send-and-poison frame whose first order pads for the verdict while eleven more fire.

    The first order starts at the head of the frame and holds the transmitter until the
    frame's verdict, so the next eight fires fill the queue and the last three are
    dropped. The model cannot tell when the first order leaves the queue without cycle
    timing, so the test checks that it started before the second fire and declares the
    three drops through queue_full.
    """
    env = await start_env(dut, seed=138, watchdog_cycles=300000)
    x, fa, fb = await setup(env)
    spacer = [F.heartbeat() for _ in range(12)]
    for bad in (False, True):
        count = len(env.monitor.frames)
        messages = [F.quote(x.value_a, 30, 5, 31 + bad, 5)] + spacer
        messages += [F.quote(x.value_a, 40 + i, 5, 50 + i, 5) for i in range(11)]
        second = F.payload_offset() + F.HDR_LEN + F.QUOTE_SIZE + 8 * len(spacer)
        rx = env.send(fa.frame(messages, bad_fcs=bad), queue_full=(9, 10, 11))
        outcomes = [o.outcome for o in rx.outcome.orders]
        assert outcomes == ["queued"] * 9 + ["queue_full"] * 3, outcomes
        await env.wait_verdict(rx)
        await env.wait_tx_idle()
        sent = env.monitor.frames[count:]
        assert sent[0].start_cycle < rx.byte_cycle(second), "first order started too late"
        assert sent[0].end_cycle > rx.term_cycle, "first order did not wait for the verdict"
        if bad:
            assert len(sent) == 1 and sent[0].fcs_state() == "inverted"
        else:
            assert len(sent) == 9
        await env.check_counters()
    await env.finish()


@cocotb.test()
async def host_holds_queue(dut):
    """Twelve send-and-poison fires while a 2,048-byte host frame is out.

    A started host frame always finishes, so no order can leave the queue while it is
    out: eight orders are queued and four fires count in ORD_QUEUE_FULL. The model does
    not know when the host frame is on the pins, so the test checks that it covers every
    fire and declares the four drops through queue_full.
    """
    env = await start_env(dut, seed=139, watchdog_cycles=300000)
    rng = random.Random(139)
    x, fa, fb = await setup(env)
    data = host_bytes(rng, 2048)
    await env.host_load(data)
    count = len(env.monitor.frames)
    await env.host_send(len(data))
    await wait_tx_start(env)
    rx = env.send(fa.frame([F.bid8(x.small, 300 + i) for i in range(12)]),
                  queue_full=(8, 9, 10, 11))
    outcomes = [o.outcome for o in rx.outcome.orders]
    assert outcomes == ["queued"] * 8 + ["queue_full"] * 4, outcomes
    await env.wait_verdict(rx)
    await env.wait_tx_idle()
    sent = env.monitor.frames[count:]
    host = sent[0]
    assert host is env.scoreboard.host_sent[-1], "host frame not first"
    assert host.start_cycle < rx.start_cycle and host.end_cycle > rx.term_cycle, (
        "host frame did not cover the fires")
    assert len(sent) == 9, "%d frames sent" % len(sent)
    await env.finish()


@cocotb.test()
async def host_under_kill(dut):
    """Kill drops fires and queued orders but leaves host frames alone."""
    env = await start_env(dut, seed=140, watchdog_cycles=200000)
    rng = random.Random(140)
    x, fa, fb = await setup(env)
    data = host_bytes(rng, 120)
    await env.host_load(data)
    await env.reg_write(REG_CTRL, 1)
    count = len(env.monitor.frames)
    rx = await send_checked(env, fa.frame([F.bid8(x.small, 400)]))
    assert [o.outcome for o in rx.outcome.orders] == ["killed"]
    await env.host_send(len(data))
    await wait_host_done(env)
    await env.wait_tx_idle()
    sent = env.monitor.frames[count:]
    assert len(sent) == 1 and sent[0] is env.scoreboard.host_sent[-1], (
        "%d frames sent under kill" % len(sent))
    check_wire(sent[0], data)
    await env.reg_write(REG_CTRL, 0)
    await env.finish()


@cocotb.test()
async def host_passes_waiting_order(dut):
    """A host frame is not held back by a wait-for-check order that waits for its verdict.

    Such an order cannot be sent yet, so the host frame takes the idle transmitter, and
    the order, once released, follows the host frame.
    """
    env = await start_env(dut, seed=150, watchdog_cycles=300000)
    rng = random.Random(150)
    x, fa, fb = await setup(env)
    data = host_bytes(rng, 200)
    await env.host_load(data)
    filler = [F.heartbeat() for _ in range(100)]
    count = len(env.monitor.frames)
    rx = env.send(fb.frame([F.quote(x.value_b, 1, 1, 2, 2)] + filler))
    await rx.started.wait()
    await env.cycles(60)
    err, access = await env.host_send(len(data))
    await env.wait_verdict(rx)
    await env.wait_tx_idle()
    sent = env.monitor.frames[count:]
    assert len(sent) == 2, "%d frames sent" % len(sent)
    host, order = sent
    assert host is env.scoreboard.host_sent[-1], "host frame waited behind the order"
    assert host.start_cycle < rx.term_cycle, "host frame waited for the verdict"
    assert order.start_cycle > max(host.end_cycle, rx.term_cycle)
    await env.finish()


@cocotb.test()
async def wait_queue_killed(dut):
    """Kill between the last fire of a wait-for-check frame and its verdict.

    The eight waiting orders are discarded as killed and the four fires that found the
    queue full stay counted there, whatever the verdict then says.
    """
    env = await start_env(dut, seed=151, watchdog_cycles=300000)
    x, fa, fb = await setup(env)
    filler = [F.heartbeat() for _ in range(80)]
    for bad, use_pin in ((False, False), (True, True)):
        count = len(env.monitor.frames)
        messages = [F.quote(x.value_b, 80 + i, 5, 90 + i, 5) for i in range(12)]
        last_fire = F.payload_offset() + F.HDR_LEN + 12 * F.QUOTE_SIZE
        rx = env.send(fb.frame(messages + filler, bad_fcs=bad), drain=False)
        outcomes = [o.outcome for o in rx.outcome.orders]
        assert outcomes == ["queued"] * 8 + ["queue_full"] * 4, outcomes
        await rx.started.wait()
        while cycle_now() < rx.byte_cycle(last_fire) + 30:
            await RisingEdge(dut.clk)
        if use_pin:
            dut.kill.value = 1
            env.model.set_kill_pin(1)
            await env.cycles(4)
        else:
            await env.reg_write(REG_CTRL, 1)
        assert cycle_now() < rx.byte_cycle(len(rx.data)), "kill came after the frame's end"
        assert [o.fate for o in rx.outcome.orders[:8]] == ["killed"] * 8
        await env.wait_verdict(rx)
        await env.wait_tx_idle()
        assert len(env.monitor.frames) == count, "a killed order was sent"
        await env.check_counters()
        if use_pin:
            dut.kill.value = 0
            await env.cycles(4)
            env.model.set_kill_pin(0)
            await env.reg_write(REG_KILL_CLEAR, 1)
        else:
            await env.reg_write(REG_CTRL, 0)

    # Orders flow again with the next order ID
    rx = await send_checked(env, fb.frame([F.quote(x.value_b, 1, 5, 2, 5)]))
    assert rx.outcome.orders[0].oid == 16
    await env.finish()


@cocotb.test()
async def host_reset_mid_frame(dut):
    """Reset in the middle of a host frame clears HOST_TX_BUSY and keeps the buffer."""
    env = await start_env(dut, seed=152, watchdog_cycles=300000)
    rng = random.Random(152)
    data = host_bytes(rng, 2048)
    await env.host_load(data)
    await env.reg_write(REG_HOST_TX_CTRL, 0x7FFFF000 | 100)
    assert await env.reg_read(REG_HOST_TX_CTRL) == 100, "bits above LEN were kept"
    await env.host_send(0x7FFFF000 | len(data))
    await wait_tx_start(env)
    await env.cycles(100)
    await env.reset()
    status = await env.reg_read(REG_STATUS)
    assert not status & STATUS_HOST_TX_BUSY, "HOST_TX_BUSY survived reset"
    assert await env.reg_read(REG_HOST_TX_CTRL) == 0
    await env.check_counters()

    await env.host_send(len(data))
    await wait_host_done(env)
    await env.cycles(4)
    assert len(env.scoreboard.host_sent) == 1
    check_wire(env.scoreboard.host_sent[-1], data)
    await env.finish()


@cocotb.test()
async def host_random_mix(dut):
    """Host frames of random length sent between market frames that fire on both policies.

    Each SEND waits until HOST_TX_BUSY has been clear for two cycles, so block and model
    agree on every refusal. Frames are spaced by their verdicts and carry at most three
    fires, so the order queue never fills.
    """
    env = await start_env(dut, seed=153, watchdog_cycles=600000)
    rng = random.Random(153)
    x, fa, fb = await setup(env)
    others = [Instrument(2110 + i, 0x2110 + i, 0x2120 + i, small=0x30 + i) for i in range(3)]
    for instr in others:
        for value, space, index in instr.keys():
            await env.add_key(value, space, index)
    await env.write_banked([(T.RULE, i.index, always_rule(buy=True, sell=True)) for i in others])
    buffer = host_bytes(rng, 2048)
    await env.host_load(buffer)
    instruments = [x] + others
    sends = 0
    for n in range(60):
        if rng.random() < 0.3 and not await busy(env):
            await env.cycles(2)
            await env.host_send(rng.choice([1, 60, 61, rng.randint(2, 400)]))
            sends += 1
        feed = rng.choice([fa, fb])
        messages = []
        for _ in range(rng.randint(1, 3)):
            instr = rng.choice(instruments)
            value = instr.value_a if feed is fa else instr.value_b
            messages.append(F.quote(value, rng.randint(1, 99), 5, rng.randint(1, 99), 5))
        await send_checked(env, feed.frame(messages, bad_fcs=rng.random() < 0.15),
                           gap_words=rng.randint(1, 4))
    dut._log.info("%d host frames, %d frames sent in all", sends, len(env.monitor.frames))
    assert sends > 10 and len(env.monitor.frames) > 100
    await env.finish()


@cocotb.test()
async def host_order_same_cycle(dut):
    """SEND timed around an order's start, one cycle apart, over a sweep of offsets.

    A host frame that goes first must start before the order would have started on its
    own, and an order that goes first must start exactly when it would have on its own.
    """
    env = await start_env(dut, seed=154, watchdog_cycles=300000)
    rng = random.Random(154)
    x, fa, fb = await setup(env)
    data = host_bytes(rng, 64)
    await env.host_load(data)

    # The order's own start, and the host frame's start after its SEND
    rx = await send_checked(env, fa.frame([F.quote(x.value_a, 3, 5, 4, 5)]))
    await env.wait_tx_idle()
    lead = int(env.monitor.frames[-1].start_cycle - rx.start_cycle)
    err, access = await env.host_send(len(data))
    await wait_host_done(env)
    await env.wait_tx_idle()
    host_lead = int(env.scoreboard.host_sent[-1].start_cycle - access)

    firsts = set()
    for offset in range(-8, 5):
        await env.cycles(2)
        count = len(env.monitor.frames)
        start = cycle_now() + 10
        rx = env.send(fa.frame([F.quote(x.value_a, 3, 5, 4, 5)]), start_at=start)
        target = start + lead + offset - host_lead
        while cycle_now() < target - 2:
            await RisingEdge(dut.clk)
        err, access = await env.host_send(len(data))
        await env.wait_verdict(rx)
        await wait_host_done(env)
        await env.wait_tx_idle()
        sent = env.monitor.frames[count:]
        assert len(sent) == 2, "offset %d: %d frames sent" % (offset, len(sent))
        alone = rx.start_cycle + lead
        dut._log.info("offset %d: SEND access %d, order alone at %d, sent %s", offset, access,
                      alone, [(f is env.scoreboard.host_sent[-1], f.start_cycle) for f in sent])
        if sent[0] is env.scoreboard.host_sent[-1]:
            assert sent[0].start_cycle < alone, (
                "offset %d: host frame at %d delayed an order due at %d" % (
                    offset, sent[0].start_cycle, alone))
            firsts.add("host")
        else:
            assert sent[0].start_cycle == alone, "offset %d: order at %d, due at %d" % (
                offset, sent[0].start_cycle, alone)
            firsts.add("order")
    assert firsts == {"host", "order"}, "the sweep did not cross the order's start"
    await env.finish()


@cocotb.test()
async def kill_with_host_waiting(dut):
    """Kill discards the orders queued ahead of a waiting host frame, which then goes out."""
    env = await start_env(dut, seed=155, watchdog_cycles=300000)
    rng = random.Random(155)
    x, fa, fb = await setup(env)
    data = host_bytes(rng, 150)
    await env.host_load(data)
    count = len(env.monitor.frames)
    rx = env.send(fa.frame([F.bid8(x.small, 500 + i) for i in range(6)]), drain=False)
    assert len(rx.outcome.orders) == 6
    await wait_tx_start(env)

    # The last fire comes a few cycles after the first order's /S/
    await env.cycles(6)
    env.model.drain(1)
    env.scoreboard.expect(rx.outcome.orders[0], 0)
    err, access = await env.host_send(len(data))
    await env.host_send(len(data), expect_err=1)
    await env.reg_write(REG_CTRL, 1)
    assert [o.fate for o in rx.outcome.orders] == ["sent"] + ["killed"] * 5
    assert env.monitor.current is not None, "first order ended before the kill"
    await wait_host_done(env)
    await env.wait_tx_idle()
    sent = env.monitor.frames[count:]
    assert len(sent) == 2, "%d frames sent" % len(sent)
    assert sent[1] is env.scoreboard.host_sent[-1], "host frame not right behind the first order"
    await env.reg_write(REG_CTRL, 0)
    await env.finish()
