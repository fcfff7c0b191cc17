"""Risk gate top: corner cases of the targets and one test per review row RG-1 to RG-5."""

import cocotb

from model import amb_net
from model import amb_rg_model as M
from model.amb_rg_model import R
from tb import rg_env as E
from tb.rg_env import BUY, cycle_now, start_env

X, XI = E.INSTRUMENTS[0]
Y, YI = E.INSTRUMENTS[1]


def udp(*messages, **kwargs):
    return E.udp_frame(b"".join(messages), **kwargs)


def minimum_frame(message, skip=2):
    """A frame of 62 + skip bytes whose one order ends in the last payload byte. With a
    skip of 3 the first FCS byte shares that byte's word."""
    port = E.FIRST_PORT if skip == 2 else E.FIRST3_PORT
    frame = E.udp_frame(bytes(skip) + message, dport=port)
    assert len(frame) == 62 + skip
    return frame


async def open_tcp(env, session_port=E.TCP_SOURCE_PORT, isn=999):
    result = await env.send_wait(E.tcp_frame(b"", isn, flags="S", sport=session_port))
    assert result.outcome == "pass"
    return isn + 1


@cocotb.test()
async def last_field_in_last_byte(dut):
    env = await start_env(dut)
    await env.setup()
    frames = []
    for k in range(12):
        message = E.order(X, qty=1) if k % 2 else E.price_last(X, qty=1)
        frames.append(minimum_frame(message, skip=2 + k // 6))
    results = await env.send_all(frames)
    assert all(r.outcome == "pass" and not r.late for r in results)
    for k, result in enumerate(results):
        msg = result.messages[0]
        assert msg.last_cycle == M.byte_cycle(result.start_cycle, 59 + k // 6)
        assert result.verdict_cycle == msg.last_cycle + 13
        if k >= 6:
            assert result.fcs_cycle == msg.last_cycle
    assert (await env.exposure(XI)).open_buy == 12
    await env.finish()


@cocotb.test()
async def eight_short_orders_per_frame(dut):
    """Back-to-back frames of eight 8-byte NEW orders are all checked and charged."""
    env = await start_env(dut)
    await env.setup()
    frames = [udp(*[E.short_order(X, qty=1)] * 8) for _ in range(10)]
    frames += [udp(*[E.short_order(X, qty=1)] * 8, E.short_order(X, qty=1))]
    results = await env.send_all(frames)
    assert all(r.outcome == "pass" for r in results[:10])
    assert results[10].reason == R["CAP"] and results[10].record["msg_index"] == 8
    assert all(len([m for m in r.messages if m.checked]) == 8 for r in results)
    assert (await env.exposure(XI)).open_buy == 80
    await env.finish()


@cocotb.test()
async def host_sequence_racing_a_segment(dut):
    """TCP_SEQ writes with access cycles around a segment's verdict. A command applied
    before the verdict makes the segment fail SEQUENCE, one applied after lets it pass."""
    env = await start_env(dut)
    await env.setup()
    for offset in range(-5, 3):
        await env.table_write(M.TCP_SEQ, E.S_TCP, 1000 | 1 << 32)
        await env._stage(500 | 1 << 32)
        await env.reg_write(M.REG_TBL_INDEX, E.S_TCP)
        rx = env.send(E.tcp_frame(E.order(X, qty=1), 1000))
        await rx.done.wait()
        await env.cycles(1)
        verdict = rx.result.verdict_cycle
        await env.until(verdict + offset - 1)
        await env.reg_write(M.REG_TBL_CMD, M.TCP_SEQ | M.TBL_CMD_WRITE, setup_now=True)
        assert env.last_access == verdict + offset
        await env.wait_table()
        result = await env.wait_done(rx)
        applied = env.model.tcp_host_cycle(verdict + offset)
        assert result.outcome == ("reject" if applied < verdict else "pass"), offset
        await env.table_read(M.TCP_SEQ, E.S_TCP)
        assert env.model.tcp_state(E.S_TCP) == (500, True)
    await env.finish()


@cocotb.test()
async def rejected_segment_then_retransmission(dut):
    env = await start_env(dut)
    await env.setup()
    await env.table_write(M.LIMIT, XI, E.open_limit(max_open_buy=100).entry())
    seq = await open_tcp(env)

    # Rejected by the kill switch, then sent again once it is clear
    await env.reg_write(M.REG_CTRL, M.CTRL_KILL)
    segment = E.tcp_frame(E.order(X, qty=60), seq)
    first = await env.send_wait(segment)
    assert first.reason == R["KILL"]
    await env.reg_write(M.REG_CTRL, 0)
    again = await env.send_wait(segment)
    assert again.outcome == "pass" and again.tcp_class == "new"

    # Rejected for OPEN, the host releases, and the same bytes pass as new
    segment = E.tcp_frame(E.order(X, qty=60), seq + 16)
    first = await env.send_wait(segment)
    assert first.reason == R["OPEN"]
    await env.table_write(M.RELEASE, XI, M.command_entry(0, 60))
    again = await env.send_wait(segment)
    assert again.outcome == "pass" and again.tcp_class == "new"

    # A passing retransmission is not charged again
    third = await env.send_wait(segment)
    assert third.tcp_class == "retrans" and third.outcome == "pass"
    assert (await env.exposure(XI)).open_buy == 60
    await env.finish()


@cocotb.test()
async def bad_fcs_on_a_rejected_frame(dut):
    env = await start_env(dut)
    await env.setup()
    rejected = await env.send_wait(udp(E.order(X, qty=3), E.block(), bad_fcs=True))
    assert rejected.outcome == "reject" and rejected.poisoned and rejected.mac == "FCS"
    inbound = await env.send_wait(udp(E.order(X, qty=3), bad_fcs=True))
    assert inbound.outcome == "inbound" and not inbound.poisoned
    tcp_bad = await env.send_wait(E.tcp_frame(E.order(X), 5, bad_fcs=True))
    assert tcp_bad.reason == R["SEQUENCE"]
    assert (await env.exposure(XI)).open_buy == 0
    await env.finish()


@cocotb.test()
async def host_release_racing_a_charge(dut):
    """RELEASE and FILL with access cycles around the verdict of a charge on the same
    instrument. Commands at V - 2 or earlier go before the commit, later ones after it."""
    env = await start_env(dut)
    await env.setup()
    for table in (M.RELEASE, M.FILL):
        for offset in range(-4, 4):
            await env.table_write(M.EXPOSURE, XI, 0)
            await env._stage(M.command_entry(0, 100))
            await env.reg_write(M.REG_TBL_INDEX, XI)
            rx = env.send(udp(E.order(X, BUY, qty=100)))
            await rx.done.wait()
            await env.cycles(1)
            verdict = rx.result.verdict_cycle
            await env.until(verdict + offset - 1)
            await env.reg_write(M.REG_TBL_CMD, table | M.TBL_CMD_WRITE, setup_now=True)
            assert env.last_access == verdict + offset
            await env.wait_table()
            record = await env.exposure(XI)
            before_commit = offset <= -2
            want_open = 100 if before_commit else 0
            assert record.open_buy == want_open, (table, offset, record)
    assert env.model.counter("RELEASE_UNDERFLOW") == 2 * 3
    await env.finish()


@cocotb.test()
async def limit_write_racing_traffic(dut):
    """Old and new records reject for different reasons, a torn one would pass."""
    env = await start_env(dut, watchdog_cycles=600000)
    await env.setup()
    old = E.open_limit(max_qty=100, max_notional=1 << 60).entry()
    new = E.open_limit(max_qty=1000000, max_notional=1000000).entry()
    await env.table_write(M.LIMIT, XI, old)
    env.allowed_reasons = {R["QTY"], R["NOTIONAL"]}
    sent = [env.send(udp(E.order(X, qty=200), E.heartbeat() * k), gap_words=2)
            for k in range(40)]
    for k in range(20):
        await env.table_write(M.LIMIT, XI, new if k % 2 == 0 else old)
    for rx in sent:
        await rx.done.wait()
    await env.quiet()
    env.allowed_reasons = None
    assert all(rx.result.outcome == "reject" for rx in sent)
    await env.finish()


@cocotb.test()
async def kill_during_a_frame(dut):
    """The kill pin rises so that the fifth of eight orders is the first to see it."""
    env = await start_env(dut)
    await env.setup()
    for source in ("pin", "ctrl"):
        start = cycle_now() + 40
        rx = env.send(udp(*[E.order(X, qty=1)] * 8), start_at=start)
        checks = []
        extract = None
        for m in range(8):
            last = M.byte_cycle(start, 42 + 16 * m + 15)
            extract = last + 4 if extract is None else max(last + 4, extract + 1)
            checks.append(extract + 5)
        if source == "pin":
            await env.until(checks[4] - 3)
            await env.set_kill_pin(1)
        else:
            await env.until(checks[4] - 2)
            await env.reg_write(M.REG_CTRL, M.CTRL_KILL, setup_now=True)
            assert env.last_access == checks[4] - 1
        result = await env.wait_done(rx)
        assert result.reason == R["KILL"] and result.record["msg_index"] == 4, result.record
        assert [m.check_cycle for m in result.messages] == checks
        if source == "pin":
            await env.set_kill_pin(0)
            await env.cycles(4)
            await env.reg_write(M.REG_KILL_CLEAR, 1)
        else:
            await env.reg_write(M.REG_CTRL, 0)
        await env.reg_read(M.REG_STATUS)
    await env.finish()


@cocotb.test()
async def rg1_back_to_back_charges_every_gap(dut):
    """RG-1: the second order passes at 200 only if the first counts once, and fails at 150
    if it counts at all, for every gap from the minimum to 40 cycles."""
    env = await start_env(dut, watchdog_cycles=1500000)
    await env.setup()
    gaps_seen = set()
    order = udp(E.order(X, BUY, qty=100))
    late_first = minimum_frame(E.order(X, BUY, qty=100), skip=3)
    early_second = udp(E.short_order(X, BUY, qty=100))
    pairs = [(order, order), (late_first, early_second)]
    for gap in range(2, 41):
        for (first, second_frame), (limit, second) in zip(pairs * 2, (
                (200, "pass"), (200, "pass"), (150, "reject"), (150, "reject"))):
            await env.table_write(M.LIMIT, XI, E.open_limit(max_open_buy=limit).entry())
            await env.table_write(M.EXPOSURE, XI, 0)
            first_rx = env.send(first, gap_words=gap)
            second_rx = env.send(second_frame)
            await second_rx.done.wait()
            await env.cycles(30)
            assert first_rx.result.outcome == "pass"
            assert second_rx.result.outcome == second, (gap, limit)
            assert second_rx.start_cycle - first_rx.term_cycle == gap + 1
            if second_frame is early_second:
                reads = second_rx.result.messages[0].read_cycle
                gaps_seen.add(reads - first_rx.result.verdict_cycle)
            await env.exposure(XI)

    env.log.info("read cycle minus the first verdict, in cycles: %d to %d"
                 % (min(gaps_seen), max(gaps_seen)))

    # Two orders on one instrument in one frame, at the same limits
    for limit, outcome in ((200, "pass"), (199, "reject")):
        await env.table_write(M.LIMIT, XI, E.open_limit(max_open_buy=limit).entry())
        await env.table_write(M.EXPOSURE, XI, 0)
        result = await env.send_wait(udp(E.order(X, qty=100), E.order(X, qty=100)))
        assert result.outcome == outcome
        await env.exposure(XI)
    await env.finish()


@cocotb.test()
async def rg2_session_rewrite_racing_tcp(dut):
    """RG-2: a session read-modify-write while its TCP stream runs leaves E alone."""
    env = await start_env(dut, watchdog_cycles=600000)
    await env.setup()
    await env.table_write(M.LIMIT, XI, E.open_limit(buy_band=100000).entry())
    seq = await open_tcp(env)
    segments = [E.tcp_frame(E.order(X, qty=3), seq + 16 * k) for k in range(30)]
    sent = [env.send(data, gap_words=3) for data in segments]
    for multiplier in (2, 3, 1):
        entry = await env.table_read(M.SESSION, E.S_TCP)
        session = M.Session.decode(entry)
        session.multiplier = multiplier
        await env.table_write(M.SESSION, E.S_TCP, session.entry())
    for rx in sent:
        await rx.done.wait()
    await env.quiet()
    assert all(rx.result.outcome == "pass" and rx.result.tcp_class == "new" for rx in sent)
    assert env.model.tcp_state(E.S_TCP) == (seq + 16 * 30, True)
    await env.table_read(M.TCP_SEQ, E.S_TCP)
    assert (await env.exposure(XI)).open_buy == 90
    await env.finish()


@cocotb.test()
async def rg3_cancels_while_killed(dut):
    """RG-3: frames of 40 CANCELs pass at line rate whether killed or not."""
    env = await start_env(dut)
    await env.setup()
    cancels = udp(*[E.cancel(X)] * 40)
    for killed in (0, 1, 0):
        await env.reg_write(M.REG_CTRL, killed)
        results = await env.send_all([cancels] * 6)
        assert all(r.outcome == "pass" for r in results)
        mixed = await env.send_wait(udp(*[E.cancel(X)] * 40, *[E.order(X, qty=1)] * 8))
        assert mixed.reason == (R["KILL"] if killed else 0)
    seq = await open_tcp(env)
    await env.reg_write(M.REG_CTRL, M.CTRL_KILL)
    segments = [E.tcp_frame(b"".join([E.cancel(X)] * 40), seq + 320 * k) for k in range(4)]
    results = await env.send_all(segments)
    assert all(r.outcome == "pass" for r in results)
    assert env.model.tcp_state(E.S_TCP) == (seq + 1280, True)
    await env.reg_write(M.REG_CTRL, 0)
    assert await env.counter("MSG_CANCEL") == 40 * 25
    await env.finish()


@cocotb.test()
async def rg4_two_connections_one_port(dut):
    """RG-4: a TCP session cannot ignore the source port, and two connections to one
    gateway port on two sessions are sequenced and charged on their own."""
    env = await start_env(dut)
    await env.setup()
    before = await env.table_read(M.SESSION, E.S_TCP)
    bad = M.Session.decode(before)
    bad.any_src_port = True
    await env.table_write(M.SESSION, E.S_TCP, bad.entry(), expect_err=M.ERR_ENTRY)
    assert await env.table_read(M.SESSION, E.S_TCP) == before

    a_seq = await open_tcp(env, E.TCP_SOURCE_PORT, 0x0FFFFFFF)
    b_seq = await open_tcp(env, E.TCP_SOURCE_PORT_B, 0x07FFFFFF)
    results = await env.send_all([
        E.tcp_frame(E.order(X, qty=7), b_seq, sport=E.TCP_SOURCE_PORT_B),
        E.tcp_frame(E.order(X, qty=11), a_seq, sport=E.TCP_SOURCE_PORT),
        E.tcp_frame(E.order(X, qty=7), b_seq + 16, sport=E.TCP_SOURCE_PORT_B),
    ])
    assert all(r.outcome == "pass" and r.tcp_class == "new" for r in results)
    assert [r.session for r in results] == [E.S_TCP_B, E.S_TCP, E.S_TCP_B]
    assert env.model.tcp_state(E.S_TCP) == (a_seq + 16, True)
    assert env.model.tcp_state(E.S_TCP_B) == (b_seq + 32, True)

    # B's new SYN leaves A alone
    await open_tcp(env, E.TCP_SOURCE_PORT_B, 0x100)
    result = await env.send_wait(E.tcp_frame(E.order(X, qty=1), a_seq + 16))
    assert result.outcome == "pass" and result.tcp_class == "new"
    assert (await env.exposure(XI)).open_buy == 7 + 11 + 7 + 1
    await env.finish()


@cocotb.test()
async def rg5_bad_preamble_with_good_fcs(dut):
    """RG-5: order frames with any preamble or SFD byte corrupted, and frames in the sweep,
    leave with a bad FCS and charge nothing, whatever DEFAULT_ACTION says."""
    env = await start_env(dut)
    await env.setup(default_pass=True)
    seq = await open_tcp(env)
    for position in range(7):
        preamble = bytearray(M.PREAMBLE)
        preamble[position] ^= 0x10
        for data in (udp(E.order(X, qty=9)), E.tcp_frame(E.order(X, qty=9), seq)):
            result = await env.send_wait(data, preamble=bytes(preamble))
            assert result.reason == R["PREAMBLE"] and result.poisoned
    assert (await env.exposure(XI)).open_buy == 0
    assert env.model.tcp_state(E.S_TCP) == (seq, True)
    result = await env.send_wait(E.tcp_frame(E.order(X, qty=9), seq))
    assert result.outcome == "pass"

    # Long frames, whose verdict comes some 350 cycles before their last word
    long_frame = udp(*[E.order(X, qty=1)] * 90)
    preamble = bytearray(M.PREAMBLE)
    preamble[6] = 0xD4
    before = (await env.exposure(XI)).open_buy
    sent = [env.send(long_frame, preamble=bytes(preamble), gap_words=1),
            env.send(udp(E.order(X, qty=2)), gap_words=1),
            env.send(long_frame, preamble=bytes(preamble), gap_words=1)]
    for rx in sent:
        await rx.done.wait()
    await env.cycles(40)
    assert [rx.result.reason for rx in sent] == [R["PREAMBLE"], 0, R["PREAMBLE"]]
    assert sent[0].result.verdict_cycle < sent[0].term_cycle - 300
    assert (await env.exposure(XI)).open_buy == before + 2

    # Frames that arrive during the sweeps after a reset
    await env.reset(wait_init=False)
    await env.reg_write(M.REG_DEFAULT_ACTION, 1)
    for k in range(5):
        data = udp(*[E.order(X, qty=9)] * (1 if k < 4 else 90))
        result = await env.send_wait(data, start_at=env.reset_end + 400 * k)
        assert result.reason == R["INIT"] and result.poisoned
    await env.wait_init()
    await env.check_counters()
    await env.finish()


@cocotb.test()
async def session_and_descriptor_writes_racing_frames(dut):
    """Frames whose destination port ended before A - 8 use the old entry, frames whose /S/
    comes after B the new one, and frames in between either, always whole."""
    env = await start_env(dut)
    await env.setup()
    await env.reg_write(M.REG_IRQ_MASK, 1)
    frame = udp(E.heartbeat())
    disabled = E.layout_session(enable=False).entry()
    blocking = M.Descriptor(type_code=E.T_PASS, valid=True, cls=M.BLOCK,
                            fields=[M.RoleField()] * 4).entry()
    writes = [(M.SESSION, E.S_UDP, disabled, R["DEFAULT"], True),
              (M.SESSION, E.S_UDP, E.layout_session().entry(), R["DEFAULT"], False),
              (M.DESC, E.S_UDP * 16 + 3, blocking, R["BLOCK"], True)]
    for table, index, entry, reason, old_passes in writes:
        access = cycle_now() + 300
        starts = [access - 120 + 21 * k for k in range(16)]
        sent = []
        for start in starts:
            port_end = M.byte_cycle(start, 37)
            window = port_end >= access - 8 and start <= access + 60
            sent.append((env.send(frame, start_at=start, either=reason if window else None),
                         port_end, window))
        await env._stage(entry)
        await env.reg_write(M.REG_TBL_INDEX, index)
        await env.until(access - 1)
        await env.reg_write(M.REG_TBL_CMD, table | M.TBL_CMD_WRITE, setup_now=True)
        assert env.last_access == access
        done = await env.wait_table()
        assert done <= access + 60, "command took until cycle %d" % done
        for rx, port_end, window in sent:
            await rx.done.wait()
        await env.quiet()
        for rx, port_end, window in sent:
            if window:
                continue
            passes = old_passes if port_end < access - 8 else not old_passes
            assert (rx.result.outcome == "pass") == passes, (table, rx.start_cycle, access)

    # Frames in a window may count either way, so we clear and count a few more exactly
    await env.reg_write(M.REG_CTRL, M.CTRL_CNT_CLEAR)
    await env.send_all([frame, udp(E.block()), udp(E.order(X, qty=1))])
    await env.finish(log=False)


@cocotb.test()
async def key_move_racing_traffic(dut):
    """With hash seeds set, a key is moved from table 0 to table 1 new slot first while
    orders on it stream, and every lookup finds it."""
    env = await start_env(dut, watchdog_cycles=600000)
    await env.reg_write(M.REG_HASH_SEED0, 0x5EED0001)
    await env.reg_write(M.REG_HASH_SEED1, 0x0BADF00D)
    await env.setup()
    key = (E.KEY_SPACE << 64) | X
    slot0 = (amb_net.bucket(0, 0x5EED0001, key) & 0x3FF) * 4
    slot1 = (amb_net.bucket(1, 0x0BADF00D, key) & 0x3FF) * 4 + 3
    assert env.key_ways[slot0 // 4] == 1, "X is not alone in its table 0 bucket"
    frames = [udp(E.order(X, qty=1), E.heartbeat() * (k % 5)) for k in range(60)]
    sent = [env.send(data) for data in frames]
    for _ in range(3):
        await env.table_write(M.KEY1, slot1, M.key_entry(X, E.KEY_SPACE, XI))
        await env.table_write(M.KEY0, slot0, M.key_entry(X, E.KEY_SPACE, XI, valid=False))
        await env.table_write(M.KEY0, slot0, M.key_entry(X, E.KEY_SPACE, XI))
        await env.table_write(M.KEY1, slot1, M.key_entry(X, E.KEY_SPACE, XI, valid=False))
    for rx in sent:
        await rx.done.wait()
    await env.quiet()
    assert all(rx.result.outcome == "pass" for rx in sent)
    assert (await env.exposure(XI)).open_buy == 60
    await env.finish()


@cocotb.test()
async def max_frame_write_during_a_frame(dut):
    """A MAX_FRAME write in the /S/ cycle of a 286-byte frame or up to 40 cycles after it
    leaves that frame's limit alone. The frame right behind gets the new limit, and so
    does one whose /S/ follows the access cycle directly."""
    env = await start_env(dut, watchdog_cycles=600000)
    await env.setup()
    frame = udp(E.order(X, qty=1), E.heartbeat() * 28)
    assert len(frame) == 286
    passed = 0
    for old, new in ((M.MAX_FRAME_RESET, 200), (200, M.MAX_FRAME_RESET)):
        for offset in (-1, 0, 1, 5, 20, 40):
            await env.reg_write(M.REG_MAX_FRAME, old)
            start = cycle_now() + 8
            rx = env.send(frame, start_at=start)
            await env.until(start + offset - 1)
            await env.reg_write(M.REG_MAX_FRAME, new, setup_now=True)
            assert env.last_access == start + offset
            behind = env.send(frame)
            first = await env.wait_done(rx)
            second = await env.wait_done(behind)
            limit = new if offset < 0 else old
            for result, frame_limit in ((first, limit), (second, new)):
                reason = result.reason if result.outcome == "reject" else 0
                want = 0 if frame_limit >= len(frame) else R["MAX_FRAME"]
                assert reason == want, "MAX_FRAME %d to %d in /S/ + %d: model reason %s" % (
                    old, new, offset, M.REASONS.get(reason, "pass"))
                passed += result.outcome == "pass"
            await env.quiet()
            await env.check_counters()
            assert not env.errors, "MAX_FRAME %d to %d in /S/ + %d:\n%s" % (
                old, new, offset, "\n".join(env.errors[:10]))
    assert (await env.exposure(XI)).open_buy == passed
    await env.reg_write(M.REG_MAX_FRAME, M.MAX_FRAME_RESET)
    await env.finish()
