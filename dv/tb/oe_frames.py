"""Fields of the engine's frames as the tests read them off the wire."""

import struct


def tcp_header(body):
    """(seq, ack, flags, window, data bytes) of an IPv4 TCP frame, or None."""
    l3 = 18 if body[12:14] == b"\x81\x00" else 14
    if len(body) < l3 + 40 or body[l3 - 2:l3] != b"\x08\x00" or body[l3 + 9] != 6:
        return None
    ihl = 4 * (body[l3] & 0xF)
    total = int.from_bytes(body[l3 + 2:l3 + 4], "big")
    tcp = l3 + ihl
    seq, ack = struct.unpack_from("!II", body, tcp + 4)
    offset = 4 * (body[tcp + 12] >> 4)
    window = struct.unpack_from("!H", body, tcp + 14)[0]
    return seq, ack, body[tcp + 13], window, total - ihl - offset


def wire_free(env, edge, skip=None):
    """First edge at or after edge at which no frame but skip is on the wire."""
    free = edge
    for frame in sorted(env.tx_frames, key=lambda f: f.start_cycle):
        if frame is not skip and frame.start_cycle <= free <= frame.end_cycle + 3:
            free = frame.end_cycle + 4
    return free


def frames_of(env, peer, since=0, until=None):
    """(frame, header) of every frame to a peer that started in [since, until]."""
    found = []
    for frame in env.tx_frames:
        if frame.start_cycle < since or (until is not None and frame.start_cycle > until):
            continue
        body = bytes(frame.raw[7:-4])
        if env._peer_of(body) is peer:
            found.append((frame, tcp_header(body)))
    return found


class Arrivals:
    """Edges at which a peer's segments reached the engine, with their ack and window."""

    def __init__(self, peer):
        self.seen = []
        original = peer.frame_sent

        def frame_sent(frame, edge):
            header = tcp_header(bytes(frame.data))
            if header is not None:
                self.seen.append((edge, header[1], header[3]))
            original(frame, edge)

        peer.frame_sent = frame_sent

    def first(self, condition, since=0):
        """Edge of the first segment at or after since whose (ack, window) meets condition."""
        return next((edge for edge, ack, window in self.seen
                     if edge >= since and condition(ack, window)), None)
