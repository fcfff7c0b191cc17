"""Unit test of amb_rg_verdict against the verdict rules of the gate specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

PERIOD_PS = 3200
NOW_BASE = 0x0123_4567_0000_0000
MASK32 = 0xFFFF_FFFF

# Inbound kinds
OK, PREAMBLE, INIT, ABORT, RUNT, OVERSIZE, FCS = range(7)
INBOUND_REASON = {PREAMBLE: 1, INIT: 2, OVERSIZE: 3, RUNT: 4}

# Reason codes
HEADER, IP_CSUM, TRUNCATED, DEFAULT, SYN_PAYLOAD, SEQUENCE = 5, 6, 7, 8, 9, 10
FRAMING, CAP, BLOCK_R, UNKNOWN_TYPE = 11, 12, 13, 14
KILL, DESC, NO_INSTR, RESTRICTED, SIDE, QTY, COLLAR, NOTIONAL = range(15, 23)
OPEN, POSITION, RATE, LATE = 23, 24, 25, 26

ACT_PASS, ACT_POISON, ACT_ABORT = 0, 1, 2
NEW, REPLACE, CANCEL, PASS_CLASS, BLOCK = range(5)
SESSIONS = 32


def frame(**fields):
    """A frame record with the defaults of a checked UDP frame without messages."""
    f = dict(inbound=OK, reason=0, msg_index=0, msg_valid=0, cls=0, checked_frame=1, arp=0,
             session=0, tcp=0, syn=0, rst=0, fin=0, seq=0, pl_len=0, results=[])
    f.update(fields)
    return f


def result(index, order=0, cumul=0, hit=1, instr=0, cls=NEW):
    return dict(msg_index=index, order=order, cumul=cumul, hit=hit, instr=instr, cls=cls)


class Model:
    """Verdicts, TCP sequence state and host sequence commands, from the specification."""

    def __init__(self, default_pass=0):
        self.expected = [0] * SESSIONS
        self.valid = [0] * SESSIONS
        self.default_pass = default_pass

    def tcp_class(self, f):
        if not f["tcp"]:
            return None
        s, length = f["session"], f["pl_len"]
        e, ev = self.expected[f["session"]], self.valid[f["session"]]
        if f["syn"] and length > 0:
            return "syn_payload"
        if length == 0:
            return "empty"
        if ev and f["seq"] == e:
            return "new"
        if ev and f["seq"] != e and ((e - f["seq"] - length) % (1 << 32)) < (1 << 31):
            return "retrans"
        del s
        return "bad"

    def verdict(self, f, late):
        """Outputs of one frame's verdict, and the sequence state after it."""
        tcp = self.tcp_class(f)
        retrans = tcp == "retrans"
        out = dict(action=ACT_PASS, reject=0, reason=0, msg_valid=0, msg_index=0, cls=0,
                   instr_valid=0, instr=0, commit=0, passed=0, default_pass=0, arp=0,
                   retrans=0)
        if f["inbound"] == ABORT:
            out["action"] = ACT_ABORT
            return out

        frame_reasons = []
        if f["inbound"] in INBOUND_REASON:
            frame_reasons.append(INBOUND_REASON[f["inbound"]])
        if f["reason"] and not f["msg_valid"]:
            frame_reasons.append(f["reason"])
        if not f["checked_frame"] and not f["arp"] and not self.default_pass:
            frame_reasons.append(DEFAULT)
        if tcp == "syn_payload":
            frame_reasons.append(SYN_PAYLOAD)
        if tcp == "bad":
            frame_reasons.append(SEQUENCE)

        # Every failing message, lowest index first and lowest code within a message
        fails = []
        for r in f["results"]:
            code = r["order"] or (0 if retrans else r["cumul"])
            if code:
                fails.append((r["msg_index"], code, r["cls"], r["hit"], r["instr"]))
        if f["msg_valid"] and f["reason"]:
            same = [r for r in f["results"] if r["msg_index"] == f["msg_index"]]
            hit = same[0]["hit"] if same else 0
            instr = same[0]["instr"] if same else 0
            fails.append((f["msg_index"], f["reason"], f["cls"], hit, instr))
        fails.sort(key=lambda item: (item[0], item[1]))

        if frame_reasons:
            out["reason"] = min(frame_reasons)
        elif fails:
            index, code, cls, hit, instr = fails[0]
            out.update(reason=code, msg_valid=1, msg_index=index, cls=cls, instr_valid=hit,
                       instr=instr if hit else 0)
        elif f["inbound"] != FCS and late:
            out["reason"] = LATE

        if out["reason"]:
            out["reject"] = 1
            out["action"] = ACT_POISON
        elif f["inbound"] != FCS:
            out["passed"] = 1
            out["commit"] = int(not retrans)
            if f["arp"]:
                out["arp"] = 1
            elif not f["checked_frame"]:
                out["default_pass"] = 1
            if retrans:
                out["retrans"] = 1

        # Sequence state
        s = f["session"]
        if out["passed"] and f["tcp"]:
            if tcp == "new":
                self.expected[s] = (f["seq"] + f["pl_len"] + f["fin"]) & MASK32
            elif tcp == "empty" and f["rst"]:
                self.valid[s] = 0
            elif tcp == "empty" and f["syn"]:
                self.expected[s] = (f["seq"] + 1) & MASK32
                self.valid[s] = 1
        return out


class Bench:
    """Drives records, results, starts, late pulses and host commands on a cycle plan."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.plan = {}
        self.seen = []
        self.acks = []
        self.host = []

    def at(self, cycle, name, value):
        self.plan.setdefault(cycle, []).append((name, value))

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        self.idle()
        dut.rr_default_pass.value = 0
        dut.rr_rv_req.value = 0
        dut.rr_tbl_we.value = 0
        dut.rr_tbl_table.value = 8
        dut.rr_tbl_index.value = 0
        dut.rr_tbl_wdata.value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        self.cycle = 0

    def idle(self):
        dut = self.dut
        dut.rxm_frame_start.value = 0
        dut.rx_fr_valid.value = 0
        dut.rc_res_valid.value = 0
        dut.rd_late.value = 0

    def sample(self):
        dut = self.dut
        if int(dut.rv_dl_valid.value):
            names = ["rv_dl_action", "rv_commit_valid", "rv_commit_pass", "rv_commit_frame",
                     "rv_tok_valid", "rv_tok_commit", "rv_tok_session", "rv_tok_count",
                     "rej_valid", "rej_reason", "rej_class", "rej_msg_index", "rej_msg_valid",
                     "rej_session", "rej_session_valid", "rej_instr", "rej_instr_valid",
                     "rej_tcp", "rej_seq", "rej_ts", "rv_ev_passed", "rv_ev_default_pass",
                     "rv_ev_arp", "rv_ev_retrans"]
            self.seen.append((self.cycle, {n: int(getattr(dut, n).value) for n in names}))
        else:
            for n in ["rej_valid", "rv_commit_valid", "rv_tok_valid", "rv_ev_passed",
                      "rv_ev_default_pass", "rv_ev_arp", "rv_ev_retrans"]:
                assert int(getattr(dut, n).value) == 0, f"{n} without an action in {self.cycle}"
        if int(dut.rv_tbl_ack.value):
            self.acks.append((self.cycle, int(dut.rv_tbl_rdata.value)))

    def drive_host(self):
        """Hold the request from its cycle until an ack has been seen, as the registers do."""
        dut = self.dut
        if self.host and self.host[0]["cycle"] <= self.cycle:
            cmd = self.host[0]
            if cmd.get("acked"):
                self.host.pop(0)
                dut.rr_rv_req.value = 0
                return
            dut.rr_rv_req.value = 1
            dut.rr_tbl_we.value = cmd["we"]
            dut.rr_tbl_index.value = cmd["session"]
            dut.rr_tbl_wdata.value = (cmd.get("valid", 0) << 32) | cmd.get("expected", 0)
            if int(dut.rv_tbl_ack.value):
                cmd["acked"] = self.cycle
        else:
            dut.rr_rv_req.value = 0

    async def run(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            # Outputs of this cycle, then the inputs it samples at the next edge
            self.sample()
            self.idle()
            dut.rr_now.value = NOW_BASE + self.cycle
            for name, value in self.plan.get(self.cycle, []):
                if name == "record":
                    dut.rx_fr_valid.value = 1
                    for key, port in RECORD_PORTS.items():
                        getattr(dut, port).value = value[key]
                elif name == "result":
                    dut.rc_res_valid.value = 1
                    dut.rc_res_frame.value = value["tag"]
                    dut.rc_res_msg.value = value["msg"]
                    dut.rc_res_msg_index.value = value["msg_index"]
                    dut.rc_res_class.value = value["cls"]
                    dut.rc_res_hit.value = value["hit"]
                    dut.rc_res_index.value = value["instr"]
                    dut.rc_res_order_reason.value = value["order"]
                    dut.rc_res_cumul_reason.value = value["cumul"]
                else:
                    getattr(dut, name).value = value
            self.drive_host()
            await FallingEdge(dut.clk)
            self.cycle += 1


RECORD_PORTS = {
    "tag": "rx_fr_frame", "inbound": "rx_fr_inbound", "reason": "rx_fr_reason",
    "msg_index": "rx_fr_msg_index", "msg_valid": "rx_fr_msg_valid", "cls": "rx_fr_class",
    "checked": "rx_fr_checked", "checked_frame": "rx_fr_checked_frame", "arp": "rx_fr_arp",
    "session": "rx_fr_session", "tcp": "rx_fr_tcp", "syn": "rx_fr_syn", "rst": "rx_fr_rst",
    "fin": "rx_fr_fin", "seq": "rx_fr_seq", "pl_len": "rx_fr_pl_len",
}


def schedule(frames, start=2, rng=None, gap=None):
    """Place starts, records and results in cycles, in order, and return the verdict plan.

    Every frame gets a start, then its record a few cycles later, and its results spread
    around the record. A frame may give its own start, record and result cycles.
    """
    rng = rng or random.Random(1)
    plan = []
    next_start = start
    last_record = -1
    last_result = -1
    verdicts = []
    msg = 0
    for k, f in enumerate(frames):
        s = f.get("start", next_start)
        if k >= 8:
            s = max(s, verdicts[k - 8])
        rec = f.get("record", max(s + rng.randint(3, 8), last_record + 1))
        # Keep the result slots and queues within their design depth
        if k >= 4:
            rec = max(rec, verdicts[k - 4])
        results = []
        first = max(last_result + 1, s + 1)
        if k >= 4:
            first = max(first, verdicts[k - 4])
        when = f.get("result_cycles")
        for i, r in enumerate(f["results"]):
            c = when[i] if when else max(first, rec + rng.randint(-3, 6))
            c = max(c, first)
            results.append((c, r))
            first = c + 1
            last_result = c
        v = max(rec + 1, (results[-1][0] + 1) if results else 0,
                (verdicts[-1] + 1) if verdicts else 0)
        verdicts.append(v)
        tag = k % 4
        plan.append(("rxm_frame_start", s, 1))
        record = dict(f, tag=tag, checked=len(f["results"]))
        plan.append(("record", rec, record))
        for c, r in results:
            plan.append(("result", c, dict(r, tag=tag, msg=msg % 16)))
            msg += 1
        f["start_cycle"], f["record_cycle"], f["verdict"], f["tag"] = s, rec, v, tag
        last_record = rec
        next_start = s + (gap if gap is not None else rng.randint(2, 12))
    return plan


def expected_outputs(model, frames, late_cycles=()):
    """Model outputs per frame, with late pulses applied to the next verdict formed."""
    lates = sorted(late_cycles)
    prev_form = -1
    out = []
    for f in frames:
        form = f["verdict"] - 1
        late = any(prev_form < c <= form for c in lates)
        prev_form = form
        for cmd in f.get("host_before", []):
            cmd(model)
        o = model.verdict(f, late)
        o["ts"] = NOW_BASE + f["start_cycle"] - 1
        out.append(o)
    return out


def compare(bench, frames, outs):
    assert len(bench.seen) == len(frames), f"{len(bench.seen)} actions for {len(frames)} frames"
    for f, o, (cycle, got) in zip(frames, outs, bench.seen):
        where = f"frame {f['tag']} at {f['start_cycle']}"
        assert cycle == f["verdict"], f"{where}: verdict in {cycle}, expected {f['verdict']}"
        assert got["rv_dl_action"] == o["action"], f"{where}: action {got}, expected {o}"
        records = len(f["results"]) > 0
        assert got["rv_commit_valid"] == int(records), where
        assert got["rv_tok_valid"] == int(records), where
        if records:
            assert got["rv_commit_pass"] == o["commit"], f"{where}: commit {got} {o}"
            assert got["rv_commit_frame"] == f["tag"], where
            assert got["rv_tok_commit"] == o["commit"], where
            assert got["rv_tok_session"] == f["session"], where
            assert got["rv_tok_count"] == len(f["results"]), where
        assert got["rej_valid"] == o["reject"], f"{where}: reject {got}, expected {o}"
        assert got["rv_ev_passed"] == int(o["passed"] and f["checked_frame"] == 1), where
        assert got["rv_ev_default_pass"] == o["default_pass"], where
        assert got["rv_ev_arp"] == o["arp"], where
        assert got["rv_ev_retrans"] == o["retrans"], where
        if o["reject"]:
            want = dict(rej_reason=o["reason"], rej_msg_valid=o["msg_valid"],
                        rej_msg_index=o["msg_index"], rej_class=o["cls"],
                        rej_instr_valid=o["instr_valid"], rej_instr=o["instr"],
                        rej_session_valid=f["checked_frame"],
                        rej_session=f["session"] if f["checked_frame"] else 0,
                        rej_tcp=f["tcp"], rej_seq=f["seq"] if f["tcp"] else 0, rej_ts=o["ts"])
            have = {k: got[k] for k in want}
            assert have == want, f"{where}: reject port {have}, expected {want}"


async def run_frames(dut, frames, default_pass=0, late_cycles=(), seed=1, extra=40, gap=None):
    bench = Bench(dut)
    await bench.reset()
    dut.rr_default_pass.value = default_pass
    rng = random.Random(seed)
    for kind, cycle, value in schedule(frames, rng=rng, gap=gap):
        bench.at(cycle, kind, value)
    for c in late_cycles:
        bench.at(c, "rd_late", 1)
    model = Model(default_pass)
    outs = expected_outputs(model, frames, late_cycles)
    await bench.run(max(f["verdict"] for f in frames) + extra)
    compare(bench, frames, outs)
    return bench, model


@cocotb.test()
async def frame_reasons(dut):
    """Inbound kinds, parser reasons, default action, ARP and the frame reason order."""
    frames = [
        frame(),
        frame(inbound=PREAMBLE, checked_frame=0),
        frame(inbound=INIT, checked_frame=0),
        frame(inbound=OVERSIZE, reason=HEADER),
        frame(inbound=RUNT, checked_frame=0),
        frame(inbound=FCS),
        frame(inbound=FCS, checked_frame=0),
        frame(inbound=ABORT),
        frame(inbound=ABORT, results=[result(0), result(1, order=KILL)]),
        frame(reason=HEADER, checked_frame=0),
        frame(reason=IP_CSUM, checked_frame=0),
        frame(reason=TRUNCATED, checked_frame=0, inbound=FCS),
        frame(checked_frame=0),
        frame(checked_frame=0, arp=1),
        frame(checked_frame=0, arp=1, inbound=RUNT),
        frame(results=[result(0), result(3)]),
        frame(results=[result(0, order=QTY)], inbound=FCS),
        frame(reason=HEADER, checked_frame=0, results=[]),
    ]
    await run_frames(dut, frames)


@cocotb.test()
async def default_pass(dut):
    """Frames that are not checked pass under DEFAULT_ACTION.PASS, and count as such."""
    frames = [frame(checked_frame=0), frame(checked_frame=0, arp=1),
              frame(checked_frame=0, reason=HEADER), frame(checked_frame=0, inbound=FCS)]
    await run_frames(dut, frames, default_pass=1)


@cocotb.test()
async def message_reasons(dut):
    """Lowest failing index, per-order before cumulative, extraction reasons by index."""
    frames = [
        frame(results=[result(0), result(1, order=COLLAR, instr=77), result(2, order=KILL)]),
        frame(results=[result(2, cumul=OPEN, instr=5), result(4, order=NO_INSTR, hit=0)]),
        frame(results=[result(0, order=SIDE, cumul=RATE, instr=9)]),
        frame(results=[result(5, order=QTY, instr=3)], reason=BLOCK_R, msg_valid=1,
              msg_index=2, cls=BLOCK),
        frame(results=[result(1, order=QTY, instr=3)], reason=UNKNOWN_TYPE, msg_valid=1,
              msg_index=2, cls=PASS_CLASS),
        frame(results=[result(i) for i in range(8)], reason=CAP, msg_valid=1, msg_index=9,
              cls=REPLACE),
        # A message cut short after its key left, reported with its instrument
        frame(results=[result(0), result(3, instr=0x345)], reason=FRAMING, msg_valid=1,
              msg_index=3, cls=NEW),
        frame(results=[result(0), result(3, hit=0)], reason=FRAMING, msg_valid=1, msg_index=3,
              cls=NEW),
        frame(results=[result(0, instr=0x10)], reason=FRAMING, msg_valid=1, msg_index=1),
        frame(results=[result(0, order=DESC, hit=0, cls=REPLACE)], reason=FRAMING,
              msg_valid=1, msg_index=0),
        frame(results=[result(i, cumul=POSITION if i == 6 else 0, instr=i) for i in range(8)]),
        frame(results=[result(0, order=NOTIONAL)], checked_frame=0, reason=IP_CSUM),
    ]
    await run_frames(dut, frames)


@cocotb.test()
async def result_timing(dut):
    """Results before the record, after it and in the cycle the verdict is formed."""
    frames = [
        frame(results=[result(0), result(1)], start=2, record=30, result_cycles=[5, 6]),
        frame(results=[result(0, order=KILL)], start=32, record=36, result_cycles=[44]),
        frame(start=38, record=40),
        frame(start=41, record=43),
        frame(results=[result(0), result(1, cumul=RATE)], start=46, record=49,
              result_cycles=[47, 60]),
        frame(start=50, record=52, inbound=RUNT),
        frame(results=[result(0)], start=54, record=61, result_cycles=[61]),
        frame(start=62, record=65),
    ]
    await run_frames(dut, frames)


def tcp(seq, length, session=1, **fields):
    return frame(tcp=1, session=session, seq=seq & MASK32, pl_len=length, **fields)


@cocotb.test()
async def tcp_sequence(dut):
    """SYN, new at E, before E, after E, wrap, SYN with payload, RST, FIN, invalid E."""
    isn = 0xFFFF_FF00
    e = (isn + 1) & MASK32
    frames = [
        tcp(0x100, 16),                                   # E not valid
        tcp(isn, 0, syn=1),                               # learns E
        tcp(e, 0x40, results=[result(0)]),                # new, E wraps past 2^32
        tcp(e, 0x40, results=[result(0, cumul=OPEN)]),    # retransmission, cumulative ignored
        tcp(e, 0x40, results=[result(0, order=COLLAR)]),  # retransmission, per-order applies
        tcp(e + 0x40, 0x10, results=[result(0, cumul=RATE)]),  # new, fails cumulative
        tcp(e + 0x40, 0x10, results=[result(0)]),         # new, commits
        tcp(e + 0x48, 0x10),                              # overlaps E: not all before it
        tcp(e + 0x60, 0x10),                              # after E
        tcp(e + 0x40, 0x10, fin=1),                       # retransmission with FIN
        tcp(e + 0x50, 0x20, fin=1),                       # new with FIN
        tcp(e + 0x71, 0x7F0, syn=1),                      # SYN with payload
        tcp(e + 0x71 - (1 << 31), 0x10),                  # far behind: after by modulo
        tcp(e + 0x71 - (1 << 31) + 0x20, 0x10),           # within 2^31 behind
        tcp(e + 0x71, 0x10, inbound=FCS),                 # inbound failure keeps E
        tcp(e + 0x71, 0, rst=1, inbound=FCS),             # RST that does not pass
        tcp(e + 0x71, 0x08),                              # still new
        tcp(0x5555, 0, rst=1, syn=1),                     # RST wins over SYN
        tcp(0x5555, 0x08),                                # E not valid
        tcp(0x7000, 0, syn=1, session=2),
        tcp(0x7001, 0x20, session=2, reason=HEADER, checked_frame=0),
        tcp(0x7001, 0x20, session=2, results=[result(0)]),
        tcp(0x7021, 0x20, session=2, results=[result(0, order=QTY)]),
        tcp(0x7021, 0x20, session=2),
        tcp(0x7041, 0, session=2, fin=1),                 # FIN without payload leaves E
        tcp(0x7041, 0x04, session=2),
    ]
    _, model = await run_frames(dut, frames)
    assert model.valid[1] == 0 and model.valid[2] == 1


@cocotb.test()
async def late_flag(dut):
    """A late pulse applies to the next verdict formed, in its own cycle or later."""
    frames = [
        frame(start=2, record=8),
        frame(start=10, record=20),
        frame(start=22, record=26, results=[result(0, order=SIDE)], result_cycles=[30]),
        frame(start=32, record=36, inbound=FCS),
        frame(start=40, record=44),
        frame(start=46, record=50),
        frame(start=52, record=56, checked_frame=0),
    ]
    # 15 before the record of frame 1, 30 during frame 2's wait, 44 in frame 4's own
    # forming cycle, 45 after it and so for frame 5, 40 during frame 3 (inbound failure)
    lates = [15, 30, 40, 44, 45]
    await run_frames(dut, frames, late_cycles=lates)


@cocotb.test()
async def host_sequence(dut):
    """TCP_SEQ writes and reads, applied in the first cycle that forms no verdict."""
    bench = Bench(dut)
    await bench.reset()
    frames = [
        tcp(0x1000, 0x10, start=2, record=10),            # E not valid yet
        tcp(0x1000, 0x10, start=12, record=20),           # after the host write: new
        tcp(0x1010, 0x10, start=22, record=30),           # written in the forming cycle
        tcp(0x9000, 0x10, start=32, record=40),
    ]
    for kind, cycle, value in schedule(frames):
        bench.at(cycle, kind, value)
    bench.host = [
        dict(cycle=12, we=1, session=1, expected=0x1000, valid=1),
        dict(cycle=19, we=0, session=1),
        # Requested in frame 2's forming cycle 30, so applied in 31 after that verdict
        dict(cycle=30, we=1, session=1, expected=0x9000, valid=1),
        dict(cycle=45, we=0, session=1),
        dict(cycle=50, we=1, session=7, expected=0xDEAD_BEEF, valid=0),
        dict(cycle=53, we=0, session=7),
    ]
    host = [dict(c) for c in bench.host]
    await bench.run(70)

    model = Model()
    outs = [model.verdict(frames[0], False)]
    model.expected[1], model.valid[1] = 0x1000, 1
    outs.append(model.verdict(frames[1], False))
    outs.append(model.verdict(frames[2], False))
    model.expected[1] = 0x9000
    outs.append(model.verdict(frames[3], False))
    for f, o in zip(frames, outs):
        o["ts"] = NOW_BASE + f["start_cycle"] - 1
    compare(bench, frames, outs)

    # Each command applies in the first cycle at or after its request without a verdict,
    # and acks in the next cycle with E and its valid bit for a read
    forming = {f["verdict"] - 1 for f in frames}
    reads = {19: (1, 0x1000), 45: (1, 0x9000 + 0x10), 53: (0, 0xDEAD_BEEF)}
    acks = dict(bench.acks)
    for cmd in host:
        h = cmd["cycle"]
        while h in forming:
            h += 1
        assert h + 1 in acks, f"command at {cmd['cycle']}: no ack in {h + 1}, acks {acks}"
        if not cmd["we"]:
            valid, value = reads[cmd["cycle"]]
            assert acks[h + 1] == (valid << 32) | value, f"read at {cmd['cycle']}: {acks[h + 1]:#x}"
    assert len(acks) == len(host)


@cocotb.test()
async def random_mix(dut):
    """Random frames, results and timing against the model."""
    rng = random.Random(7)
    frames = []
    seqs = {s: rng.randrange(1 << 32) for s in range(4)}
    for _ in range(400):
        session = rng.randrange(4)
        n = rng.choice([0, 0, 1, 2, 3, 8])
        indices = sorted(rng.sample(range(20), n))
        results = []
        for i in indices:
            order = rng.choice([0] * 6 + list(range(15, 23)))
            cumul = rng.choice([0] * 6 + [23, 24, 25])
            results.append(result(i, order=order, cumul=cumul, hit=rng.randrange(2),
                                  instr=rng.randrange(4096), cls=rng.choice([NEW, REPLACE])))
        f = frame(session=session, results=results,
                  inbound=rng.choice([OK] * 12 + [PREAMBLE, INIT, RUNT, OVERSIZE, FCS, ABORT]),
                  checked_frame=int(rng.random() < 0.85))
        if not f["checked_frame"]:
            f.update(arp=int(rng.random() < 0.3), results=[])
            f["reason"] = rng.choice([0, 0, HEADER, IP_CSUM, TRUNCATED])
        elif rng.random() < 0.2:
            top = indices[-1] if indices else 0
            code = rng.choice([FRAMING, CAP, BLOCK_R, UNKNOWN_TYPE])
            if code == FRAMING:
                index = top + rng.randrange(2) if indices else rng.randrange(5)
            elif code == CAP:
                index = top + 1 + rng.randrange(3)
            else:
                index = rng.choice([i for i in range(22) if i not in indices])
            f.update(reason=code, msg_valid=1, msg_index=index, cls=rng.randrange(8))
        if session >= 2 and f["checked_frame"]:
            # TCP: mostly in order, with resends, gaps, SYN and RST
            base = seqs[session]
            length = rng.choice([0, 8, 16, 100, 2000])
            pick = rng.random()
            if pick < 0.6:
                seq = base
            elif pick < 0.8:
                seq = base - rng.choice([length, length + 5, 1 << 30, 40])
            else:
                seq = base + rng.choice([1, 100, 1 << 31])
            flags = rng.choice([{}, {}, {}, {"syn": 1}, {"rst": 1}, {"fin": 1}])
            f.update(tcp=1, seq=seq & MASK32, pl_len=length, **flags)
            if pick < 0.6 and length:
                seqs[session] = (base + length + f["fin"]) & MASK32
            if flags.get("syn"):
                seqs[session] = (seq + 1) & MASK32
        frames.append(f)
    lates = sorted(rng.sample(range(10, 3000), 40))
    await run_frames(dut, frames, late_cycles=lates, seed=3, extra=60)
