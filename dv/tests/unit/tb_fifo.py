"""Random pushes and pops on amb_fifo against a Python deque."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

CYCLES = 4000
WATCHDOG_CYCLES = 20000


async def watchdog(dut):
    for _ in range(WATCHDOG_CYCLES):
        await FallingEdge(dut.clk)
    raise AssertionError("watchdog: test ran past %d cycles" % WATCHDOG_CYCLES)


class Checker:
    """Compares the FIFO outputs with a deque in the middle of every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.model = deque()
        self.pops = 0
        self.pushes = 0
        self.fulls = 0
        self.both_when_full = 0

    def check_outputs(self):
        dut, model = self.dut, self.model
        count = int(dut.fifo_count.value)
        assert count == len(model), "count %d, model %d" % (count, len(model))
        assert int(dut.fifo_empty.value) == (len(model) == 0), "empty flag at %d" % count
        assert int(dut.fifo_full.value) == (len(model) == self.depth), "full flag at %d" % count
        if model:
            head = int(dut.fifo_rdata.value)
            assert head == model[0], "head %x, expected %x" % (head, model[0])

    def step(self, push, pop, value):
        """Apply one cycle's push and pop to the model, pop first."""
        if pop:
            self.model.popleft()
            self.pops += 1
        if push:
            self.model.append(value)
            self.pushes += 1
        if len(self.model) == self.depth:
            self.fulls += 1


async def traffic(dut, checker, rng, cycles, push_rate, pop_rate):
    """Push and pop at random, never pushing into a full FIFO without a pop or popping
    an empty one, and check every cycle."""
    width = len(dut.fifo_wdata)
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        checker.check_outputs()
        depth = len(checker.model)
        pop = depth > 0 and rng.random() < pop_rate
        push = rng.random() < push_rate and (depth < checker.depth or pop)
        if push and pop and depth == checker.depth:
            checker.both_when_full += 1
        value = rng.getrandbits(width)
        dut.fifo_push.value = int(push)
        dut.fifo_pop.value = int(pop)
        dut.fifo_wdata.value = value
        checker.step(push, pop, value)
    await FallingEdge(dut.clk)
    dut.fifo_push.value = 0
    dut.fifo_pop.value = 0


async def start(dut):
    cocotb.start_soon(watchdog(dut))
    cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
    dut.fifo_push.value = 0
    dut.fifo_pop.value = 0
    dut.fifo_wdata.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def random_traffic(dut):
    """Random pushes and pops in phases that fill, drain and hold the FIFO near full."""
    await start(dut)
    rng = random.Random(int(dut.DEPTH.value) * 101 + len(dut.fifo_wdata))
    checker = Checker(dut)
    phases = [(0.5, 0.5), (0.9, 0.2), (0.95, 0.95), (0.2, 0.9), (0.7, 0.6)]
    for push_rate, pop_rate in phases:
        await traffic(dut, checker, rng, CYCLES // len(phases), push_rate, pop_rate)
    assert checker.pops > CYCLES // 4, "only %d pops" % checker.pops
    assert checker.fulls > 0, "the FIFO never filled"
    assert checker.both_when_full > 0, "never pushed and popped while full"


@cocotb.test()
async def backpressure(dut):
    """Fill to full, hold with no pops, then drain with no pushes, twice."""
    await start(dut)
    rng = random.Random(7)
    checker = Checker(dut)
    depth = checker.depth
    for _ in range(2):
        await traffic(dut, checker, rng, 4 * depth, 1.0, 0.0)
        assert len(checker.model) == depth
        for _ in range(10):
            await FallingEdge(dut.clk)
            checker.check_outputs()
        await traffic(dut, checker, rng, 4 * depth, 0.0, 1.0)
        assert not checker.model
        checker.check_outputs()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset while entries are queued and traffic runs, then continue from empty."""
    await start(dut)
    rng = random.Random(11)
    checker = Checker(dut)
    for _ in range(5):
        await traffic(dut, checker, rng, rng.randrange(20, 200), 0.8, 0.5)
        assert checker.model, "nothing queued at the reset"
        await Timer(400, unit="ps")
        dut.rst_n.value = 0
        dut.fifo_push.value = 1
        dut.fifo_pop.value = 1
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.fifo_push.value = 0
        dut.fifo_pop.value = 0
        dut.rst_n.value = 1
        checker.model.clear()
        checker.check_outputs()
