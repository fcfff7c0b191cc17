"""Risk gate top: every check at its limit and one step either side, TCP rules, host commands."""

import cocotb

from model import amb_rg_model as M
from model.amb_rg_model import R
from tb import rg_env as E
from tb.rg_env import BUY, SELL, start_env

X, XI = E.INSTRUMENTS[0]
BIG = (1 << 32) - 1

# One order in a minimum UDP frame: its check cycle E + 5 and its verdict, after the /S/
CHECK_AFTER_START = 25
VERDICT_AFTER_START = 29
S48 = (1 << 47) - 1


def udp(*messages, **kwargs):
    return E.udp_frame(b"".join(messages), **kwargs)


def edge_cases():
    """(limit, exposure, message, expected reason, label), one fresh instrument each."""
    limit = E.open_limit
    cases = []
    for qty, reason in ((99, 0), (100, 0), (101, R["QTY"])):
        cases.append((limit(max_qty=100), None, dict(qty=qty), reason, "MAX_QTY %d" % qty))
    for qty, reason in ((0, R["QTY"]), (1, 0), (2, 0)):
        cases.append((limit(), None, dict(qty=qty), reason, "quantity %d" % qty))
    cases.append((limit(max_qty=BIG, max_notional=(1 << 64) - 1, max_open_buy=1 << 40,
                      max_long=1 << 40), None, dict(qty=BIG, price=1), 0, "quantity 2^32-1"))
    for price, reason in ((10999, 0), (11000, 0), (11001, R["COLLAR"])):
        cases.append((limit(), None, dict(price=price), reason, "buy price %d" % price))
    for price, reason in ((9001, 0), (9000, 0), (8999, R["COLLAR"])):
        cases.append((limit(), None, dict(side=SELL, price=price), reason,
                      "sell price %d" % price))
    cases.append((limit(ref_price=-5000, buy_band=10, sell_band=10), None,
                  dict(price=-4990 & 0xFFFFFFFF), 0, "negative reference at the band"))
    cases.append((limit(ref_price=-5000, buy_band=10, sell_band=10), None,
                  dict(price=-4989 & 0xFFFFFFFF), R["COLLAR"], "negative reference past"))
    for qty, reason in ((99, 0), (100, 0), (101, R["NOTIONAL"])):
        cases.append((limit(max_notional=1000000), None, dict(qty=qty), reason,
                      "notional %d" % (qty * 10000)))
    cases.append((limit(ref_price=-10000, max_notional=1000000), None,
                  dict(price=-10000 & 0xFFFFFFFF, qty=101), R["NOTIONAL"],
                  "notional of a negative price"))
    for qty, reason in ((39, 0), (40, 0), (41, R["OPEN"])):
        cases.append((limit(max_open_buy=100), M.Exposure(60, 0, 0), dict(qty=qty), reason,
                      "open buy %d" % (60 + qty)))
        cases.append((limit(max_open_sell=100), M.Exposure(0, 60, 0), dict(side=SELL, qty=qty),
                      reason, "open sell %d" % (60 + qty)))
    for qty, reason in ((29, 0), (30, 0), (31, R["POSITION"])):
        cases.append((limit(max_long=100), M.Exposure(20, 0, 50), dict(qty=qty), reason,
                      "long %d" % (70 + qty)))
        cases.append((limit(max_short=100), M.Exposure(0, 20, -50), dict(side=SELL, qty=qty),
                      reason, "short %d" % (70 + qty)))
    cases.append((limit(max_open_buy=(1 << 48) - 1, max_long=(1 << 48) - 1),
                  M.Exposure((1 << 48) - 2, 0, 0), dict(qty=1), 0, "open buy at 2^48-1"))
    cases.append((limit(max_open_buy=(1 << 48) - 1, max_long=(1 << 48) - 1),
                  M.Exposure((1 << 48) - 2, 0, 0), dict(qty=2), R["OPEN"], "open buy past 48 bits"))
    cases.append((limit(max_long=S48), M.Exposure(0, 0, S48 - 5), dict(qty=5), 0,
                  "position at 2^47-1"))
    return cases


@cocotb.test()
async def limits_at_the_edges(dut):
    env = await start_env(dut, watchdog_cycles=600000)
    await env.setup()
    cases = edge_cases()
    frames = []
    for k, (limit, exposure, fields, reason, label) in enumerate(cases):
        value, index = E.instrument(k)
        await env.add_key(value, index)
        await env.table_write(M.LIMIT, index, limit.entry())
        if exposure is not None:
            await env.table_write(M.EXPOSURE, index, exposure.entry())
        frames.append(udp(E.order(value, **fields)))

    # All cases back to back, each on its own instrument
    results = await env.send_all(frames)
    for result, (_, _, _, reason, label) in zip(results, cases):
        got = result.reason if result.outcome == "reject" else 0
        assert got == reason, "%s: model %s, expected %s" % (
            label, M.REASONS.get(got, "pass"), M.REASONS.get(reason, "pass"))
    for k in range(len(cases)):
        await env.exposure(E.instrument(k)[1])
    await env.finish()


@cocotb.test()
async def multiplier_and_signed_fields(dut):
    env = await start_env(dut)
    sessions = E.standard_sessions()
    sessions[E.S_UDP] = E.layout_session(multiplier=100)
    await env.setup(sessions=sessions)
    await env.table_write(M.LIMIT, XI, E.open_limit(ref_price=1000000, buy_band=100,
                                                    sell_band=100).entry())
    for price, reason in ((10001, 0), (10002, R["COLLAR"]), (9999, 0), (9998, R["COLLAR"])):
        side = BUY if price > 10000 else SELL
        result = await env.send_wait(udp(E.order(X, side, price=price, qty=1)))
        assert result.reason == reason, price

    # Largest multiplier on a negative buy price
    sessions[E.S_UDP] = E.layout_session(multiplier=0xFFFF)
    await env.table_write(M.SESSION, E.S_UDP, sessions[E.S_UDP].entry())
    await env.table_write(M.LIMIT, XI, E.open_limit(max_notional=(1 << 64) - 1).entry())
    result = await env.send_wait(udp(E.order(X, BUY, price=-1 & 0xFFFFFFFF, qty=7)))
    assert result.outcome == "pass"

    # A signed quantity field with a negative value fails QTY
    desc = E.order_descriptor(E.T_NEW, M.NEW, qty=M.RoleField(12, 4, signed=True, enable=True))
    await env.table_write(M.DESC, E.S_UDP * 16, desc.entry())
    result = await env.send_wait(udp(E.order(X, qty=0xFFFFFFFF)))
    assert result.reason == R["QTY"]

    # Fixed sell side ignores the side byte
    await env.table_write(M.LIMIT, XI, E.open_limit().entry())
    await env.table_write(M.SESSION, E.S_UDP, E.layout_session().entry())
    result = await env.send_wait(udp(bytes([16, E.T_FIXED_SELL]) + E.order(X, side=0)[2:]))
    assert result.outcome == "pass"
    assert (await env.exposure(XI)).open_sell == 11
    await env.finish()


@cocotb.test()
async def tcp_rules(dut):
    env = await start_env(dut)
    await env.setup()
    order = E.order(X, qty=5)
    steps = [
        (E.tcp_frame(b"", 999, flags="S"), 0, "SYN"),
        (E.tcp_frame(order, 1000), 0, "new"),
        (E.tcp_frame(order * 2, 1016), 0, "new of two orders"),
        (E.tcp_frame(order, 1000), 0, "retransmission"),
        (E.tcp_frame(order, 1032), 0, "retransmission ending at E"),
        (E.tcp_frame(order, 1033), R["SEQUENCE"], "one past E"),
        (E.tcp_frame(order, 1047), R["SEQUENCE"], "gap"),
        (E.tcp_frame(b"", 5, flags="A"), 0, "empty segment anywhere"),
        (E.tcp_frame(order, 1048, flags="FPA"), 0, "new with FIN"),
        (E.tcp_frame(order, 1065), 0, "new after FIN"),
        (E.tcp_frame(order, 1081, flags="S"), R["SYN_PAYLOAD"], "SYN with payload"),
        (E.tcp_frame(b"", 1081, flags="SR"), 0, "RST with SYN"),
        (E.tcp_frame(order, 1081), R["SEQUENCE"], "after RST"),
    ]
    for data, reason, what in steps:
        result = await env.send_wait(data)
        got = result.reason if result.outcome == "reject" else 0
        assert got == reason, "%s: model %s" % (what, M.REASONS.get(got, "pass"))
    assert env.model.tcp_state(E.S_TCP)[1] is False

    # Host sequence command, then a read
    await env.table_write(M.TCP_SEQ, E.S_TCP, 70000 | 1 << 32)
    result = await env.send_wait(E.tcp_frame(order, 70000))
    assert result.outcome == "pass" and result.tcp_class == "new"
    await env.table_read(M.TCP_SEQ, E.S_TCP)
    await env.table_write(M.TCP_SEQ, E.S_TCP, 0)
    result = await env.send_wait(E.tcp_frame(order, 70016))
    assert result.reason == R["SEQUENCE"]

    # Wrap of the sequence space
    await env.table_write(M.TCP_SEQ, E.S_TCP, 0xFFFFFFF8 | 1 << 32)
    result = await env.send_wait(E.tcp_frame(order, 0xFFFFFFF8))
    assert result.outcome == "pass" and env.model.tcp_state(E.S_TCP)[0] == 8
    result = await env.send_wait(E.tcp_frame(order, 0xFFFFFFF8))
    assert result.outcome == "pass" and result.tcp_class == "retrans"
    assert (await env.exposure(XI)).open_buy == 5 * 7
    await env.finish()


@cocotb.test()
async def host_exposure_commands(dut):
    env = await start_env(dut)
    await env.setup()
    await env.send_wait(udp(E.order(X, BUY, qty=100), E.order(X, SELL, qty=40)))
    await env.exposure(XI)
    await env.table_write(M.RELEASE, XI, M.command_entry(0, 30))
    await env.table_write(M.RELEASE, XI, M.command_entry(1, 41))
    await env.table_write(M.FILL, XI, M.command_entry(0, 70))
    await env.table_write(M.FILL, XI, M.command_entry(1, 5))
    record = await env.exposure(XI)
    assert record == M.Exposure(0, 0, 65), record
    assert env.model.counter("RELEASE_UNDERFLOW") == 2

    # Saturation of the position and the open quantities
    await env.table_write(M.EXPOSURE, XI, M.Exposure((1 << 48) - 1, 0, S48 - 1).entry())
    await env.table_write(M.FILL, XI, M.command_entry(0, 10))
    await env.exposure(XI)
    await env.table_write(M.EXPOSURE, XI, M.Exposure(0, 5, -S48).entry())
    await env.table_write(M.FILL, XI, M.command_entry(1, 10))
    await env.exposure(XI)

    # Whole-entry reads of every readable table, unused bits reading zero
    await env.table_read(M.SESSION, E.S_TCP)
    await env.table_read(M.DESC, E.S_UDP * 16 + 5)
    await env.table_read(M.LIMIT, XI)
    await env.table_write(M.LIMIT, XI + 1, (1 << 512) - 1)
    await env.table_read(M.LIMIT, XI + 1)
    await env.table_write(M.EXPOSURE, XI + 1, (1 << 512) - 1)
    await env.table_read(M.EXPOSURE, XI + 1)
    await env.table_write(M.SESSION, 20, ((1 << 512) - 1) & ~(1 << 66))
    await env.table_read(M.SESSION, 20)
    await env.table_write(M.DESC, 100, (1 << 512) - 1)
    await env.table_read(M.DESC, 100)
    await env.table_write(M.TCP_SEQ, 20, (1 << 512) - 1)
    await env.table_read(M.TCP_SEQ, 20)
    await env.finish()


@cocotb.test()
async def rate_buckets(dut):
    env = await start_env(dut)
    sessions = E.standard_sessions()
    sessions[E.S_UDP] = E.layout_session(rate_refill=400, rate_burst=3)
    await env.setup(sessions=sessions)
    order = E.order(X, qty=1)

    # Three tokens: three orders pass, the fourth fails
    await env.table_write(M.SESSION, E.S_UDP, sessions[E.S_UDP].entry())
    results = await env.send_all([udp(order, order), udp(order), udp(order)])
    assert [r.reason for r in results] == [0, 0, R["RATE"]]

    # One token comes back after the refill period
    await env.cycles(450)
    result = await env.send_wait(udp(order))
    assert result.outcome == "pass"
    result = await env.send_wait(udp(order))
    assert result.reason == R["RATE"]

    # A rejected frame gives its pending tokens back, a retransmission takes none
    await env.table_write(M.SESSION, E.S_UDP, sessions[E.S_UDP].entry())
    results = await env.send_all([udp(order, order, E.block()), udp(order, order, order)])
    assert results[0].reason == R["BLOCK"] and results[1].outcome == "pass"

    # Rate limit off
    await env.table_write(M.SESSION, E.S_UDP, E.layout_session().entry())
    results = await env.send_all([udp(*[order] * 8)] * 4)
    assert all(r.outcome == "pass" for r in results)
    await env.finish()


@cocotb.test()
async def refill_phase_and_order(dut):
    """Tokens arrive in cycles a + k * RATE_REFILL after the session write in cycle a, and
    count for a check from the next cycle. A refill and a take in one cycle apply the refill
    first, capped at RATE_BURST."""
    env = await start_env(dut)
    refill = 300
    session = E.layout_session(rate_refill=refill, rate_burst=1)
    sessions = E.standard_sessions()
    sessions[E.S_UDP] = session
    await env.setup(sessions=sessions)
    order = udp(E.order(X, qty=1))

    # Check cycle E + 5 one before, on and one after the refill cycle
    for offset, passes in ((-1, False), (0, False), (1, True)):
        access = await env.table_write(M.SESSION, E.S_UDP, session.entry())
        assert (await env.send_wait(order)).outcome == "pass"
        rx = env.send(order, start_at=access + refill + offset - CHECK_AFTER_START)
        result = await env.wait_done(rx)
        assert result.messages[0].check_cycle == access + refill + offset
        assert (result.outcome == "pass") == passes, offset

    # A take in the refill cycle leaves the bucket empty
    access = await env.table_write(M.SESSION, E.S_UDP, session.entry())
    rx = env.send(order, start_at=access + refill - VERDICT_AFTER_START)
    result = await env.wait_done(rx)
    assert result.outcome == "pass" and result.verdict_cycle == access + refill
    result = await env.send_wait(order)
    assert result.reason == R["RATE"]
    assert result.messages[0].check_cycle < access + 2 * refill
    await env.finish()


@cocotb.test()
async def message_header_layouts(dut):
    """Length adjustment at the size limits, and 2-byte little-endian length and type fields."""
    env = await start_env(dut)
    await env.setup()
    adjusted, wide = 6, 7
    sessions = {
        adjusted: E.layout_session(dst_port=9402, len_adjust=300),
        wide: E.layout_session(dst_port=9403, len_offset=2, len_w2=True, len_le=True,
                               type_offset=0, type_w2=True, len_adjust=4),
    }
    for index, session in sessions.items():
        await env.table_write(M.SESSION, index, session.entry())
        for d, desc in enumerate(E.standard_descriptors()):
            await env.table_write(M.DESC, index * 16 + d, desc.entry())

    def sized(length, pad):
        return bytes([length, E.T_PASS]) + bytes(pad)

    cases = [
        (udp(sized(212, 510), dport=9402), 0, "size 512"),
        (udp(sized(211, 509), dport=9402), 0, "size 511"),
        (udp(sized(213, 511), dport=9402), R["FRAMING"], "size 513"),
        (udp(sized(213, 520), dport=9402), R["FRAMING"], "size 513 inside the payload"),
        (udp(b"\x00\x04" + (4).to_bytes(2, "little") + bytes(4), dport=9403), 0,
         "2-byte type, LE length 4 + 4"),
        (udp(b"\x00\x04" + (3).to_bytes(2, "little") + bytes(3), dport=9403), R["FRAMING"],
         "LE length 3 + 4"),
        (udp(b"\x01\x04" + (4).to_bytes(2, "little") + bytes(4), dport=9403),
         R["UNKNOWN_TYPE"], "type 0x0104"),
        (udp(b"\x00\x05" + (4).to_bytes(2, "little") + bytes(4), dport=9403), R["BLOCK"],
         "2-byte BLOCK type"),
        (udp((b"\x00\x04" + (4).to_bytes(2, "little") + bytes(4)) * 30
             + b"\x00\x05" + (0x100).to_bytes(2, "little") + bytes(0x100), dport=9403),
         R["BLOCK"], "BLOCK of 260 bytes after 30 heartbeats"),
    ]
    for data, reason, what in cases:
        result = await env.send_wait(data)
        got = result.reason if result.outcome == "reject" else 0
        assert got == reason, "%s: model %s" % (what, M.REASONS.get(got, "pass"))
    await env.finish()
