"""Risk gate top built with DELAY 13, one cycle short of the worst-case verdict."""

import cocotb

from model import amb_rg_model as M
from model.amb_rg_model import R
from tb import rg_env as E
from tb.rg_env import cycle_now, start_env

X, XI = E.INSTRUMENTS[0]


@cocotb.test()
async def late_verdicts(dut):
    env = await start_env(dut)
    assert env.delay == 13
    await env.reg_read(M.REG_DELAY)
    await env.setup()

    # A last field in the last payload byte is one cycle late, a word earlier is in time
    last = E.udp_frame(bytes(3) + E.order(X, qty=1), dport=E.FIRST3_PORT)
    price_last = E.udp_frame(bytes(3) + E.price_last(X, qty=1), dport=E.FIRST3_PORT)
    early = E.udp_frame(E.order(X, qty=1))
    results = await env.send_all([last, price_last, early, last])
    assert [r.late for r in results] == [True, True, False, True]
    assert [r.reason for r in results] == [R["LATE"], R["LATE"], 0, R["LATE"]]

    # LATE is reported only for a frame that would otherwise pass
    blocked = await env.send_wait(E.udp_frame(bytes(3) + E.order(X, qty=0),
                                              dport=E.FIRST3_PORT))
    assert blocked.late and blocked.reason == R["QTY"]

    # Frames without orders are in time
    arp = await env.send_wait(E.arp_frame())
    assert not arp.late and arp.outcome == "pass"
    assert (await env.exposure(XI)).open_buy == 1

    # A clear in every cycle around the late poisoning and the verdict after it
    for offset in range(16, 40):
        start = cycle_now() + 30
        rx = env.send(last, start_at=start)
        await env.until(start + offset - 1)
        await env.reg_write(M.REG_CTRL, M.CTRL_CNT_CLEAR, setup_now=True)
        await rx.done.wait()
        await env.quiet()
        await env.check_counters()
    assert rx.result.late and rx.result.verdict_cycle - start < 40
    await env.finish()
