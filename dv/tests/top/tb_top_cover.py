"""Top-level cases for corner cases and cover points that the other top tests leave out."""

import cocotb

from tb import frames as F
from tb.env import REG_RATE_BURST, REG_RATE_REFILL, start_env
from tb.scenario import FEED_A, Instrument, always_rule, send_checked, standard


def _longest_messages(trigger, length=1522):
    """Messages for a frame of exactly length bytes, FCS included, with the trigger first."""
    fill = (length - 4 - F.payload_offset() - F.HDR_LEN - len(trigger)) // F.HEARTBEAT_SIZE
    return [trigger] + [F.heartbeat() for _ in range(fill)]


@cocotb.test()
async def max_inbound_poison(dut):
    env = await start_env(dut, seed=121, watchdog_cycles=200000)
    x = Instrument(1800, 0x1800, 0x1801, small=0x18)
    feeds = await standard(env, [x], {x.index: always_rule()}, feeds=(FEED_A,))
    fa = feeds[0]

    # The order starts near the head of the frame and pads until the verdict arrives
    for bad in (False, True):
        count = len(env.monitor.frames)
        messages = _longest_messages(F.quote(x.value_a, 40, 5, 41 + bad, 6))
        frame = fa.frame(messages, bad_fcs=bad)
        assert len(frame) == 1522, "frame of %d bytes" % len(frame)
        rx = await send_checked(env, frame)
        assert [o.fate for o in rx.outcome.orders] == ["poisoned" if bad else "sent"]
        await env.wait_tx_idle()
        sent = env.monitor.frames[count:]
        assert len(sent) == 1, "%d orders sent" % len(sent)
        order = sent[0]
        assert order.start_cycle < rx.byte_cycle(200), "order did not start cut-through"
        assert order.fcs_state() == ("inverted" if bad else "good")
        size = len(order.raw) - 7
        assert 1400 < size < 1518, "order of %d bytes" % size
    await env.finish()


@cocotb.test()
async def rate_limit(dut):
    env = await start_env(dut, seed=122, watchdog_cycles=200000)
    x = Instrument(1900, 0x1900, 0x1901, small=0x19)
    feeds = await standard(env, [x], {x.index: always_rule(buy=False, sell=True)},
                           feeds=(FEED_A,))
    fa = feeds[0]

    # A refill far longer than the test leaves exactly the burst for the first frame
    await env.reg_write(REG_RATE_REFILL, 60000)
    await env.reg_write(REG_RATE_BURST, 2)
    rx = await send_checked(env, fa.frame([F.bid8(x.small, 100 + i) for i in range(5)]))
    outcomes = [o.outcome for o in rx.outcome.orders]
    assert outcomes == ["queued"] * 2 + ["rate_limited"] * 3, outcomes
    await env.wait_tx_idle()

    # Writing the burst again refills the bucket
    await env.reg_write(REG_RATE_BURST, 1)
    rx = await send_checked(env, fa.frame([F.bid8(x.small, 200), F.bid8(x.small, 201)]))
    outcomes = [o.outcome for o in rx.outcome.orders]
    assert outcomes == ["queued", "rate_limited"], outcomes
    await env.reg_write(REG_RATE_REFILL, 0)
    await send_checked(env, fa.frame([F.bid8(x.small, 300 + i) for i in range(3)]))
    await env.finish()
