"""Risk gate top: directed cases for the cover points that the other gate tests leave out."""

import cocotb

from model import amb_rg_model as M
from model.amb_rg_model import R
from tb import rg_env as E
from tb.rg_env import BUY, cycle_now, start_env

X, XI = E.INSTRUMENTS[0]
Y, YI = E.INSTRUMENTS[1]


def udp(*messages, **kwargs):
    return E.udp_frame(b"".join(messages), **kwargs)


def eight_orders(instruments):
    """A frame of eight 8-byte NEW orders of 1, the last one ending in the last payload byte."""
    return udp(*[E.short_order(value, qty=1) for value in instruments])


@cocotb.test()
async def pending_table_at_line_rate(dut):
    """Back-to-back frames of eight orders at the minimum gap while the host keeps the
    exposure port busy, so that one frame's charges are checked while the previous
    frame's commit still drains."""
    env = await start_env(dut, watchdog_cycles=600000)
    await env.setup()
    values = [value for value, _ in E.INSTRUMENTS]
    frame = eight_orders(values)
    frames = 30

    async def host_reads():
        for k in range(40):
            await env.exposure(E.INSTRUMENTS[k % 8][1])

    reads = cocotb.start_soon(host_reads())
    results = await env.send_all([frame] * frames, gap_words=1)
    await reads
    assert all(r.outcome == "pass" and not r.late for r in results)
    for _, index in E.INSTRUMENTS:
        assert (await env.exposure(index)).open_buy == frames
    await env.finish()


@cocotb.test()
async def check_inside_a_commit(dut):
    """A check of X while the commit of the previous frame's charge on X has read its row
    and not yet written it. The order passes at a limit of 2 only if the charge counts
    once, and fails at 1 if it counts at all."""
    env = await start_env(dut, watchdog_cycles=900000)
    await env.setup()
    others = [value for value, _ in E.INSTRUMENTS[1:]]
    first = eight_orders(others + [X])
    for lead in range(7):
        for gap in (1, 2, 3):
            second = udp(*[E.short_order(Y, qty=1)] * lead, E.short_order(X, qty=1))
            for limit, outcome in ((2, "pass"), (1, "reject")):
                await env.table_write(M.LIMIT, XI, E.open_limit(max_open_buy=limit).entry())
                await env.table_write(M.EXPOSURE, XI, 0)
                first_rx = env.send(first, gap_words=gap)
                second_rx = env.send(second, gap_words=2)
                await second_rx.done.wait()
                await env.cycles(40)
                assert first_rx.result.outcome == "pass"
                result = second_rx.result
                assert result.outcome == outcome, (lead, gap, limit, result.reason)
                if outcome == "reject":
                    assert result.reason == R["OPEN"]
                    assert result.record["msg_index"] == lead
                await env.exposure(XI)
    await env.finish()


@cocotb.test()
async def host_command_between_commits(dut):
    """A RELEASE of 100 on X with its access cycle a swept over the verdicts of two frames
    that charge X. It goes after every commit with V at or before a + 1 and before every
    commit with V at or after a + 2, so X ends with 9, 1 or 0 open."""
    env = await start_env(dut, watchdog_cycles=900000)
    await env.setup()
    first = eight_orders([X] * 8)
    second = udp(E.short_order(X, qty=1))
    seen = set()
    for offset in range(-2, 28):
        await env.table_write(M.EXPOSURE, XI, 0)
        await env._stage(M.command_entry(0, 100))
        await env.reg_write(M.REG_TBL_INDEX, XI)
        first_rx = env.send(first, gap_words=1)
        second_rx = env.send(second, gap_words=2)
        await first_rx.done.wait()
        await env.cycles(1)
        verdict = first_rx.result.verdict_cycle
        await env.until(verdict + offset - 1)
        await env.reg_write(M.REG_TBL_CMD, M.RELEASE | M.TBL_CMD_WRITE, setup_now=True)
        access = env.last_access
        assert access == verdict + offset
        await env.wait_table()
        await env.wait_done(second_rx)
        assert first_rx.result.outcome == "pass" and second_rx.result.outcome == "pass"
        if access + 1 < verdict:
            want = 9
        elif access + 1 < second_rx.result.verdict_cycle:
            want = 1
        else:
            want = 0
        seen.add(want)
        assert (await env.exposure(XI)).open_buy == want, (offset, want)
    assert seen == {9, 1, 0}, seen
    await env.finish()


@cocotb.test()
async def full_log_pop_in_verdict_cycle(dut):
    """With 32 entries in the log, a LOG_POP two cycles before to two cycles after the
    verdict of another reject. A pop in the verdict cycle or later does not make room."""
    env = await start_env(dut)
    await env.setup()
    results = await env.send_all([udp(E.block())] * 32)
    assert all(r.logged for r in results)
    await env.reg_read(M.REG_LOG_STATUS)
    overflow = 0
    for offset in range(-2, 3):
        rx = env.send(udp(E.heartbeat(), E.order(X, BUY, qty=0)))
        await rx.done.wait()
        await env.cycles(1)
        await env.until(rx.result.verdict_cycle + offset - 1)
        await env.reg_write(M.REG_LOG_POP, 1, setup_now=True)
        assert env.last_access == rx.result.verdict_cycle + offset
        await env.cycles(4)
        assert rx.result.reason == R["QTY"]
        assert rx.result.logged == (offset < 0)
        overflow += not rx.result.logged
        assert env.model.log_count(cycle_now()) == (32 if offset < 0 else 31)
        for addr in (M.REG_LOG_STATUS, M.REG_LOG_HEAD0, M.REG_LOG_SEQ, M.REG_LOG_TS_LO):
            await env.reg_read(addr)
        if offset >= 0:
            refill = await env.send_wait(udp(E.block()))
            assert refill.logged
    assert await env.counter("LOG_OVERFLOW") == overflow
    await env.finish()
