"""Unit test of amb_rg_regs against the register, counter, log and table rules of the gate."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

MASK32 = 0xFFFF_FFFF
DELAY = 14

# Registers
ID, VERSION, CTRL, STATUS, KILL_CLEAR = 0x000, 0x004, 0x008, 0x00C, 0x010
MAX_FRAME, DEFAULT_ACTION, IRQ_MASK, HASH_SEED0, HASH_SEED1 = 0x014, 0x018, 0x01C, 0x020, 0x024
CYCLE_LO, CYCLE_HI, DELAY_REG = 0x028, 0x02C, 0x030
TBL_CMD, TBL_INDEX, TBL_STATUS = 0x040, 0x044, 0x048
LOG_STATUS, LOG_POP, LOG_HEAD0, LOG_HEAD1, LOG_SEQ, LOG_TS_LO, LOG_TS_HI = (
    0x050, 0x054, 0x058, 0x05C, 0x060, 0x064, 0x068)
TBL_DATA0 = 0x080
CNT_BASE = 0x100
CNT_N = 51

RESET_VALUES = {ID: 0x414D5247, VERSION: 0x00000009, CTRL: 0, STATUS: 1, KILL_CLEAR: 0,
                MAX_FRAME: 1522, DEFAULT_ACTION: 0, IRQ_MASK: 0, HASH_SEED0: 0, HASH_SEED1: 0,
                CYCLE_HI: 0, DELAY_REG: DELAY, TBL_CMD: 0, TBL_INDEX: 0, TBL_STATUS: 0,
                LOG_STATUS: 0, LOG_POP: 0, LOG_HEAD0: 0, LOG_HEAD1: 0, LOG_SEQ: 0,
                LOG_TS_LO: 0, LOG_TS_HI: 0}
READ_ONLY = {ID, VERSION, STATUS, CYCLE_LO, CYCLE_HI, DELAY_REG, TBL_STATUS, LOG_STATUS,
             LOG_HEAD0, LOG_HEAD1, LOG_SEQ, LOG_TS_LO, LOG_TS_HI}
# Writable bits of each read-write register
RW_MASKS = {CTRL: 0x1, MAX_FRAME: 0x3FFF, DEFAULT_ACTION: 0x1, IRQ_MASK: 0x1,
            HASH_SEED0: MASK32, HASH_SEED1: MASK32, TBL_CMD: 0x10F, TBL_INDEX: 0x1FFF}
# The gate supports frames of up to 2,048 bytes
MAX_FRAME_TOP = 2048


def stored(addr, value):
    """The value a read-write register holds after a write of value."""
    value &= RW_MASKS[addr]
    if addr == MAX_FRAME:
        value = min(value, MAX_FRAME_TOP)
    return value

# Tables: name, entries, entry width in bits, owning units, write-only
SESSION, DESC, LIMIT, KEY0, KEY1, EXPOSURE, RELEASE, FILL, TCP_SEQ = range(9)
TABLES = {
    SESSION: (32, 208, "rp"), DESC: (512, 96, "rx"), LIMIT: (4096, 512, "rs"),
    KEY0: (4096, 128, "lk"), KEY1: (4096, 128, "lk"), EXPOSURE: (4096, 192, "rs"),
    RELEASE: (4096, None, "rs"), FILL: (4096, None, "rs"), TCP_SEQ: (32, 64, "rv"),
}
UNITS = {"lk": ("rr_lk_req", "lk_ta_ack", "lk_ta_rdata"),
         "rp": ("rr_rp_req", "rp_tbl_ack", "rp_tbl_rdata"),
         "rx": ("rr_rx_req", "rx_tbl_ack", "rx_tbl_rdata"),
         "rs": ("rr_rs_req", "rs_tbl_ack", "rs_tbl_rdata"),
         "rc": ("rr_rc_req", "rc_tbl_ack", None),
         "rv": ("rr_rv_req", "rv_tbl_ack", "rv_tbl_rdata")}
SESSION_TCP, SESSION_ANY_SRC_PORT = 65, 66

EVENTS_1 = ["rxm_ev_frame", "rxm_ev_ok", "rxm_ev_preamble_err", "rxm_ev_abort", "rxm_ev_runt",
            "rxm_ev_oversize", "rxm_ev_fcs_err", "rxm_ev_init_drop"]
EVENT_INDEX = {name: i for i, name in enumerate(EVENTS_1)}
EVENT_INDEX.update(rv_ev_passed=8, rv_ev_default_pass=10, rv_ev_arp=11, rv_ev_retrans=12,
                   rd_ev_poisoned=13, rd_ev_late=14, rs_ev_release_underflow=15,
                   rc_ev_check_pass=23, rc_ev_check_fail=24)
EVENTS_2 = {"rx_ev_msg_new": 17, "rx_ev_msg_replace": 18, "rx_ev_msg_cancel": 19,
            "rx_ev_msg_pass": 20, "rx_ev_msg_block": 21, "rx_ev_msg_unknown": 22}
CNT_REJECTED, CNT_LOG_OVERFLOW, CNT_REJ_BASE = 9, 16, 25

REJ_FIELDS = {"rej_reason": 5, "rej_class": 3, "rej_msg_index": 9, "rej_msg_valid": 1,
              "rej_session": 5, "rej_session_valid": 1, "rej_instr": 12, "rej_instr_valid": 1,
              "rej_tcp": 1, "rej_seq": 32, "rej_ts": 64}

SAMPLED = ["pready", "pslverr", "prdata", "irq", "rr_kill_active", "rr_init_done",
           "rr_tbl_we", "rr_tbl_table", "rr_tbl_index", "rr_max_frame", "rr_default_pass",
           "rr_hash_seed0", "rr_hash_seed1"] + [u[0] for u in UNITS.values()]


def inputs_idle():
    values = {"psel": 0, "penable": 0, "pwrite": 0, "paddr": 0, "pwdata": 0, "kill_sync": 0,
              "lk_init_done": 1, "rx_init_done": 1, "rs_init_done": 1, "rej_valid": 0}
    for name in EVENTS_1 + list(EVENT_INDEX) + list(EVENTS_2):
        values[name] = 0
    for _, ack, rdata in UNITS.values():
        values[ack] = 0
        if rdata:
            values[rdata] = 0
    for name in REJ_FIELDS:
        values[name] = 0
    return values


class Bench:
    """Sets inputs after every rising edge and samples outputs in ReadOnly of that cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.release = 0
        self.levels = inputs_idle()
        self.levels["rst_n"] = 0
        self.pulses = {}
        self.monitors = []
        self.snap = {}
        self.unit_delay = {name: (1, 4) for name in UNITS}
        self.unit_wait = {}
        self.unit_seen = []
        self.monitors.append(Bench.units)

    def now(self, cycle=None):
        """Cycle counter value in a cycle, counted from the first cycle out of reset."""
        return (self.cycle if cycle is None else cycle) - self.release

    def pulse(self, name, value=1):
        self.pulses[name] = value

    async def cyc(self, count=1):
        for _ in range(count):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            values = dict(self.levels)
            values.update(self.pulses)
            self.pulses = {}
            for name, value in values.items():
                getattr(self.dut, name).value = value
            self.inputs = values
            await ReadOnly()
            self.snap = {name: int(getattr(self.dut, name).value) for name in SAMPLED}
            for monitor in self.monitors:
                monitor(self)

    def units(self):
        """Each owning unit acknowledges its request once, after a delay, with read data."""
        for name, (req, ack, rdata) in UNITS.items():
            if self.inputs[ack]:
                continue
            if not self.snap[req]:
                assert name not in self.unit_wait, f"{req} dropped before its ack"
                continue
            if name not in self.unit_wait:
                low, high = self.unit_delay[name]
                self.unit_wait[name] = self.cycle + self.rng.randint(low, high)
            if self.cycle + 1 >= self.unit_wait[name]:
                del self.unit_wait[name]
                self.pulse(ack)
                data = self.rng.getrandbits(512)
                if rdata:
                    self.pulse(rdata, data)
                self.unit_seen.append(dict(
                    unit=name, cycle=self.cycle + 1, we=self.snap["rr_tbl_we"],
                    table=self.snap["rr_tbl_table"], index=self.snap["rr_tbl_index"],
                    wdata=int(self.dut.rr_tbl_wdata.value), rdata=data))

    async def apb(self, addr, write, data=0):
        """One transfer. Returns (rdata, pslverr, first access cycle, wait states)."""
        self.levels.update(psel=1, penable=0, pwrite=int(write), paddr=addr, pwdata=data)
        await self.cyc()
        self.levels["penable"] = 1
        waited = 0
        while True:
            await self.cyc()
            if waited == 0:
                first = self.cycle
            if self.snap["pready"]:
                break
            assert not self.snap["pslverr"], "pslverr without pready"
            waited += 1
            assert waited < 500, "APB transfer never completed"
        # The next transfer may start its setup in the following cycle
        self.levels.update(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0)
        return (self.snap["prdata"], self.snap["pslverr"], first, waited)

    async def write(self, addr, data, err=0):
        _, got_err, first, waited = await self.apb(addr, True, data & MASK32)
        assert waited == 0, f"write {addr:#05x} waited {waited} cycles"
        assert got_err == err, f"write {addr:#05x}: pslverr {got_err}, expected {err}"
        return first

    async def read(self, addr, err=0):
        rdata, got_err, first, waited = await self.apb(addr, False)
        assert waited == 1, f"read {addr:#05x} waited {waited} cycles, expected 1"
        assert got_err == err, f"read {addr:#05x}: pslverr {got_err}, expected {err}"
        self.last_read_cycle = first
        return rdata

    async def stage(self, value):
        for word in range(16):
            await self.write(TBL_DATA0 + 4 * word, (value >> (32 * word)) & MASK32)

    async def staged(self):
        value = 0
        for word in range(16):
            value |= await self.read(TBL_DATA0 + 4 * word) << (32 * word)
        return value

    async def wait_done(self, limit=300):
        for _ in range(limit):
            status = await self.read(TBL_STATUS)
            if not status & 1:
                return status >> 1
        raise AssertionError("table command never ended")


async def start(dut, seed=1, init_done=1):
    rng = random.Random(seed)
    dut.rst_n.value = 0
    dut.clk.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 3200, unit="ps").start())
    bench = Bench(dut, rng)
    for name in ("lk_init_done", "rx_init_done", "rs_init_done"):
        bench.levels[name] = init_done
    await bench.cyc(3)
    bench.levels["rst_n"] = 1
    await bench.cyc()
    bench.release = bench.cycle
    assert bench.snap["pready"] == 0 or bench.inputs["pwrite"] == 1
    return bench


def table_error(table, we, index, stage):
    """ERR of a command, lowest code first."""
    if table not in TABLES:
        return 1
    if index >= TABLES[table][0]:
        return 2
    if table in (RELEASE, FILL) and not we:
        return 3
    if table == SESSION and we and (stage >> SESSION_TCP) & 1 and (stage >> SESSION_ANY_SRC_PORT) & 1:
        return 4
    return 0


def owners(table, we):
    units = {TABLES[table][2]}
    if table == SESSION and we:
        units.add("rc")
    return units


@cocotb.test()
async def reset_and_map(dut):
    """Reset values, one wait state on reads, none on writes, and every unmapped address."""
    bench = await start(dut)
    for addr, value in RESET_VALUES.items():
        got = await bench.read(addr)
        assert got == value, f"{addr:#05x} reads {got:#x} after reset, expected {value:#x}"
    for word in range(16):
        assert await bench.read(TBL_DATA0 + 4 * word) == 0
    for index in range(CNT_N):
        assert await bench.read(CNT_BASE + 4 * index) == 0

    # Read-only registers refuse writes and keep their value
    for addr in sorted(READ_ONLY | {CNT_BASE, CNT_BASE + 4 * (CNT_N - 1)}):
        await bench.write(addr, MASK32, err=1)
    assert await bench.read(ID) == RESET_VALUES[ID]
    assert await bench.read(CNT_BASE) == 0

    # Unmapped addresses, reads and writes, with byte offsets ignored
    mapped = set(RESET_VALUES) | {CYCLE_LO} | {TBL_DATA0 + 4 * w for w in range(16)} | {
        CNT_BASE + 4 * n for n in range(CNT_N)}
    holes = [0x034, 0x038, 0x03C, 0x04C, 0x06C, 0x07C, 0x0C0, 0x0FC, CNT_BASE + 4 * CNT_N,
             0x1FC, 0x200, 0x1000, 0xFFFC]
    for addr in holes:
        assert addr not in mapped
        assert await bench.read(addr, err=1) == 0
        await bench.write(addr, 0x1234, err=1)
        await bench.read(addr + 2, err=1)
    assert await bench.read(MAX_FRAME + 3) == 1522


@cocotb.test()
async def rw_fields(dut):
    """Every read-write register keeps exactly its own bits, and write-only ones read 0."""
    bench = await start(dut, seed=2)
    for addr in RW_MASKS:
        if addr == TBL_CMD:
            continue
        for value in (MASK32, 0x5A5A_A5A5, 0):
            await bench.write(addr, value)
            got = await bench.read(addr)
            want = stored(addr, value)
            assert got == want, f"{addr:#05x}: wrote {value:#x}, read {got:#x}, want {want:#x}"
    await bench.write(HASH_SEED0, 0x1357_9BDF)
    await bench.write(HASH_SEED1, 0x2468_ACE0)
    await bench.write(MAX_FRAME, 1800)
    await bench.write(DEFAULT_ACTION, 1)
    await bench.cyc()
    assert bench.snap["rr_hash_seed0"] == 0x1357_9BDF
    assert bench.snap["rr_hash_seed1"] == 0x2468_ACE0
    assert bench.snap["rr_max_frame"] == 1800 and bench.snap["rr_default_pass"] == 1
    assert await bench.read(KILL_CLEAR) == 0
    # Staging words hold any value
    value = bench.rng.getrandbits(512)
    await bench.stage(value)
    assert await bench.staged() == value
    assert await bench.read(DELAY_REG) == DELAY


@cocotb.test()
async def max_frame_limit(dut):
    """MAX_FRAME stores a written length of up to 2,048 bytes and 2,048 for anything above."""
    bench = await start(dut, seed=5)
    cases = [(64, 64), (1522, 1522), (2047, 2047), (2048, 2048), (2049, 2048), (9000, 2048),
             (0x3FFF, 2048), (MASK32, 2048), (0x0001_0005, 5), (0x0001_0801, 2048), (0, 0)]
    for value, want in cases:
        await bench.write(MAX_FRAME, value)
        await bench.cyc()
        assert bench.snap["rr_max_frame"] == want, f"wrote {value:#x}: port {bench.snap['rr_max_frame']}"
        got = await bench.read(MAX_FRAME)
        assert got == want, f"wrote {value:#x}: read {got:#x}, want {want:#x}"


@cocotb.test()
async def kill(dut):
    """CTRL.KILL from the cycle after its write, the pin latch, and its clear."""
    bench = await start(dut, seed=3)
    trace = []
    bench.monitors.append(lambda b: trace.append((b.cycle, b.snap["rr_kill_active"])))
    first = await bench.write(CTRL, 1)
    await bench.cyc()
    active = dict(trace)
    assert active[first] == 0 and active[first + 1] == 1
    assert await bench.read(STATUS) == 0b0011
    first = await bench.write(CTRL, 0)
    await bench.cyc()
    active = dict(trace)
    assert active[first] == 1 and active[first + 1] == 0

    # The synchronized pin sets KILL_PIN in the next cycle
    bench.pulse("kill_sync")
    await bench.cyc()
    pin_cycle = bench.cycle
    await bench.cyc()
    active = dict(trace)
    assert active[pin_cycle] == 0 and active[pin_cycle + 1] == 1
    assert await bench.read(STATUS) == 0b0111
    await bench.write(KILL_CLEAR, 0)
    assert await bench.read(STATUS) == 0b0111
    await bench.write(KILL_CLEAR, 1)
    assert await bench.read(STATUS) == 0b0001

    # A clear while the pin is still high has no lasting effect
    bench.levels["kill_sync"] = 1
    await bench.write(KILL_CLEAR, 1)
    assert await bench.read(STATUS) == 0b0111
    bench.levels["kill_sync"] = 0
    await bench.write(KILL_CLEAR, 1)
    assert await bench.read(STATUS) == 0b0001


@cocotb.test()
async def init_done(dut):
    """INIT_DONE follows the three sweeps, and a table command waits for it."""
    bench = await start(dut, seed=4, init_done=0)
    assert await bench.read(STATUS) == 0
    await bench.write(TBL_INDEX, 5)
    await bench.write(TBL_CMD, LIMIT)
    for _ in range(20):
        await bench.cyc()
        assert bench.snap["rr_rs_req"] == 0
    assert (await bench.read(TBL_STATUS)) & 1 == 1
    bench.levels["lk_init_done"] = 1
    bench.levels["rs_init_done"] = 1
    await bench.cyc(5)
    assert bench.snap["rr_rs_req"] == 0 and bench.snap["rr_init_done"] == 0
    bench.levels["rx_init_done"] = 1
    await bench.cyc()
    assert bench.snap["rr_init_done"] == 0
    await bench.cyc()
    assert bench.snap["rr_init_done"] == 1
    assert await bench.wait_done() == 0
    assert (await bench.read(STATUS)) & 1 == 1
    assert bench.unit_seen[-1]["unit"] == "rs" and bench.unit_seen[-1]["index"] == 5


@cocotb.test()
async def cycle_counter(dut):
    """CYCLE_LO gives the counter in its first access cycle and latches the high half."""
    bench = await start(dut, seed=5)
    for _ in range(3):
        await bench.cyc(bench.rng.randint(1, 50))
        low = await bench.read(CYCLE_LO)
        first = bench.last_read_cycle
        assert low == bench.now(first) & MASK32, f"CYCLE_LO {low} in cycle {bench.now(first)}"
        assert await bench.read(CYCLE_HI) == bench.now(first) >> 32


@cocotb.test()
async def counters(dut):
    """Every counter against its events, 2-bit increments, reasons, and clear against events."""
    bench = await start(dut, seed=6)
    rng = bench.rng
    model = [0] * CNT_N
    running = {"on": False}

    def drive(b):
        if not running["on"]:
            return
        for name, index in EVENT_INDEX.items():
            if rng.random() < 0.3:
                b.pulse(name)
        for name in EVENTS_2:
            b.pulse(name, rng.randrange(4))
        if rng.random() < 0.4:
            b.pulse("rej_valid")
            b.pulse("rej_reason", rng.randint(1, 26))

    def count(b):
        for name, index in EVENT_INDEX.items():
            model[index] += b.inputs[name]
        for name, index in EVENTS_2.items():
            model[index] += b.inputs[name]
        if b.inputs["rej_valid"]:
            model[CNT_REJECTED] += 1
            model[CNT_REJ_BASE + b.inputs["rej_reason"] - 1] += 1
        if clear_at.get("cycle") == b.cycle:
            model[:] = [0] * CNT_N

    clear_at = {}
    bench.monitors += [count, drive]
    running["on"] = True
    await bench.cyc(300)
    running["on"] = False
    await bench.cyc(2)
    # The log holds 32 of the rejects, the rest overflowed
    model[CNT_LOG_OVERFLOW] = model[CNT_REJECTED] - 32
    for index in range(CNT_N):
        got = await bench.read(CNT_BASE + 4 * index)
        assert got == model[index] & MASK32, f"counter {index}: {got}, expected {model[index]}"

    # Clear while events run, the clear cycle's own events are not counted
    running["on"] = True
    await bench.cyc(20)
    bench.levels.update(psel=1, penable=0, pwrite=1, paddr=CTRL, pwdata=0b10)
    await bench.cyc()
    bench.levels["penable"] = 1
    clear_at["cycle"] = bench.cycle + 1
    await bench.cyc()
    bench.levels.update(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0)
    await bench.cyc(40)
    running["on"] = False
    await bench.cyc(2)
    model[CNT_LOG_OVERFLOW] = None
    for index in range(CNT_N):
        got = await bench.read(CNT_BASE + 4 * index)
        if model[index] is not None:
            assert got == model[index] & MASK32, f"counter {index} after clear: {got}"
    assert await bench.read(CTRL) == 0


def log_entry(rng):
    values = {name: rng.getrandbits(width) for name, width in REJ_FIELDS.items()}
    values["rej_reason"] = rng.randint(1, 26)
    for valid, fields in (("rej_msg_valid", ("rej_msg_index", "rej_class")),
                          ("rej_session_valid", ("rej_session",)),
                          ("rej_instr_valid", ("rej_instr",)), ("rej_tcp", ("rej_seq",))):
        if not values[valid]:
            for field in fields:
                values[field] = 0
    return values


def head_words(entry):
    if entry is None:
        return (0, 0, 0, 0, 0)
    head0 = (entry["rej_reason"] | entry["rej_class"] << 5 | entry["rej_msg_index"] << 8 |
             entry["rej_session"] << 17 | entry["rej_session_valid"] << 24 |
             entry["rej_msg_valid"] << 25 | entry["rej_instr_valid"] << 26 |
             entry["rej_tcp"] << 27)
    return (head0, entry["rej_instr"], entry["rej_seq"], entry["rej_ts"] & MASK32,
            entry["rej_ts"] >> 32)


async def read_head(bench):
    return tuple([await bench.read(a) for a in (LOG_HEAD0, LOG_HEAD1, LOG_SEQ, LOG_TS_LO,
                                                 LOG_TS_HI)])


@cocotb.test()
async def reject_log(dut):
    """Entries in order, pops, the empty pop, overflow, the interrupt and its mask."""
    bench = await start(dut, seed=7)
    rng = bench.rng
    irq = []
    bench.monitors.append(lambda b: irq.append((b.cycle, b.snap["irq"])))
    assert await read_head(bench) == head_words(None)
    await bench.write(LOG_POP, 0, err=1)

    # One entry into an empty log: COUNT from V + 1 and irq from V + 2
    entry = log_entry(rng)
    for name, value in entry.items():
        bench.pulse(name, value)
    bench.pulse("rej_valid")
    await bench.cyc()
    v = bench.cycle
    await bench.cyc(3)
    levels = dict(irq)
    assert levels[v] == 0 and levels[v + 1] == 0 and levels[v + 2] == 1
    assert await bench.read(LOG_STATUS) == 1
    assert await read_head(bench) == head_words(entry)
    assert (await bench.read(STATUS)) >> 3 & 1 == 1

    # The mask holds irq low, also in STATUS
    # IRQ_MASK takes effect from a + 1, so irq follows from a + 2
    first = await bench.write(IRQ_MASK, 1)
    await bench.cyc(2)
    levels = dict(irq)
    assert levels[first + 1] == 1 and levels[first + 2] == 0
    assert (await bench.read(STATUS)) >> 3 & 1 == 0
    first = await bench.write(IRQ_MASK, 0)
    await bench.cyc(2)
    levels = dict(irq)
    assert levels[first + 1] == 0 and levels[first + 2] == 1

    # Fill past full, the extra entries are dropped and counted
    log = [entry]
    for i in range(40):
        entry = log_entry(rng)
        for name, value in entry.items():
            bench.pulse(name, value)
        bench.pulse("rej_valid")
        await bench.cyc(rng.choice([1, 1, 2]))
        if len(log) < 32:
            log.append(entry)
    assert await bench.read(LOG_STATUS) == 32
    assert await bench.read(CNT_BASE + 4 * CNT_LOG_OVERFLOW) == 41 - 32

    # Pop some, with a new entry in the same cycle as one pop
    for i in range(5):
        assert await read_head(bench) == head_words(log[0])
        if i == 2:
            entry = log_entry(rng)
            bench.levels.update(psel=1, penable=0, pwrite=1, paddr=LOG_POP, pwdata=0)
            await bench.cyc()
            bench.levels["penable"] = 1
            for name, value in entry.items():
                bench.pulse(name, value)
            bench.pulse("rej_valid")
            await bench.cyc()
            assert bench.snap["pready"] == 1 and bench.snap["pslverr"] == 0
            bench.levels.update(psel=0, penable=0, pwrite=0, paddr=0)
            await bench.cyc()
            log.pop(0)
            log.append(entry)
        else:
            await bench.write(LOG_POP, rng.getrandbits(32))
            log.pop(0)
    assert await bench.read(LOG_STATUS) == len(log)

    # A new entry meeting a full log together with a pop is dropped
    while len(log) < 32:
        entry = log_entry(rng)
        for name, value in entry.items():
            bench.pulse(name, value)
        bench.pulse("rej_valid")
        await bench.cyc()
        log.append(entry)
    overflow = await bench.read(CNT_BASE + 4 * CNT_LOG_OVERFLOW)
    bench.levels.update(psel=1, penable=0, pwrite=1, paddr=LOG_POP, pwdata=0)
    await bench.cyc()
    bench.levels["penable"] = 1
    bench.pulse("rej_valid")
    bench.pulse("rej_reason", 3)
    await bench.cyc()
    bench.levels.update(psel=0, penable=0, pwrite=0, paddr=0)
    await bench.cyc()
    log.pop(0)
    assert await bench.read(LOG_STATUS) == 31
    assert await bench.read(CNT_BASE + 4 * CNT_LOG_OVERFLOW) == overflow + 1

    # Drain it
    while log:
        assert await read_head(bench) == head_words(log.pop(0))
        await bench.write(LOG_POP, 0)
    assert await read_head(bench) == head_words(None)
    assert await bench.read(LOG_STATUS) == 0
    await bench.write(LOG_POP, 0, err=1)
    await bench.cyc(2)
    assert bench.snap["irq"] == 0


@cocotb.test()
async def table_commands(dut):
    """Reads and writes of every table reach their unit once, with the staging words."""
    bench = await start(dut, seed=8)
    rng = bench.rng
    for table in list(TABLES) * 3:
        entries, width, _ = TABLES[table]
        index = rng.randrange(entries)
        we = 1 if width is None else rng.randrange(2)
        stage = rng.getrandbits(512)
        if table == SESSION:
            stage &= ~(1 << SESSION_ANY_SRC_PORT)
        await bench.stage(stage)
        await bench.write(TBL_INDEX, index)
        seen = len(bench.unit_seen)
        await bench.write(TBL_CMD, table | we << 8)
        assert await bench.wait_done() == 0
        acks = bench.unit_seen[seen:]
        assert {a["unit"] for a in acks} == owners(table, we), (table, we, acks)
        for ack in acks:
            assert (ack["we"], ack["table"], ack["index"]) == (we, table, index), ack
            if we:
                assert ack["wdata"] == stage
        staged = await bench.staged()
        if we:
            assert staged == stage, f"table {table} write changed the staging words"
        else:
            data = [a for a in acks if a["unit"] == TABLES[table][2]][0]["rdata"]
            assert staged == data & ((1 << width) - 1), f"table {table} read data"
        assert await bench.read(TBL_CMD) == table | we << 8
        assert await bench.read(TBL_INDEX) == index


@cocotb.test()
async def table_errors(dut):
    """Every ERR code, the lowest first, with no request and within two cycles."""
    bench = await start(dut, seed=9)
    rng = bench.rng
    bad_session = rng.getrandbits(512) | 1 << SESSION_TCP | 1 << SESSION_ANY_SRC_PORT
    cases = [
        (9, 0, 0, 0), (15, 1, 5000, 0),                      # no such table
        (SESSION, 0, 32, 0), (TCP_SEQ, 1, 32, 0), (DESC, 0, 512, 0),
        (LIMIT, 1, 4096, 0), (KEY1, 0, 8191, 0),             # index out of range
        (RELEASE, 0, 3, 0), (FILL, 0, 4095, 0), (FILL, 0, 4096, 0),
        (SESSION, 1, 7, bad_session), (SESSION, 1, 40, bad_session),
        (SESSION, 0, 7, bad_session),                        # a read is fine
        (SESSION, 1, 7, bad_session & ~(1 << SESSION_TCP)),  # UDP with any source port
    ]
    for table, we, index, stage in cases:
        await bench.stage(stage)
        await bench.write(TBL_INDEX, index)
        seen = len(bench.unit_seen)
        first = await bench.write(TBL_CMD, table | we << 8)
        expected = table_error(table, we, index, stage)
        if expected:
            status = await bench.read(TBL_STATUS)
            assert bench.last_read_cycle == first + 2
            assert status == expected << 1, f"{(table, we, index)}: status {status:#x}"
            await bench.cyc(10)
            assert len(bench.unit_seen) == seen, "a failed command reached a unit"
            if we:
                assert await bench.staged() == stage
        else:
            assert await bench.wait_done() == 0
            assert len(bench.unit_seen) > seen


@cocotb.test()
async def busy_refusals(dut):
    """While BUSY, staging, index and command writes are refused, and ERR reads 0."""
    bench = await start(dut, seed=10)
    bench.unit_delay = {name: (200, 220) for name in UNITS}
    await bench.write(TBL_INDEX, 4096)
    await bench.write(TBL_CMD, LIMIT)
    assert await bench.read(TBL_STATUS) == 2 << 1
    stage = bench.rng.getrandbits(512)
    await bench.stage(stage)
    await bench.write(TBL_INDEX, 3)
    first = await bench.write(TBL_CMD, SESSION | 1 << 8)
    status = await bench.read(TBL_STATUS)
    assert bench.last_read_cycle == first + 2 and status == 1, f"status {status:#x}"
    await bench.write(TBL_CMD, LIMIT, err=1)
    await bench.write(TBL_INDEX, 9, err=1)
    for word in range(16):
        await bench.write(TBL_DATA0 + 4 * word, 0, err=1)
    assert await bench.read(TBL_INDEX) == 3
    assert await bench.read(TBL_CMD) == SESSION | 1 << 8
    assert await bench.staged() == stage
    # Other registers still take writes
    await bench.write(HASH_SEED0, 0x77)
    assert await bench.wait_done() == 0
    assert [a["unit"] for a in bench.unit_seen] in (["rp", "rc"], ["rc", "rp"])
    assert all(a["wdata"] == stage and a["index"] == 3 for a in bench.unit_seen)
    await bench.write(TBL_INDEX, 9)


@cocotb.test()
async def request_gap(dut):
    """Commands written as soon as BUSY clears, against units that ack at once, raise each
    request once per command and drop it in the cycle after its ack."""
    bench = await start(dut, seed=10)
    bench.unit_delay = {name: (1, 1) for name in UNITS}
    trace = []
    bench.monitors.append(lambda b: trace.append(
        {name: (b.snap[req], b.inputs[ack]) for name, (req, ack, _) in UNITS.items()}))
    accepted = {name: 0 for name in UNITS}
    tables = [LIMIT, SESSION, FILL, LIMIT, TCP_SEQ, SESSION, KEY0, DESC, EXPOSURE, RELEASE]
    for table in tables * 2:
        tries = 0
        while True:
            _, err, _, _ = await bench.apb(TBL_CMD, True, table | 1 << 8)
            if not err:
                break
            tries += 1
            assert tries < 50, f"table {table} command refused for too long"
        for unit in owners(table, 1):
            accepted[unit] += 1
    assert await bench.wait_done() == 0
    for name in UNITS:
        levels = [cycle[name][0] for cycle in trace]
        rises = sum(1 for before, now in zip([0] + levels, levels) if now and not before)
        assert rises == accepted[name], f"{name}: {rises} requests for {accepted[name]} commands"
        for t in range(len(trace) - 1):
            req, ack = trace[t][name]
            if req and ack:
                assert not trace[t + 1][name][0], f"{name} request held after its ack"
