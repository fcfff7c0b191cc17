"""Order-entry engine top: mixed random traffic on three connections against the model."""

import random

import cocotb

from model import amb_oe_model as M
from tb.oe_env import cycle_now, start_env

LENGTHS = (1, 2, 7, 16, 33, 64, 200, 700)


def payload(n, fill):
    return bytes((fill * 13 + 5 * i) & 0xFF for i in range(n))


@cocotb.test()
async def random_traffic(dut):
    """Plain, stored and speculative messages, commits and cancels, report and consumer
    backpressure and received data, all checked by the model, the peers and the counters."""
    rng = random.Random(31)
    env = await start_env(dut, seed=31, watchdog_cycles=60000)
    env.rep_ready_prob = 0.6
    env.cons_ready_prob = 0.8
    await env.setup()
    conns = (0, 3, 9)
    peers = {}
    for conn in conns:
        peers[conn] = await env.open(conn, vlan=0x0100 + conn if conn == 3 else None,
                                     ack_delay=rng.randint(2, 40))
        peers[conn].send(payload(rng.randint(100, 900), conn))
    sent = []
    for n in range(90):
        conn = rng.choice(conns)
        length = rng.choice(LENGTHS)
        if rng.random() < 0.2:
            group = rng.randrange(M.DEFS["AMB_OE_GROUPS"])
            sent.append(await env.message(conn, payload(length, n), tag=n, spec=True,
                                          group=group))
            await env.cycles(rng.randint(0, 12))
            await env.resolve(group, commit=rng.random() < 0.6)
        else:
            sent.append(await env.message(conn, payload(length, n), tag=n,
                                          timing=rng.choice(("prompt", "random")),
                                          supply_sum=rng.random() < 0.7))
        if rng.random() < 0.1:
            await env.cycles(rng.randint(10, 120))
    msgs = await env.reported(sent, limit=20000)
    reasons = {M.REASON_NAMES[m.reason] for m in msgs}
    env.log.info("reasons seen: %s" % sorted(reasons))
    assert {"ACKED", "CANCELLED"} <= reasons, reasons
    for conn in conns:
        c = env.model.conns[conn]
        await env.wait_for(lambda: len(c.delivered) == len(peers[conn].sent_data()),
                           "conn %d delivery" % conn, 3000)
    await env.finish()


@cocotb.test()
async def small_regions_and_backpressure(dut):
    """Regions of 64 rows and 8 descriptors, slow report and consumer ports, small peer
    windows and short timers, so that drops for room, zero windows and probes happen."""
    rng = random.Random(2)
    env = await start_env(dut, seed=2, watchdog_cycles=80000)
    env.rep_ready_prob = 0.3
    env.cons_ready_prob = 0.5
    await env.setup()
    await env.reg_write(M.REG["TICK_PERIOD"], 8)
    await env.reg_write(M.REG["PERSIST_TIME"], 6)
    await env.reg_write(M.REG["RTO_INIT"], 60)
    conns = (1, 4)
    peers = {}
    for conn in conns:
        regions = list(env.model.conns[conn].entry[6:])
        regions[0] = (conn * 512) | (6 << 16)
        regions[1] = (conn * 64) | (3 << 16)
        peers[conn] = await env.open(conn, regions=regions, ack_delay=rng.randint(2, 60),
                                     capacity=rng.choice((400, 1000, 16384)))
        peers[conn].send(payload(rng.randint(100, 900), conn))
    sent = []
    for n in range(70):
        conn = rng.choice(conns)
        length = rng.choice((1, 5, 16, 40, 64, 120, 300))
        if rng.random() < 0.25:
            group = rng.randrange(4)
            together = (group, True) if rng.random() < 0.2 else None
            sent.append(await env.message(conn, payload(length, n), tag=n, spec=True,
                                          group=group, resolve=together))
            await env.cycles(rng.randint(0, 20))
            await env.resolve(group, commit=rng.random() < 0.6)
        else:
            sent.append(await env.message(conn, payload(length, n), tag=n,
                                          timing=rng.choice(("prompt", "random")),
                                          supply_sum=rng.random() < 0.7))
        if rng.random() < 0.05:
            for peer in peers.values():
                peer.read(edge=cycle_now())
        if rng.random() < 0.1:
            await env.cycles(rng.randint(10, 200))
    for peer in peers.values():
        peer.read(edge=cycle_now())
    env.rep_ready_prob = 0.8
    msgs = await env.reported(sent, limit=30000)
    reasons = {M.REASON_NAMES[m.reason] for m in msgs}
    env.log.info("reasons seen: %s" % sorted(reasons))
    assert {"ACKED", "CANCELLED", "DROP_BUFFER", "DROP_DESC"} <= reasons, reasons
    await env.finish()
