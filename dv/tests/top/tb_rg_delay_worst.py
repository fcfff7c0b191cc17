"""Worst-case verdict timing of the risk gate, with the deciding field in the last payload byte."""

import json
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from tb import rg_frames as F
from tb import rg_tables as T
from tb.rg_env import start_env
from tb.xgmii import START, TERM, cycle_now

ROOT = Path(__file__).resolve().parents[3]
RESULTS = ROOT / "build" / "sim" / "rg_delay"

GATEWAY = "10.0.0.1"
GATEWAY_ADDR = 0x0A000001
BASE_PORT = 9400
KEY_SPACE = 0x3C
BUY_CODE = 0x42
SELL_CODE = 0x53
BAND = 60
QTY = 3
HEADERS = (
    ("plain", dict(), 18),
    ("vlan", dict(vlan=12), 14),
    ("ip_options", dict(ip_options=bytes([0x94, 0x04, 0x00, 0x00])), 14),
)
LAST_ROLES = ("instr", "price")
PRICE_INSTR_VALUE = 0x0B0B
PRICE_INSTR_INDEX = 200


def instr_value(width):
    """An instrument value that fills width bytes, each byte different."""
    return int.from_bytes(bytes([0xA0 + width] + [0x11 * (i + 1) for i in range(width - 1)]),
                          "big")


def instr_index(width):
    return 200 + width


class Layout:
    """One message layout: which role ends last, the message size, width and byte order."""

    def __init__(self, last, size, width, le):
        self.last = last
        self.size = size
        self.width = width
        self.le = le
        self.session = None
        self.type_code = None
        start = size - width
        room = start - 3
        side = T.RoleField(2, 1)
        if last == "instr":
            qty_width = 1 if room < 4 else 2
            price_width = min(4, room - qty_width)
            self.roles = dict(side=side,
                              qty=T.RoleField(3, qty_width),
                              price=T.RoleField(3 + qty_width, price_width, signed=True),
                              instr=T.RoleField(start, width, le=le))
        else:
            qty_width = min(2, room - 2)
            self.roles = dict(side=side,
                              instr=T.RoleField(3, 2),
                              qty=T.RoleField(5, qty_width),
                              price=T.RoleField(start, width, le=le, signed=True))

    def __repr__(self):
        return "%s last, %d-byte message, %d bytes %s" % (
            self.last, self.size, self.width, "LE" if self.le else "BE")

    def message(self, fail):
        roles = self.roles
        if self.last == "instr":
            value = instr_value(self.width) ^ (1 if fail else 0)
            price = 7
        else:
            value = PRICE_INSTR_VALUE
            bits = 8 * self.width
            price = (1 << (bits - 2)) + 7 if fail else -(1 << (bits - 2)) + 5
        fields = [F.Field(roles["side"].offset, 1, BUY_CODE),
                  F.Field(roles["qty"].offset, roles["qty"].width, QTY),
                  F.Field(roles["price"].offset, roles["price"].width, price,
                          roles["price"].le),
                  F.Field(roles["instr"].offset, roles["instr"].width, value,
                          roles["instr"].le)]
        return F.message(F.Layout(), self.size, self.type_code, fields)


def all_layouts():
    sizes = sorted({base + extra for _, _, base in HEADERS for extra in range(4)})
    return [Layout(last, size, width, le) for last in LAST_ROLES for size in sizes
            for width in range(1, 9) for le in (False, True)]


class EnvBus:
    """Register access through the environment, so the model sees every access."""

    def __init__(self, env):
        self.env = env

    async def write(self, addr, value):
        return await self.env.reg_write(addr, value)

    async def read(self, addr):
        return await self.env.reg_read(addr), 0

    def table_done(self, status):
        # The read that saw BUSY clear had its first access cycle one before its last
        self.env.model.table_done(self.env.last_access - 1)
        return self.env.model.tbl_err


class PortWatch:
    """Records rej_valid cycles and, per frame on xgmii_txd, its FCS cycle and bytes."""

    def __init__(self, dut):
        self.dut = dut
        self.rej_cycles = []
        self.frames = {}
        self.current = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            now = int(cycle_now())
            try:
                rej = int(dut.rej_valid.value)
                data = int(dut.xgmii_txd.value)
                ctrl = int(dut.xgmii_txc.value)
            except ValueError:
                continue
            if rej:
                self.rej_cycles.append(now)
            for lane in range(4):
                byte = (data >> (8 * lane)) & 0xFF
                if (ctrl >> lane) & 1:
                    if byte == START and lane == 0:
                        self.current = {"start": now, "raw": bytearray()}
                    elif self.current is not None:
                        if byte == TERM:
                            # The FCS is the four bytes before /T/
                            position = 4 * now + lane - 4
                            self.current["fcs_cycle"] = position // 4
                            self.frames[self.current["start"]] = self.current
                        self.current = None
                elif self.current is not None:
                    self.current["raw"].append(byte)


async def program(env, layouts):
    """Sessions of up to 16 layouts each, their descriptors, the keys and the limits."""
    tables = T.TableAccess(EnvBus(env))
    await env.reg_write(T.REG_HASH_SEED0, 0x0005A5A5)
    await env.reg_write(T.REG_HASH_SEED1, 0x00C3C3C3)
    placer = T.KeyPlacer(0x0005A5A5, 0x00C3C3C3)
    for n, layout in enumerate(layouts):
        layout.session, descriptor = divmod(n, T.DESC_PER_SESSION)
        layout.type_code = 0x40 + descriptor
        if descriptor == 0:
            entry = T.session_entry(GATEWAY_ADDR, BASE_PORT + layout.session, any_src_port=True,
                                    key_space=KEY_SPACE, multiplier=1, len_offset=0,
                                    type_offset=1, buy_code=BUY_CODE, sell_code=SELL_CODE)
            await tables.write_entry(T.SESSION, layout.session, entry)
        await tables.write_entry(T.DESC, T.desc_index(layout.session, descriptor),
                                 T.desc_entry(layout.type_code, T.NEW, T.SIDE_FIELD,
                                              **layout.roles))
    instruments = [(PRICE_INSTR_VALUE, PRICE_INSTR_INDEX)]
    instruments += [(instr_value(w), instr_index(w)) for w in range(1, 9)]
    for value, index in instruments:
        await tables.place_key(placer, value, KEY_SPACE, index)
        await tables.write_entry(T.LIMIT, index, T.limit_entry(ref_price=0, buy_band=BAND,
                                                               sell_band=BAND))
    return tables, [index for _, index in instruments]


def frames_for(layouts):
    """(layout, header name, fail, frame bytes) for every header and outcome."""
    out = []
    for name, header, base in HEADERS:
        for layout in layouts:
            if not base <= layout.size < base + 4:
                continue
            for fail in (False, True):
                data = F.order_frame(layout.message(fail), dst=GATEWAY,
                                     dport=BASE_PORT + layout.session, pad=False, **header)
                out.append((layout, name, fail, data))
    return out


@cocotb.test()
async def delay_worst_case(dut):
    """Every layout passes once and fails once, and no verdict is late.

    Every frame is a UDP frame of minimum size or up to three bytes longer, with no padding, so
    its one message ends in the last payload byte and the FCS follows at once. The last role
    field of the message is the instrument or the price, 1 to 8 bytes wide, in either byte
    order, and the frame lengths put its last byte in every lane. Each layout is sent once to
    pass and once to fail a check on that last field (NO_INSTR or COLLAR), back to back at the
    minimum gap, with plain, 802.1Q-tagged and IPv4-option headers.

    The margin is measured at the ports. For a rejected frame it is the number of cycles from
    its rej_valid pulse to the cycle in which its first FCS byte is on xgmii_txd. rej_valid is
    high in the verdict cycle, and the verdict must reach the delay line before that FCS byte
    leaves, so the margin must be at least 1. A passing frame has no visible verdict, so for it
    we check that it leaves with its own good FCS and raises no rej_valid.
    """
    env = await start_env(dut)
    delay = env.delay
    watch = PortWatch(dut)
    layouts = all_layouts()
    tables, instruments = await program(env, layouts)
    await env.quiet()

    # Every layout back to back at the minimum gap
    sent = []
    for layout, name, fail, data in frames_for(layouts):
        assert len(data) - 64 in range(4), (layout, name, len(data))
        rx = env.send(data, gap_words=1)
        sent.append((layout, name, fail, rx))
    await env.quiet()

    problems = []
    for index in instruments:
        got = await tables.read_exposure(index)
        want = env.model.committed_exposure(index)
        if (got["open_buy"], got["open_sell"], got["position"]) != \
                (want.open_buy, want.open_sell, want.position):
            problems.append("instrument %d exposure %s, model %s" % (index, got, want))
    margins = []
    rejected = []
    for layout, name, fail, rx in sent:
        result = rx.result
        what = "%s, %s header, %s" % (layout, name, "failing" if fail else "passing")
        want = ("reject", T.REASON["NO_INSTR" if layout.last == "instr" else "COLLAR"]) \
            if fail else ("pass", 0)
        if (result.outcome, result.reason) != want:
            problems.append("model gives %s %d for %s" % (result.outcome, result.reason, what))
        tx = watch.frames.get(rx.start_cycle + delay)
        if tx is None:
            problems.append("no frame on xgmii_txd for %s" % what)
            continue
        good = F.fcs_good(bytes(tx["raw"][7:]))
        if good == fail:
            problems.append("%s left with a %s FCS" % (what, "good" if good else "bad"))
        if fail:
            rejected.append((what, rx, tx))

    if len(watch.rej_cycles) != len(rejected):
        problems.append("%d rej_valid pulses for %d rejected frames" % (
            len(watch.rej_cycles), len(rejected)))
    for (what, rx, tx), rej in zip(rejected, watch.rej_cycles):
        margin = int(tx["fcs_cycle"] - rej)
        # The last payload byte is the last role field byte of the message
        last_byte = int(rx.start_cycle + (8 + len(rx.data) - 5) // 4)
        margins.append((margin, int(rej - last_byte), what))
        if margin < 1:
            problems.append("verdict of %s in cycle %d, its FCS left in cycle %d" % (
                what, rej, tx["fcs_cycle"]))

    worst = min(margins) if margins else None
    late = [r for _, _, _, r in sent if r.result.late]
    summary = {
        "delay": delay,
        "frames": len(sent),
        "rejected": len(rejected),
        "worst_margin": worst[0] if worst else None,
        "worst_case": worst[2] if worst else None,
        "longest_after_last_byte": max(m[1] for m in margins) if margins else None,
        "late": len(late),
    }
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / ("margin_%d.json" % delay)).write_text(json.dumps(summary, indent=1) + "\n")
    dut._log.info("rg delay: DELAY %d, worst margin %s cycles (%s)", delay,
                  summary["worst_margin"], summary["worst_case"])
    await env.finish()
    assert not problems, "\n".join(problems[:40])
    assert late == [], "the model finds %d late frames at DELAY %d" % (len(late), delay)
    assert summary["worst_margin"] is not None


@cocotb.test()
async def delay_short_late(dut):
    """At a DELAY below 14 the frames whose FCS shares the last field's word are late.

    Their outcome comes from the model: a frame that would pass leaves poisoned with
    reason LATE, and one that fails a check keeps its own reason. Every word still leaves
    exactly DELAY cycles after it arrived, which the environment checks.
    """
    env = await start_env(dut)
    delay = env.delay
    watch = PortWatch(dut)
    layouts = [layout for layout in all_layouts() if layout.size in (18, 19, 20, 21)
               and layout.width in (1, 4, 8)]
    await program(env, layouts)
    await env.quiet()
    sent = []
    for layout, name, fail, data in frames_for(layouts):
        if name != "plain":
            continue
        sent.append((layout, fail, env.send(data, gap_words=1)))
    await env.quiet()
    await env.finish()

    late = [rx for _, _, rx in sent if rx.result.late]
    late_pass = [rx for _, fail, rx in sent if rx.result.late and not fail]
    assert late, "no frame is late at DELAY %d" % delay
    for rx in late_pass:
        assert rx.result.outcome == "reject" and rx.result.reason == T.REASON["LATE"]
        tx = watch.frames.get(rx.start_cycle + delay)
        assert tx is not None and not F.fcs_good(bytes(tx["raw"][7:]))
    lines = {"delay": delay, "frames": len(sent), "late": len(late), "late_pass": len(late_pass),
             "rej_valid": len(watch.rej_cycles)}
    RESULTS.mkdir(parents=True, exist_ok=True)
    (RESULTS / ("late_%d.json" % delay)).write_text(json.dumps(lines, indent=1) + "\n")
    dut._log.info("rg delay: DELAY %d, %d of %d frames late", delay, len(late), len(sent))
