"""Reset, review cases, bank swaps and the kill switch at the top level."""

import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb import frames as F
from tb import tables as T
from tb.env import (REG_BANK_SWAP, REG_CNT_BASE, REG_CTRL, REG_ID, REG_KILL_CLEAR,
                    REG_MAX_FRAME, REG_ORDER_ID_HI, REG_ORDER_ID_LO, REG_STATUS, REG_TBL_CMD,
                    REG_TBL_DATA0, REG_TBL_INDEX, STATUS_KILL_ACTIVE, STATUS_KILL_PIN,
                    STATUS_SWAP_PENDING, TMPL_BUY, TMPL_SHORT_BUY, COUNTERS, Feed, start_env)
from tb.scenario import FEED_A, SPACE_A, Instrument, always_rule, send_checked, standard
from tb.xgmii import cycle_now


async def _until(env, cycle):
    while cycle_now() < cycle:
        await RisingEdge(env.dut.clk)


async def _pulse_reset(env, hold=3):
    """Hold rst_n low for hold cycles; return the cycle in which it rose."""
    env.dut.rst_n.value = 0
    env.monitor.enabled = False
    for _ in range(hold):
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        assert int(env.dut.xgmii_txd.value) == 0x07070707, "txd not idle in reset"
        assert int(env.dut.xgmii_txc.value) == 0xF, "txc not idle in reset"
        assert not int(env.dut.pready.value) or not int(env.dut.psel.value)
    await RisingEdge(env.dut.clk)
    env.dut.rst_n.value = 1
    env.model.reset(init_done=False)
    env.scoreboard.expected.clear()
    env.staging = [None] * 16
    env.staging_index = None
    env.key_slots = {}
    return cycle_now()


@cocotb.test()
async def reset_mid_traffic(dut):
    env = await start_env(dut, seed=101, watchdog_cycles=200000)
    x = Instrument(1200, 0x1200, 0x1201, small=0x12)
    feeds = await standard(env, [x], {x.index: always_rule()}, feeds=(FEED_A,))
    fa = feeds[0]

    # Reset while a frame arrives and an order leaves
    filler = [F.heartbeat() for _ in range(60)]
    rx = env.send(fa.frame([F.quote(x.value_a, 1, 1, 2, 2)] + filler), model=False)
    await env.monitor.frame_started.wait()
    await env.cycles(6)
    assert rx.done.is_set() is False, "frame ended before the reset"

    # An access started in reset waits and completes in the second cycle after it
    release = await _pulse_reset(env)
    value, err, access = await env.apb._transfer(REG_ID, False, 0, setup_now=True)
    assert value == 0x414D4254 and not err
    assert access == release + 3, "access completed in cycle %d, reset ended at %d" % (
        access, release + 2)
    env.monitor.enabled = True

    # An access set up in the last reset cycle completes in the second cycle after it
    await env.driver.wait_idle()
    release = await _pulse_reset(env)
    await RisingEdge(dut.clk)
    _, err, access = await env.apb._transfer(REG_MAX_FRAME, True, 1600, setup_now=True)
    assert not err and access == release + 3, "write completed in cycle %d, not %d" % (
        access, release + 3)
    env.model.reg_write(REG_MAX_FRAME, 1600)
    assert await env.reg_read(REG_MAX_FRAME) == 1600
    env.monitor.enabled = True

    # Frames during the initialization sweep, the last one straddling INIT_DONE
    early = fa.frame([F.quote(x.value_a, 3, 3, 4, 4)])
    env.send(early, init_done=False)
    env.send(early, init_done=False, gap_words=3)
    late = fa.frame([F.bid8(x.small, 5)] + [F.heartbeat() for _ in range(170)])
    env.send(late, init_done=False, start_at=release + 3900)
    status = await env.reg_read(REG_STATUS)
    assert not status & 1, "INIT_DONE set right after reset"
    await env.driver.wait_idle()
    await env.wait_init()
    await env.check_counters()
    assert env.model.counter("RX_INIT_DROP") == 3

    # The tables are clear, so programming again makes traffic work
    err, entry = await env.table_read(T.STATE, x.index)
    assert entry == 0, "state not cleared by initialization"
    feeds = await standard(env, [x], {x.index: always_rule()}, feeds=(FEED_A,))
    await send_checked(env, feeds[0].frame([F.quote(x.value_a, 7, 7, 8, 8)]))
    await env.finish()


@cocotb.test()
async def busy_refusals(dut):
    """Review case 3: staging and command writes while a command waits for the init sweep."""
    env = await start_env(dut, seed=103, watchdog_cycles=100000)
    release = await _pulse_reset(env)
    await env.cycles(4)
    env.monitor.enabled = True
    first = T.state_entry(bid_px=100, bid_qty=1, bid_valid=True)
    other = T.state_entry(bid_px=999, ask_px=5, ask_valid=True)
    for w in range(10):
        await env.reg_write(REG_TBL_DATA0 + 4 * w, (first >> (32 * w)) & 0xFFFFFFFF)
    await env.reg_write(REG_TBL_INDEX, 42)
    await env.reg_write(REG_TBL_CMD, T.STATE | (1 << 8))
    status, _ = await env.apb.read(0x058)
    assert status & 1, "command not busy during initialization"
    for w in range(10):
        await env.reg_write(REG_TBL_DATA0 + 4 * w, (other >> (32 * w)) & 0xFFFFFFFF,
                            expect_err=1)
    await env.reg_write(REG_TBL_INDEX, 43, expect_err=1)
    await env.reg_write(REG_TBL_CMD, T.STATE | (1 << 8), expect_err=1)
    await env.reg_write(REG_BANK_SWAP, 1, expect_err=1)
    assert cycle_now() < release + 4000, "refusals did not all land in the sweep"
    await env.wait_init()
    assert await env.wait_table() == 0
    env.staging = [None] * 16
    env.staging_index = 42
    err, entry = await env.table_read(T.STATE, 42)
    assert entry == first, "entry 42 holds 0x%x" % entry
    err, entry = await env.table_read(T.STATE, 43)
    assert entry == 0, "entry 43 was written"
    await env.finish()


@cocotb.test()
async def review_forwarding(dut):
    """Review case 1: B's rule sees the bid of A, which ended in lane 0 of B's first word."""
    env = await start_env(dut, seed=104, watchdog_cycles=100000)
    feed = Feed(12, 0xE0000112, 20012, policy=0, key_space=0x44, hdr_len=11, seq_en=False,
                len_offset=3, len_w2=True, type_offset=0, type_w2=False)
    await env.set_seeds(0xDEADBEEF, 0x01234567)
    desc_a = T.desc_entry([(1, 2, T.ROLE_INSTR), (8, 8, T.ROLE_BID_PX, False, True)],
                          evaluate=False)
    desc_b = T.desc_entry([(1, 2, T.ROLE_INSTR), (53, 8, T.ROLE_ASK_PX, False, True)])
    await env.add_feed(feed, [0x41, 0x42], [desc_a, desc_b])
    index = 1300
    await env.add_key(0x0C0D, 0x44, index)
    rule = T.rule_entry(sell_en=True, spread_en=True, sell_limit=500, max_spread=10,
                        order_qty=9, sell_tmpl=1)
    await env.write_banked(env.main_templates() + [(T.RULE, index, rule)])
    await env.table_write(T.STATE, index, T.state_entry(bid_px=100, bid_qty=50, ask_px=600,
                                                        ask_qty=50, bid_valid=True,
                                                        ask_valid=True))
    msg_a = bytes([0x41, 0x0C, 0x0D, 0, 16, 0, 0, 0]) + (505).to_bytes(8, "big")
    msg_b = bytearray(61)
    msg_b[0:5] = bytes([0x42, 0x0C, 0x0D, 0, 61])
    msg_b[53:61] = (510).to_bytes(8, "big")
    packet = F.packet(feed.group, feed.port, 0, [msg_a, bytes(msg_b)], hdr=bytes(11))
    a_end = F.payload_offset() + 11 + 15
    assert (8 + a_end) % 4 == 0 and a_end % 4 == 0
    rx = await send_checked(env, F.with_fcs(packet))
    assert len(rx.outcome.orders) == 1, "model says B does not fire"
    await env.wait_tx_idle()
    err, entry = await env.table_read(T.STATE, index)
    state = T.state_fields(entry)
    assert state["bid_px"] == 505 and state["ask_px"] == 510, state
    await env.finish()


@cocotb.test()
async def review_failed_read(dut):
    """Review case 4: a read right after a failed frame never returns its update."""
    env = await start_env(dut, seed=105, watchdog_cycles=100000)
    x = Instrument(1400, 0x1400, 0x1401, small=0x14)
    others = [Instrument(1401 + i, 0x1500 + i, 0x1600 + i, small=0x50 + i) for i in range(4)]
    feeds = await standard(env, [x] + others, {}, feeds=(FEED_A,))
    fa = feeds[0]
    await send_checked(env, fa.frame([F.bid8(x.small, 100)]))
    messages = [F.bid8(others[i % 4].small, 1000 + i) for i in range(40)]
    messages.append(F.bid8(x.small, 200))
    frame = fa.frame(messages, bad_fcs=True)
    await env._index(x.index)
    rx = env.send(frame)
    await rx.started.wait()
    term = rx.byte_cycle(len(frame))
    reads = []
    for when in (term - 2, term + 1, term + 4):
        await _until(env, when - 2)
        entry = await env.raw_table_read(T.STATE, x.index)
        reads.append(T.state_fields(entry)["bid_px"])
        env.model.reg_write(REG_TBL_CMD, T.STATE)
    await env.wait_verdict(rx)
    assert reads == [100, 100, 100], "reads around the failed frame returned %s" % reads
    await env.check_state([x.index])
    await env.finish()


@cocotb.test()
async def review_seq_gap(dut):
    """Review case 5: sequence 100, 101 with a bad FCS, then 102 counts one gap."""
    env = await start_env(dut, seed=106, watchdog_cycles=100000)
    x = Instrument(1500, 0x1500, 0x1501)
    feeds = await standard(env, [x], {}, feeds=(FEED_A,))
    fa = feeds[0]
    for seq, bad in ((100, False), (101, True), (102, False)):
        await send_checked(env, fa.frame([F.heartbeat()], seq=seq, bad_fcs=bad))
    value, _ = await env.apb.read(REG_CNT_BASE + 4 * COUNTERS.index("SEQ_GAP"))
    assert value == 1, "SEQ_GAP %d" % value
    err, entry = await env.table_read(T.SEQ, fa.index)
    assert T.seq_fields(entry) == {"expected": 103, "valid": 1}, T.seq_fields(entry)
    await env.finish()


MASK64 = (1 << 64) - 1
FEED_VALID = 1 << 48
FEED_TYPE_VALID = 0xFFFFFFFF << 160

# Sequence numbers in the low bytes of the packet header's 4-byte number
ONE_BYTE_FEED = dict(index=2, group=0xE0000103, port=20003, key_space=SPACE_A,
                     seq_offset=3, seq_width=1)
TWO_BYTE_FEED = dict(index=3, group=0xE0000104, port=20004, key_space=SPACE_A,
                     seq_offset=2, seq_width=2)


async def _sequence_step(env, feed, seq, result, expected):
    """Send one passing packet numbered seq, then read back the feed's state and counters."""
    rx = await send_checked(env, feed.frame([F.heartbeat()], seq=seq))
    want = env.model.table_read(T.SEQ, feed.index)[1]
    assert rx.outcome.seq_result == result and want == (1 << 64) | expected, (
        "model: seq %d gives %s, EXPECTED %d" % (seq, rx.outcome.seq_result, want & MASK64))
    err, entry = await env.table_read(T.SEQ, feed.index)
    assert not err
    got = T.seq_fields(entry)
    assert got == {"expected": expected, "valid": 1}, "seq %d: SEQ entry %s, want EXPECTED %d" % (
        seq, got, expected)
    await env.check_counters(("SEQ_GAP", "SEQ_REPEAT"))


async def _clear_sequence(env, feed):
    await env.table_write(T.FEED, feed.index, feed.entry((1 << len(F.MAIN_TYPES)) - 1))
    err, entry = await env.table_read(T.SEQ, feed.index)
    assert T.seq_fields(entry)["valid"] == 0, "feed write left the sequence state valid"


@cocotb.test()
async def sequence_wraps_one_byte(dut):
    """A 1-byte sequence number wraps from 255 to 0 and is compared modulo 256."""
    env = await start_env(dut, seed=114, watchdog_cycles=200000)
    x = Instrument(1800, 0x1800, 0x1801)
    feed = (await standard(env, [x], {}, feeds=(ONE_BYTE_FEED,)))[0]

    # 254 to 2 in order
    for seq, result, expected in ((254, "first", 255), (255, "in_order", 0),
                                  (0, "in_order", 1), (1, "in_order", 2), (2, "in_order", 3)):
        await _sequence_step(env, feed, seq, result, expected)
    assert env.model.counter("SEQ_GAP") == 0 and env.model.counter("SEQ_REPEAT") == 0

    # A gap and a repeat across the wrap
    await _clear_sequence(env, feed)
    for seq, result, expected in ((253, "first", 254), (1, "gap", 2), (255, "repeat", 2),
                                  (2, "in_order", 3)):
        await _sequence_step(env, feed, seq, result, expected)

    # E + 127 is above E and E + 128 below it, with and without a wrap in between
    for seq, result, expected in ((3 + 127, "gap", 131), ((131 + 128) % 256, "repeat", 131),
                                  ((131 + 127) % 256, "gap", 3), (3 + 128, "repeat", 3),
                                  (3, "in_order", 4)):
        await _sequence_step(env, feed, seq, result, expected)
    assert env.model.counter("SEQ_GAP") == 3 and env.model.counter("SEQ_REPEAT") == 3
    await env.finish()


@cocotb.test()
async def sequence_wraps_two_and_four_bytes(dut):
    """2-byte numbers wrap from 65,535 to 0 and 4-byte ones from 2^32 - 1."""
    env = await start_env(dut, seed=115, watchdog_cycles=200000)
    x = Instrument(1900, 0x1900, 0x1901)
    two, four = await standard(env, [x], {}, feeds=(TWO_BYTE_FEED, FEED_A))
    steps = {
        two: ((65534, "first", 65535), (65535, "in_order", 0), (0, "in_order", 1),
              (1, "in_order", 2), (65535, "repeat", 2), (5, "gap", 6),
              (6 + 32767, "gap", 32774), ((32774 + 32768) % 65536, "repeat", 32774)),
        four: ((0xFFFFFFFE, "first", 0xFFFFFFFF), (0xFFFFFFFF, "in_order", 0),
               (0, "in_order", 1), (0xFFFFFFF0, "repeat", 1), (0x80000001, "repeat", 1),
               (0x80000000, "gap", 0x80000001)),
    }
    for feed, cases in steps.items():
        for seq, result, expected in cases:
            await _sequence_step(env, feed, seq, result, expected)
    assert env.model.counter("SEQ_GAP") == 3 and env.model.counter("SEQ_REPEAT") == 4
    await env.finish()


@cocotb.test()
async def order_id_read_after_write(dut):
    """ORDER_ID reads set up in the cycle after the ORDER_ID_HI write, and two cycles after."""
    env = await start_env(dut, seed=116, watchdog_cycles=100000)
    x = Instrument(2000, 0x2000, 0x2001)
    fa = (await standard(env, [x], {x.index: always_rule()}, feeds=(FEED_A,)))[0]

    # Each pair of reads follows the HI write with no idle cycle between the transfers
    for low, high in ((0x00000100, 0x00000077), (0xFFFFFFFF, 0x12345678), (0, 0),
                      (0x89ABCDEF, 0xFFFFFFFF)):
        await env.reg_write(REG_ORDER_ID_LO, low)
        await env.reg_write(REG_ORDER_ID_HI, high)
        access = env.apb.last_access_cycle
        got_low = await env.reg_read(REG_ORDER_ID_LO)
        assert env.apb.last_access_cycle == access + 2, "LO read not set up in a + 1"
        got_high = await env.reg_read(REG_ORDER_ID_HI)
        assert (got_low, got_high) == (low, high), (
            "read in a + 1: 0x%08x 0x%08x, wrote 0x%08x 0x%08x" % (got_low, got_high, low, high))

    # Reads set up in a + 2
    await env.reg_write(REG_ORDER_ID_LO, 0x00000200)
    await env.reg_write(REG_ORDER_ID_HI, 0x00000078)
    access = env.apb.last_access_cycle
    await RisingEdge(dut.clk)
    got_low = await env.reg_read(REG_ORDER_ID_LO, setup_now=True)
    assert env.apb.last_access_cycle == access + 3, "LO read not set up in a + 2"
    got_high = await env.reg_read(REG_ORDER_ID_HI)
    assert (got_low, got_high) == (0x200, 0x78)

    # A fire right behind the write takes the new ID, and the next ID reads back
    new_id = 0x0000007900000300
    await env.reg_write(REG_ORDER_ID_LO, new_id & 0xFFFFFFFF)
    await env.reg_write(REG_ORDER_ID_HI, new_id >> 32)
    rx = env.send(fa.frame([F.quote(x.value_a, 1, 1, 2, 2)]))
    assert [o.oid for o in rx.outcome.orders] == [new_id], "model gives another order ID"
    await env.wait_verdict(rx)
    await env.wait_tx_idle()
    order = env.monitor.frames[-1]
    assert int.from_bytes(order.data[62:70], "big") == new_id, "order ID patch %s" % (
        order.data[62:70].hex())
    assert await env.reg_read(REG_ORDER_ID_LO) == 0x301
    assert await env.reg_read(REG_ORDER_ID_HI) == 0x79
    await env.finish()


async def _check_feeds_clear(env):
    # The other fields are not reset, so the entry is read without the model
    bad = []
    for index in range(64):
        entry = await env.raw_table_read(T.FEED, index)
        want = env.model.table_read(T.FEED, index)[1]
        mask = FEED_VALID | FEED_TYPE_VALID
        if entry & mask != want & mask:
            bad.append("%d: VALID %d TYPE_VALID 0x%08x" % (
                index, (entry >> 48) & 1, (entry >> 160) & 0xFFFFFFFF))
    assert not bad, "FEED entries not clear after reset: " + ", ".join(bad[:8])


@cocotb.test()
async def feed_entries_clear_after_reset(dut):
    """VALID and TYPE_VALID of every FEED entry read 0 after reset, from random power-on
    state and from entries written with both set."""
    seed = cocotb.RANDOM_SEED
    rng = random.Random(seed)
    env = await start_env(dut, seed=seed, watchdog_cycles=100000)

    # Template words were never written, so they show that the RAMs started random
    words = []
    for bank in (0, 1):
        for index in range(8):
            err, word = await env.table_read(T.TMPL, index, bank=bank)
            assert not err
            words.append(word)
    assert any(words), "template RAM reads all zero, so the build did not start random"
    await _check_feeds_clear(env)

    # Written entries are cleared by the next reset too
    for index in range(64):
        entry = T.feed_entry(rng.getrandbits(32), rng.getrandbits(16),
                             type_valid=rng.getrandbits(32) | 1)
        await env.table_write(T.FEED, index, entry)
    err, entry = await env.table_read(T.FEED, 63)
    assert entry & FEED_VALID and entry & FEED_TYPE_VALID, "FEED write did not stick"
    await env.reset()
    await _check_feeds_clear(env)
    await env.finish()


# IPv4 total lengths of the long and short order templates
LONG_IP_LEN = 60
SHORT_IP_LEN = 44


def _ip_length(frame):
    return int.from_bytes(frame.data[16:18], "big")


@cocotb.test()
async def bank_swap_race(dut):
    env = await start_env(dut, seed=107, watchdog_cycles=200000)
    x = Instrument(1600, 0x1600, 0x1601, small=0x16)
    feeds = await standard(env, [x], {x.index: always_rule()}, feeds=(FEED_A,))
    fa = feeds[0]
    short_rule = always_rule(short=True)
    long_rule = always_rule()

    async def stage_inactive(rule):
        status = await env.reg_read(REG_STATUS)
        inactive = 1 - ((status >> 1) & 1)
        await env.table_write(T.RULE, x.index, rule, bank=inactive)
        return inactive

    # A swap in mid-frame leaves every fire of the frame on the old bank
    await stage_inactive(short_rule)
    messages = []
    for i in range(4):
        messages += [F.quote(x.value_a, 10 + i, 5, 20 + i, 5)] + [F.heartbeat()] * 6
    rx = env.send(fa.frame(messages))
    await rx.started.wait()
    await env.cycles(30)
    old_bank = (await env.reg_read(REG_STATUS) >> 1) & 1
    await env.reg_write(REG_BANK_SWAP, 1)
    status, _ = await env.apb.read(REG_STATUS)
    assert status & STATUS_SWAP_PENDING, "no swap pending with a frame in flight"
    await env.reg_write(REG_BANK_SWAP, 1, model=False, expect_err=1)
    await env._stage(long_rule, T.ENTRY_WORDS[T.RULE])
    err = await env.raw_table_cmd(T.RULE | (1 << 8) | (old_bank << 9))
    assert err == 3, "write to the old bank during a swap gave ERR %d" % err
    await env.wait_verdict(rx)
    await env.wait_tx_idle()
    lengths = {_ip_length(f) for f in env.monitor.frames}
    assert lengths == {LONG_IP_LEN}, "orders of the old bank have IPv4 lengths %s" % lengths
    await env.wait_swap_done()
    count = len(env.monitor.frames)
    await send_checked(env, fa.frame([F.quote(x.value_a, 1, 5, 2, 5)]))
    await env.wait_tx_idle()
    assert _ip_length(env.monitor.frames[count]) == SHORT_IP_LEN, "new bank not used"

    # A frame whose /S/ is in the swap's access cycle keeps the old bank, the next one not.
    # The active bank now holds the short template and the inactive one the long.
    for offset, inactive_rule in ((0, long_rule), (1, short_rule)):
        await env.wait_swap_done()
        await stage_inactive(inactive_rule)
        bank_before = (await env.reg_read(REG_STATUS) >> 1) & 1
        frame = fa.frame([F.quote(x.value_a, 3, 5, 4, 5)])
        await env.cycles(2)
        now = cycle_now()
        if offset == 0:
            rx = env.send(frame, start_at=now + 2)
            err, access = await env.apb.write_timed(REG_BANK_SWAP, 1)
            assert not env.model.bank_swap()
        else:
            assert not env.model.bank_swap()
            rx = env.send(frame, start_at=now + 3)
            err, access = await env.apb.write_timed(REG_BANK_SWAP, 1)
        assert not err
        await env.wait_verdict(rx)
        assert rx.start_cycle == access + offset, "swap access %d, /S/ %d" % (
            access, rx.start_cycle)
        want_bank = bank_before if offset == 0 else 1 - bank_before
        assert rx.outcome.orders[0].fire.bank == want_bank, "model used the other bank"
        await env.wait_tx_idle()
        used = _ip_length(env.monitor.frames[-1])
        assert used == SHORT_IP_LEN, "offset %d: order from the %s bank" % (
            offset, "new" if offset == 0 else "old")
    await env.finish()


async def _kill_run(env, fa, x, use_pin):
    count = len(env.monitor.frames)
    frame = fa.frame([F.bid8(x.small, 100 + i) for i in range(5)])
    rx = env.send(frame, drain=False)
    assert len(rx.outcome.orders) == 5
    while len(env.monitor.frames) == count and env.monitor.current is None:
        await RisingEdge(env.dut.clk)
    await env.cycles(8)
    env.model.drain(1)
    env.scoreboard.expect(rx.outcome.orders[0], 0)
    if use_pin:
        env.dut.kill.value = 1
        env.model.set_kill_pin(1)
    else:
        await env.reg_write(REG_CTRL, 1)
    await env.wait_tx_idle()
    assert len(env.monitor.frames) == count + 1, "queued orders were sent after the kill"
    status = await env.reg_read(REG_STATUS)
    assert status & STATUS_KILL_ACTIVE
    assert bool(status & STATUS_KILL_PIN) == use_pin

    # Fires while kill is active are dropped
    await send_checked(env, fa.frame([F.bid8(x.small, 50)]))
    await env.wait_tx_idle()
    assert len(env.monitor.frames) == count + 1

    if use_pin:
        await env.reg_write(REG_KILL_CLEAR, 1)
        status = await env.reg_read(REG_STATUS)
        assert status & STATUS_KILL_PIN, "KILL_PIN cleared while the pin is high"
        env.dut.kill.value = 0
        await env.cycles(4)
        env.model.set_kill_pin(0)
        await env.reg_write(REG_KILL_CLEAR, 1)
    else:
        await env.reg_write(REG_CTRL, 0)
    status = await env.reg_read(REG_STATUS)
    assert not status & STATUS_KILL_ACTIVE
    await send_checked(env, fa.frame([F.bid8(x.small, 60)]))
    await env.wait_tx_idle()
    assert len(env.monitor.frames) == count + 2


@cocotb.test()
async def kill_switch(dut):
    env = await start_env(dut, seed=108, watchdog_cycles=200000)
    x = Instrument(1700, 0x1700, 0x1701, small=0x17)
    feeds = await standard(env, [x], {x.index: always_rule(buy=False, sell=True)},
                           feeds=(FEED_A,))
    await _kill_run(env, feeds[0], x, use_pin=True)
    await _kill_run(env, feeds[0], x, use_pin=False)
    await env.finish()
