"""Latency and throughput of Amber-T2T at its pins."""

import random

import cocotb

from tb import frames as F
from tb import tables as T
from tb.env import Feed, start_env
from tb.scenario import FEED_A, FEED_C, Instrument, always_rule, standard

LATENCY_TARGET = 14
LATENCY_SPACE = 0x33
LATENCY_KEY = 0x5A
LATENCY_INDEX = 900


def latency_layout(start_lane, type_offset):
    """Feed layout with 1-byte length and type fields and the first message in start_lane."""
    len_offset = (type_offset + 4) % 8
    hdr_len = 8 + (start_lane - F.payload_offset()) % 4
    instr_offsets = [p for p in range(8) if p not in (len_offset, type_offset)]
    layout = dict(hdr_len=hdr_len, seq_en=False, len_offset=len_offset, len_w2=False,
                  type_offset=type_offset, type_w2=False)
    return layout, instr_offsets


def latency_message(layout, code, instr_offset, price):
    msg = bytearray(16)
    msg[layout["len_offset"]] = 16
    msg[layout["type_offset"]] = code
    msg[instr_offset] = LATENCY_KEY
    msg[instr_offset + 8] = price
    return bytes(msg)


@cocotb.test()
async def latency(dut):
    env = await start_env(dut, seed=91, watchdog_cycles=300000)
    feeds = []
    for start_lane in range(4):
        for type_offset in range(8):
            index = 8 + 8 * start_lane + type_offset
            layout, offsets = latency_layout(start_lane, type_offset)
            feeds.append((Feed(index, 0xE0001000 + index, 30000 + index, policy=0,
                               key_space=LATENCY_SPACE, **layout), start_lane, type_offset,
                          offsets))
    await env.set_seeds(0x13579BDF, 0x2468ACE0)
    for feed, _, _, offsets in feeds:
        codes = [0x60 + d for d in range(len(offsets))]
        descs = [T.desc_entry([(p, 1, T.ROLE_INSTR), (p + 8, 1, T.ROLE_ASK_PX)])
                 for p in offsets]
        await env.add_feed(feed, codes, descs)
    await env.add_key(LATENCY_KEY, LATENCY_SPACE, LATENCY_INDEX)
    await env.write_banked(env.main_templates() + [(T.RULE, LATENCY_INDEX, always_rule())])
    await env.table_write(T.STATE, LATENCY_INDEX, T.state_entry(ask_qty=1000))

    worst = 0
    results = []
    for feed, start_lane, type_offset, offsets in feeds:
        for d, p in enumerate(offsets):
            msg = latency_message(feed.layout, 0x60 + d, p, 40 + d)
            packet = F.packet(feed.group, feed.port, 0, [msg], hdr=bytes(feed.layout["hdr_len"]))
            count = len(env.monitor.frames)
            rx = env.send(F.with_fcs(packet))
            assert len(rx.outcome.orders) == 1, "model predicts no order"
            await env.wait_tx_idle(quiet=12)
            assert len(env.monitor.frames) == count + 1, (
                "lane %d type offset %d instrument offset %d: no order" % (
                    start_lane, type_offset, p))
            deciding = F.payload_offset() + feed.layout["hdr_len"] + p + 8
            assert (8 + F.payload_offset() + feed.layout["hdr_len"]) % 4 == start_lane
            cycles = env.monitor.frames[-1].start_cycle - rx.byte_cycle(deciding)
            results.append((cycles, start_lane, type_offset, p))
            worst = max(worst, cycles)
    best = min(r[0] for r in results)
    dut._log.info("latency over %d cases: best %d, worst %d", len(results), best, worst)
    for cycles, lane, type_offset, p in sorted(results, reverse=True)[:5]:
        dut._log.info("  %d cycles: start lane %d, type offset %d, instrument offset %d",
                      cycles, lane, type_offset, p)
    print("latency worst case: %d cycles" % worst)
    await env.finish()
    assert worst <= LATENCY_TARGET, "latency worst case %d cycles exceeds %d" % (
        worst, LATENCY_TARGET)


@cocotb.test()
async def throughput_min_frames(dut):
    rng = random.Random(92)
    env = await start_env(dut, seed=92, watchdog_cycles=300000)
    instruments = [Instrument(1000 + i, 0x9000 + i, 0xA000 + i, small=0x40 + i)
                   for i in range(8)]
    rule = T.rule_entry(sell_en=True, sell_limit=9000, order_qty=5, sell_tmpl=1)
    feeds = await standard(env, instruments, {i.index: rule for i in instruments},
                           feeds=(FEED_A,))
    fa = feeds[0]
    count = 240
    for n in range(count):
        instr = rng.choice(instruments)
        px = 9999 if n % 5 == 0 else rng.randint(100, 8999)
        trailer = bytes(2 + n % 4)
        frame = F.with_fcs(fa.packet([F.bid8(instr.small, px)], trailer=trailer))
        assert 64 <= len(frame) <= 67
        env.send(frame, gap_words=1)
    await env.driver.wait_idle()
    await env.cycles(64)
    await env.check_state([i.index for i in instruments])
    await env.finish()
    assert env.model.counter("RX_OK") >= count


@cocotb.test()
async def throughput_max_frames(dut):
    rng = random.Random(93)
    env = await start_env(dut, seed=93, watchdog_cycles=300000)
    instruments = [Instrument(1100 + i, 0x9100 + i, 0xA100 + i, small=0x60 + i)
                   for i in range(8)]
    rule = T.rule_entry(sell_en=True, sell_limit=9000, order_qty=5, sell_tmpl=1)
    feeds = await standard(env, instruments, {i.index: rule for i in instruments},
                           feeds=(FEED_A, FEED_C))
    for n in range(6):
        feed = feeds[n % 2]
        top = 8999 // feed.multiplier
        messages = [F.bid8(rng.choice(instruments).small, rng.randint(100, top))
                    for _ in range(182)]
        messages.append(F.bid8(instruments[n].small, 9999))
        vlan = 7 if feed.index == 5 else None
        frame = F.with_fcs(feed.packet(messages, vlan=vlan))
        assert len(frame) == (1522 if vlan else 1518)
        env.send(frame, gap_words=1)
    await env.driver.wait_idle()
    await env.cycles(64)
    await env.check_state([i.index for i in instruments])
    await env.finish()
    assert env.model.counter("MSG_COUNT") == 6 * 183
