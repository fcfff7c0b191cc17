"""Risk gate top: how long a table command stays busy against 2,048-byte frames."""

import json
from pathlib import Path

import cocotb

from model import amb_net
from model import amb_rg_model as M
from tb import rg_env as E
from tb.rg_env import BUY, cycle_now, start_env

X, XI = E.INSTRUMENTS[0]
BUSY_LIMIT = 544
FRAME_BYTES = 2048
# 514 words from /S/ to /T/, the /T/ word and one idle word
FRAME_PERIOD = 516
RESULTS = Path(__file__).resolve().parents[3] / "build" / "sim" / "rg_busy"

# Cycles after the /S/ of a frame of either kind, UDP or TCP. The descriptor port is held
# by the datapath from just after the L4 header to the frame end, so we step through the
# cycles where it is taken.
POINTS = {"/S/": (0, None), "/S/ + 11 of UDP": (11, "udp"), "/S/ + 12 of UDP": (12, "udp"),
          "/S/ + 13 of UDP": (13, "udp"), "/S/ + 16 of TCP": (16, "tcp"), "/S/ + 40": (40, None),
          "middle": (257, None), "last word - 2": (511, None), "last word": (513, None),
          "/T/": (514, None), "gap": (515, None)}

SPARE_SESSION = 6
SPARE_PORT = 9500
SPARE_DESCRIPTOR = E.S_UDP * 16 + 15
SPARE_KEY = 5000


def messages(payload_bytes):
    """Eight NEW orders on X spread over the payload, with PASS messages as filler."""
    filler = payload_bytes - 8 * E.ORDER_SIZE
    out = b""
    for k in range(8):
        size = filler // 8 if k < 7 else filler - 7 * (filler // 8)
        assert 8 <= size <= 255
        out += E.order(X, BUY, qty=1) + bytes([size, E.T_PASS]) + bytes(size - 2)
    return out


def udp_long():
    frame = E.udp_frame(messages(FRAME_BYTES - 4 - 14 - 20 - 8))
    assert len(frame) == FRAME_BYTES
    return frame


def tcp_long(seq):
    payload = messages(FRAME_BYTES - 4 - 14 - 20 - 20)
    frame = E.tcp_frame(payload, seq, sport=E.TCP_SOURCE_PORT_B)
    assert len(frame) == FRAME_BYTES
    return frame, len(payload)


class Traffic:
    """Keeps 2,048-byte frames queued back to back at one idle word, UDP and TCP in turn."""

    def __init__(self, env, seq, first_start):
        self.env = env
        self.seq = seq
        self.first_start = first_start
        self.sent = []
        self.running = True

    async def run(self):
        udp = udp_long()
        while self.running:
            ahead = [rx for rx in self.sent if rx.start_cycle is None]
            if len(ahead) < 3:
                if len(self.sent) % 2:
                    frame, length = tcp_long(self.seq)
                    self.seq += length
                else:
                    frame = udp
                start = self.first_start if not self.sent else None
                self.sent.append(self.env.send(frame, gap_words=1, start_at=start))
            await self.env.cycles(8)

    def next_start(self, after, kind=None):
        """The first /S/ at or after cycle after, of a UDP (even) or TCP (odd) frame."""
        k = max(0, -(-(after - self.first_start) // FRAME_PERIOD))
        if kind is not None and k % 2 != (kind == "tcp"):
            k += 1
        return self.first_start + k * FRAME_PERIOD


async def timed_command(env, traffic, table, write, index, entry, point, waits, kind):
    """Stage the entry, write TBL_CMD at the chosen point of the next frame that leaves time
    for it, and poll TBL_STATUS back to back until BUSY clears."""
    if write:
        await env._stage(entry)
    await env.reg_write(M.REG_TBL_INDEX, index)
    offset, frame_kind = POINTS[point]
    start = traffic.next_start(cycle_now() + 8 - offset, frame_kind)
    access = start + offset
    await env.until(access - 1)
    await env.reg_write(M.REG_TBL_CMD, table | (M.TBL_CMD_WRITE if write else 0),
                        setup_now=True)
    assert env.last_access == access
    assert env.model.tbl_err == M.ERR_NONE
    done = await env.wait_table(access)
    wait = done - 1 - access
    waits.setdefault(kind, []).append((wait, point))
    env.log.info("%s at %s of the frame from cycle %d: busy read 0 after %d cycles"
                 % (kind, point, start, wait))
    return start


async def timed_read(env, traffic, table, index, point, waits):
    kind = {M.SESSION: "SESSION read", M.DESC: "DESC read", M.LIMIT: "LIMIT read",
            M.KEY0: "KEY0 read", M.KEY1: "KEY1 read", M.EXPOSURE: "EXPOSURE read",
            M.TCP_SEQ: "TCP_SEQ read"}[table]
    await timed_command(env, traffic, table, False, index, 0, point, waits, kind)
    entry = 0
    for word in range(16):
        entry |= await env.reg_read(M.REG_TBL_DATA0 + 4 * word) << (32 * word)
    return entry


@cocotb.test()
async def busy_against_longest_frames(dut):
    """Every table command with a datapath port, issued at the /S/, middle, last words, /T/
    and gap of back-to-back 2,048-byte frames, reads BUSY 0 within 544 cycles."""
    env = await start_env(dut, watchdog_cycles=1500000)
    await env.setup()
    await env.reg_write(M.REG_MAX_FRAME, FRAME_BYTES)
    env.log.info("MAX_FRAME %d" % FRAME_BYTES)

    # One TCP connection carries every other frame
    isn = 7000
    result = await env.send_wait(E.tcp_frame(b"", isn, flags="S", sport=E.TCP_SOURCE_PORT_B))
    assert result.outcome == "pass"

    # Spare entries to rewrite, in X's own buckets
    key = (E.KEY_SPACE << 64) | X
    bucket0 = amb_net.bucket(0, 0, key) & 0x3FF
    bucket1 = amb_net.bucket(1, 0, key) & 0x3FF
    assert env.key_ways.get(bucket0, 0) <= 3
    key0_slot = bucket0 * 4 + 3
    key1_slot = bucket1 * 4 + 3
    spare_sessions = [E.layout_session(dst_port=SPARE_PORT, enable=False).entry(),
                      E.layout_session(dst_port=SPARE_PORT + 1, enable=False).entry()]
    spare_descriptors = [M.Descriptor(type_code=0x70 + k, valid=True, cls=M.PASS,
                                      fields=[M.RoleField()] * 4).entry() for k in range(2)]
    limits = [E.open_limit().entry(), E.open_limit(max_qty=500000, buy_band=2000).entry()]
    key0_entries = [M.key_entry(SPARE_KEY, E.KEY_SPACE, 300),
                    M.key_entry(SPARE_KEY, E.KEY_SPACE, 300, valid=False)]
    key1_entries = [M.key_entry(X, E.KEY_SPACE, XI),
                    M.key_entry(X, E.KEY_SPACE, XI, valid=False)]

    traffic = Traffic(env, isn + 1, cycle_now() + 20)
    cocotb.start_soon(traffic.run())
    waits = {}

    for round_number, point in enumerate(POINTS):
        pick = round_number % 2

        # Configuration tables, each write read back
        writes = [(M.LIMIT, "LIMIT write", XI, limits[pick]),
                  (M.KEY0, "KEY0 write", key0_slot, key0_entries[pick]),
                  (M.KEY1, "KEY1 write", key1_slot, key1_entries[pick]),
                  (M.SESSION, "SESSION write", SPARE_SESSION, spare_sessions[pick]),
                  (M.DESC, "DESC write", SPARE_DESCRIPTOR, spare_descriptors[pick]),
                  (M.TCP_SEQ, "TCP_SEQ write", E.S_TCP, (1000 + round_number) | 1 << 32)]
        for table, kind, index, entry in writes:
            await timed_command(env, traffic, table, True, index, entry, point, waits, kind)
            got = await timed_read(env, traffic, table, index, point, waits)
            assert got == entry & M.ENTRY_MASKS[table], (kind, point, hex(got))

        # Exposure of X while its orders are charged and committed
        await timed_read(env, traffic, M.EXPOSURE, XI, point, waits)
        record = M.Exposure(open_buy=400 + round_number, position=-round_number).entry()
        await timed_command(env, traffic, M.EXPOSURE, True, XI, record, point, waits,
                            "EXPOSURE write")
        await timed_read(env, traffic, M.EXPOSURE, XI, point, waits)
        for table, kind in ((M.RELEASE, "RELEASE"), (M.FILL, "FILL")):
            await timed_command(env, traffic, table, True, XI, M.command_entry(0, 3), point,
                                waits, kind)
            await timed_read(env, traffic, M.EXPOSURE, XI, point, waits)

    traffic.running = False
    await env.driver.wait_idle()
    sent = traffic.sent
    for k, rx in enumerate(sent):
        assert rx.start_cycle == traffic.first_start + k * FRAME_PERIOD, \
            "frame %d started in cycle %d, not back to back" % (k, rx.start_cycle)
    await env.quiet()
    assert all(rx.result.outcome == "pass" for rx in sent), \
        [(k, rx.result.outcome, rx.result.reason) for k, rx in enumerate(sent)]

    longest = {kind: max(values, key=lambda value: value[0]) for kind, values in waits.items()}
    for kind, (wait, point) in sorted(longest.items()):
        env.log.info("longest wait of %s: %d cycles, at %s" % (kind, wait, point))
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / "longest.json").write_text(json.dumps(
        {"frames": len(sent), "commands": sum(len(v) for v in waits.values()),
         "longest": {kind: {"cycles": wait, "point": point}
                     for kind, (wait, point) in sorted(longest.items())}}, indent=1))

    over = {kind: wait for kind, (wait, _) in longest.items() if wait > BUSY_LIMIT}
    assert not over, "BUSY longer than %d cycles: %s" % (BUSY_LIMIT, over)
    await env.finish()
