"""Order-entry engine model self-tests on hand-worked cases of the interface specification."""

import sys
from pathlib import Path

import pytest
from scapy.all import IP, TCP, Dot1Q, Ether, Raw

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import amb_oe_model as M  # noqa: E402
from model.amb_net import oc_sum  # noqa: E402
from model.amb_oe_model import REG, seq_add  # noqa: E402
from tb.oe_env import LOCAL_IP, LOCAL_MAC, peer_ip, peer_mac  # noqa: E402
from tb.oe_peer import Peer, fcs_state, mac_text, ip_text, pad, with_fcs  # noqa: E402

ISS = 0x2000_0000


class Bench:
    """Drives the model alone, playing the engine's frames and the peer's answers."""

    def __init__(self):
        self.model = M.OeModel()
        self.model.reset(0)
        self.edge = M.INIT_CYCLES + 10
        self.peers = {}
        self.write(REG["LOCAL_MAC_LO"], int.from_bytes(LOCAL_MAC[:4], "little"))
        self.write(REG["LOCAL_MAC_HI"], int.from_bytes(LOCAL_MAC[4:], "little"))
        self.write(REG["LOCAL_IP"], LOCAL_IP)

    def step(self, n=1):
        self.edge += n
        return self.edge

    def write(self, addr, value):
        err = self.model.reg_write(self.step(2), addr, value)
        return err

    def read(self, addr):
        value, err, _ = self.model.reg_read(self.step(3), addr)
        return value, err

    def command(self, conn, cmd):
        err = self.write(REG["CONN_CMD"], conn | (cmd << 8))
        self.step(M.CMD_CYCLES + 1)
        return err

    def entry(self, conn, vlan=None, iss=ISS, regions=None):
        mac = peer_mac(conn)
        words = [peer_ip(conn), (9000 + conn) | ((40000 + conn) << 16),
                 int.from_bytes(mac[:4], "little"),
                 int.from_bytes(mac[4:], "little") | ((vlan or 0) << 16),
                 int(vlan is not None) | (conn << 8), iss]
        return words + (regions or self.model.conns[conn].entry[6:])

    def open(self, conn, mss=1460, window=8192, vlan=None, regions=None):
        for index, word in enumerate(self.entry(conn, vlan, regions=regions)):
            assert self.write(REG["CONN_STAGE"] + 4 * index, word) == 0
        assert self.command(conn, M.CMD_WRITE) == 0
        assert self.command(conn, M.CMD_OPEN) == 0
        c = self.model.conns[conn]
        peer = Peer(self.model, conn, c.peer_ip, c.peer_port, c.peer_mac, LOCAL_IP,
                    c.local_port, LOCAL_MAC, vlan=vlan, mss=mss, capacity=window, ack_delay=0)
        self.peers[conn] = peer
        assert c.state == M.SYN_SENT
        assert self.engine(conn, "S", ISS, mss_option=True) == []
        self.peer_frames(conn)
        assert c.state == M.ESTABLISHED
        assert self.engine(conn, "A", c.snd_nxt) == []
        self.peer_frames(conn)
        assert peer.state == "established"
        return peer

    def body(self, conn, flags, seq, payload=b"", ack=None, window=None, mss_option=False,
             extra_pad=0):
        c = self.model.conns[conn]
        eth = Ether(dst=mac_text(c.peer_mac), src=mac_text(LOCAL_MAC))
        if c.vlan:
            eth = eth / Dot1Q(prio=c.tci >> 13, dei=(c.tci >> 12) & 1, vlan=c.tci & 0xFFF)
        options = [("MSS", self.model.regs["MSS"])] if mss_option else []
        tcp = TCP(sport=c.local_port, dport=c.peer_port, seq=seq,
                  ack=c.rcv_nxt if ack is None else ack, flags=flags,
                  window=c.rcv_wnd() if window is None else window, options=options)
        pkt = eth / IP(src=ip_text(LOCAL_IP), dst=ip_text(c.peer_ip), flags="DF", id=0) / tcp
        if payload:
            pkt = pkt / Raw(payload)
        return pad(bytes(pkt)) + bytes(extra_pad)

    def engine(self, conn, flags, seq, payload=b"", poison=False, start=None, **kwargs):
        """Play a frame of the engine through the model and the peer."""
        body = self.body(conn, flags, seq, payload, **kwargs)
        start = self.step(4) if start is None else start
        cycles = (8 + len(body) + 4 + 3) // 4
        fcs_edge = start + (1 + 7 + len(body)) // 4
        end = start + cycles
        self.edge = max(self.edge, end + 3)
        problems = self.model.tx_frame(start, fcs_edge, end, body, not poison)
        self.peers[conn].on_frame(start, end, with_fcs(body, poison))
        return problems

    def peer_frames(self, conn, advance=20):
        """Deliver what the peer owes, as received frames ending now."""
        peer = self.peers[conn]
        for _ in range(4):
            for out in peer.due(self.step(advance)):
                self.step((len(out.data) + 8) // 4 + 3)
                peer.frame_sent(out, self.edge)
                self.model.rx_frame(self.edge, out.data)

    def message(self, conn, payload, tag=1, **kwargs):
        m = self.model.first_beat(self.step(), conn, len(payload), tag, payload, **kwargs)
        return m

    def send(self, conn, m, **kwargs):
        """The engine's frame of message m."""
        return self.engine(conn, "PA", m.seq, m.payload, **kwargs)

    def report(self, conn, tag, reason):
        m = self.model.take_report(self.step(), self.edge - 1, conn, tag, reason)
        return self.model.check_report(m, conn, tag, reason)


def payload(n, fill=0):
    return bytes((fill + i) & 0xFF for i in range(n))


# Registers
def test_register_defaults():
    b = Bench()
    model = M.OeModel()
    for name, value in (("ID", 0x414D4F45), ("VERSION", 1), ("CTRL", 0), ("MAX_FRAME", 1522),
                        ("MSS", 1460), ("TICK_PERIOD", 312), ("RTO_INIT", 200),
                        ("RTO_MAX", 6400), ("RETRY_LIMIT", 8), ("PERSIST_TIME", 200),
                        ("TIME_WAIT", 1000), ("GATE_WINDOW", 64), ("WAIT_BOUND", 256)):
        assert model.reg_read(2000, REG[name])[:2] == (value, 0), name
    assert b.read(REG["STATUS"]) == (1, 0)
    assert model.reg_read(3, REG["STATUS"])[0] & 1 == 0


@pytest.mark.parametrize("name,value", [
    ("MAX_FRAME", 63), ("MAX_FRAME", 1523), ("MSS", 63), ("MSS", 1461), ("TICK_PERIOD", 0),
    ("RTO_INIT", 0), ("RETRY_LIMIT", 0), ("PERSIST_TIME", 0), ("TIME_WAIT", 0)])
def test_register_refusals(name, value):
    b = Bench()
    before = b.read(REG[name])[0]
    assert b.write(REG[name], value) == 1
    assert b.read(REG[name])[0] == before


def test_read_only_write_only_and_unmapped():
    b = Bench()
    for name in ("ID", "VERSION", "STATUS", "HREP_STATUS", "RAW_RX_INFO"):
        assert b.write(REG[name], 5) == 1, name
    assert b.write(REG["LIVE"] + 8, 5) == 1
    assert b.write(REG["CNT_BASE"], 5) == 1
    for name in ("CNT_CLEAR", "CONN_CMD", "HMSG_DATA", "HMSG_SEND", "RAW_TX_DATA",
                 "RAW_TX_SEND", "RAW_RX_DROP"):
        assert b.read(REG[name])[1] == 1, name
    for addr in (0x050, 0x128, 0x13C, 0x1B0, 0x214, 0x31C, 0x48C, 0xFFFC):
        assert b.read(addr)[1] == 1 and b.write(addr, 1) == 1, hex(addr)
    assert b.write(REG["IRQ_MASK"], 0xFF) == 0 and b.read(REG["IRQ_MASK"])[0] == 0xF


def test_entry_write_refusals():
    b = Bench()
    regions = b.model.conns[1].entry[6:]
    for word, value in ((0, 3 | (9 << 16)), (0, 7680 | (10 << 16)), (1, 1020 | (3 << 16)),
                        (3, 510 | (2 << 16)), (2, 0 | (14 << 16))):
        bad = list(regions)
        bad[word] = value
        for index, entry_word in enumerate(b.entry(1, regions=bad)):
            b.write(REG["CONN_STAGE"] + 4 * index, entry_word)
        assert b.command(1, M.CMD_WRITE) == 1, (word, hex(value))
    b.open(1)
    assert b.command(1, M.CMD_WRITE) == 1
    assert b.command(1, M.CMD_OPEN) == 1
    assert b.command(2, M.CMD_CLOSE) == 1
    assert b.command(2, M.CMD_ABORT) == 1


def test_command_while_busy_is_refused():
    b = Bench()
    assert b.model.reg_write(b.step(), REG["CONN_CMD"], 3 | (M.CMD_READ << 8)) == 0
    assert b.model.reg_write(b.step(2), REG["CONN_CMD"], 3 | (M.CMD_READ << 8)) == 1
    value, _, mask = b.model.reg_read(b.edge, REG["STATUS"])
    assert value & 2 and not mask & 2


# Handshake and sending
def test_handshake_takes_the_peer_mss():
    b = Bench()
    b.open(0, mss=1000)
    c = b.model.conns[0]
    assert c.peer_mss == 1000 and c.send_limit == 1000
    assert c.snd_una == seq_add(ISS, 1) == c.snd_nxt
    assert b.model.counters["TX_CONTROL"] == 2 and b.model.counters["RX_FRAMES"] == 1


def test_synack_without_mss_gives_536():
    b = Bench()
    b.open(0)
    model = M.OeModel()
    model.reset(0)
    c = model.conns[0]
    c.entry = b.model.conns[0].entry
    c.state = M.SYN_SENT
    c.snd_una = ISS
    model.segment(2000, c, 77, seq_add(ISS, 1), {"S", "A"}, 1000, b"")
    assert c.state == M.ESTABLISHED and c.peer_mss == 536 and c.irs == 77


def test_syn_sent_drops_other_segments():
    b = Bench()
    for index, word in enumerate(b.entry(0)):
        b.write(REG["CONN_STAGE"] + 4 * index, word)
    b.command(0, M.CMD_WRITE)
    b.command(0, M.CMD_OPEN)
    c = b.model.conns[0]
    assert b.model.segment(b.step(), c, 5, seq_add(ISS, 2), {"S", "A"}, 100, b"") == "dropped"
    assert b.model.segment(b.step(), c, 5, 0, {"R"}, 100, b"") == "dropped"
    assert b.model.segment(b.step(), c, 5, 0, {"S"}, 100, b"") == "dropped"
    assert b.model.counters["RX_SYN_DROP"] == 2 and b.model.counters["RX_RST_DROP"] == 1
    assert c.state == M.SYN_SENT


def test_message_takes_sequence_numbers_and_is_acked():
    b = Bench()
    b.open(0)
    first = b.message(0, payload(100), tag=1)
    second = b.message(0, payload(30, 7), tag=2)
    assert first.seq == seq_add(ISS, 1) and second.seq == seq_add(ISS, 101)
    assert b.send(0, first) == [] and b.send(0, second) == []
    b.peer_frames(0)
    assert first.reason == second.reason == M.ACKED
    assert b.report(0, 1, M.ACKED) == [] and b.report(0, 2, M.ACKED) == []
    assert b.peers[0].check_stream() == [] and b.peers[0].errors == []
    assert b.model.counters["TX_DATA"] == 2


# Admission
def test_drop_reasons_in_order():
    b = Bench()
    assert b.message(0, payload(10)).reason == M.DROP_STATE
    b.open(0, mss=600)
    assert b.message(0, b"").reason == M.DROP_LENGTH
    assert b.message(0, payload(601)).reason == M.DROP_LENGTH
    assert b.message(0, payload(600)).admitted
    spec = b.message(0, payload(8), spec=True, group=3)
    assert spec.admitted
    assert b.message(0, payload(8)).reason == M.DROP_SPEC_BUSY
    assert b.message(0, payload(8), spec=True, group=4).reason == M.DROP_SPEC_BUSY
    assert b.message(0, payload(8), spec=True, group=3).admitted
    # A length over the limit is a length drop even with a group open
    assert b.message(0, payload(700), spec=True, group=3).reason == M.DROP_LENGTH
    for name in ("DROP_STATE", "DROP_LENGTH", "DROP_SPEC_BUSY"):
        assert b.model.counters[name] == {"DROP_STATE": 1, "DROP_LENGTH": 3,
                                          "DROP_SPEC_BUSY": 2}[name]


def test_descriptor_and_buffer_room():
    b = Bench()
    regions = b.model.conns[0].entry[6:]
    regions[0] = 0 | (4 << 16)       # 16 rows, 128 bytes
    regions[1] = 0 | (2 << 16)       # 4 descriptors
    b.open(0, regions=regions)
    m = [b.message(0, payload(40), tag=i) for i in range(3)]
    assert all(x.admitted for x in m)
    assert b.message(0, payload(9), tag=9).reason == M.DROP_BUFFER   # 15 rows held
    assert b.message(0, payload(8), tag=10).admitted
    assert b.message(0, payload(8), tag=11).reason == M.DROP_DESC
    # Room comes back only when the report is taken
    for x in m:
        b.send(0, x)
    b.peer_frames(0)
    assert m[0].reason == M.ACKED
    assert b.message(0, payload(8), tag=12).reason == M.DROP_DESC
    b.report(0, 0, M.ACKED)
    assert b.message(0, payload(8), tag=13).admitted


# Groups
def test_cancel_gives_the_sequence_numbers_back():
    b = Bench()
    b.open(0)
    b.open(1)
    plain = b.message(0, payload(20), tag=1)
    a = b.message(0, payload(20), tag=2, spec=True, group=5)
    c1 = b.message(1, payload(20), tag=3, spec=True, group=5)
    covered = b.model.resolve(b.step(), 5, False)
    assert set(covered) == {a, c1}
    assert a.reason == c1.reason == M.CANCELLED
    assert b.model.conns[0].snd_nxt == a.seq and b.model.conns[1].snd_nxt == c1.seq
    reuse = b.message(0, payload(10), tag=4)
    assert reuse.seq == a.seq and plain.live
    assert b.model.counters["CANCELLED"] == 2
    # The peer's stream holds the plain message and the reuse, never the cancelled one
    b.send(0, plain)
    b.send(0, reuse)
    assert b.peers[0].errors == []
    assert b.model.expected_stream(0) == plain.payload + reuse.payload


def test_resolve_in_the_first_beat_edge_and_not_remembered():
    b = Bench()
    b.open(0)
    edge = b.step()
    m = b.model.first_beat(edge, 0, 16, 1, payload(16), spec=True, group=2)
    b.model.resolve(edge, 2, True)
    assert m.resolved and b.model.conns[0].group is None
    later = b.message(0, payload(16), tag=2, spec=True, group=2)
    assert not later.resolved and b.model.conns[0].group == 2
    assert b.model.resolve(b.step(), 7, False) == []
    assert later.live


def test_resolve_timeout_on_a_max_frame():
    b = Bench()
    b.open(0)
    b.write(REG["MAX_FRAME"], 128)
    m = b.message(0, payload(20), spec=True, group=1)
    other = b.open(1)
    n = b.message(1, payload(20), tag=5, spec=True, group=1)
    problems = b.send(0, m, poison=True, extra_pad=128 - 4 - 74)
    assert problems == []
    assert m.reason == n.reason == M.RESOLVE_TIMEOUT
    assert b.model.counters["RESOLVE_TIMEOUT"] == 2 and other.errors == []


def test_spec_frame_good_before_its_commit_is_flagged():
    b = Bench()
    b.open(0)
    m = b.message(0, payload(20), spec=True, group=1)
    assert any("unresolved" in p for p in b.send(0, m))


def test_cancelled_message_fcs_rules():
    b = Bench()
    b.open(0)
    m = b.message(0, payload(20), spec=True, group=1)
    n = b.step()
    b.model.resolve(n, 1, False)
    late = b.send(0, m, start=n + 4, poison=True)
    assert any("after its removal" in p for p in late)
    m2 = b.message(0, payload(20), spec=True, group=1)
    n = b.step()
    b.model.resolve(n, 1, False)
    assert b.send(0, m2, start=n + 3, poison=True) == []
    m3 = b.message(0, payload(20), tag=3, spec=True, group=1)
    n = b.step()
    b.model.resolve(n, 1, False)
    assert any("good FCS" in p for p in b.send(0, m3, start=n + 2))


# Gate rejects
def gate_bench():
    b = Bench()
    b.write(REG["CTRL"], 1)
    b.open(0)
    return b


def test_gate_reject_rewinds_from_the_first_good_frame():
    b = gate_bench()
    ms = [b.message(0, payload(12, i), tag=i) for i in range(3)]
    for m in ms:
        assert b.send(0, m) == []
    spec = b.message(0, payload(12), tag=9, spec=True, group=4)
    assert b.model.gate_reject(b.step(), 0, ms[1].seq) == "rewind"
    assert [m.reason for m in ms] == [None, M.GATE_REJECTED, M.BEHIND_REJECT]
    assert spec.reason == M.BEHIND_REJECT and b.model.conns[0].group is None
    assert b.model.conns[0].snd_nxt == ms[1].seq
    assert b.model.counters["GATE_REJECT"] == 1
    assert b.model.expected_stream(0) == ms[0].payload


def test_gate_ignores_resends_poisoned_frames_and_old_entries():
    b = gate_bench()
    m = b.message(0, payload(12), tag=1)
    b.send(0, m)
    b.send(0, m)
    queue = list(b.model.gate_queue)
    assert [e.first_good for e in queue] == [True, False]
    b.model.gate_queue.popleft()
    assert b.model.gate_reject(b.step(), 0, m.seq) == "ignored"
    # A matched entry takes one reject only, so the same reject now matches nothing
    assert b.model.gate_reject(b.step(), 0, m.seq) == "ignored"
    assert not [e for e in b.model.gate_queue if not e.closed]
    assert b.model.gate_reject(b.step(), 1, m.seq) == "ignored"
    assert b.model.gate_reject(b.step(), 0, m.seq, tcp=False) is None
    late = b.message(0, payload(12), tag=2)
    b.send(0, late)
    assert b.model.gate_reject(b.step(70), 0, late.seq) == "ignored"
    assert late.live and b.model.counters["GATE_IGNORED"] == 4


def test_gate_reject_covers_a_same_edge_admission():
    b = gate_bench()
    m = b.message(0, payload(12), tag=1)
    b.send(0, m)
    edge = b.step()
    new = b.model.first_beat(edge, 0, 12, 2, payload(12))
    assert b.model.gate_reject(edge, 0, m.seq) == "rewind"
    assert new.reason == M.BEHIND_REJECT


# Acknowledgements
def ack_segment(b, conn, ack, window=8192, seq=None, payload_bytes=b"", flags=("A",)):
    c = b.model.conns[conn]
    return b.model.segment(b.step(), c, c.rcv_nxt if seq is None else seq, ack, set(flags),
                           window, payload_bytes)


def test_duplicate_acks_and_fast_retransmit():
    b = Bench()
    b.open(0, window=8192)
    c = b.model.conns[0]
    ms = [b.message(0, payload(50, i), tag=i) for i in range(4)]
    for m in ms:
        b.send(0, m)
    for _ in range(3):
        ack_segment(b, 0, c.snd_una)
    assert b.model.counters["DUP_ACKS"] == 3 and b.model.counters["FAST_RETRANSMIT"] == 1
    # A changed window is not a duplicate
    ack_segment(b, 0, c.snd_una, window=4000)
    assert b.model.counters["DUP_ACKS"] == 3
    assert b.send(0, ms[0]) == [] and b.model.counters["RTO"] == 0
    # The rest follow from SND.PTR as backlog, with no timeout
    assert b.send(0, ms[1]) == [] and b.model.counters["RTO"] == 0
    assert b.model.counters["TX_RESEND"] == 2


def test_window_taken_by_wl1_and_wl2():
    b = Bench()
    b.open(0, window=8192)
    c = b.model.conns[0]
    m = b.message(0, payload(50))
    b.send(0, m)
    seq = c.rcv_nxt
    ack_segment(b, 0, m.end_seq, window=1000, seq=seq)
    assert c.snd_wnd == 1000 and c.wl2 == m.end_seq
    # An older SEG.SEQ leaves the window, the same SEG.SEQ and SEG.ACK take it
    ack_segment(b, 0, c.snd_una, window=5, seq=seq_add(seq, -1 & M.MASK32))
    assert c.snd_wnd == 1000
    ack_segment(b, 0, c.snd_una, window=700, seq=seq)
    assert c.snd_wnd == 700
    ack_segment(b, 0, seq_add(c.snd_max, 1), window=3)
    assert b.model.counters["RX_ACK_UNSENT"] == 1 and c.snd_wnd == 700


def test_data_past_the_window_is_flagged():
    b = Bench()
    b.open(0, window=100)
    m = b.message(0, payload(120))
    assert any("past the window" in p for p in b.send(0, m))


def test_resend_of_an_acknowledged_message():
    b = Bench()
    b.open(0)
    first, second = (b.message(0, payload(40, k), tag=k) for k in (1, 2))
    # Poisoned only when the report is taken while the resend is on the wire
    for m in (first, second):
        b.send(0, m)
        start = b.step()
        b.peer_frames(0)
        assert m.reason == M.ACKED
        if m is second:
            assert b.report(0, 2, M.ACKED) == []
            start = b.edge - 2
        problems = b.send(0, m, poison=True, start=start)
        assert bool(problems) == (m is first), problems
        if m is first:
            assert b.report(0, 1, M.ACKED) == []
    # Only the first resend started before its acknowledgement
    assert b.model.counters["RTO"] == 1


def test_retransmission_is_counted_as_a_timeout():
    b = Bench()
    b.open(0)
    m = b.message(0, payload(40))
    b.send(0, m)
    rto = b.model.conns[0].rto
    assert b.send(0, m) == []
    assert b.model.counters["RTO"] == 1 and b.model.conns[0].rto == 2 * rto
    b.peer_frames(0)
    assert m.reason == M.ACKED and b.model.conns[0].rto == b.model.regs["RTO_INIT"]


# Receive
def rx_data(b, conn, offset, length, fin=False):
    peer = b.peers[conn]
    peer.segment(b.step(), offset, length, fin=fin)
    b.peer_frames(conn, advance=0)


def test_receive_in_order_trims_overlaps_and_drops_gaps():
    b = Bench()
    peer = b.open(0)
    c = b.model.conns[0]
    peer.manual = True
    peer.send(payload(300, 3))
    rx_data(b, 0, 0, 100)
    rx_data(b, 0, 50, 100)            # overlaps the first, trimmed at its front
    rx_data(b, 0, 200, 50)            # after RCV.NXT, dropped
    rx_data(b, 0, 20, 30)             # wholly before RCV.NXT
    assert [len(s.data) for s in c.rx_pending] == [100, 50]
    assert bytes(c.rx_stream) == payload(150, 3)
    for name, value in (("RX_SEGMENTS", 2), ("RX_OUT_OF_ORDER", 1), ("RX_DUPLICATE", 1)):
        assert b.model.counters[name] == value, name
    assert b.model.deliver(b.step(), 0, payload(100, 3), False) == []
    assert b.model.deliver(b.step(), 0, payload(50, 103), False) == []
    assert b.model.deliver(b.step(), 0, b"x", False) != []


def test_receive_window_counts_rows_and_descriptors():
    b = Bench()
    regions = b.model.conns[0].entry[6:]
    regions[2] = 0 | (3 << 16)          # 8 rows, 64 bytes
    regions[3] = 0 | (2 << 16)          # 4 segment descriptors
    peer = b.open(0, regions=regions)
    c = b.model.conns[0]
    assert c.rcv_wnd() == 64
    peer.manual = True
    peer.send(payload(64))
    rx_data(b, 0, 0, 1)
    assert c.rcv_wnd() == 56              # one byte takes a row
    rx_data(b, 0, 1, 9)
    rx_data(b, 0, 10, 1)
    assert c.rcv_wnd() == 32
    rx_data(b, 0, 11, 1)
    assert c.rcv_wnd() == 0               # every descriptor in use
    b.model.deliver(b.step(), 0, payload(1), False)
    assert c.rcv_wnd() == 8 * (8 - 4)


def test_window_counts_the_segment_its_ack_covers():
    b = Bench()
    regions = b.model.conns[0].entry[6:]
    regions[3] = 0 | (1 << 16)          # 2 segment descriptors
    peer = b.open(0, regions=regions)
    c = b.model.conns[0]
    peer.manual = True
    peer.send(payload(300))
    rx_data(b, 0, 0, 100)
    stale = b.engine(0, "A", c.snd_nxt, window=8 * 512)
    assert any("window 4096 outside" in p for p in stale), stale
    assert b.engine(0, "A", c.snd_nxt) == [] and c.rcv_wnd() == 8 * (512 - 13)
    rx_data(b, 0, 100, 100)
    assert any("window" in p for p in b.engine(0, "A", c.snd_nxt, window=8 * (512 - 13)))
    assert b.engine(0, "A", c.snd_nxt, window=0) == []
    # A window formed before the second segment, with its older acknowledgement, is fine
    assert b.engine(0, "A", c.snd_nxt, ack=c.rx_segments[0].end,
                    window=8 * (512 - 13)) == []


def test_rows_in_the_delivery_queue_may_be_free():
    b = Bench()
    peer = b.open(0)
    c = b.model.conns[0]
    peer.manual = True
    peer.send(payload(200))
    rx_data(b, 0, 0, 32)                # 4 rows, fits the delivery queue
    rx_data(b, 0, 32, 100)
    assert b.engine(0, "A", c.snd_nxt, window=8 * (512 - 13)) == []
    assert b.engine(0, "A", c.snd_nxt, window=8 * (512 - 4)) != []
    # Once the first burst is on the port, the next segment's rows count from its start
    b.model.burst_started(b.step(), 0)
    rx_data(b, 0, 132, 24)
    assert b.engine(0, "A", c.snd_nxt, window=8 * (512 - 16)) == []
    assert b.engine(0, "A", c.snd_nxt, window=8 * (512 - 13)) != []


def test_owed_ack_outlives_a_poisoned_frame():
    b = Bench()
    peer = b.open(0)
    c = b.model.conns[0]
    assert b.model.owed_problems() == []
    peer.manual = True
    peer.send(payload(10))
    rx_data(b, 0, 0, 10)
    owed = c.ack_owed[0]
    assert c.ack_owed[2] == c.rcv_nxt
    m = b.message(0, payload(20), spec=True, group=1)
    cancel = b.step()
    b.model.resolve(cancel, 1, False)
    assert b.send(0, m, poison=True, start=cancel) == []
    assert b.model.owed_problems() != [] and c.ack_owed[0] == owed
    assert b.engine(0, "A", c.snd_nxt) == []
    assert b.model.owed_problems() == []
    assert c.owed_log[-1][:2] == ("ack", owed)


def test_gate_reject_owes_an_ack():
    b = gate_bench()
    c = b.model.conns[0]
    m = b.message(0, payload(12))
    assert b.send(0, m) == [] and c.ack_owed is None
    assert b.model.gate_reject(b.step(), 0, m.seq) == "rewind"
    assert c.ack_owed is not None and b.model.last_match.message is m
    assert b.engine(0, "A", c.snd_nxt) == [] and c.ack_owed is None
    # A reject that matches no queue entry owes nothing
    assert b.model.gate_reject(b.step(), 0, m.seq) == "ignored"
    assert c.ack_owed is None


def test_window_update_threshold_of_a_small_region():
    b = Bench()
    regions = b.model.conns[0].entry[6:]
    regions[2] = 0 | (7 << 16)          # 128 rows, 1,024 bytes
    peer = b.open(0, regions=regions)
    c = b.model.conns[0]
    assert c.send_limit == 1460 and c.update_threshold == 512
    peer.manual = True
    peer.send(payload(1024))
    for k in range(8):
        rx_data(b, 0, 128 * k, 128)
    assert c.rcv_wnd() == 0
    assert b.engine(0, "A", c.snd_nxt) == [] and c.ack_owed is None
    for k in range(3):
        b.model.deliver(b.step(), 0, payload(1024)[128 * k:128 * (k + 1)], False)
    assert c.rcv_wnd() == 384 and c.update_owed is None
    b.model.deliver(b.step(), 0, payload(1024)[384:512], False)
    assert c.rcv_wnd() == 512 and c.update_owed is not None
    assert [p for p in b.model.owed_problems() if "window update" in p]
    assert b.engine(0, "A", c.snd_nxt) == [] and c.update_owed is None


@pytest.mark.parametrize("window,probe_allowed", [(65535, False), (1516, False), (1000, True)])
def test_probe_only_while_the_message_does_not_fit(window, probe_allowed):
    b = Bench()
    b.write(REG["TICK_PERIOD"], 1)
    b.write(REG["PERSIST_TIME"], 100)
    b.open(0, window=window)
    c = b.model.conns[0]
    b.message(0, payload(1400))
    b.step(110)
    problems = b.engine(0, "A", seq_add(c.snd_nxt, M.MASK32))
    assert bool([p for p in problems if "probe" in p]) != probe_allowed, problems


def test_peer_fin_and_our_close():
    b = Bench()
    peer = b.open(0)
    c = b.model.conns[0]
    m = b.message(0, payload(10))
    peer.send(payload(20), fin=True)
    peer._push(b.step())
    b.peer_frames(0, advance=0)
    assert c.state == M.CLOSE_WAIT and c.rx_pending[-1].eos
    assert b.message(0, payload(10), tag=2).admitted
    assert b.command(0, M.CMD_CLOSE) == 0 and c.state == M.LAST_ACK
    assert b.message(0, payload(10), tag=3).reason == M.DROP_STATE
    for x in c.held:
        b.send(0, x)
    assert b.engine(0, "FA", c.snd_nxt) == []
    b.peer_frames(0)
    assert c.state == M.CLOSED and m.reason == M.ACKED


def test_close_then_peer_fin_goes_through_time_wait():
    b = Bench()
    peer = b.open(0)
    c = b.model.conns[0]
    assert b.command(0, M.CMD_CLOSE) == 0 and c.state == M.FIN_WAIT_1
    assert b.engine(0, "FA", c.snd_nxt) == []
    b.peer_frames(0)
    assert c.state == M.FIN_WAIT_2
    peer.send(b"", fin=True)
    peer._push(b.step())
    b.peer_frames(0, advance=0)
    assert c.state == M.TIME_WAIT
    b.model.time_wait_done(b.step(), 0)
    assert c.state == M.CLOSED


# Aborts and reports
def test_abort_reports_outstanding_and_owes_an_rst():
    b = Bench()
    b.open(0)
    c = b.model.conns[0]
    a = b.message(0, payload(10), tag=1)
    g = b.message(0, payload(10), tag=2, spec=True, group=6)
    b.send(0, a)
    assert b.command(0, M.CMD_ABORT) == 0
    assert a.reason == g.reason == M.ABORTED and c.state == M.CLOSED
    assert c.rst_due and c.rst_seq == a.end_seq
    assert b.model.irq_value() & M.IRQ_ABORT and b.model.counters["ABORTS"] == 1
    assert b.report(0, 1, M.ABORTED) == [] and b.report(0, 2, M.ABORTED) == []


def test_accepted_rst_aborts_without_an_rst():
    b = Bench()
    b.open(0)
    c = b.model.conns[0]
    m = b.message(0, payload(10))
    assert b.model.segment(b.step(), c, seq_add(c.rcv_nxt, 1), 0, {"R"}, 0, b"") == "dropped"
    assert b.model.segment(b.step(), c, c.rcv_nxt, 0, {"R"}, 0, b"") == "rst"
    assert not c.rst_due and m.reason == M.ABORTED


def test_report_order_and_drop_before_later_events():
    b = Bench()
    b.open(0)
    first = b.message(0, payload(10), tag=1)
    drop = b.message(0, b"", tag=2)
    b.send(0, first)
    b.peer_frames(0)
    problems = b.report(0, 1, M.ACKED)
    assert any("drop report" in p for p in problems)
    assert b.report(0, 2, M.DROP_LENGTH) == []
    m = b.message(0, payload(10), tag=3)
    assert any("not ended" in p for p in b.report(0, 3, M.ACKED))
    assert m.live and drop.reason == M.DROP_LENGTH


# Host messages and raw frames
def test_host_message_refusals_and_report():
    b = Bench()
    b.open(0)
    b.write(REG["HMSG_DATA"], 0x04030201)
    assert b.write(REG["HMSG_SEND"], 5 | (0 << 12) | (7 << 16)) == 1
    b.write(REG["HMSG_DATA"], 0x08070605)
    assert b.write(REG["HMSG_SEND"], 5 | (0 << 12) | (7 << 16)) == 0
    assert b.read(REG["HMSG_STATUS"])[0] & 0x3FF == 0
    m = b.model.messages[-1]
    assert m.host and m.payload == bytes([1, 2, 3, 4, 5])
    b.send(0, m)
    b.peer_frames(0)
    value = b.read(REG["HREP_POP"])[0]
    assert value == (7 | (0 << 16) | (M.ACKED << 20) | (1 << 31))
    assert b.read(REG["HREP_POP"])[0] == 0


def test_raw_frames_both_ways():
    b = Bench()
    assert b.write(REG["RAW_TX_SEND"], 20) == 1
    for i in range(5):
        b.write(REG["RAW_TX_DATA"], 0x11111111 * i)
    assert b.write(REG["RAW_TX_SEND"], 13) == 1
    assert b.write(REG["RAW_TX_SEND"], 20) == 0
    assert b.write(REG["RAW_TX_SEND"], 14) == 1
    want = b"".join((0x11111111 * i).to_bytes(4, "little") for i in range(5))
    assert b.model.tx_frame(5000, 5017, 5019, want.ljust(60, b"\0"), True) == []
    arp = pad(bytes(Ether(dst="ff:ff:ff:ff:ff:ff", src="02:00:00:00:00:99", type=0x0806)
                    / Raw(bytes(28))))
    assert b.model.rx_frame(b.step(), with_fcs(arp)) == "raw"
    stray = pad(bytes(Ether(dst=mac_text(LOCAL_MAC), src="02:00:00:00:00:99")
                      / IP(src="10.9.9.9", dst=ip_text(LOCAL_IP)) / TCP(sport=1, dport=2)))
    assert b.model.rx_frame(b.step(), with_fcs(stray)) == "raw"
    info = b.read(REG["RAW_RX_INFO"])[0]
    assert info == (1 << 31) | 60
    first = b.read(REG["RAW_RX_DATA"])[0]
    assert first == int.from_bytes(arp[:4], "little")
    b.write(REG["RAW_RX_DROP"], 0)
    assert b.read(REG["RAW_RX_INFO"])[0] == (1 << 31) | (1 << 16) | 60
    assert b.model.counters["RX_RAW"] == 2 and b.model.irq_value() & M.IRQ_RAW_RX


def test_receive_checks_count_their_reasons():
    b = Bench()
    peer = b.open(0)
    peer.send(payload(10))
    good = peer.segment(b.step(), 0, 10)
    peer.outbox.clear()
    frame = bytearray(good.data)
    bad_ip = bytearray(frame)
    bad_ip[24] ^= 1
    assert b.model.rx_frame(b.step(), with_fcs(bytes(bad_ip[:-4]))) == "ip"
    bad_tcp = bytearray(frame)
    bad_tcp[60] ^= 1
    assert b.model.rx_frame(b.step(), with_fcs(bytes(bad_tcp[:-4]))) == "tcp"
    assert b.model.rx_frame(b.step(), bytes(frame[:-4]) + b"\0\0\0\0") == "mac"
    assert fcs_state(frame) == "good"
    assert b.model.counters["RX_IP_CSUM"] == 1 and b.model.counters["RX_TCP_CSUM"] == 1
    assert b.model.counters["RX_MAC_FAIL"] == 1


def test_cut_through_underrun_and_sum_mismatch_poison_the_first_frame():
    b = Bench()
    b.open(0)
    m = b.message(0, payload(40), sum_valid=True, sum_value=oc_sum(payload(40)) ^ 1)
    assert b.send(0, m, poison=True) == []
    assert b.send(0, m) == []
    assert b.model.counters["SUM_MISMATCH"] == 1 and b.model.counters["RTO"] == 0
    late = b.message(0, payload(40), tag=2, sum_valid=True, sum_value=oc_sum(payload(40)))
    b.model.payload_done(late, payload(40), late_edge=b.edge + 30)
    assert b.send(0, late, poison=True) == []
    assert b.send(0, late) == []
    assert b.model.counters["UNDERRUN"] == 1
    b.peer_frames(0)
    assert late.reason == M.ACKED and b.peers[0].poisoned_seen == 2


def test_vlan_frames_check_the_tag():
    b = Bench()
    b.open(0, vlan=0x2005)
    m = b.message(0, payload(3))
    assert b.send(0, m) == []
    b.peer_frames(0)
    assert m.reason == M.ACKED


def test_host_report_queue_limit():
    b = Bench()
    b.open(0, window=65535)
    results = []
    for tag in range(16):
        b.write(REG["HMSG_DATA"], tag)
        results.append(b.write(REG["HMSG_SEND"], 4 | (tag << 16)))
    assert results == [0] * 15 + [1]
    value, _ = b.read(REG["HREP_STATUS"])
    assert value == 15 << 8


def test_raw_receive_fifo_drops_what_does_not_fit():
    b = Bench()
    frame = with_fcs(pad(bytes(Ether(dst=mac_text(LOCAL_MAC), src="02:00:00:00:00:99",
                                      type=0x0806) / Raw(bytes(486)))))
    results = [b.model.rx_frame(b.step(), frame) for _ in range(5)]
    assert results == ["raw"] * 4 + ["raw drop"]
    assert b.model.counters["RX_RAW_DROP"] == 1


def test_abort_then_open_keeps_the_owed_reports():
    b = Bench()
    b.open(0)
    m = b.message(0, payload(10), tag=4)
    b.command(0, M.CMD_ABORT)
    assert b.command(0, M.CMD_WRITE) == 1      # its report is still owed
    assert b.command(0, M.CMD_OPEN) == 0 and m.reason == M.ABORTED
    assert b.report(0, 4, M.ABORTED) == []


def test_interrupt_levels_follow_the_mask():
    b = Bench()
    b.open(0)
    assert b.model.irq_value() & M.IRQ_STATE and not b.model.irq_level()
    b.write(REG["IRQ_MASK"], M.IRQ_STATE)
    assert b.model.irq_level() == 1
    b.write(REG["IRQ_STATUS"], M.IRQ_STATE)
    assert b.model.irq_level() == 0
    b.write(REG["IRQ_STATUS"], M.IRQ_RAW_RX | M.IRQ_HOST_REPORT)
    assert b.read(REG["IRQ_STATUS"])[0] == 0


def test_time_wait_bounds_follow_the_tick():
    b = Bench()
    b.write(REG["TICK_PERIOD"], 10)
    b.write(REG["TIME_WAIT"], 7)
    b.open(0)
    c = b.model.conns[0]
    c.state, c.state_edge = M.TIME_WAIT, 5000
    low, high = b.model.time_wait_bounds(0)
    assert low == 5070 and 5080 + M.TIMER_SCAN <= high <= 5090 + M.TIMER_SCAN
