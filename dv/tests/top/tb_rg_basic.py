"""Risk gate top: frame reasons, message reasons, the log, counters, registers and reset."""

import cocotb

from model import amb_rg_model as M
from model.amb_rg_model import R
from tb import rg_env as E
from tb import xgmii
from tb.rg_env import cycle_now, start_env

X, XI = E.INSTRUMENTS[0]
Y, YI = E.INSTRUMENTS[1]


def udp(*messages, **kwargs):
    return E.udp_frame(b"".join(messages), **kwargs)


def expect(result, reason, what):
    got = result.reason if result.outcome == "reject" else 0
    assert got == reason, "%s: model gives %s, expected %s" % (
        what, M.REASONS.get(got, "pass"), M.REASONS.get(reason, "pass"))


def edit(frame, offset, data, ip_checksum=True):
    """Overwrite bytes of a frame and refresh its checksums."""
    body = bytearray(frame[:-4])
    body[offset:offset + len(data)] = data
    fixed = E.with_fcs(body)
    return E.refresh_ip_checksum(fixed) if ip_checksum else fixed


@cocotb.test()
async def smoke(dut):
    env = await start_env(dut)
    await env.setup()
    good = await env.send_wait(udp(E.order(X, E.BUY, qty=100)))
    bad = await env.send_wait(udp(E.order(X, E.BUY, qty=5), E.block()))
    arp = await env.send_wait(E.arp_frame())
    assert good.outcome == "pass" and arp.outcome == "pass"
    expect(bad, R["BLOCK"], "BLOCK after an order")
    record = await env.exposure(XI)
    assert record == M.Exposure(100, 0, 0), record

    # Tagged frames, IPv4 options and TCP options move the payload
    variants = [udp(E.order(Y, qty=1), vlan=3), udp(E.order(Y, qty=2), ip_options=4),
                udp(E.order(Y, qty=4), ip_options=40, vlan=9)]
    for data in variants:
        result = await env.send_wait(data)
        expect(result, 0, "tagged or optioned UDP")
    await env.send_wait(E.tcp_frame(b"", 99, flags="S"))
    for seq, options, vlan in ((100, 4, None), (116, 40, 2), (132, 0, 2)):
        result = await env.send_wait(E.tcp_frame(E.order(Y, qty=8), seq, tcp_options=options,
                                                 vlan=vlan))
        expect(result, 0, "TCP with %d option bytes" % options)
    assert (await env.exposure(YI)).open_buy == 7 + 24
    await env.finish()


@cocotb.test()
async def frame_reasons(dut):
    """Every frame reason from MAX_FRAME to SEQUENCE, and the MAC's preamble case."""
    env = await start_env(dut)
    await env.setup()
    base = udp(E.order(X, qty=1))
    cases = []

    # Preamble and SFD
    bad = bytes([0x55] * 6 + [0xD4])
    cases.append((dict(data=base, preamble=bad), R["PREAMBLE"], "bad SFD"))
    bad = bytes([0x55, 0x57] + [0x55] * 4 + [0xD5])
    cases.append((dict(data=base, preamble=bad), R["PREAMBLE"], "bad preamble in /S/ word"))

    # Length
    cases.append((dict(data=E.udp_frame(b"", pad=False)), R["RUNT"], "runt of 46 bytes"))
    runt = E.udp_frame(E.order(X, qty=1) + b"\x00", pad=False)
    assert len(runt) == 63
    cases.append((dict(data=runt), R["RUNT"], "runt of 63 bytes"))
    tagged = E.udp_frame(E.heartbeat() * 184, vlan=7)
    assert len(tagged) == 1522
    cases.append((dict(data=tagged), 0, "1522 byte tagged frame"))
    longest = E.udp_frame(E.heartbeat() * 184 + bytes(4))
    assert len(longest) == 1522
    cases.append((dict(data=longest), R["FRAMING"], "1522 bytes with a trailing stub"))
    over = E.udp_frame(E.heartbeat() * 184 + bytes(5))
    assert len(over) == 1523
    cases.append((dict(data=over), R["MAX_FRAME"], "1523 bytes"))

    # Header faults
    double = bytearray(E.udp_frame(E.order(X), vlan=5)[:-4])
    double[16:18] = b"\x81\x00"
    cases.append((dict(data=E.with_fcs(double)), R["HEADER"], "second VLAN tag"))
    cases.append((dict(data=edit(base, 14, b"\x55")), R["HEADER"], "version 5"))
    cases.append((dict(data=edit(base, 14, b"\x44")), R["HEADER"], "IHL 4"))
    cases.append((dict(data=edit(base, 14, b"\x4F")), R["HEADER"], "options past the frame"))
    cases.append((dict(data=edit(base, 20, b"\x20\x00")), R["HEADER"], "MF"))
    cases.append((dict(data=edit(base, 20, b"\x40\x01")), R["HEADER"], "fragment offset"))
    cases.append((dict(data=edit(base, 16, b"\x00\x13")), R["HEADER"], "total length 19"))
    cases.append((dict(data=edit(base, 38, b"\x00\x17")), R["HEADER"], "UDP length short"))
    tcp = E.tcp_frame(E.order(X), 5000)
    cases.append((dict(data=edit(tcp, 46, b"\x40")), R["HEADER"], "TCP data offset 4"))
    cases.append((dict(data=edit(tcp, 46, b"\xF0")), R["HEADER"], "TCP data offset 15"))
    cases.append((dict(data=edit(base, 24, b"\x12\x34", ip_checksum=False)), R["IP_CSUM"],
                  "IP checksum"))
    cut = edit(edit(base, 16, b"\x00\x40"), 38, b"\x00\x2c")
    cases.append((dict(data=cut), R["TRUNCATED"], "total length past the frame"))

    # Session and TCP
    cases.append((dict(data=udp(E.order(X), dport=1234)), R["DEFAULT"], "no session"))
    cases.append((dict(data=E.tcp_frame(E.order(X), 7, flags="S")), R["SYN_PAYLOAD"],
                  "SYN with payload"))
    cases.append((dict(data=E.tcp_frame(E.order(X), 7)), R["SEQUENCE"], "no expected sequence"))

    for kwargs, reason, what in cases:
        result = await env.send_wait(**kwargs)
        expect(result, reason, what)
        await env.check_counters()

    # MAX_FRAME at 128 bytes, for frames whose /S/ comes after the write
    await env.reg_write(M.REG_MAX_FRAME, 128)
    sizes = [(udp(*[E.heartbeat()] * 10, trailer=b"\x00"), 127, 0),
             (udp(bytes(2), *[E.heartbeat()] * 10, dport=E.FIRST_PORT), 128, 0),
             (udp(bytes(2), *[E.heartbeat()] * 10, dport=E.FIRST_PORT, trailer=b"\x00"), 129,
              R["MAX_FRAME"])]
    for data, size, reason in sizes:
        assert len(data) == size
        expect(await env.send_wait(data), reason, "%d bytes under MAX_FRAME 128" % size)
    await env.reg_write(M.REG_MAX_FRAME, 1522)

    # Forced rejects stay rejected when unchecked frames pass
    await env.reg_write(M.REG_DEFAULT_ACTION, 1)
    for kwargs, reason, what in cases:
        if reason in (R["DEFAULT"], R["SYN_PAYLOAD"], R["SEQUENCE"], R["FRAMING"], 0):
            continue
        result = await env.send_wait(**kwargs)
        expect(result, reason, what + " with DEFAULT_ACTION.PASS")
    await env.finish()


@cocotb.test()
async def message_reasons(dut):
    """Every message reason, each at message index 1 behind a heartbeat."""
    env = await start_env(dut)
    restricted_value, restricted_index = E.instrument(0)
    no_ref_value, no_ref_index = E.instrument(1)
    await env.setup()
    await env.add_key(restricted_value, restricted_index)
    await env.table_write(M.LIMIT, restricted_index, E.open_limit(enable=False).entry())
    await env.add_key(no_ref_value, no_ref_index)
    await env.table_write(M.LIMIT, no_ref_index, E.open_limit(ref_valid=False).entry())
    await env.table_write(M.LIMIT, YI, E.open_limit(max_qty=50, max_notional=100000,
                                                    max_open_buy=60, max_long=80).entry())
    beat = E.heartbeat()
    cases = [
        (udp(beat, bytes([7, E.T_PASS]) + bytes(5)), R["FRAMING"], "size 7"),
        (udp(beat, bytes([255, E.T_PASS]) + bytes(6)), R["FRAMING"], "runs past the payload"),
        (udp(beat, beat[:5]), R["FRAMING"], "bytes after the last message"),
        (udp(beat, *[E.order(X, qty=1)] * 9), R["CAP"], "ninth NEW"),
        (udp(beat, *[E.order(X, qty=1)] * 4, *[E.replace(X, qty=1)] * 5), R["CAP"],
         "ninth REPLACE"),
        (udp(beat, E.block()), R["BLOCK"], "BLOCK"),
        (udp(beat, bytes([8, E.T_CLASS6]) + bytes(6)), R["BLOCK"], "class 6"),
        (udp(beat, E.unknown()), R["UNKNOWN_TYPE"], "unknown type"),
        (udp(beat, bytes([16, E.T_NO_PRICE]) + E.order(X)[2:]), R["DESC"], "no price field"),
        (udp(beat, bytes([16, E.T_PAST_END]) + E.order(X)[2:]), R["DESC"], "field past end"),
        (udp(beat, E.order(77777)), R["NO_INSTR"], "unknown key"),
        (udp(beat, E.order(restricted_value)), R["RESTRICTED"], "restricted"),
        (udp(beat, E.order(X, side=0x20)), R["SIDE"], "side code"),
        (udp(beat, bytes([16, E.T_SIDE3]) + E.order(X)[2:]), R["SIDE"], "side mode 3"),
        (udp(beat, E.order(Y, qty=51)), R["QTY"], "quantity"),
        (udp(beat, E.order(no_ref_value)), R["COLLAR"], "no reference price"),
        (udp(beat, E.order(Y, price=10000, qty=11)), R["NOTIONAL"], "notional"),
        (udp(beat, E.order(Y, price=1000, qty=50), E.order(Y, price=1000, qty=11)), R["OPEN"],
         "open buy"),
    ]
    index = {"ninth NEW": 9, "ninth REPLACE": 9, "open buy": 2}
    for data, reason, what in cases:
        result = await env.send_wait(data)
        expect(result, reason, what)
        assert result.record["msg_index"] == index.get(what, 1), what
        await env.check_counters()

    # POSITION, with a fill on Y first
    await env.table_write(M.FILL, YI, M.command_entry(0, 31))
    result = await env.send_wait(udp(beat, E.order(Y, price=1000, qty=50)))
    expect(result, R["POSITION"], "position")

    # KILL, from CTRL
    await env.reg_write(M.REG_CTRL, M.CTRL_KILL)
    result = await env.send_wait(udp(beat, E.order(X, qty=1)))
    expect(result, R["KILL"], "kill")
    await env.reg_write(M.REG_CTRL, 0)

    # RATE, on a session with two tokens
    await env.table_write(M.SESSION, E.S_UDP,
                          E.layout_session(rate_refill=60000, rate_burst=2).entry())
    result = await env.send_wait(udp(beat, *[E.order(X, qty=1)] * 3))
    expect(result, R["RATE"], "rate")
    assert result.record["msg_index"] == 3
    await env.finish()


@cocotb.test()
async def log_and_interrupt(dut):
    env = await start_env(dut)
    await env.setup()
    await env.reg_write(M.REG_LOG_POP, 1, expect_err=1)
    first = await env.send_wait(E.tcp_frame(E.order(X), 77))
    assert first.record["tcp"] == 1 and first.record["seq"] == 77
    for addr in (M.REG_LOG_STATUS, M.REG_LOG_HEAD0, M.REG_LOG_HEAD1, M.REG_LOG_SEQ,
                 M.REG_LOG_TS_LO, M.REG_LOG_TS_HI, M.REG_STATUS):
        await env.reg_read(addr)
    await env.reg_write(M.REG_IRQ_MASK, 1)
    await env.cycles(5)
    await env.reg_read(M.REG_STATUS)
    await env.reg_write(M.REG_IRQ_MASK, 0)
    await env.reg_write(M.REG_LOG_POP, 1)
    await env.reg_read(M.REG_LOG_STATUS)

    # Overflow: 34 rejects, the last two dropped but still on the port
    kinds = [udp(E.order(X, qty=1), E.block()), udp(E.heartbeat(), E.order(Y, qty=0)),
             E.tcp_frame(E.order(X), 0x80000000 + 1), udp(E.order(X), dport=99)]
    frames = [kinds[k % 4] for k in range(34)]
    results = await env.send_all(frames)
    assert [r.logged for r in results].count(False) == 2
    await env.quiet()
    assert await env.counter("LOG_OVERFLOW") == 2
    for _ in range(32):
        for addr in (M.REG_LOG_HEAD0, M.REG_LOG_HEAD1, M.REG_LOG_SEQ, M.REG_LOG_TS_LO,
                     M.REG_LOG_TS_HI):
            await env.reg_read(addr)
        await env.reg_write(M.REG_LOG_POP, 1)
    await env.reg_read(M.REG_LOG_STATUS)
    await env.reg_write(M.REG_LOG_POP, 1, expect_err=1)

    # A pop in the verdict cycle of a new entry, and around it
    for offset in range(-2, 3):
        await env.send_wait(udp(E.block()))
        rx = env.send(udp(E.heartbeat(), E.block()))
        await rx.done.wait()
        await env.cycles(1)
        await env.until(rx.result.verdict_cycle + offset - 1)
        await env.reg_write(M.REG_LOG_POP, 1, setup_now=True)
        assert env.last_access == rx.result.verdict_cycle + offset
        await env.cycles(4)
        assert env.model.log_count(cycle_now()) == 1
        for addr in (M.REG_LOG_STATUS, M.REG_LOG_HEAD0, M.REG_LOG_TS_LO):
            await env.reg_read(addr)
        await env.reg_write(M.REG_LOG_POP, 1)
    await env.finish()


@cocotb.test()
async def counters_and_clear(dut):
    env = await start_env(dut)
    await env.setup(default_pass=True)
    frames = [udp(E.order(X, qty=1), E.replace(X, qty=1), E.cancel(X), E.heartbeat()),
              udp(E.unknown(), dport=E.ANY_PORT, sport=5),
              udp(E.heartbeat(), dport=4444), E.arp_frame(), udp(E.order(X), bad_fcs=True),
              E.tcp_frame(b"", 10, flags="S"), E.tcp_frame(E.order(X, qty=2), 11),
              E.tcp_frame(E.order(X, qty=2), 11)]
    await env.send_all(frames)
    await env.quiet()
    await env.check_counters()
    await env.reg_write(M.REG_CTRL, M.CTRL_CNT_CLEAR)
    await env.reg_read(M.REG_CTRL)
    await env.check_counters()
    await env.finish()


@cocotb.test()
async def registers(dut):
    env = await start_env(dut)
    for addr in (M.REG_ID, M.REG_VERSION, M.REG_CTRL, M.REG_STATUS, M.REG_KILL_CLEAR,
                 M.REG_MAX_FRAME, M.REG_DEFAULT_ACTION, M.REG_IRQ_MASK, M.REG_HASH_SEED0,
                 M.REG_HASH_SEED1, M.REG_DELAY, M.REG_TBL_CMD, M.REG_TBL_INDEX,
                 M.REG_TBL_STATUS, M.REG_LOG_STATUS, M.REG_LOG_POP, M.REG_LOG_HEAD0):
        await env.reg_read(addr)

    # Unmapped addresses and read-only registers
    for addr in (0x034, 0x03C, 0x04C, 0x06C, 0x07C, 0x0C0, 0x0FC, 0x1CC, 0x200, 0xFFFC):
        await env.reg_read(addr)
        await env.reg_write(addr, 1, expect_err=1)
    for addr in (M.REG_ID, M.REG_VERSION, M.REG_STATUS, M.REG_CYCLE_LO, M.REG_DELAY,
                 M.REG_TBL_STATUS, M.REG_LOG_STATUS, M.REG_LOG_HEAD0, M.REG_CNT_BASE,
                 M.REG_CNT_BASE + 4 * 50):
        await env.reg_write(addr, 0xFFFFFFFF, expect_err=1)

    # Writable fields
    for addr, value in ((M.REG_MAX_FRAME, 0xFFFFFFFF), (M.REG_DEFAULT_ACTION, 0xFFFFFFFF),
                        (M.REG_IRQ_MASK, 0xFFFFFFFF), (M.REG_HASH_SEED0, 0x12345678),
                        (M.REG_HASH_SEED1, 0x9ABCDEF0), (M.REG_TBL_INDEX, 0xFFFFFFFF),
                        (M.REG_TBL_DATA0 + 60, 0xDEADBEEF)):
        await env.reg_write(addr, value)
        await env.reg_read(addr)
    await env.reg_write(M.REG_MAX_FRAME, 1522)
    await env.reg_write(M.REG_HASH_SEED0, 0)
    await env.reg_write(M.REG_HASH_SEED1, 0)

    # Cycle counter: the low read latches the high half
    env.strict_apb = True
    value_lo, _, first, _ = await env.apb.transfer(M.REG_CYCLE_LO, False)
    assert value_lo == (first - env.reset_end) & 0xFFFFFFFF, "CYCLE_LO %d, expected %d" % (
        value_lo, first - env.reset_end)
    env.model.reg_read(M.REG_CYCLE_LO, first)
    await env.reg_read(M.REG_CYCLE_HI)

    # Table errors
    await env.command(9, 0, True, expect_err=M.ERR_TABLE)
    await env.command(15, 0, False, expect_err=M.ERR_TABLE)
    await env.command(M.SESSION, 32, True, expect_err=M.ERR_INDEX)
    await env.command(M.DESC, 512, False, expect_err=M.ERR_INDEX)
    await env.command(M.TCP_SEQ, 32, True, expect_err=M.ERR_INDEX)
    await env.command(M.LIMIT, 4096, True, expect_err=M.ERR_INDEX)
    await env.command(M.RELEASE, 0, False, expect_err=M.ERR_REFUSED)
    await env.command(M.FILL, 5000, False, expect_err=M.ERR_INDEX)
    bad = E.layout_session(tcp=True, any_src_port=True).entry()
    await env.table_write(M.SESSION, 6, bad, expect_err=M.ERR_ENTRY)
    entry = await env.table_read(M.SESSION, 6)
    assert entry == 0, "refused session write changed the entry"


    # Kill pin and its clear
    await env.set_kill_pin(1)
    await env.cycles(2)
    await env.reg_read(M.REG_STATUS)
    await env.cycles(4)
    await env.reg_read(M.REG_STATUS)
    await env.reg_write(M.REG_KILL_CLEAR, 1)
    await env.reg_read(M.REG_STATUS)
    await env.set_kill_pin(0)
    await env.cycles(6)
    await env.reg_write(M.REG_KILL_CLEAR, 1)
    await env.reg_read(M.REG_STATUS)
    await env.reg_write(M.REG_CTRL, M.CTRL_KILL)
    await env.reg_read(M.REG_STATUS)
    await env.reg_read(M.REG_CTRL)
    await env.reg_write(M.REG_CTRL, 0)
    await env.finish()


@cocotb.test()
async def aborted_frames(dut):
    env = await start_env(dut)
    await env.setup()
    frame = udp(E.order(X, qty=40), E.heartbeat() * 4)
    await env.send_wait(frame, abort_at=len(frame) - 2)
    await env.send_wait(frame, abort_at=30)
    await env.send_wait(frame, abort_at=len(frame) - 6, abort_char=xgmii.IDLE)
    await env.send_wait(frame, abort_at=50, abort_char=0x9C)
    cut = 4 * ((len(frame) + 8) // 4) - 8 - 4
    rx = env.send(frame, abort_at=cut, abort_char=xgmii.START)
    await env.send_wait(udp(E.order(X, qty=1)))
    assert rx.result.outcome == "abort"
    await env.quiet()
    record = await env.exposure(XI)
    assert record.open_buy == 1, record
    assert env.model.counter("RX_ABORT") == 5

    # Frames whose end cuts an order before and after its instrument field
    body = udp(E.heartbeat() * 3, E.order(X, qty=3), pad=False)[:-4]
    start = E.l4_payload_offset(body)
    for keep, checked in ((24 + 4, False), (24 + 10, True)):
        result = await env.send_wait(E.with_fcs(body[:start + keep]))
        assert result.reason == R["TRUNCATED"] and result.messages[3].checked == checked
    assert (await env.exposure(XI)).open_buy == 1

    # Frames of a few bytes: under four bytes they leave unchanged, from four poisoned
    for size in (0, 1, 3, 4, 5, 11):
        result = await env.send_wait(bytes(range(0x30, 0x30 + size)))
        assert result.reason == R["RUNT"] and result.poisoned == (size >= 4)
    await env.finish()


@cocotb.test()
async def default_action_and_arp(dut):
    env = await start_env(dut)
    await env.setup()
    icmp = bytearray(udp(E.heartbeat())[:-4])
    icmp[23] = 1
    icmp = E.refresh_ip_checksum(E.with_fcs(icmp))
    other = [udp(E.order(X), dport=1), icmp, E.udp_frame(b"x" * 20, dst="10.0.0.9"),
             E.arp_frame(), udp(E.order(X), sport=1)]
    for data in other:
        await env.send_wait(data)
    tagged_arp = bytearray(E.arp_frame()[:-4])
    tagged_arp[12:12] = b"\x81\x00\x00\x05"
    await env.send_wait(E.with_fcs(bytes(tagged_arp)))
    await env.reg_write(M.REG_DEFAULT_ACTION, 1)
    for data in other:
        result = await env.send_wait(data)
        assert result.outcome == "pass"
    await env.finish()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset alone in mid-traffic, frames in the sweep, and accesses right after reset."""
    env = await start_env(dut)
    await env.setup()
    frames = [udp(E.order(X, qty=1), E.heartbeat() * 10) for _ in range(6)]
    for data in frames:
        env.send(data, gap_words=3)
    await env.cycles(60)
    await env.reset(hold=3, wait_init=False)

    # A read set up in reset waits for pready and completes in the first cycle after it
    env.strict_apb = False
    value, err, first, done = await env.apb.transfer(M.REG_ID, False, setup_now=True)
    assert value == M.ID_VALUE and not err
    assert done == env.reset_end + 1, "read done in %d, reset ended in %d" % (done,
                                                                               env.reset_end)
    env.model.reg_read(M.REG_ID, done - 1)

    # A table command waits for the sweep, and staging and command writes are refused
    await env.table_write(M.LIMIT, XI, E.open_limit(max_qty=77).entry(), wait=False)
    await env.reg_write(M.REG_TBL_DATA0, 5)
    await env.reg_write(M.REG_TBL_DATA0 + 60, 5)
    await env.reg_write(M.REG_TBL_INDEX, 3)
    await env.reg_write(M.REG_TBL_CMD, M.EXPOSURE)
    await env.reg_read(M.REG_TBL_INDEX)
    await env.reg_read(M.REG_TBL_DATA0)

    # Frames during the sweep leave poisoned
    await env.driver.wait_idle()
    for _ in range(3):
        result = await env.send_wait(udp(E.order(X, qty=2)))
        expect(result, R["INIT"], "frame in the sweep")
    await env.reg_read(M.REG_STATUS)
    await env.wait_init()
    await env.wait_table()
    env.strict_apb = True
    await env.check_counters()

    # A write in the first cycle after a reset
    await env.reset(hold=2, wait_init=False)
    await env.until(env.reset_end - 1)
    env.strict_apb = False
    await env.reg_write(M.REG_MAX_FRAME, 1600, setup_now=True)
    assert env.last_access == env.reset_end, "write in %d, reset ended in %d" % (
        env.last_access, env.reset_end)
    await env.reg_read(M.REG_MAX_FRAME)
    env.strict_apb = True
    await env.wait_init()

    # Tables are clear, so traffic is rejected until programmed again
    result = await env.send_wait(udp(E.order(X, qty=1)))
    expect(result, R["DEFAULT"], "no session after reset")
    await env.setup()
    result = await env.send_wait(udp(E.order(X, qty=3)))
    expect(result, 0, "after programming again")
    assert (await env.exposure(XI)).open_buy == 3
    await env.finish()
