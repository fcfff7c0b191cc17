"""Unit tests of amb_instr_lookup: hashes, slot hits and misses, key moves and the init sweep."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

TBL_KEY0 = 3
TBL_KEY1 = 4
WAYS = 4
BUCKETS = 1024
MASK64 = (1 << 64) - 1


# Hash functions, as written in doc/interface.rst
def row(t, seed, i):
    p = 0x2B7 if t == 0 else 0x1C9
    for _ in range(i):
        p = ((p << 1) & 0x3FF) | (((p >> 9) ^ (p >> 6)) & 1)
    q = 0
    for j in range(10):
        q |= ((seed >> ((i + 3 * j) % 32)) & 1) << j
    return p ^ q


def bucket(t, seed, key72):
    h = 0
    for i in range(72):
        if (key72 >> i) & 1:
            h ^= row(t, seed, i)
    return h


def key_entry(value, space, index, valid=1):
    return (value & MASK64) | (space << 64) | (index << 96) | (valid << 127)


class KeyTables:
    """Slot contents as the host wrote them, and the lookup rule of the spec."""

    def __init__(self, seeds):
        self.seeds = seeds
        self.slots = {}

    def write(self, table, slot, entry):
        self.slots[(table, slot)] = entry

    def lookup(self, value, space):
        key72 = value | (space << 64)
        for t in (0, 1):
            base = bucket(t, self.seeds[t], key72) * WAYS
            for way in range(WAYS):
                e = self.slots.get((t, base + way), 0)
                if (e >> 127) & 1 and (e & MASK64) == value and ((e >> 64) & 0xFF) == space:
                    return (e >> 96) & 0xFFF
        return None


class Env:
    def __init__(self, dut, watchdog_cycles):
        self.dut = dut
        self.cycle = 0
        self.results = []
        self.misses = 0
        self.watchdog_cycles = watchdog_cycles

    async def start(self, seeds=(0, 0)):
        dut = self.dut
        dut.rst_n.value = 0
        dut.fx_key_valid.value = 0
        dut.fx_key_msg.value = 0
        dut.fx_key_value.value = 0
        dut.fx_key_space.value = 0
        dut.fx_key_bank.value = 0
        dut.rg_hash_seed0.value = seeds[0]
        dut.rg_hash_seed1.value = seeds[1]
        dut.ta_lk_req.value = 0
        dut.ta_we.value = 0
        dut.ta_table.value = 0
        dut.ta_index.value = 0
        dut.ta_wdata.value = 0
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        cocotb.start_soon(self._watchdog())
        cocotb.start_soon(self._monitor())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def _watchdog(self):
        for _ in range(self.watchdog_cycles):
            await RisingEdge(self.dut.clk)
        raise AssertionError("watchdog: test ran past %d cycles" % self.watchdog_cycles)

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if dut.rst_n.value != 1:
                continue
            if dut.lk_ev_no_instr.value == 1:
                self.misses += 1
            if dut.lk_valid.value == 1:
                hit = int(dut.lk_hit.value)
                self.results.append((int(dut.lk_msg.value), hit,
                                     int(dut.lk_index.value) if hit else None,
                                     int(dut.lk_bank.value)))

    async def wait_init(self, limit=2000):
        for n in range(limit):
            await RisingEdge(self.dut.clk)
            if self.dut.lk_init_done.value == 1:
                return n
        raise AssertionError("lk_init_done never rose")

    async def host(self, table, index, we, entry=0):
        """One host command, held until the one-cycle ack. Returns the read data."""
        dut = self.dut
        dut.ta_lk_req.value = 1
        dut.ta_we.value = we
        dut.ta_table.value = table
        dut.ta_index.value = index
        dut.ta_wdata.value = entry
        waited = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.lk_ta_ack.value == 1:
                data = int(dut.lk_ta_rdata.value)
                break
            waited += 1
        await RisingEdge(dut.clk)
        dut.ta_lk_req.value = 0
        dut.ta_we.value = 0
        return data & ((1 << 128) - 1), waited

    async def keys(self, stream, gap=1):
        """Drive keys (msg, value, space, bank), one every gap cycles."""
        dut = self.dut
        for msg, value, space, bank in stream:
            dut.fx_key_valid.value = 1
            dut.fx_key_msg.value = msg
            dut.fx_key_value.value = value
            dut.fx_key_space.value = space
            dut.fx_key_bank.value = bank
            await RisingEdge(dut.clk)
            dut.fx_key_valid.value = 0
            for _ in range(gap - 1):
                await RisingEdge(dut.clk)
        for _ in range(3):
            await RisingEdge(dut.clk)

    async def check_lookups(self, model, stream, gap=1):
        self.results = []
        misses0 = self.misses
        await self.keys(stream, gap)
        assert len(self.results) == len(stream), "lk_valid count %d, keys %d" % (
            len(self.results), len(stream))
        want_misses = 0
        for (msg, value, space, bank), got in zip(stream, self.results):
            want = model.lookup(value, space)
            want_misses += want is None
            assert got[0] == msg and got[3] == bank, "message or bank not carried: %s" % (got,)
            assert got[1] == (want is not None), "key %x/%x: hit %d, want %s" % (
                value, space, got[1], want)
            assert got[2] == want, "key %x/%x: index %s, want %s" % (value, space, got[2], want)
        assert self.misses - misses0 == want_misses, "lk_ev_no_instr count"

    async def place(self, model, table, value, space, index, way, valid=1):
        b = bucket(table, model.seeds[table], value | (space << 64))
        slot = b * WAYS + way
        entry = key_entry(value, space, index, valid)
        model.write(table, slot, entry)
        await self.host(TBL_KEY0 + table, slot, 1, entry)
        return slot


@cocotb.test()
async def init_sweep(dut):
    """Every slot is empty after the sweep, and a host command waits for it."""
    env = Env(dut, 20000)
    rng = random.Random(11)
    await env.start()
    # A write issued during the sweep is acknowledged only once it is over
    cmd = cocotb.start_soon(env.host(TBL_KEY0, 5, 1, key_entry(0x55, 1, 9)))
    cycles = await env.wait_init()
    assert BUCKETS - 2 <= cycles <= BUCKETS + 2, "sweep took %d cycles" % cycles
    _, waited = await cmd
    assert waited >= BUCKETS - 4, "host write went ahead of the sweep"
    data, _ = await env.host(TBL_KEY0, 5, 0)
    assert data == key_entry(0x55, 1, 9), "slot 5 reads %x" % data
    for _ in range(200):
        table = rng.randrange(2)
        slot = rng.randrange(BUCKETS * WAYS)
        if (table, slot) == (0, 5):
            continue
        data, _ = await env.host(TBL_KEY0 + table, slot, 0)
        assert (data >> 127) & 1 == 0, "table %d slot %d valid after the sweep" % (table, slot)
    # Last and first rows of every RAM
    for table in (0, 1):
        for slot in list(range(4)) + list(range(BUCKETS * WAYS - 4, BUCKETS * WAYS)):
            if (table, slot) != (0, 5):
                data, _ = await env.host(TBL_KEY0 + table, slot, 0)
                assert (data >> 127) & 1 == 0
    model = KeyTables((0, 0))
    stream = [(i & 15, rng.getrandbits(64), rng.getrandbits(8), i & 1) for i in range(64)]
    await env.check_lookups(model, stream)


@cocotb.test()
async def hash_matches_spec(dut):
    """Both capture-cycle hashes equal the Python of the spec for random seeds and keys."""
    env = Env(dut, 20000)
    rng = random.Random(12)
    await env.start()
    await env.wait_init()
    seed_sets = [(0, 0), (0xFFFFFFFF, 0xFFFFFFFF), (0x12345678, 0x9ABCDEF0)]
    seed_sets += [(rng.getrandbits(32), rng.getrandbits(32)) for _ in range(4)]
    for seeds in seed_sets:
        dut.rg_hash_seed0.value = seeds[0]
        dut.rg_hash_seed1.value = seeds[1]
        keys = [0, (1 << 72) - 1] + [1 << i for i in range(0, 72, 7)]
        keys += [rng.getrandbits(72) for _ in range(40)]
        for key72 in keys:
            dut.fx_key_valid.value = 1
            dut.fx_key_value.value = key72 & MASK64
            dut.fx_key_space.value = key72 >> 64
            await ReadOnly()
            h0 = int(dut.lk_hash0_s1.value)
            h1 = int(dut.lk_hash1_s1.value)
            assert h0 == bucket(0, seeds[0], key72), "h0 seed %x key %x" % (seeds[0], key72)
            assert h1 == bucket(1, seeds[1], key72), "h1 seed %x key %x" % (seeds[1], key72)
            await RisingEdge(dut.clk)
        dut.fx_key_valid.value = 0
        await RisingEdge(dut.clk)


@cocotb.test()
async def hits_every_way(dut):
    """A key placed in any way of either table is found with its index, in priority order."""
    env = Env(dut, 40000)
    rng = random.Random(13)
    seeds = (0x0BADF00D, 0x7E57C0DE)
    await env.start(seeds)
    await env.wait_init()
    model = KeyTables(seeds)
    index = 1
    stream = []
    for table in (0, 1):
        for way in range(WAYS):
            for _ in range(6):
                value = rng.getrandbits(64)
                space = rng.getrandbits(8)
                await env.place(model, table, value, space, index, way)
                stream.append((index & 15, value, space, index & 1))
                index += 1
    # Keys sharing a bucket fill all four ways of a bucket in each table
    value0 = rng.getrandbits(64)
    space0 = 0x42
    for way in range(WAYS):
        v = value0 + way
        await env.place(model, 0, v, space0, 100 + way, way)
        await env.place(model, 1, v + 1000, space0, 200 + way, way)
        stream.append((way, v, space0, 0))
        stream.append((way, v + 1000, space0, 1))
    await env.check_lookups(model, stream, gap=2)
    # One key in several slots: table 0 before table 1, lower way first
    value = rng.getrandbits(64)
    space = 7
    await env.place(model, 1, value, space, 301, 0)
    await env.check_lookups(model, [(1, value, space, 0)])
    assert env.results[0][2] == 301
    await env.place(model, 0, value, space, 302, 3)
    await env.check_lookups(model, [(2, value, space, 0)])
    assert env.results[0][2] == 302
    await env.place(model, 0, value, space, 303, 1)
    await env.check_lookups(model, [(3, value, space, 0)])
    assert env.results[0][2] == 303
    # Keys back to back in every cycle
    rng.shuffle(stream)
    await env.check_lookups(model, stream, gap=1)
    # Host reads return what was written
    for (table, slot), entry in list(model.slots.items())[:40]:
        data, _ = await env.host(TBL_KEY0 + table, slot, 0)
        assert data == entry, "table %d slot %d reads %x, wrote %x" % (table, slot, data, entry)


@cocotb.test()
async def misses(dut):
    """Absent keys, wrong space, invalid slots and wrong buckets all miss and are counted."""
    env = Env(dut, 40000)
    rng = random.Random(14)
    seeds = (0xA5A5A5A5, 0x3C3C3C3C)
    await env.start(seeds)
    await env.wait_init()
    model = KeyTables(seeds)
    stream = []
    for n in range(16):
        value = rng.getrandbits(64)
        space = rng.getrandbits(8)
        table = n & 1
        await env.place(model, table, value, space, n + 1, n % WAYS)
        stream.append((n, value, space, 0))
        stream.append((n, value, space ^ 0x01, 0))
        stream.append((n, value ^ (1 << rng.randrange(64)), space, 0))
        stream.append((n, rng.getrandbits(64), space, 1))
    # A slot with the key but its valid bit clear
    value = rng.getrandbits(64)
    await env.place(model, 0, value, 9, 77, 2, valid=0)
    stream.append((1, value, 9, 0))
    # The key written into a bucket that is not its own
    value = rng.getrandbits(64)
    b = bucket(0, seeds[0], value | (9 << 64))
    wrong = (b + 1) % BUCKETS
    entry = key_entry(value, 9, 78)
    model.write(0, wrong * WAYS, entry)
    await env.host(TBL_KEY0, wrong * WAYS, 1, entry)
    stream.append((2, value, 9, 0))
    await env.check_lookups(model, stream, gap=2)
    assert sum(1 for r in env.results if not r[1]) >= 3 * 16 + 2


@cocotb.test()
async def key_move(dut):
    """A key moved from one slot to another is found with the same index at every point."""
    env = Env(dut, 40000)
    rng = random.Random(15)
    seeds = (0x01234567, 0x89ABCDEF)
    await env.start(seeds)
    await env.wait_init()
    model = KeyTables(seeds)
    moved = []
    for n in range(8):
        value = rng.getrandbits(64)
        space = rng.getrandbits(8)
        moved.append((value, space, 500 + n))
        await env.place(model, 0, value, space, 500 + n, n % WAYS)

    # Lookups of every moved key run in every other cycle while the host moves them
    done = False
    results = []

    async def lookups():
        while not done:
            stream = [(i, v, s, 0) for i, (v, s, _) in enumerate(moved)]
            env.results = []
            await env.keys(stream, gap=2)
            results.extend(env.results)

    task = cocotb.start_soon(lookups())
    for n, (value, space, index) in enumerate(moved):
        way_old = n % WAYS
        way_new = (n + 1) % WAYS
        await env.place(model, 1, value, space, index, way_new)
        for _ in range(rng.randrange(1, 24)):
            await RisingEdge(dut.clk)
        b = bucket(0, seeds[0], value | (space << 64))
        model.write(0, b * WAYS + way_old, 0)
        await env.host(TBL_KEY0, b * WAYS + way_old, 1, 0)
        for _ in range(rng.randrange(1, 24)):
            await RisingEdge(dut.clk)
    done = True
    await task
    assert len(results) > 8 * len(moved)
    for msg, hit, index, _ in results:
        assert hit == 1 and index == moved[msg][2], "moved key %d gave %s" % (msg, (hit, index))
    # Now only table 1 holds them
    stream = [(i, v, s, 0) for i, (v, s, _) in enumerate(moved)]
    await env.check_lookups(model, stream)


@cocotb.test()
async def host_waits_for_keys(dut):
    """Keys in every cycle hold off host commands, which finish once the keys stop."""
    env = Env(dut, 20000)
    rng = random.Random(16)
    await env.start()
    await env.wait_init()
    model = KeyTables((0, 0))
    value = rng.getrandbits(64)
    stream = [(i & 15, value, 3, 0) for i in range(40)]
    drive = cocotb.start_soon(env.check_lookups(model, stream, gap=1))
    await RisingEdge(dut.clk)
    b = bucket(0, 0, value | (3 << 64))
    _, waited = await env.host(TBL_KEY0, b * WAYS, 1, key_entry(value, 3, 12))
    assert waited >= 38, "host write took the port from a key (waited %d)" % waited
    await drive
    model.write(0, b * WAYS, key_entry(value, 3, 12))
    await env.check_lookups(model, [(0, value, 3, 0)])
