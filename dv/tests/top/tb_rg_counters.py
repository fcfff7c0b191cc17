"""Risk gate top: exact counters of cut messages, long frames and a clear in a busy cycle."""

import cocotb

from model import amb_rg_model as M
from model.amb_rg_model import R
from tb import rg_env as E
from tb import xgmii
from tb.rg_env import cycle_now, start_env

X, XI = E.INSTRUMENTS[0]
Y, YI = E.INSTRUMENTS[1]
Z, ZI = E.INSTRUMENTS[2]
PAD_TYPE = 0x31


def udp(*messages, **kwargs):
    return E.udp_frame(b"".join(messages), **kwargs)


def padded_order(instr, qty=1):
    """A NEW order of 20 bytes whose last four bytes follow its quantity."""
    return bytes([20, PAD_TYPE]) + E.order(instr, qty=qty)[2:] + bytes(4)


def lead_ins():
    """Messages ahead of the one that gets cut, ending at every lane of a word."""
    beat = E.heartbeat()

    def long_beat(size):
        return bytes([size, E.T_PASS]) + bytes(size - 2)

    return [beat * 3, beat + long_beat(9) + beat, E.unknown() + long_beat(10) + beat,
            E.cancel(X) + long_beat(11) + E.block(), beat * 2 + E.short_order(X)]


@cocotb.test()
async def cut_messages_at_every_byte(dut):
    """Every message kind cut after each of its bytes, by the FCS and by an abort, with
    every counter compared after each sweep."""
    env = await start_env(dut, watchdog_cycles=1500000)
    await env.setup()
    await env.table_write(M.DESC, E.S_UDP * 16 + 12,
                          E.order_descriptor(PAD_TYPE, M.NEW).entry())
    await env.table_write(M.LIMIT, ZI, E.open_limit(max_open_buy=0).entry())
    await env.reg_write(M.REG_IRQ_MASK, 1)
    tails = [E.order(X, qty=3), E.price_last(X, qty=3), E.replace(Y, qty=2),
             bytes([16, E.T_NO_PRICE]) + E.order(X)[2:],
             bytes([16, E.T_PAST_END]) + E.order(X)[2:], padded_order(X), padded_order(Z),
             E.cancel(X), E.unknown(), E.block(), E.short_order(Y)]
    leads = lead_ins()
    for number, tail in enumerate(tails):
        lead = leads[number % len(leads)]
        body = udp(lead + tail, pad=False)[:-4]
        start = E.l4_payload_offset(body)
        cut_at = start + len(lead)
        sent = []
        for keep in range(len(tail) + 1):
            sent.append(env.send(E.with_fcs(body[:cut_at + keep])))

        # The same cuts made by an abort, whose four bytes before it are taken as FCS
        whole = E.with_fcs(body)
        for keep in range(0, len(tail) + 1, 3):
            sent.append(env.send(whole, abort_at=cut_at + keep + 4))
        for rx in sent:
            await rx.done.wait()
        await env.quiet()
        last = sent[len(tail)].result.messages[-1]
        assert last.whole and not last.cut
        await env.check_counters()

    # Two cut orders, one whole and one abandoned, in frames back to back
    body = udp(E.heartbeat() * 3 + padded_order(X) + E.order(Y), pad=False)[:-4]
    start = E.l4_payload_offset(body)
    frames = [E.with_fcs(body[:start + 24 + 16]), E.with_fcs(body[:start + 24 + 20 + 8])] * 4
    results = await env.send_all(frames, gap_words=1)
    assert results[0].messages[3].whole and results[0].messages[3].cut
    assert results[1].messages[4].checked and not results[1].messages[4].whole
    await env.finish(log=False)


@cocotb.test()
async def max_frame_cuts_a_message(dut):
    """MAX_FRAME falls at every byte of an order and of the words around it."""
    env = await start_env(dut)
    await env.setup()
    await env.reg_write(M.REG_IRQ_MASK, 1)
    messages = E.heartbeat() * 3 + E.order(X, qty=4) + E.heartbeat() * 2 + E.order(Y)
    data = udp(messages)
    start = E.l4_payload_offset(data)
    for limit in range(start + 24 - 4, start + 24 + 16 + 9):
        await env.reg_write(M.REG_MAX_FRAME, limit)
        result = await env.send_wait(data)
        assert result.reason == R["MAX_FRAME"]
        if limit % 4 == 0:
            await env.check_counters()
    await env.reg_write(M.REG_MAX_FRAME, M.MAX_FRAME_RESET)

    # A long frame at line rate behind and ahead of short ones
    await env.reg_write(M.REG_MAX_FRAME, start + 24 + 10)
    await env.send_all([udp(E.order(Y)), data, udp(E.order(Y)), data], gap_words=1)
    await env.reg_write(M.REG_MAX_FRAME, M.MAX_FRAME_RESET)
    await env.finish()


async def clear_at(env, data, start, offset, **kwargs):
    """Send a frame whose /S/ is in cycle start and clear the counters in start + offset."""
    rx = env.send(data, start_at=start, **kwargs)
    await env.until(start + offset - 1)
    await env.reg_write(M.REG_CTRL, M.CTRL_CNT_CLEAR, setup_now=True)
    assert env.last_access == start + offset
    await rx.done.wait()
    await env.quiet()
    await env.check_counters()
    return rx.result


@cocotb.test()
async def clear_in_a_busy_cycle(dut):
    """CNT_CLEAR in every cycle of a frame's life: passing, rejected, poisoned late, and
    one with a MAC failure, and then a clear among frames at line rate read mid-stream."""
    env = await start_env(dut, watchdog_cycles=1500000)
    await env.setup()
    await env.reg_write(M.REG_IRQ_MASK, 1)
    frames = [udp(E.order(X, qty=1), E.cancel(X), E.heartbeat()),
              udp(E.order(X, qty=1), E.block(), E.unknown()),
              udp(E.order(X, qty=1), E.order(Y, qty=9), bad_fcs=True)]
    for data in frames:
        for offset in range(0, 44):
            result = await clear_at(env, data, cycle_now() + 30, offset)
        assert result.verdict_cycle - result.start_cycle < 44

    # A message cut short whose verdict comes after its FCS has left
    body = udp(E.heartbeat() * 3 + E.order(X, qty=3), pad=False)[:-4]
    start = E.l4_payload_offset(body)
    cut = E.with_fcs(body[:start + 24 + 12])
    for offset in range(10, 44):
        result = await clear_at(env, cut, cycle_now() + 30, offset)
    assert result.reason == R["TRUNCATED"]

    # Frames back to back, with a clear and counter reads among them
    burst = [udp(E.order(X, qty=1), E.replace(Y, qty=1), E.cancel()), udp(E.block()),
             E.arp_frame(), udp(E.order(X, qty=2), bad_fcs=True), udp(E.heartbeat() * 20)]
    for offset in range(0, 120, 7):
        start = cycle_now() + 30
        sent = [env.send(data, gap_words=1, start_at=start if k == 0 else None)
                for k, data in enumerate(burst * 3)]
        await env.until(start + offset - 1)
        await env.reg_write(M.REG_CTRL, M.CTRL_CNT_CLEAR, setup_now=True)
        for name in ("RX_FRAMES", "MSG_NEW", "MSG_CHECK_PASS", "FRAMES_PASSED", "TX_POISONED"):
            await env.counter(name)
        for rx in sent:
            await rx.done.wait()
        await env.quiet()
        await env.check_counters()
    await env.finish()


@cocotb.test()
async def aborts_and_runts_at_every_length(dut):
    """Frames aborted or ended after each of their first bytes, which count in RX_FRAMES
    from their preamble and in RX_ABORT or RX_RUNT at the MAC's verdict."""
    env = await start_env(dut)
    await env.setup()
    data = udp(E.order(X, qty=1))
    for size in range(0, 24):
        await env.send_wait(data, abort_at=size, abort_char=xgmii.ERROR)
        await env.send_wait(E.with_fcs(data[:size]) if size >= 4 else data[:size])
    await env.check_counters()
    await env.finish()
