"""Random reads and writes on amb_ram_sp against a Python model of the wrapper."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

OPS = 3000
WATCHDOG_CYCLES = 20000


async def watchdog(dut):
    for _ in range(WATCHDOG_CYCLES):
        await FallingEdge(dut.clk)
    raise AssertionError("watchdog: test ran past %d cycles" % WATCHDOG_CYCLES)


@cocotb.test()
async def random_access(dut):
    """Read data follows the last read and holds through writes and idle cycles."""
    cocotb.start_soon(watchdog(dut))
    width = len(dut.ram_wdata)
    depth = int(dut.DEPTH.value)
    rng = random.Random(width * 7919 + depth)
    cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
    dut.ram_en.value = 0
    dut.ram_we.value = 0
    dut.ram_addr.value = 0
    dut.ram_wdata.value = 0
    model = {}
    expected = None
    hot = [rng.randrange(depth) for _ in range(8)] + [0, depth - 1]

    # Fill the rows that will be read so the model knows every value
    for addr in range(depth):
        await FallingEdge(dut.clk)
        value = rng.getrandbits(width)
        model[addr] = value
        dut.ram_en.value = 1
        dut.ram_we.value = 1
        dut.ram_addr.value = addr
        dut.ram_wdata.value = value

    checked = 0
    for _ in range(OPS):
        await FallingEdge(dut.clk)
        if expected is not None:
            got = int(dut.ram_rdata.value)
            assert got == expected, "rdata %x, expected %x" % (got, expected)
            checked += 1
        addr = rng.choice(hot) if rng.random() < 0.5 else rng.randrange(depth)
        kind = rng.random()
        pending = expected
        if kind < 0.4:
            dut.ram_en.value = 1
            dut.ram_we.value = 0
            pending = model[addr]
        elif kind < 0.8:
            value = rng.getrandbits(width)
            dut.ram_en.value = 1
            dut.ram_we.value = 1
            dut.ram_wdata.value = value
            model[addr] = value
        else:
            dut.ram_en.value = 0
            dut.ram_we.value = rng.randrange(2)
        dut.ram_addr.value = addr
        expected = pending
    assert checked > OPS // 2
