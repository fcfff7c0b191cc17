"""Unit test of amb_oe_tx: frames built by scapy and checked byte for byte with zlib's CRC-32."""

import random
import socket
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from scapy.layers.inet import IP, TCP
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

PERIOD_PS = 3200
CONNS = 16
MASK32 = 0xFFFF_FFFF

# Frame kinds and poison reasons of amb_oe_defs.vh
DATA, RESEND, ACK, PROBE, SYN, FIN, RST, RAW = 1, 2, 3, 4, 5, 6, 7, 8
POISON_NONE, POISON_CANCEL, POISON_TIMEOUT, POISON_ABORT = 0, 1, 2, 6
F_FIN, F_SYN, F_RST, F_PSH, F_ACK = 0x01, 0x02, 0x04, 0x08, 0x10
KIND_FLAGS = {DATA: F_ACK | F_PSH, RESEND: F_ACK | F_PSH, ACK: F_ACK, PROBE: F_ACK, SYN: F_SYN,
              FIN: F_FIN | F_ACK, RST: F_RST | F_ACK}

IDLE, START, TERM = 0x07, 0xFB, 0xFD
PREAMBLE = bytes([0x55] * 6 + [0xD5])


def ones_sum(data):
    """16-bit ones'-complement sum of big-endian words, odd byte padded with zero."""
    if len(data) % 2:
        data = data + b"\x00"
    total = 0
    for i in range(0, len(data), 2):
        total += (data[i] << 8) | data[i + 1]
        total = (total & 0xFFFF) + (total >> 16)
    return total


def mac_text(value):
    return ":".join(f"{(value >> (8 * i)) & 0xFF:02x}" for i in range(6))


def ip_text(value):
    return socket.inet_ntoa(value.to_bytes(4, "big"))


class Conn:
    """One connection entry with random addresses and ports."""

    def __init__(self, rng, vlan):
        self.peer_mac = rng.getrandbits(48) & ~1
        self.peer_ip = rng.getrandbits(32)
        self.peer_port = rng.getrandbits(16)
        self.local_port = rng.getrandbits(16)
        self.vlan = vlan
        self.tci = rng.getrandbits(16)
        self.log2 = 9


def expected_packet(env, cmd):
    """The frame's bytes from the destination address up to its padding, without the FCS."""
    if cmd["kind"] == RAW:
        return bytes(cmd["raw"])
    conn = env.conns[cmd["conn"]]
    frame = Ether(dst=mac_text(conn.peer_mac), src=mac_text(env.local_mac))
    if conn.vlan:
        frame = frame / Dot1Q(prio=conn.tci >> 13, id=(conn.tci >> 12) & 1, vlan=conn.tci & 0xFFF)
    options = [("MSS", env.mss)] if cmd["kind"] == SYN else []
    segment = TCP(sport=conn.local_port, dport=conn.peer_port, seq=cmd["seq"], ack=cmd["ack"],
                  flags=cmd["flags"], window=cmd["wnd"], urgptr=0, options=options)
    packet = IP(src=ip_text(env.local_ip), dst=ip_text(conn.peer_ip), id=0, flags="DF", ttl=64,
                tos=0) / segment
    if cmd["kind"] in (DATA, RESEND):
        packet = packet / Raw(bytes(cmd["payload"]))
    data = bytearray(bytes(frame / packet))
    if cmd["kind"] in (DATA, RESEND) and cmd["sum"] != ones_sum(bytes(cmd["payload"])):
        # The checksum follows the supplied payload sum, right or wrong
        tcp_at = 18 if conn.vlan else 14
        tcp_at += 20
        header = bytes(data[tcp_at:tcp_at + 20])
        header = header[:16] + b"\x00\x00" + header[18:]
        pseudo = (env.local_ip.to_bytes(4, "big") + conn.peer_ip.to_bytes(4, "big") +
                  bytes([0, 6]) + (20 + len(cmd["payload"])).to_bytes(2, "big"))
        total = ones_sum(pseudo + header) + cmd["sum"]
        total = (total & 0xFFFF) + (total >> 16)
        data[tcp_at + 16:tcp_at + 18] = (~total & 0xFFFF).to_bytes(2, "big")
    return bytes(data)


def fcs_of(content, poisoned):
    good = zlib.crc32(content) & MASK32
    value = good ^ MASK32 if poisoned else good
    return value.to_bytes(4, "little")


class Env:
    """Drives the scheduler, TX buffer, raw FIFO and accept inputs, and watches XGMII."""

    def __init__(self, dut, seed=1, vlan=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.local_mac = self.rng.getrandbits(48) & ~1
        self.local_ip = self.rng.getrandbits(32)
        self.mss = self.rng.randrange(64, 1461)
        self.max_frame = 1522
        self.conns = []
        for c in range(CONNS):
            with_tag = (c % 2 == 1) if vlan is None else vlan
            self.conns.append(Conn(self.rng, with_tag))
        self.txb = {}
        self.next_row = {}
        self.raw_words = []
        self.raw_len = 0
        self.queue = []
        self.sent = []
        self.words = []
        self.ends = []
        self.timeouts = []
        self.events = []
        self.wire = []
        self.reads = []
        self.responses = {}
        self.hold = 0
        self.poison = 0
        self.hold_plan = {}
        self.abort_plan = {}
        self.valid_now = 0
        self.valid_prev = 0
        self.idle_prev = 0
        self.pop_prev = 0
        self.next_desc = 0
        self.latency = {}

    # Configuration
    def drive_config(self):
        dut = self.dut
        dut.or_max_frame.value = self.max_frame
        dut.or_mss.value = self.mss
        dut.or_local_mac.value = self.local_mac
        dut.or_local_ip.value = self.local_ip
        fields = [("or_peer_ip", "peer_ip", 32), ("or_peer_port", "peer_port", 16),
                  ("or_local_port", "local_port", 16), ("or_peer_mac", "peer_mac", 48),
                  ("or_vlan_en", "vlan", 1), ("or_tci", "tci", 16), ("or_txb_log2", "log2", 4)]
        for port, name, width in fields:
            value = 0
            for c, conn in enumerate(self.conns):
                value |= int(getattr(conn, name)) << (c * width)
            getattr(dut, port).value = value

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        self.drive_config()
        dut.or_raw_len.value = 0
        dut.or_raw_rdata.value = 0
        for name in ("sch_frm_valid", "sch_frm_kind", "sch_frm_conn", "sch_frm_seq", "sch_frm_ack",
                     "sch_frm_wnd", "sch_frm_flags", "sch_frm_desc", "sch_frm_len", "sch_frm_sum",
                     "sch_frm_row", "sch_frm_first", "acc_txb_rvalid", "acc_txb_rdata",
                     "acc_wire_hold", "acc_wire_poison", "con_abort_valid", "con_abort_conn"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        cocotb.start_soon(self.run())

    # Messages in the TX buffer and raw frames in the FIFO
    def put_message(self, conn, payload, row=None):
        region = self.conns[conn].log2
        base = conn << 9
        size = 1 << region
        if row is None:
            row = self.next_row.get(conn, base + self.rng.randrange(size))
        self.next_row[conn] = base + ((row - base + (len(payload) + 7) // 8) % size)
        for r in range((len(payload) + 7) // 8):
            chunk = bytes(payload[8 * r:8 * r + 8]).ljust(8, bytes([self.rng.getrandbits(8)]))
            address = base + ((row - base + r) % size)
            self.txb[address] = int.from_bytes(chunk, "little")
        return row

    def data_cmd(self, conn, payload, kind=DATA, first=1, sum_value=None, row=None):
        row = self.put_message(conn, payload, row)
        desc = self.next_desc
        self.next_desc = (self.next_desc + 1) % 1024
        cmd = dict(kind=kind, conn=conn, seq=self.rng.getrandbits(32), ack=self.rng.getrandbits(32),
                   wnd=self.rng.getrandbits(16), flags=KIND_FLAGS[kind], desc=desc,
                   len=len(payload), payload=bytes(payload), row=row, first=first)
        cmd["sum"] = ones_sum(bytes(payload)) if sum_value is None else sum_value
        return cmd

    def control_cmd(self, conn, kind):
        return dict(kind=kind, conn=conn, seq=self.rng.getrandbits(32),
                    ack=0 if kind == SYN else self.rng.getrandbits(32),
                    wnd=self.rng.getrandbits(16), flags=KIND_FLAGS[kind], desc=self.rng.getrandbits(10),
                    len=self.rng.getrandbits(11), sum=self.rng.getrandbits(16),
                    row=self.rng.getrandbits(13), first=self.rng.getrandbits(1), payload=b"")

    def raw_cmd(self, length):
        raw = bytes(self.rng.getrandbits(8) for _ in range(length))
        return dict(kind=RAW, conn=self.rng.randrange(CONNS), seq=0, ack=0, wnd=0, flags=0,
                    desc=self.rng.getrandbits(10), len=0, sum=0, row=0, first=0, raw=raw,
                    payload=b"")

    def send(self, cmd):
        self.queue.append(cmd)

    # Per-cycle driver and monitor, run at every falling edge
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.sample()
            self.drive()

    def sample(self):
        dut = self.dut
        self.words.append((self.cycle, int(dut.xgmii_txd.value), int(dut.xgmii_txc.value)))
        idle = int(dut.otx_idle.value)
        if int(dut.otx_txb_rd.value):
            row = int(dut.otx_txb_row.value)
            self.reads.append((self.cycle, row))
            delay = self.rng.choice((2, 3))
            self.responses[self.cycle + delay] = self.txb.get(row, self.rng.getrandbits(64))
        if int(dut.otx_wire_valid.value):
            self.wire.append((self.cycle, int(dut.otx_wire_desc.value)))
        if int(dut.otx_end_valid.value):
            self.ends.append(dict(cycle=self.cycle, conn=int(dut.otx_end_conn.value),
                                  kind=int(dut.otx_end_kind.value),
                                  desc=int(dut.otx_end_desc.value), seq=int(dut.otx_end_seq.value),
                                  poison=int(dut.otx_end_poison.value),
                                  first=int(dut.otx_end_first.value)))
        if int(dut.otx_timeout_valid.value):
            self.timeouts.append((self.cycle, int(dut.otx_timeout_desc.value)))
        names = ("frames", "data", "resend", "control", "raw", "poisoned")
        pulses = {n: int(getattr(dut, f"otx_ev_{n}").value) for n in names}
        if any(pulses.values()):
            self.events.append((self.cycle, pulses))
        self.idle_now = idle

    def drive(self):
        dut = self.dut

        # TX buffer read data
        if self.cycle in self.responses:
            dut.acc_txb_rvalid.value = 1
            dut.acc_txb_rdata.value = self.responses.pop(self.cycle)
        else:
            dut.acc_txb_rvalid.value = 0
            dut.acc_txb_rdata.value = self.rng.getrandbits(64)

        # Raw FIFO head, one word taken at each edge with otx_raw_pop
        if self.pop_prev and self.raw_words:
            self.raw_words.pop(0)
        self.pop_prev = int(dut.otx_raw_pop.value)
        dut.or_raw_rdata.value = self.raw_words[0] if self.raw_words else self.rng.getrandbits(32)

        # Accept unit's view of the frame on the wire
        if self.cycle in self.hold_plan:
            self.hold, self.poison = self.hold_plan.pop(self.cycle)
        dut.acc_wire_hold.value = self.hold
        dut.acc_wire_poison.value = self.poison

        # Scheduler: a command chosen in a cycle with otx_idle high is seen in the next one
        valid = 0
        if self.queue and self.idle_now and self.idle_prev and not self.valid_now:
            cmd = self.queue.pop(0)
            cmd.setdefault("hold", None)
            if cmd["kind"] == RAW:
                self.raw_len = len(cmd["raw"])
                raw = cmd["raw"] + bytes(-len(cmd["raw"]) % 4)
                self.raw_words = [int.from_bytes(raw[i:i + 4], "little") for i in range(0, len(raw), 4)]
                dut.or_raw_len.value = self.raw_len
                dut.or_raw_rdata.value = self.raw_words[0]
            self.hold_plan.clear()
            self.hold, self.poison = int(bool(cmd["hold"])), 0
            dut.acc_wire_hold.value = self.hold
            dut.acc_wire_poison.value = 0
            if cmd["hold"] and cmd["hold"][0] is not None:
                release, poison = cmd["hold"]
                self.hold_plan[self.cycle + release] = (0, poison)
            if cmd.get("abort") is not None:
                offset, conn = cmd["abort"]
                self.abort_plan[self.cycle + offset] = conn
            for field in ("kind", "conn", "seq", "ack", "wnd", "flags", "desc", "len", "sum", "row",
                          "first"):
                getattr(dut, f"sch_frm_{field}").value = cmd[field]
            # Seen with otx_idle high, so taken at the edge that ends this cycle
            cmd["valid_cycle"] = self.cycle
            cmd["take"] = self.cycle
            self.sent.append(cmd)
            valid = 1
        dut.sch_frm_valid.value = valid

        # Connection unit's aborts, one a cycle
        aborted = self.abort_plan.pop(self.cycle, None)
        dut.con_abort_valid.value = int(aborted is not None)
        dut.con_abort_conn.value = aborted if aborted is not None else self.rng.randrange(CONNS)

        self.valid_prev = self.valid_now
        self.valid_now = valid
        self.idle_prev = self.idle_now

    async def drain(self):
        # The longest held frame takes about 400 cycles
        for step in range(2000 + 400 * len(self.queue)):
            await FallingEdge(self.dut.clk)
            if step % 32:
                continue
            self.match()
            if not self.queue and all("end" in c for c in self.sent) and self.quiet():
                return
        raise AssertionError("frames did not finish")

    def quiet(self):
        return len(self.words) > 8 and all(txc == 0xF and txd == 0x07070707
                                           for _, txd, txc in self.words[-8:])

    # Frame parsing
    def frames(self):
        """Frames on XGMII with their bytes, the cycle of each byte, and the gap before /S/."""
        found = []
        current = None
        gap = None
        for cycle, txd, txc in self.words:
            for lane in range(4):
                byte = (txd >> (8 * lane)) & 0xFF
                control = (txc >> lane) & 1
                if current is None:
                    if control and byte == START:
                        assert lane == 0, f"/S/ in lane {lane} at cycle {cycle}"
                        current = dict(start=cycle, data=[], cycles=[], gap=gap)
                    elif control:
                        assert byte in (IDLE, TERM) or byte == IDLE, f"control {byte:#x} at {cycle}"
                        if gap is not None:
                            gap += 1
                    else:
                        raise AssertionError(f"data byte outside a frame at cycle {cycle}")
                elif control:
                    assert byte == TERM, f"control {byte:#x} inside a frame at cycle {cycle}"
                    current["term"] = (cycle, lane)
                    found.append(current)
                    current = None
                    gap = 1
                else:
                    current["data"].append(byte)
                    current["cycles"].append(cycle)
        return found

    def match(self):
        """Pair every finished frame with its command in send order."""
        frames = self.frames()
        for cmd, frame in zip(self.sent, frames):
            cmd["frame"] = frame
            cmd["end"] = True


def check_frame(env, cmd, poisoned=False, extra=None):
    """Compare one frame with its scapy bytes, padding, hold padding and FCS."""
    frame = cmd["frame"]
    data = bytes(frame["data"])
    assert data[:7] == PREAMBLE, f"preamble {data[:7].hex()}"
    body = data[7:]
    content, fcs = body[:-4], body[-4:]
    packet = expected_packet(env, cmd)
    natural = max(len(packet), 60)
    assert len(content) >= natural, f"content {len(content)} bytes, expected {natural}"
    if extra is not None:
        assert len(content) == natural + extra, f"content {len(content)}, expected {natural + extra}"
    expect = packet + bytes(len(content) - len(packet))
    if content != expect:
        for i, (got, want) in enumerate(zip(content, expect)):
            if got != want:
                raise AssertionError(f"byte {i}: got {got:#04x}, expected {want:#04x}; kind "
                                     f"{cmd['kind']} length {len(packet)}\n{content.hex()}\n"
                                     f"{expect.hex()}")
    assert fcs == fcs_of(content, poisoned), (
        f"FCS {fcs.hex()}, expected {fcs_of(content, poisoned).hex()} poisoned={poisoned}")
    return content


def check_end(env, cmd, poison):
    """The end event in the cycle in which the last FCS byte is on XGMII."""
    frame = cmd["frame"]
    last = frame["cycles"][-1]
    ends = [e for e in env.ends if e["cycle"] == last]
    assert len(ends) == 1, f"end events at {[e['cycle'] for e in env.ends]}, last FCS byte at {last}"
    end = ends[0]
    assert end["kind"] == cmd["kind"] and end["conn"] == cmd["conn"], end
    assert end["desc"] == cmd["desc"] and end["seq"] == cmd["seq"], end
    assert end["first"] == cmd["first"] and end["poison"] == poison, (end, poison)
    pulses = [p for c, p in env.events if c == last]
    assert len(pulses) == 1, f"no counter pulses at {last}"
    pulse = pulses[0]
    data = cmd["kind"] in (DATA, RESEND)
    assert pulse == dict(frames=1, data=int(data and cmd["first"] == 1),
                         resend=int(data and cmd["first"] == 0),
                         control=int(cmd["kind"] in (ACK, PROBE, SYN, FIN, RST)),
                         raw=int(cmd["kind"] == RAW), poisoned=int(poison != 0)), pulse


def check_latency(cmd):
    """/S/ on XGMII two cycles after the cycle in which the command was seen."""
    assert cmd["frame"]["start"] == cmd["take"] + 2, (
        f"/S/ at cycle {cmd['frame']['start']}, command taken at {cmd['take']}")


def check_wire(env, cmd):
    """otx_wire_valid with the descriptor from the take to the FCS decision, for data frames."""
    start, term = cmd["take"] + 1, cmd["frame"]["term"][0]
    cycles = [c for c, d in env.wire if start - 1 <= c <= term]
    if cmd["kind"] in (DATA, RESEND):
        assert cycles and cycles[0] == start, f"wire descriptor from {cycles[:1]}, take at {start - 1}"
        assert all(d == cmd["desc"] for c, d in env.wire if start <= c <= term)
    else:
        assert not cycles, f"wire descriptor for kind {cmd['kind']}"


async def setup(dut, seed=1, vlan=None, max_frame=1522):
    env = Env(dut, seed=seed, vlan=vlan)
    env.max_frame = max_frame
    await env.start()
    for _ in range(4):
        await FallingEdge(dut.clk)
    return env


async def finish(env):
    await env.drain()
    env.match()
    assert len(env.frames()) == len(env.sent), f"{len(env.frames())} frames for {len(env.sent)} commands"


@cocotb.test()
async def kinds(dut):
    """Every frame kind on tagged and untagged connections."""
    env = await setup(dut, seed=11)
    for conn in (2, 3):
        for kind in (ACK, PROBE, SYN, FIN, RST):
            env.send(env.control_cmd(conn, kind))
        env.send(env.data_cmd(conn, [env.rng.getrandbits(8) for _ in range(37)]))
        env.send(env.data_cmd(conn, [env.rng.getrandbits(8) for _ in range(21)], kind=RESEND,
                              first=0))
        payload = [env.rng.getrandbits(8) for _ in range(13)]
        env.send(env.data_cmd(conn, payload, sum_value=ones_sum(bytes(payload)) ^ 0x0101))
    await finish(env)
    for cmd in env.sent:
        check_frame(env, cmd)
        check_end(env, cmd, POISON_NONE)
        check_latency(cmd)
        check_wire(env, cmd)


@cocotb.test()
async def payload_lengths(dut):
    """Every payload length from 1 to 16, with and without a VLAN tag."""
    env = await setup(dut, seed=12)
    for length in range(1, 17):
        for conn in (4, 5):
            env.send(env.data_cmd(conn, [env.rng.getrandbits(8) for _ in range(length)]))
    await finish(env)
    for cmd in env.sent:
        check_frame(env, cmd)
        check_end(env, cmd, POISON_NONE)
        check_latency(cmd)


@cocotb.test()
async def long_payload(dut):
    """1,460-byte payloads, one wrapping its connection's buffer region."""
    env = await setup(dut, seed=13)
    env.conns[6].log2 = 8
    env.drive_config()
    for conn, row in ((6, (6 << 9) + 250), (7, None), (8, None)):
        env.send(env.data_cmd(conn, [env.rng.getrandbits(8) for _ in range(1460)], row=row))
    await finish(env)
    for cmd in env.sent:
        check_frame(env, cmd)
        check_end(env, cmd, POISON_NONE)
    wrapped = [row for _, row in env.reads if row >> 9 == 6]
    assert (6 << 9) + 255 in wrapped and (6 << 9) + 0 in wrapped, "region wrap not exercised"


async def held_frame(dut, poison, seed):
    env = await setup(dut, seed=seed)
    release = 70
    for conn, length in ((8, 5), (9, 300)):
        cmd = env.data_cmd(conn, [env.rng.getrandbits(8) for _ in range(length)])
        cmd["hold"] = (release, poison)
        env.send(cmd)
        env.send(env.control_cmd(conn, ACK))
    # A hold released before its frame's padding ends changes nothing
    cmd = env.data_cmd(10, [env.rng.getrandbits(8) for _ in range(9)])
    cmd["hold"] = (8, poison)
    env.send(cmd)
    await finish(env)
    for cmd in env.sent:
        poisoned = cmd.get("hold") is not None and poison != POISON_NONE
        content = check_frame(env, cmd, poisoned=poisoned)
        check_end(env, cmd, poison if poisoned else POISON_NONE)
        if cmd.get("hold") and cmd["hold"][0] == release:
            natural = max(len(expected_packet(env, cmd)), 60)
            # The hold drops in cycle valid + release, and the FCS starts in lane 0 two cycles on
            drop = cmd["valid_cycle"] + release
            fcs_at = 7 + len(content)
            frame = cmd["frame"]
            if drop >= frame["cycles"][natural + 7]:
                assert frame["cycles"][fcs_at] == drop + 2, (
                    f"FCS at cycle {frame['cycles'][fcs_at]}, hold dropped at {drop}")
                assert (fcs_at + 1) % 4 == 0, "FCS after a release not in lane 0"
            else:
                assert len(content) == natural, "a released frame padded on"
    padded = [c for c in env.sent if len(c["frame"]["data"]) - 11 > max(len(expected_packet(env, c)), 60)]
    assert len(padded) == 1, f"{len(padded)} frames padded past their natural end"
    assert not env.timeouts, f"timeouts {env.timeouts}"


@cocotb.test()
async def hold_commit(dut):
    """Held frames padded until a commit, then a good FCS."""
    await held_frame(dut, POISON_NONE, seed=14)


@cocotb.test()
async def hold_cancel(dut):
    """Held frames padded until a cancel, then a poisoned FCS."""
    await held_frame(dut, POISON_CANCEL, seed=15)


@cocotb.test()
async def abort_on_wire(dut):
    """An abort of the connection poisons its data frame up to the cycle of the FCS decision."""
    env = await setup(dut, seed=21)
    cases = []

    # Aborts around the FCS decision, taken at word natural // 4 two cycles after the take
    for step, conn in enumerate(range(7, 14)):
        cmd = env.data_cmd(conn, [env.rng.getrandbits(8) for _ in range(env.rng.randrange(1, 40))])
        natural = max(len(expected_packet(env, cmd)), 60)
        decision = 2 + natural // 4
        offset = decision - 3 + step
        cmd["abort"] = (offset, conn)
        cases.append((cmd, offset <= decision, None))

    # A held frame ends at the abort, a long frame is poisoned mid-payload, and the take cycle
    # counts
    cmd = env.data_cmd(2, [env.rng.getrandbits(8) for _ in range(5)])
    cmd["hold"] = (None, POISON_NONE)
    cmd["abort"] = (90, 2)
    cases.append((cmd, True, 90))
    cmd = env.data_cmd(3, [env.rng.getrandbits(8) for _ in range(300)], kind=RESEND, first=0)
    cmd["abort"] = (10, 3)
    cases.append((cmd, True, None))
    cmd = env.data_cmd(6, [env.rng.getrandbits(8) for _ in range(20)])
    cmd["abort"] = (0, 6)
    cases.append((cmd, True, None))

    # Another connection's abort, and an RST of the aborted connection
    cmd = env.data_cmd(4, [env.rng.getrandbits(8) for _ in range(50)])
    cmd["abort"] = (12, 5)
    cases.append((cmd, False, None))
    cmd = env.control_cmd(3, RST)
    cmd["abort"] = (5, 3)
    cases.append((cmd, False, None))

    for cmd, _, _ in cases:
        env.send(cmd)
    await finish(env)
    for cmd, poisoned, drop in cases:
        content = check_frame(env, cmd, poisoned=poisoned, extra=None if drop else 0)
        check_end(env, cmd, POISON_ABORT if poisoned else POISON_NONE)
        check_wire(env, cmd)
        if drop is not None:
            fcs_at = 7 + len(content)
            assert cmd["frame"]["cycles"][fcs_at] == cmd["valid_cycle"] + drop + 2, (
                f"FCS at cycle {cmd['frame']['cycles'][fcs_at]}, abort at {cmd['valid_cycle'] + drop}")
            assert len(content) > max(len(expected_packet(env, cmd)), 60), "held frame not padded"
    assert not env.timeouts, f"timeouts {env.timeouts}"


@cocotb.test()
async def max_frame_timeout(dut):
    """Frames still held at MAX_FRAME leave poisoned at exactly that length, with a timeout."""
    env = await setup(dut, seed=16)
    for max_frame, vlan in ((128, False), (131, True), (66, False), (64, False), (1522, True)):
        env.max_frame = max_frame
        conn = 1 if vlan else 0
        env.conns[conn].vlan = vlan
        env.drive_config()
        phase = []
        for length in (3, 40):
            cmd = env.data_cmd(conn, [env.rng.getrandbits(8) for _ in range(length)])
            cmd["hold"] = (None, POISON_NONE)
            env.send(cmd)
            phase.append(cmd)
        await finish(env)
        for cmd in phase:
            frame = cmd["frame"]
            natural = max(len(expected_packet(env, cmd)), 60)
            length = max(natural, max_frame - 4)
            check_frame(env, cmd, poisoned=True, extra=length - natural)
            check_end(env, cmd, POISON_TIMEOUT)
            hits = [d for c, d in env.timeouts if cmd["take"] < c <= frame["term"][0]]
            assert hits == [cmd["desc"]], f"timeouts {env.timeouts} for desc {cmd['desc']}"


@cocotb.test()
async def raw_frames(dut):
    """Raw frames of 14 to 1,518 bytes from the FIFO, padded and with their FCS."""
    env = await setup(dut, seed=17)
    for length in (14, 15, 59, 60, 61, 63, 100, 1518):
        env.send(env.raw_cmd(length))
    await finish(env)
    for cmd in env.sent:
        check_frame(env, cmd)
        check_end(env, cmd, POISON_NONE)
        check_latency(cmd)
        check_wire(env, cmd)


@cocotb.test()
async def start_latency(dut):
    """A command seen after edge n + 2 has /S/ in the XGMII flops at edge n + 4."""
    env = await setup(dut, seed=18)
    for gap in (0, 1, 5, 17):
        env.send(env.data_cmd(env.rng.randrange(CONNS), [1, 2, 3, 4]))
        await finish(env)
        for _ in range(gap):
            await FallingEdge(dut.clk)
    for cmd in env.sent:
        check_latency(cmd)
        check_frame(env, cmd)


@cocotb.test()
async def back_to_back(dut):
    """Frames queued together leave with the smallest gap their /T/ lane allows."""
    env = await setup(dut, seed=19)
    for length in range(1, 40):
        env.send(env.data_cmd(env.rng.randrange(CONNS), [env.rng.getrandbits(8) for _ in range(length)]))
        if length % 7 == 0:
            env.send(env.control_cmd(env.rng.randrange(CONNS), ACK))
        if length % 9 == 0:
            env.send(env.raw_cmd(env.rng.randrange(60, 70)))
    await finish(env)
    frames = env.frames()
    lanes = set()
    for cmd in env.sent:
        check_frame(env, cmd)
        check_end(env, cmd, POISON_NONE)
    for before, after in zip(frames, frames[1:]):
        lane = before["term"][1]
        lanes.add(lane)
        smallest = 4 - lane
        while smallest < 12:
            smallest += 4
        assert after["gap"] == smallest, f"gap {after['gap']} after /T/ in lane {lane}"
    assert lanes == {0, 1, 2, 3}, f"/T/ lanes seen {lanes}"


@cocotb.test()
async def random_mix(dut):
    """Random kinds, lengths, holds and spacing."""
    env = await setup(dut, seed=20)
    for _ in range(60):
        choice = env.rng.random()
        conn = env.rng.randrange(CONNS)
        if choice < 0.5:
            cmd = env.data_cmd(conn, [env.rng.getrandbits(8) for _ in range(env.rng.randrange(1, 200))],
                               kind=env.rng.choice((DATA, RESEND)), first=env.rng.getrandbits(1))
            if env.rng.random() < 0.3:
                cmd["hold"] = (env.rng.randrange(5, 120), env.rng.choice((0, 0, 1, 3, 4, 5, 6)))
        elif choice < 0.85:
            cmd = env.control_cmd(conn, env.rng.choice((ACK, PROBE, SYN, FIN, RST)))
        else:
            cmd = env.raw_cmd(env.rng.randrange(14, 200))
        env.send(cmd)
    await finish(env)
    for cmd in env.sent:
        hold = cmd.get("hold")
        poison = hold[1] if hold else POISON_NONE
        if hold:
            assert cmd["frame"]["cycles"][-1] > cmd["valid_cycle"] + hold[0], "ended before release"
        check_frame(env, cmd, poisoned=poison != POISON_NONE)
        check_end(env, cmd, poison)
        check_latency(cmd)
        check_wire(env, cmd)


@cocotb.test()
async def reset_mid_frame(dut):
    """A reset ends the frame on the wire at once, and the next frame is whole."""
    env = await setup(dut, seed=21)
    env.send(env.data_cmd(3, [env.rng.getrandbits(8) for _ in range(400)]))
    for _ in range(40):
        await FallingEdge(dut.clk)
    assert int(dut.xgmii_txc.value) == 0, "frame not on the wire when reset is applied"
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.xgmii_txd.value) == 0x07070707 and int(dut.xgmii_txc.value) == 0xF
    assert int(dut.otx_wire_valid.value) == 0 and int(dut.otx_txb_rd.value) == 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
    env.words.clear()
    env.sent.clear()
    env.send(env.data_cmd(3, [env.rng.getrandbits(8) for _ in range(30)]))
    await finish(env)
    check_frame(env, env.sent[0])
    check_latency(env.sent[0])
