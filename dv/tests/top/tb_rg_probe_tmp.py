import cocotb
from tb import rg_env as E
from tb.rg_env import start_env


@cocotb.test()
async def probe_pending(dut):
    env = await start_env(dut)
    await env.setup()
    for n in range(40):
        rx = env.send(E.udp_frame(E.order(1000, qty=1)), gap_words=2)
        await env.wait_done(rx)
        dut._log.info("frame %d outcome %s reason %d", n, rx.result.outcome, rx.result.reason)
    await env.finish()
