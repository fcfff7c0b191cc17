"""Unit test of amb_price_scale: scaled, saturated prices and a two-cycle delay."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

MASK64 = (1 << 64) - 1
PX_MAX = (1 << 63) - 1
PX_MIN = -(1 << 63)


def now():
    return int(get_sim_time("ps")) // 3200


def scale(raw, mult):
    signed = raw - (1 << 64) if raw >> 63 else raw
    v = max(PX_MIN, min(PX_MAX, signed * mult))
    return v & MASK64


async def watchdog(dut, cycles):
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    raise AssertionError("watchdog: test ran past %d cycles" % cycles)


@cocotb.test()
async def scale_and_delay(dut):
    rng = random.Random(31)
    cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
    cocotb.start_soon(watchdog(dut, 5000))
    dut.rst_n.value = 0
    dut.fx_rec_valid.value = 0
    dut.fx_verdict_valid.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    edges = [0, 1, MASK64, PX_MAX, 1 << 63, (1 << 63) + 1, 1 << 47, (1 << 48) - 1, PX_MAX >> 16,
             (PX_MAX >> 16) + 1, MASK64 ^ (PX_MAX >> 16), 0x0000_8000_0000_0000]
    mults = [0, 1, 2, 100, 0x8000, 0xFFFF]
    stimulus = []
    for p in edges:
        for m in mults:
            stimulus.append(("rec", p, m))
    for _ in range(300):
        p = rng.getrandbits(64) >> rng.randrange(64)
        if rng.getrandbits(1):
            p = (-p) & MASK64
        stimulus.append(("rec", p, rng.getrandbits(16)))
    rng.shuffle(stimulus)
    for n in range(0, len(stimulus), 17):
        stimulus.insert(n, ("verdict", rng.getrandbits(1), rng.getrandbits(1)))

    expected = []
    seen = []

    async def monitor():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.ps_rec_valid.value == 1:
                seen.append((now(), "rec", int(dut.ps_rec_bid_px.value), int(dut.ps_rec_ask_px.value),
                             int(dut.ps_rec_trade_px.value), int(dut.ps_rec_bid_qty.value),
                             int(dut.ps_rec_msg.value), int(dut.ps_rec_ts.value)))
            if dut.ps_verdict_valid.value == 1:
                seen.append((now(), "verdict", int(dut.ps_verdict_pass.value),
                             int(dut.ps_verdict_bank.value)))

    cocotb.start_soon(monitor())
    for n, item in enumerate(stimulus):
        dut.fx_rec_valid.value = 0
        dut.fx_verdict_valid.value = 0
        if item[0] == "rec":
            _, p, m = item
            ask = rng.getrandbits(64)
            trade = (-p) & MASK64
            qty = rng.getrandbits(32)
            ts = rng.getrandbits(64)
            dut.fx_rec_valid.value = 1
            dut.fx_rec_bid_px.value = p
            dut.fx_rec_ask_px.value = ask
            dut.fx_rec_trade_px.value = trade
            dut.fx_rec_mult.value = m
            dut.fx_rec_bid_qty.value = qty
            dut.fx_rec_msg.value = n & 15
            dut.fx_rec_ts.value = ts
            expected.append((now() + 2, "rec", scale(p, m), scale(ask, m), scale(trade, m), qty, n & 15, ts))
        else:
            dut.fx_verdict_valid.value = 1
            dut.fx_verdict_pass.value = item[1]
            dut.fx_verdict_bank.value = item[2]
            expected.append((now() + 2,) + item)
        await RisingEdge(dut.clk)
        if rng.random() < 0.2:
            dut.fx_rec_valid.value = 0
            dut.fx_verdict_valid.value = 0
            await RisingEdge(dut.clk)
    dut.fx_rec_valid.value = 0
    dut.fx_verdict_valid.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    assert len(seen) == len(expected)
    for got, want in zip(seen, expected):
        assert got == want, "got %s, want %s" % (got, want)
