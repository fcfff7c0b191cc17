"""TCP peer standing for the exchange gateway on the far side of the engine's port."""

import zlib

from scapy.all import IP, TCP, Dot1Q, Ether, Raw

from model.amb_oe_model import MASK32, seq_add, seq_diff, seq_le, seq_lt


def with_fcs(frame, poison=False):
    crc = zlib.crc32(bytes(frame)) & MASK32
    if poison:
        crc ^= MASK32
    return bytes(frame) + crc.to_bytes(4, "little")


def pad(frame):
    frame = bytes(frame)
    return frame + bytes(max(0, 60 - len(frame)))


def fcs_state(frame):
    """'good', 'poisoned' or 'wrong' for a frame with its FCS."""
    crc = zlib.crc32(bytes(frame[:-4])) & MASK32
    fcs = int.from_bytes(frame[-4:], "little")
    if fcs == crc:
        return "good"
    if fcs == crc ^ MASK32:
        return "poisoned"
    return "wrong"


def ip_text(value):
    return ".".join(str((value >> s) & 0xFF) for s in (24, 16, 8, 0))


def mac_text(data):
    return ":".join("%02x" % b for b in data)


class Outgoing:
    """A frame the peer wants on the engine's receive pins from edge due on."""

    def __init__(self, due, data, what):
        self.due = due
        self.data = data
        self.what = what


class Peer:
    """One gateway connection: answers the SYN, reassembles the engine's stream, checks
    it against the model, acknowledges, advertises its window and sends its own data."""

    def __init__(self, model, conn, peer_ip, peer_port, peer_mac, local_ip, local_port,
                 local_mac, vlan=None, iss=0x1000_0000, mss=1460, capacity=16384,
                 ack_delay=8, rto_cycles=600):
        self.model = model
        self.conn = conn
        self.peer_ip = peer_ip
        self.peer_port = peer_port
        self.peer_mac = peer_mac
        self.local_ip = local_ip
        self.local_port = local_port
        self.local_mac = local_mac
        self.vlan = vlan
        self.iss = iss
        self.mss = mss
        self.capacity = capacity
        self.ack_delay = ack_delay
        self.rto_cycles = rto_cycles
        self.manual = False
        self.errors = []
        self.outbox = []
        self.reset()

    def reset(self):
        self.state = "listen"
        self.irs = None
        self.rcv_nxt = None
        self.stream = bytearray()
        self.segments = []
        self.app_read = 0
        self.right_edges = []
        self.advertised = None
        self.ack_due = None
        self.fin_received = False
        self.rst_received = False
        self.dut_mss = None
        self.dut_ack = None
        self.dut_wnd = 0
        self.views = []
        self.send_buffer = bytearray()
        self.snd_una = seq_add(self.iss, 1)
        self.snd_nxt = seq_add(self.iss, 1)
        self.fin_queued = False
        self.fin_sent = False
        self.last_send = None
        self.drop_plan = []
        self.dropped = []
        self.frames_seen = 0
        self.poisoned_seen = 0
        self.outbox = []

    def error(self, edge, text):
        self.errors.append("edge %d, peer of conn %d: %s" % (edge, self.conn, text))

    # Frames from the engine
    def on_frame(self, start, end, frame):
        """Take a frame of this connection at the edge its /T/ was seen."""
        self.frames_seen += 1
        state = fcs_state(frame)
        if state == "poisoned":
            self.poisoned_seen += 1
            return
        if state != "good":
            self.error(end, "frame with a wrong FCS")
            return
        pkt = Ether(bytes(frame[:-4]))
        if TCP not in pkt:
            self.error(end, "frame without TCP")
            return
        tcp = pkt[TCP]
        payload = bytes(tcp.payload)[:pkt[IP].len - 4 * pkt[IP].ihl - 4 * tcp.dataofs]
        flags = str(tcp.flags)
        for plan in list(self.drop_plan):
            if plan(tcp.seq, payload, flags):
                self.drop_plan.remove(plan)
                self.dropped.append((end, tcp.seq, len(payload)))
                return

        # A fresh SYN starts the connection again
        if "S" in flags:
            mss = [value for kind, value in tcp.options if kind == "MSS"]
            if not mss:
                self.error(end, "SYN without an MSS option")
            self.dut_mss = mss[0] if mss else 536
            if self.state != "listen" and self.irs == tcp.seq:
                self._synack(end)
                return
            self.reset_receive(tcp.seq)
            self._synack(end)
            return
        if self.state == "listen":
            self.error(end, "segment %s before any SYN" % flags)
            return
        if "R" in flags:
            self.rst_received = True
            self.state = "closed"
            return
        if "A" in flags:
            self._take_ack(end, tcp.ack, tcp.window)
            if self.state == "syn_received" and tcp.ack == seq_add(self.iss, 1):
                self.state = "established"

        # Data, in order only
        if payload:
            self._take_data(start, end, tcp.seq, payload)
        elif "F" not in flags and tcp.seq != self.rcv_nxt:
            self.owe_ack(end, now=True)
        if "F" in flags:
            if seq_add(tcp.seq, len(payload)) == self.rcv_nxt and not self.fin_received:
                self.fin_received = True
                self.rcv_nxt = seq_add(self.rcv_nxt, 1)
            self.owe_ack(end, now=True)

    def reset_receive(self, irs):
        self.irs = irs
        self.rcv_nxt = seq_add(irs, 1)
        self.stream = bytearray()
        self.segments = []
        self.app_read = 0
        self.right_edges = []
        self.fin_received = False
        self.rst_received = False
        self.snd_una = seq_add(self.iss, 1)
        self.snd_nxt = seq_add(self.iss, 1)
        self.send_buffer = bytearray()
        self.fin_queued = self.fin_sent = False
        self.state = "syn_received"

    def _take_data(self, start, end, seq, payload):
        if seq != self.rcv_nxt:
            self.owe_ack(end, now=True)
            return
        last = seq_add(seq, len(payload))
        edge = self.right_edge_before(start)
        if edge is None or seq_lt(edge, last):
            self.error(end, "data 0x%x to 0x%x past the advertised edge %s" % (
                seq, last, "none" if edge is None else "0x%x" % edge))
        message = self.model.stream_message(self.conn, seq, payload)
        if message is None:
            self.error(end, "segment at 0x%x of %d bytes is no whole live message" % (
                seq, len(payload)))
        self.stream += payload
        self.segments.append((seq, payload, end))
        self.rcv_nxt = last
        self.owe_ack(end)

    def _take_ack(self, edge, ack, window):
        self.views.append((edge, ack, window))
        if self.dut_ack is None or seq_le(self.dut_ack, ack):
            self.dut_ack = ack
            self.dut_wnd = window
        if seq_lt(self.snd_una, ack) and seq_le(ack, self.snd_nxt):
            self.snd_una = ack
        elif seq_lt(self.snd_nxt, ack):
            self.error(edge, "engine acknowledges 0x%x, past what was sent 0x%x" % (
                ack, self.snd_nxt))

    # Window
    def window(self):
        if self.rcv_nxt is None:
            return min(self.capacity, 65535)
        free = max(0, self.capacity - (len(self.stream) - self.app_read))
        value = min(free, 65535)
        if self.advertised is not None:
            # Never move the right edge back
            value = max(value, seq_diff(self.advertised, self.rcv_nxt))
        return value

    def read(self, nbytes=None, edge=0):
        """The application takes data, which opens the window and owes an update."""
        unread = len(self.stream) - self.app_read
        self.app_read += unread if nbytes is None else min(nbytes, unread)
        self.owe_ack(edge, now=True)

    def right_edge_before(self, start):
        edges = [value for done, value in self.right_edges if done is not None and done <= start]
        best = None
        for value in edges:
            if best is None or seq_lt(best, value):
                best = value
        return best

    # Frames to the engine
    def owe_ack(self, edge, now=False):
        due = edge + (1 if now else self.ack_delay)
        if self.ack_due is None or due < self.ack_due:
            self.ack_due = due

    def _build(self, flags, seq, ack, payload=b"", options=None, window=None):
        eth = Ether(dst=mac_text(self.local_mac), src=mac_text(self.peer_mac))
        if self.vlan is not None:
            eth = eth / Dot1Q(prio=self.vlan >> 13, dei=(self.vlan >> 12) & 1,
                              vlan=self.vlan & 0xFFF)
        tcp = TCP(sport=self.peer_port, dport=self.local_port, seq=seq, ack=ack, flags=flags,
                  window=self.window() if window is None else window, options=options or [])
        pkt = eth / IP(src=ip_text(self.peer_ip), dst=ip_text(self.local_ip), flags="DF") / tcp
        if payload:
            pkt = pkt / Raw(bytes(payload))
        return pad(bytes(pkt))

    def _queue(self, due, flags, seq, payload=b"", options=None, what="", poison=False):
        ack = self.rcv_nxt if self.rcv_nxt is not None else 0
        body = self._build(flags, seq, ack, payload, options)
        frame = Outgoing(due, with_fcs(body, poison), what or flags)
        frame.right_edge = None if self.rcv_nxt is None else seq_add(self.rcv_nxt,
                                                                     self.window())
        frame.poison = poison
        self.outbox.append(frame)
        if "A" in flags and not poison and self.rcv_nxt is not None:
            self.ack_due = None
            self.advertised = frame.right_edge
        return frame

    def _synack(self, edge):
        self._queue(edge + 1, "SA", self.iss, options=[("MSS", self.mss)], what="SYN-ACK")

    def frame_sent(self, frame, edge):
        """The env saw the frame's last word on the pins."""
        if getattr(frame, "right_edge", None) is not None and not frame.poison:
            self.right_edges.append((edge, frame.right_edge))

    def due(self, edge):
        """Frames to put on the pins now, in order."""
        if self.state in ("closed", "listen"):
            self.ack_due = None
        if self.ack_due is not None and edge >= self.ack_due and self.rcv_nxt is not None:
            self._queue(edge, "A", self.snd_nxt, what="ACK")
        self._push(edge)
        if not self.manual and self.last_send is not None \
                and seq_lt(self.snd_una, self.snd_nxt) \
                and edge - self.last_send > self.rto_cycles:
            self.snd_nxt = self.snd_una
            self.fin_sent = False
            self._push(edge)
        ready = [f for f in self.outbox if f.due <= edge]
        self.outbox = [f for f in self.outbox if f.due > edge]
        return ready

    # Data the peer sends
    def send(self, data, fin=False):
        """Queue stream data, sent as the engine's window allows unless the test sends its
        segments itself (manual)."""
        self.send_buffer += data
        self.fin_queued = self.fin_queued or fin

    def _push(self, edge):
        if self.manual:
            return
        if self.state not in ("established", "syn_received") or self.dut_ack is None:
            return
        limit = min(self.mss, self.dut_mss or 536)
        base = seq_add(self.iss, 1)
        while True:
            offset = seq_diff(self.snd_nxt, base)
            room = seq_diff(seq_add(self.dut_ack, self.dut_wnd), self.snd_nxt)
            length = min(limit, len(self.send_buffer) - offset, room)
            if length <= 0:
                break
            self.segment(edge, offset, length)
        offset = seq_diff(self.snd_nxt, base)
        if self.fin_queued and not self.fin_sent and offset == len(self.send_buffer):
            self._queue(edge, "FA", self.snd_nxt, what="FIN")
            self.fin_sent = True
            self.snd_nxt = seq_add(self.snd_nxt, 1)
            self.last_send = edge

    def segment(self, edge, offset, length, fin=False, advance=True, poison=False):
        """Send stream bytes offset to offset + length - 1 as one segment, in or out of
        order, to test the engine's acceptance."""
        seq = seq_add(seq_add(self.iss, 1), offset)
        payload = bytes(self.send_buffer[offset:offset + length])
        frame = self._queue(edge, "FPA" if fin else "PA", seq, payload,
                            what="data %d+%d" % (offset, length), poison=poison)
        end = seq_add(seq, length + int(fin))
        if advance and seq_lt(self.snd_nxt, end):
            self.snd_nxt = end
        self.last_send = edge
        return frame

    def rst(self, edge):
        frame = self._queue(edge, "R", self.snd_nxt, what="RST")
        self.state = "closed"
        self.ack_due = None
        return frame

    def raw(self, edge, flags, seq, payload=b"", ack=None, window=None):
        """A segment with any fields, outside the peer's own sequence state."""
        body = self._build(flags, seq, self.rcv_nxt if ack is None else ack, payload,
                           window=window)
        frame = Outgoing(edge, with_fcs(body), "raw " + flags)
        frame.right_edge = None
        frame.poison = False
        self.outbox.append(frame)
        return frame

    # Checks at the end of a test
    def check_stream(self):
        """The stream must be the model's messages less the removed ones, whole and in order,
        up to the data not yet received."""
        want = self.model.expected_stream(self.conn)
        have = bytes(self.stream)
        if want[:len(have)] != have:
            return ["peer of conn %d holds %d bytes that differ from the model's stream" % (
                self.conn, len(have))]
        return []

    def sent_data(self):
        return bytes(self.send_buffer)
