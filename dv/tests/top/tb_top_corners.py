"""Corner cases of the requirements that no other top-level test isolates."""

import random

import cocotb

from tb import frames as F
from tb import tables as T
from tb.env import Feed, start_env
from tb.scenario import FEED_A, FEED_B, Instrument, always_rule, send_checked, standard
from tb.xgmii import ERROR, IDLE, START

STRADDLE_SPACE = 0x33
FILLER_TYPE = 0x48


def straddle_type(width, le):
    return 0x60 + 8 * int(le) + width


def straddle_message(instr, width, le, price, qty):
    """Ask quantity at 12 and a signed ask price of width bytes that ends the message."""
    size = 16 + width
    head = size.to_bytes(2, "big") + bytes([straddle_type(width, le), 0])
    body = instr.to_bytes(8, "big") + qty.to_bytes(4, "big")
    return head + body + price.to_bytes(width, "little" if le else "big", signed=True)


def key_last_type(le):
    return 0x78 + int(le)


def key_last_message(instr, le, price, qty):
    """Ask price at 4, ask quantity at 12 and the 8-byte instrument key ending the message."""
    head = (24).to_bytes(2, "big") + bytes([key_last_type(le), 0])
    body = price.to_bytes(8, "big", signed=True) + qty.to_bytes(4, "big")
    return head + body + instr.to_bytes(8, "little" if le else "big")


def filler_message(size):
    return size.to_bytes(2, "big") + bytes([FILLER_TYPE, 0]) + bytes(size - 4)


@cocotb.test()
async def field_straddles_packet_end(dut):
    """A price or key that straddles two words and ends on the packet's last byte.

    A filler message of 8 to 11 bytes moves the packet's end through the four lanes. Each
    price width and byte order is sent where its field spans two words, once with the FCS
    right behind the field and once with Ethernet padding between them.
    """
    env = await start_env(dut, seed=141, watchdog_cycles=400000)
    rng = random.Random(141)
    feed = Feed(9, 0xE0000109, 20009, policy=0, key_space=STRADDLE_SPACE)
    codes = [FILLER_TYPE]
    descriptors = [T.desc_entry([], evaluate=False)]
    for le in (False, True):
        for width in range(2, 9):
            codes.append(straddle_type(width, le))
            descriptors.append(T.desc_entry([
                (4, 8, T.ROLE_INSTR),
                (12, 4, T.ROLE_ASK_QTY),
                (16, width, T.ROLE_ASK_PX, le, True),
            ]))
    for le in (False, True):
        codes.append(key_last_type(le))
        descriptors.append(T.desc_entry([
            (4, 8, T.ROLE_ASK_PX, False, True),
            (12, 4, T.ROLE_ASK_QTY),
            (16, 8, T.ROLE_INSTR, le),
        ]))
    await env.set_seeds(0x5EED0009, 0x0BADF00D)
    await env.add_feed(feed, codes, descriptors)
    index = 2200
    instr = 0x0123456789ABCDEF
    await env.add_key(instr, STRADDLE_SPACE, index)
    await env.write_banked(env.main_templates() + [(T.RULE, index, always_rule())])

    cases = 0
    lanes = set()
    for width in range(2, 9):
        for filler in range(8, 12):
            end = F.payload_offset() + F.HDR_LEN + filler + 16 + width
            if (end - width) // 4 == (end - 1) // 4:
                continue
            lanes.add((end - 1) % 4)
            for le in (False, True):
                for trailer in (b"", bytes(rng.randint(1, 6))):
                    half = 1 << (8 * width - 1)
                    price = rng.randrange(-half, half)
                    qty = rng.randint(1, 50)
                    messages = [filler_message(filler),
                                straddle_message(instr, width, le, price, qty)]
                    frame = F.with_fcs(feed.packet(messages, trailer=trailer),
                                       bad=rng.random() < 0.2)
                    rx = await send_checked(env, frame, gap_words=rng.randint(1, 3))
                    assert len(rx.outcome.fires) == 1, "model: width %d filler %d no fire" % (
                        width, filler)
                    assert rx.outcome.fires[0].price == price
                    cases += 1
    assert lanes == {0, 1, 2, 3} and cases == 88, (lanes, cases)

    # The instrument key is the field that ends the packet
    for filler in range(8, 12):
        for le in (False, True):
            price = rng.randrange(-(1 << 40), 1 << 40)
            messages = [filler_message(filler), key_last_message(instr, le, price, 9)]
            rx = await send_checked(env, feed.frame(messages), gap_words=2)
            assert [f.price for f in rx.outcome.fires] == [price], "model: key last, no fire"
    await env.wait_tx_idle()
    await env.check_state([index])
    await env.finish()


@cocotb.test()
async def abort_after_order_start(dut):
    """Inbound aborts at several points after the order's /S/, on both policies.

    The abort positions are measured from the order's start on a frame that passes, so
    each one lands while the order's template or its verdict padding is going out.
    """
    env = await start_env(dut, seed=142, watchdog_cycles=400000)
    x = Instrument(2300, 0x2300, 0x2301, small=0x23)
    feeds = await standard(env, [x], {x.index: always_rule()}, feeds=(FEED_A, FEED_B))
    fa, fb = feeds
    filler = [F.heartbeat() for _ in range(60)]

    rx = await send_checked(env, fa.frame([F.quote(x.value_a, 1, 1, 2, 2)] + filler))
    await env.wait_tx_idle()
    lead = int(env.monitor.frames[-1].start_cycle - rx.start_cycle)
    dut._log.info("order /S/ %d cycles after the inbound /S/", lead)

    for step, char in ((1, ERROR), (2, IDLE), (4, START), (9, ERROR), (16, IDLE), (40, START),
                       (90, ERROR)):
        abort_at = 4 * (lead + step) - 8
        count = len(env.monitor.frames)
        frame = fa.frame([F.quote(x.value_a, 10 + step, 5, 20 + step, 5)] + filler)
        rx = env.send(frame, abort_at=abort_at, abort_char=char)
        follow = None
        if char == START:
            follow = env.send(fa.frame([F.quote(x.value_a, 30 + step, 5, 40 + step, 5)]))
        assert [o.fate for o in rx.outcome.orders] == ["poisoned"]
        await env.wait_verdict(follow or rx)
        await env.check_state([x.index])
        await env.wait_tx_idle()
        sent = env.monitor.frames[count:]
        assert len(sent) == (2 if follow else 1), "%d frames sent" % len(sent)
        order = sent[0]
        assert order.start_cycle < rx.byte_cycle(abort_at), "order started after the abort"
        assert order.fcs_state() == "inverted", "step %d: order FCS %s" % (
            step, order.fcs_state())
        if follow:
            assert sent[1].fcs_state() == "good"

        # The same frame on the wait-for-check feed sends nothing
        count = len(env.monitor.frames)
        frame = fb.frame([F.quote(x.value_b, 10 + step, 5, 20 + step, 5)] + filler)
        rx = env.send(frame, abort_at=abort_at, abort_char=ERROR if char == START else char)
        assert [o.fate for o in rx.outcome.orders] == ["check_failed"]
        await env.wait_verdict(rx)
        await env.wait_tx_idle()
        assert len(env.monitor.frames) == count, "wait-for-check order of an aborted frame"
    await env.finish()
