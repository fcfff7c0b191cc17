"""Unit testbench of amb_rg_state."""

import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1
POS_MAX = (1 << 47) - 1
POS_MIN = -(1 << 47)
ROWS = 4096

TBL_LIMIT, TBL_EXPOSURE, TBL_RELEASE, TBL_FILL = 2, 5, 6, 7

# Cycles after the record (E)
JOIN_AT = 1
READ_AT = 2
RECORD_AT = 5

# A host command waits at most the rest of a frame and its gap
HOST_WAIT_MAX = 100

LIMIT_FIELDS = [("enable", 0, 1), ("ref_valid", 1, 1), ("max_qty", 32, 32), ("ref_price", 64, 64),
                ("buy_band", 128, 64), ("sell_band", 192, 64), ("max_notional", 256, 64),
                ("max_open_buy", 320, 48), ("max_open_sell", 368, 48), ("max_long", 416, 48),
                ("max_short", 464, 48)]


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def limit_entry(fields):
    word = 0
    for name, lsb, width in LIMIT_FIELDS:
        word |= (fields[name] & ((1 << width) - 1)) << lsb
    return word


def limit_fields(version, rng=None):
    """A limit record whose every field is derived from one version number."""
    v = version
    return dict(enable=v & 1, ref_valid=(v >> 1) & 1, max_qty=(v * 0x9E3779B1) & 0xFFFFFFFF,
                ref_price=(v * 0x0123456789ABCDEF) & MASK64, buy_band=(v * 0x1111) & MASK64,
                sell_band=(v * 0x2222) & MASK64, max_notional=(v << 40 | v) & MASK64,
                max_open_buy=(v * 3) & MASK48, max_open_sell=(v * 5) & MASK48,
                max_long=(v * 7) & MASK48, max_short=(v * 11) & MASK48)


def exposure_entry(ob, os_, pos):
    return (ob & MASK48) | ((os_ & MASK48) << 64) | ((pos & MASK48) << 128)


def command_entry(sell, qty):
    return (sell & 1) | ((qty & 0xFFFFFFFF) << 32)


class Record:
    def __init__(self, e, frame, index, qty, buy=1, hit=1, side_ok=1, abandon=0, lk_early=0,
                 desc_ok=1):
        self.e = e
        self.desc_ok = desc_ok
        self.frame = frame
        self.index = index
        self.qty = qty
        self.buy = buy
        self.hit = hit
        self.side_ok = side_ok
        self.abandon = abandon
        self.lk_early = lk_early
        self.msg = 0

    @property
    def charge(self):
        return bool(not self.abandon and self.desc_ok and self.hit and self.side_ok and self.qty)

    @property
    def read_cycle(self):
        return self.e + READ_AT


class Frame:
    def __init__(self, number, records, verdict, commit):
        self.number = number
        self.records = records
        self.verdict = verdict
        self.commit = commit


class Command:
    def __init__(self, start, table, write, index, data):
        self.start = start
        self.table = table
        self.write = write
        self.index = index
        self.data = data
        self.req = None
        self.ack = None
        self.rdata = None


def apply_command(row, cmd):
    """One host exposure command on [open_buy, open_sell, position]; returns underflow."""
    if cmd.table == TBL_EXPOSURE:
        if cmd.write:
            row[0] = cmd.data & MASK48
            row[1] = (cmd.data >> 64) & MASK48
            row[2] = to_signed(cmd.data >> 128, 48)
        return False
    sell = cmd.data & 1
    qty = (cmd.data >> 32) & 0xFFFFFFFF
    side = 1 if sell else 0
    under = row[side] < qty
    row[side] = max(0, row[side] - qty)
    if cmd.table == TBL_FILL:
        row[2] = max(POS_MIN, min(POS_MAX, row[2] + (-qty if sell else qty)))
    return under


class Model:
    """Exposure and limits by the ordering rules of the specification."""

    def __init__(self, frames, commands):
        self.frames = frames
        self.commands = commands

    def ordered(self, index, commits_before=None, include=None):
        """Commits and exposure commands on one instrument, in the order they apply."""
        ops = []
        for frame in self.frames:
            if frame.commit and (commits_before is None or frame.verdict < commits_before):
                charges = [r for r in frame.records if r.charge and r.index == index]
                ops.append(((frame.verdict, 0), "commit", charges))
        for cmd in self.commands:
            if cmd.table in (TBL_EXPOSURE, TBL_RELEASE, TBL_FILL) and cmd.index == index:
                if include is None or cmd in include:
                    ops.append(((cmd.req, 1), "host", cmd))
        ops.sort(key=lambda op: op[0])
        return ops

    @staticmethod
    def run(ops, stop=None):
        row = [0, 0, 0]
        underflows = 0
        for key, kind, item in ops:
            if stop is not None and key >= stop:
                break
            if kind == "commit":
                for r in item:
                    side = 0 if r.buy else 1
                    row[side] = min(MASK48, row[side] + r.qty)
            elif item.table != TBL_EXPOSURE or item.write:
                underflows += apply_command(row, item)
        return row, underflows

    def views(self, index, read):
        """Every (open_buy, open_sell, position) that a check reading in cycle `read` may see."""
        sure = []
        either = []
        for cmd in self.commands:
            if cmd.table not in (TBL_EXPOSURE, TBL_RELEASE, TBL_FILL) or cmd.index != index:
                continue
            if cmd.ack + 1 <= read:
                sure.append(cmd)
            elif cmd.req - 1 < read:
                either.append(cmd)
        pending = [0, 0]
        for frame in self.frames:
            if frame.verdict >= read:
                for r in frame.records:
                    if r.charge and r.index == index and r.read_cycle < read:
                        pending[0 if r.buy else 1] += r.qty
        out = set()
        for n in range(len(either) + 1):
            for extra in itertools.combinations(either, n):
                row, _ = self.run(self.ordered(index, commits_before=read, include=sure + list(extra)))
                out.add((row[0] + pending[0], row[1] + pending[1], row[2] & MASK48))
        return out

    def limits(self, index, read):
        """Every limit entry a check reading in cycle `read` may see."""
        current = [0]
        either = []
        for cmd in self.commands:
            if cmd.table != TBL_LIMIT or not cmd.write or cmd.index != index:
                continue
            if cmd.ack + 1 <= read:
                current = [cmd.data]
            elif cmd.req - 1 < read:
                either.append(cmd.data)
        return set(current + either)

    def final(self, index):
        return self.run(self.ordered(index))

    def read_back(self, cmd):
        row, _ = self.run(self.ordered(cmd.index), stop=(cmd.req, 1))
        return row

    def underflows(self):
        total = 0
        for index in {c.index for c in self.commands}:
            total += self.final(index)[1]
        return total


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.frames = []
        self.commands = []
        self.records = {}
        self.lookups = {}
        self.commits = {}
        self.seen = {}
        self.underflow_pulses = 0
        self.init_cycles = None

    async def start(self, wait_init=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
        await self.reset(wait_init)

    async def reset(self, wait_init=True):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("lk_valid", "rx_rec_valid", "rv_commit_valid", "rr_rs_req"):
            getattr(dut, name).value = 0
        dut.rx_rec_desc_ok.value = 1
        dut.rr_tbl_we.value = 0
        dut.rr_tbl_table.value = 0
        dut.rr_tbl_index.value = 0
        dut.rr_tbl_wdata.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        if wait_init:
            cycles = 0
            while True:
                await RisingEdge(dut.clk)
                await ReadOnly()
                cycles += 1
                if int(dut.rs_init_done.value):
                    break
                assert cycles <= ROWS + 2, "initialization did not end"
            self.init_cycles = cycles
            await FallingEdge(dut.clk)

    def add_frame(self, records, verdict, commit):
        number = len(self.frames)
        for r in records:
            r.frame = number
        frame = Frame(number, records, verdict, commit)
        self.frames.append(frame)
        return frame

    def add_command(self, start, table, write, index, data=0):
        cmd = Command(start, table, write, index, data)
        self.commands.append(cmd)
        return cmd

    def _schedule(self):
        msg = 0
        records = sorted((r for f in self.frames for r in f.records), key=lambda r: r.e)
        last_lk = -10
        for r in records:
            assert r.e not in self.records, "two records in cycle %d" % r.e
            r.msg = msg & 15
            msg += 1
            self.records[r.e] = r
            lk = max(r.e + JOIN_AT - r.lk_early, last_lk + 1)
            assert lk <= r.e + JOIN_AT
            self.lookups[lk] = r
            last_lk = lk
        last_v = -1
        for f in self.frames:
            assert f.verdict > last_v, "verdicts in frame order"
            assert all(f.verdict >= r.e + 9 for r in f.records)
            last_v = f.verdict
            self.commits[f.verdict] = f

    async def run(self, cycles):
        dut = self.dut
        self._schedule()
        end = max([cycles] + [f.verdict + 60 for f in self.frames] + [r.e + 20 for r in self.records.values()])
        waiting = sorted(self.commands, key=lambda c: c.start)
        active = None
        drop_after = None
        free_at = 0
        c = -1
        while True:
            c += 1
            if c >= end and active is None and not waiting:
                break
            assert c < end + 5000, "host commands still waiting at cycle %d" % c
            # Stimulus for cycle c
            rec = self.records.get(c)
            dut.rx_rec_valid.value = 1 if rec else 0
            if rec:
                dut.rx_rec_msg.value = rec.msg
                dut.rx_rec_frame.value = rec.frame & 3
                dut.rx_rec_abandon.value = rec.abandon
                dut.rx_rec_desc_ok.value = rec.desc_ok
                dut.rx_rec_side_ok.value = rec.side_ok
                dut.rx_rec_buy.value = rec.buy
                dut.rx_rec_qty.value = rec.qty
            rec = self.lookups.get(c)
            dut.lk_valid.value = 1 if rec else 0
            if rec:
                dut.lk_msg.value = rec.msg
                dut.lk_hit.value = rec.hit
                dut.lk_index.value = rec.index if rec.hit else 0
            frame = self.commits.get(c)
            dut.rv_commit_valid.value = 1 if frame else 0
            if frame:
                dut.rv_commit_pass.value = int(frame.commit)
                dut.rv_commit_frame.value = frame.number & 3
            # The request stays up through the ack cycle, and the next command is written
            # into the registers no earlier than the cycle after
            if active is not None and drop_after is not None and c > drop_after:
                active = None
                drop_after = None
                free_at = c + 1
            if active is None and waiting and waiting[0].start <= c and c >= free_at:
                active = waiting.pop(0)
                active.req = c
                dut.rr_tbl_we.value = int(active.write)
                dut.rr_tbl_table.value = active.table
                dut.rr_tbl_index.value = active.index
                dut.rr_tbl_wdata.value = active.data
            dut.rr_rs_req.value = 1 if active is not None else 0

            await RisingEdge(dut.clk)
            await ReadOnly()
            now = c + 1
            if int(dut.rs_valid.value):
                self.seen[now] = self._sample()
            if int(dut.rs_ev_release_underflow.value):
                self.underflow_pulses += 1
            if int(dut.rs_tbl_ack.value):
                assert active is not None and active.ack is None, "ack without a request at %d" % now
                active.ack = now
                active.rdata = int(dut.rs_tbl_rdata.value)
                drop_after = now
            await FallingEdge(dut.clk)

    def _sample(self):
        dut = self.dut
        out = dict(msg=int(dut.rs_msg.value), hit=int(dut.rs_hit.value), index=int(dut.rs_index.value),
                   open_buy=int(dut.rs_open_buy.value), open_sell=int(dut.rs_open_sell.value),
                   position=int(dut.rs_position.value))
        fields = {}
        for name, _, _ in LIMIT_FIELDS:
            fields[name] = int(getattr(dut, "rs_lim_" + name).value)
        out["limit"] = limit_entry(fields)
        return out

    def check(self, expect_wait=True):
        """Compare every state record, host answer and the final exposure with the model."""
        model = Model(self.frames, self.commands)
        for e, rec in sorted(self.records.items()):
            at = e + RECORD_AT
            assert at in self.seen, "no state record for the record of cycle %d" % e
            got = self.seen.pop(at)
            assert got["msg"] == rec.msg and got["hit"] == rec.hit, "cycle %d: %s" % (at, got)
            if not rec.hit:
                assert got["index"] == 0 and got["limit"] == 0 and got["open_buy"] == 0
                assert got["open_sell"] == 0 and got["position"] == 0
                continue
            assert got["index"] == rec.index
            read = rec.read_cycle
            views = model.views(rec.index, read)
            view = (got["open_buy"], got["open_sell"], got["position"])
            assert view in views, "record of cycle %d on %d: got %s, want one of %s" % (
                e, rec.index, view, sorted(views))
            limits = model.limits(rec.index, read)
            assert got["limit"] in limits, "record of cycle %d: limit %x not in %s" % (
                e, got["limit"], [hex(v) for v in limits])
        assert not self.seen, "state records without a message: %s" % sorted(self.seen)
        for cmd in self.commands:
            assert cmd.ack is not None, "command at %d never acknowledged" % cmd.start
            if expect_wait:
                assert cmd.ack - cmd.req <= HOST_WAIT_MAX, "command waited %d cycles" % (cmd.ack - cmd.req)
            if cmd.table == TBL_EXPOSURE and not cmd.write:
                row = model.read_back(cmd)
                assert cmd.rdata == exposure_entry(*row), "exposure read of %d at %d: %x, want %s" % (
                    cmd.index, cmd.req, cmd.rdata, row)
            if cmd.table == TBL_LIMIT and not cmd.write:
                want = 0
                for other in self.commands:
                    if other.table == TBL_LIMIT and other.write and other.index == cmd.index \
                            and other.ack is not None and other.ack < cmd.req:
                        want = other.data
                assert cmd.rdata == want, "limit read of %d: %x, want %x" % (cmd.index, cmd.rdata, want)
        assert self.underflow_pulses == model.underflows(), "underflow events %d, want %d" % (
            self.underflow_pulses, model.underflows())
        return model


async def read_final(bench, model_indices, start):
    """Read back every instrument's exposure at the end, after every frame."""
    cmds = []
    for index in model_indices:
        cmds.append(bench.add_command(start, TBL_EXPOSURE, 0, index))
    return cmds


def check_final(bench, cmds):
    model = Model(bench.frames, bench.commands)
    for cmd in cmds:
        row, _ = model.final(cmd.index)
        assert cmd.rdata == exposure_entry(*row), "final exposure of %d: %x, want %s" % (
            cmd.index, cmd.rdata, row)


@cocotb.test()
async def init_sweep(dut):
    """The sweep takes 4,096 cycles, clears rows left before a reset, and holds host commands."""
    bench = Bench(dut)
    await bench.start()
    assert bench.init_cycles == ROWS, "initialization took %d cycles" % bench.init_cycles
    for index in (0, 1, 2047, 2048, 4095):
        bench.add_command(0, TBL_LIMIT, 1, index, limit_entry(limit_fields(index + 3)))
        bench.add_command(0, TBL_EXPOSURE, 1, index, exposure_entry(index + 1, 5, -7))
    await bench.run(40)
    bench.check()

    # Reset again: a command raised during the sweep runs once it ends
    await bench.reset(wait_init=False)
    dut.rr_tbl_we.value = 0
    dut.rr_tbl_table.value = TBL_LIMIT
    dut.rr_tbl_index.value = 4095
    dut.rr_rs_req.value = 1
    cycles = 0
    done_at = None
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycles += 1
        if int(dut.rs_init_done.value) and done_at is None:
            done_at = cycles
        if int(dut.rs_tbl_ack.value):
            assert done_at is not None, "command ran during initialization"
            assert int(dut.rs_tbl_rdata.value) == 0, "limit row 4095 not cleared"
            break
        assert cycles < ROWS + 20
    assert done_at == ROWS
    # The request stays up through the ack cycle
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rr_rs_req.value = 0
    for _ in range(2):
        await FallingEdge(dut.clk)
    bench2 = Bench(dut)
    for index in (0, 1, 2047, 2048, 4095):
        bench2.add_command(0, TBL_LIMIT, 0, index)
        bench2.add_command(0, TBL_EXPOSURE, 0, index)
    await bench2.run(40)
    bench2.check()


@cocotb.test()
async def limits_whole(dut):
    """Limit writes racing checks on the same instrument: each check sees one whole record."""
    bench = Bench(dut)
    await bench.start()
    records = []
    version = 1
    cycle = 10
    for n in range(40):
        bench.add_command(cycle + n * 7, TBL_LIMIT, 1, 9, limit_entry(limit_fields(version)))
        version += 1
    e = 8
    while e < 10 + 40 * 7:
        records.append(Record(e, 0, 9, 0))
        e += 3
    # No charges (quantity 0), so one frame can hold them all
    bench.add_frame(records, e + 10, True)
    bench.add_command(e + 20, TBL_LIMIT, 0, 9)
    for index in (0, 4095, 100):
        bench.add_command(e + 30, TBL_LIMIT, 1, index, limit_entry(limit_fields(index * 17 + 5)))
        bench.add_command(e + 30, TBL_LIMIT, 0, index)
    await bench.run(e + 100)
    bench.check()


@cocotb.test()
async def exposure_commands(dut):
    """Write, read, release and fill, with the underflow floor and both saturation ends."""
    bench = Bench(dut)
    await bench.start()
    cmds = [
        (TBL_EXPOSURE, 1, 3, exposure_entry(1000, 2000, 0)),
        (TBL_EXPOSURE, 0, 3, 0),
        (TBL_RELEASE, 1, 3, command_entry(0, 999)),
        (TBL_RELEASE, 1, 3, command_entry(0, 1)),
        (TBL_RELEASE, 1, 3, command_entry(0, 1)),
        (TBL_RELEASE, 1, 3, command_entry(1, 2500)),
        (TBL_EXPOSURE, 0, 3, 0),
        (TBL_EXPOSURE, 1, 4, exposure_entry(10, 10, POS_MAX - 5)),
        (TBL_FILL, 1, 4, command_entry(0, 5)),
        (TBL_FILL, 1, 4, command_entry(0, 1)),
        (TBL_FILL, 1, 4, command_entry(0, 0xFFFFFFFF)),
        (TBL_EXPOSURE, 0, 4, 0),
        (TBL_EXPOSURE, 1, 5, exposure_entry(0, 0, POS_MIN + 5)),
        (TBL_FILL, 1, 5, command_entry(1, 5)),
        (TBL_FILL, 1, 5, command_entry(1, 1)),
        (TBL_FILL, 1, 5, command_entry(1, 7)),
        (TBL_EXPOSURE, 0, 5, 0),
        (TBL_EXPOSURE, 1, 6, exposure_entry(MASK48, MASK48, -1)),
        (TBL_FILL, 1, 6, command_entry(0, 0xFFFFFFFF)),
        (TBL_EXPOSURE, 0, 6, 0),
        (TBL_EXPOSURE, 1, 7, exposure_entry(MASK48 - 50, MASK48 - 50, 0)),
        (TBL_RELEASE, 1, 4095, command_entry(0, 0)),
        (TBL_EXPOSURE, 0, 4095, 0),
    ]
    for table, write, index, data in cmds:
        bench.add_command(5, table, write, index, data)
    # Commits on a nearly full record saturate at 2^48 - 1
    recs = [Record(200 + 2 * n, 0, 7, 30, buy=n & 1) for n in range(4)]
    bench.add_frame(recs, 220, True)
    bench.add_command(300, TBL_EXPOSURE, 0, 7)
    await bench.run(340)
    model = bench.check()
    # Releases of 1 and 2500 and fills of 0xFFFFFFFF, 5, 1 and 7 all reach the floor
    assert model.underflows() == 6


@cocotb.test()
async def rg1_handoff(dut):
    """A check meets an earlier frame's commit on its instrument at every relative cycle."""
    bench = Bench(dut)
    await bench.start()
    cycle = 10
    index = 20
    final = []
    for charges in (1, 8):
        for commit in (True, False):
            for offset in range(-6, 41):
                # Frame 1: `charges` buys on one instrument, verdict at v
                first = [Record(cycle + 2 * n, 0, index, 10 + n) for n in range(charges)]
                v = first[-1].e + 9
                bench.add_frame(first, v, commit)
                # Frame 2: reads that instrument in v + offset, then its own second charge
                e = v + offset - READ_AT
                e = max(e, first[-1].e + 1)
                second = [Record(e, 0, index, 7), Record(e + 1, 0, index, 5, buy=0),
                          Record(e + 2, 0, index, 3)]
                bench.add_frame(second, max(v + 1, e + 11), True)
                final.append(index)
                index += 1
                cycle = max(v + 1, e + 11) + 4
    cmds = await read_final(bench, final, cycle + 40)
    await bench.run(cycle + 200)
    bench.check()
    check_final(bench, cmds)


@cocotb.test()
async def discard_window(dut):
    """A discarded charge counts for reads up to its verdict cycle and no later."""
    bench = Bench(dut)
    await bench.start()
    cycle = 10
    for offset in range(-4, 6):
        first = [Record(cycle, 0, 30, 100), Record(cycle + 1, 0, 30, 40, buy=0)]
        v = cycle + 15
        bench.add_frame(first, v, False)
        e = v + offset - READ_AT
        bench.add_frame([Record(e, 0, 30, 0), Record(e + 1, 0, 31, 1, hit=0)], max(v + 1, e + 10), False)
        cycle = max(v + 1, e + 10) + 3
    await bench.run(cycle + 50)
    bench.check()


@cocotb.test()
async def host_races(dut):
    """Release, fill, write and read meet charges and commits at every relative cycle."""
    bench = Bench(dut)
    await bench.start()
    cycle = 10
    final = []
    index = 40
    kinds = [(TBL_RELEASE, 1, command_entry(0, 60)), (TBL_FILL, 1, command_entry(0, 130)),
             (TBL_FILL, 1, command_entry(1, 5)), (TBL_EXPOSURE, 1, exposure_entry(7, 9, 11)),
             (TBL_EXPOSURE, 0, 0)]
    for table, write, data in kinds:
        for offset in range(-3, 16):
            recs = [Record(cycle + 3 * n, 0, index, 50 + n) for n in range(3)]
            v = recs[-1].e + 9
            bench.add_frame(recs, v, True)
            bench.add_command(v + offset, table, write, index, data)
            # A later frame checks the instrument around the command
            later = [Record(v + offset + k, 0, index, 1 + k) for k in (-1, 1, 3, 6)
                     if v + offset + k > recs[-1].e]
            if later:
                bench.add_frame(later, max(v + 1, later[-1].e + 9), bool(offset & 1))
                cycle = max(v + 1, later[-1].e + 9) + 2
            else:
                cycle = v + 2
            cycle = max(cycle, v + offset + 30)
            final.append(index)
            index += 1
    cmds = await read_final(bench, final, cycle + 40)
    await bench.run(cycle + 300)
    bench.check()
    check_final(bench, cmds)


@cocotb.test()
async def lookup_queue(dut):
    """Lookup results that lead their records by up to two and misses with no charge."""
    bench = Bench(dut)
    await bench.start()
    cycle = 10
    recs = []
    for n in range(8):
        recs.append(Record(cycle + n, 0, 50 + (n % 3), 10 + n, lk_early=1 if n % 2 else 0,
                           hit=int(n != 5), side_ok=int(n != 6), abandon=int(n == 7)))
    bench.add_frame(recs, cycle + 20, True)
    recs = [Record(cycle + 30, 0, 50, 4, lk_early=2), Record(cycle + 31, 0, 51, 4, lk_early=2),
            Record(cycle + 33, 0, 52, 0, lk_early=1)]
    bench.add_frame(recs, cycle + 45, True)
    cmds = await read_final(bench, (50, 51, 52), cycle + 80)
    await bench.run(cycle + 140)
    bench.check()
    check_final(bench, cmds)


@cocotb.test()
async def desc_no_charge(dut):
    """A NEW whose descriptor lacks its instrument field still looks up key zero, which is in
    the key table, but makes no charge, pending or committed."""
    bench = Bench(dut)
    await bench.start()
    cycle = 10
    recs = [Record(cycle, 0, 70, 100, desc_ok=0), Record(cycle + 2, 0, 71, 5)]
    bench.add_frame(recs, cycle + 20, True)
    # Reads of the instrument while the frame waits for its verdict and after its commit
    later = [Record(cycle + 4, 0, 70, 0), Record(cycle + 30, 0, 70, 0)]
    bench.add_frame(later, cycle + 45, False)
    cmds = await read_final(bench, (70, 71), cycle + 80)
    await bench.run(cycle + 140)
    for r in later:
        got = bench.seen[r.e + RECORD_AT]
        assert got["open_buy"] == 0, "read of cycle %d saw open buy %d" % (r.e, got["open_buy"])
    bench.check()
    check_final(bench, cmds)
    assert cmds[0].rdata == exposure_entry(0, 0, 0), "descriptor failure charged %x" % cmds[0].rdata
    assert cmds[1].rdata == exposure_entry(5, 0, 0)


@cocotb.test()
async def random_mix(dut):
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.start()
    instruments = [60, 61, 62, 63, 4095]
    cycle = 10
    last_v = 0
    verdicts = []
    for n in range(120):
        count = rng.randrange(1, 9)
        recs = []
        e = cycle
        for k in range(count):
            recs.append(Record(e, 0, rng.choice(instruments), rng.choice((0, 1, 5, 100, 0xFFFFFFFF)),
                               buy=rng.getrandbits(1), hit=int(rng.random() > 0.1),
                               side_ok=int(rng.random() > 0.05), abandon=int(rng.random() < 0.03),
                               lk_early=rng.choice((0, 0, 1))))
            e += rng.choice((1, 2, 2, 3))
        v = max(last_v + 1, recs[-1].e + 9 + rng.choice((0, 0, 1, 4)))
        bench.add_frame(recs, v, rng.random() < 0.7)
        last_v = v
        verdicts.append(v)
        # Keep at most three frames between read and commit
        gap = rng.choice((1, 5, 12, 20))
        cycle = e + gap
        while len(verdicts) >= 3 and verdicts[-3] + 2 > cycle:
            cycle += 1
        if rng.random() < 0.25:
            table = rng.choice((TBL_RELEASE, TBL_FILL, TBL_EXPOSURE, TBL_EXPOSURE, TBL_LIMIT))
            write = 1 if table in (TBL_RELEASE, TBL_FILL) else rng.getrandbits(1)
            qty = rng.choice((1, 50, 500, 0xFFFFFFFF))
            if table in (TBL_RELEASE, TBL_FILL):
                data = command_entry(rng.getrandbits(1), qty)
            elif table == TBL_EXPOSURE:
                data = exposure_entry(rng.randrange(1000), rng.randrange(1000),
                                      rng.randrange(-1000, 1000))
            else:
                data = limit_entry(limit_fields(rng.getrandbits(20)))
            bench.add_command(cycle - rng.randrange(0, 20), table, write, rng.choice(instruments), data)
    cmds = await read_final(bench, instruments, cycle + 100)
    await bench.run(cycle + 400)
    bench.check()
    check_final(bench, cmds)
