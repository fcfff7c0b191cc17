"""Gate-level tests of the synthesized amb_oe netlist at the layout sizes."""

import os
import struct
import zlib

import cocotb

from model import amb_oe_model as M
from model.amb_net import oc_sum
from model.amb_oe_model import REG
from tb.oe_env import LOCAL_IP, LOCAL_MAC
from tb.oe_peer import pad, with_fcs
import tb_gate
from tb_gate import RawApb, find_memory, finish_x_check, known, power_up
from gate_oe_env import GateOeEnv

# Cycles checked for X after the internal reset ends
X_WINDOW = 1500

# Outputs that must be known in every cycle after reset
X_OUTPUTS = ("xgmii_txd", "xgmii_txc", "msg_ready", "rep_valid", "cons_valid", "irq",
             "pready", "pslverr")

# Outputs that must be known whenever their valid is high
X_QUALIFIED = {"rep_valid": ("rep_conn", "rep_tag", "rep_reason"),
               "cons_valid": ("cons_conn", "cons_data", "cons_bytes", "cons_last", "cons_eos")}

UNMAPPED = (0x050, 0x128, 0x1B0, 0x48C, 0x800)

TAG = 0x5A17
HOST_TAG = 0xBEEF

# A broadcast ARP reply of the engine's address, and a request from another host to it
ARP_REPLY = (b"\xff" * 6 + LOCAL_MAC + b"\x08\x06" + bytes.fromhex("0001080006040002")
             + LOCAL_MAC + LOCAL_IP.to_bytes(4, "big") + bytes(6) + bytes([10, 0, 1, 1]))
ARP_REQUEST = (LOCAL_MAC + bytes.fromhex("020000000909") + b"\x08\x06"
               + bytes.fromhex("0001080006040001") + bytes.fromhex("020000000909")
               + bytes([10, 0, 9, 9]) + bytes(6) + LOCAL_IP.to_bytes(4, "big"))


def payload(n, fill=0):
    return bytes((fill + 7 * i) & 0xFF for i in range(n))


def expected_segment(model, conn, message):
    """The data frame of a message as the model's state and entry give it, without FCS."""
    c = model.conns[conn]
    tcp = struct.pack("!HHIIBBHHH", c.local_port, c.peer_port, message.seq, c.rcv_nxt,
                      5 << 4, 0x18, c.rcv_wnd(), 0, 0) + message.payload
    pseudo = struct.pack("!IIBBH", model.regs["LOCAL_IP"], c.peer_ip, 0, 6, len(tcp))
    tcp = tcp[:16] + struct.pack("!H", ~oc_sum(pseudo + tcp) & 0xFFFF) + tcp[18:]
    ip = struct.pack("!BBHHHBBHII", 0x45, 0, 20 + len(tcp), 0, 0x4000, 64, 6, 0,
                     model.regs["LOCAL_IP"], c.peer_ip)
    ip = ip[:10] + struct.pack("!H", ~oc_sum(ip) & 0xFFFF) + ip[12:]
    local_mac = (model.regs["LOCAL_MAC_LO"] | (model.regs["LOCAL_MAC_HI"] << 32))
    frame = c.peer_mac + local_mac.to_bytes(6, "little") + b"\x08\x00" + ip + tcp
    return frame + bytes(max(0, 60 - len(frame)))


@cocotb.test()
async def oe_smoke(dut):
    # Gate models turn an unknown mux select into X even where both inputs agree, so the
    # functional check starts flops without reset from random values instead of X
    power_up(dut, seed=11)
    env = GateOeEnv(dut, seed=11, watchdog_cycles=20000)
    dut._log.info("model sizes %s", env.sizes)
    await env.start()

    # Identity, a register read back, refused accesses
    assert await env.reg_read(REG["ID"]) == 0x414D4F45
    assert await env.reg_read(REG["VERSION"]) == M.REGMAP["AMB_OE_VERSION_VALUE"]
    assert await env.reg_read(REG["STATUS"]) & 1, "INIT_DONE clear"
    await env.reg_write(REG["MAX_FRAME"], 1400)
    assert await env.reg_read(REG["MAX_FRAME"]) == 1400
    await env.reg_write(REG["MAX_FRAME"], 1522)
    await env.reg_write(REG["MAX_FRAME"], 63, expect_err=1)
    for addr in UNMAPPED:
        _, err, _ = await env.apb._transfer(addr, False, 0)
        assert err == 1, "read of unmapped 0x%x gave no pslverr" % addr
    await env.reg_write(REG["ID"], 0x1234, expect_err=1)
    assert not env.errors, "\n".join(env.errors)

    # Local addresses, the connection's entry, OPEN and the handshake with the peer
    await env.setup()
    peer = await env.open(0)
    assert await env.live(0, 0) == M.ESTABLISHED
    words = env.entry(0)
    await env.command(0, M.CMD_READ)
    for index, word in enumerate(words):
        assert await env.reg_read(REG["CONN_STAGE"] + 4 * index) == word, "entry word %d" % index

    # One cut-through message, its segment against the model byte for byte
    sent = await env.message(0, payload(64, 3), tag=TAG)
    m = await env.settle(sent)
    assert m.admitted, "model drops the message with reason %s" % m.reason
    want = expected_segment(env.model, 0, m)
    await env.wait_for(lambda: m.frames, "frame of the message", 400)
    await env.wait_for(lambda: any(f.start_cycle == m.frames[0][0] for f in env.tx_frames),
                       "frame seen", 10)
    frame = next(f for f in env.tx_frames if f.start_cycle == m.frames[0][0])
    body = bytes(frame.raw[7:-4])
    assert body == want, "segment differs from the model:\n  seen  %s\n  model %s" % (
        body.hex(), want.hex())
    fcs = bytes(frame.raw[-4:])
    crc = zlib.crc32(body).to_bytes(4, "little")
    assert fcs == crc, "segment FCS %s, CRC %s" % (fcs.hex(), crc.hex())
    assert m.frames[0][0] - sent.taken <= 4, "/S/ %d cycles after the first beat" % (
        m.frames[0][0] - sent.taken)

    # The peer's acknowledgement ends the message, reported ACKED
    m, = await env.reported([sent])
    assert m.reason == M.ACKED, m
    report = next(r for r in env.reports if r.get("message") is m)
    assert (report["conn"], report["tag"], report["reason"]) == (0, TAG, M.ACKED), report
    assert bytes(peer.stream) == m.payload
    assert await env.counter("TX_DATA") == 1
    await env.finish()
    dut._log.info("segment of %d bytes matched, %d frames and %d reports checked",
                  len(body), env.checked_frames, env.checked_reports)


async def traffic(env, problems):
    """A handshake, a message out and its report, data in and its delivery, a host message
    and its report, and a raw frame each way, with every interrupt cause unmasked."""
    await env.wait_init()
    await env.reg_write(REG["IRQ_MASK"], 0xF)
    await env.setup()
    peer = await env.open(0)
    sent = await env.message(0, payload(40, 9), tag=TAG)
    peer.send(payload(22, 5))
    m, = await env.reported([sent])
    await env.wait_for(lambda: bytes(env.model.conns[0].delivered) == payload(22, 5),
                       "delivery of the peer's data", 600)
    if m.reason != M.ACKED:
        problems.append("message ended with reason %s" % m.reason)
    await env.reg_write(REG["IRQ_STATUS"], 0xF)

    # The host report is queued some cycles after the acknowledgement that ends the message
    host = payload(18, 2)
    for k in range(0, len(host), 4):
        await env.reg_write(REG["HMSG_DATA"], int.from_bytes(host[k:k + 4].ljust(4, b"\0"),
                                                             "little"))
    await env.reg_write(REG["HMSG_SEND"], len(host) | (HOST_TAG << 16), expect_err=0)
    hm = env.model.messages[-1]
    await env.wait_for(lambda: hm.reason is not None, "acknowledgement of the host message", 600)
    await env.cycles(40)
    if await env.reg_read(REG["HREP_POP"]) != HOST_TAG | (M.ACKED << 20) | (1 << 31):
        problems.append("host report not popped as ACKED")

    arp = pad(ARP_REPLY)
    for k in range(0, len(arp), 4):
        await env.reg_write(REG["RAW_TX_DATA"], int.from_bytes(arp[k:k + 4], "little"))
    await env.reg_write(REG["RAW_TX_SEND"], len(arp), expect_err=0)
    await env.rx_wait(env.send_frame(with_fcs(pad(ARP_REQUEST))))
    await env.cycles(20)
    info = await env.reg_read(REG["RAW_RX_INFO"])
    for _ in range(M.words_of(info & 0x7FF)):
        await env.reg_read(REG["RAW_RX_DATA"])
    await env.tx_idle(cycles=8)
    if bytes(env.tx_frames[-1].raw[7:-4]) != arp:
        problems.append("raw frame left as %s" % bytes(env.tx_frames[-1].raw[7:-4]).hex())


class XWatch(tb_gate.XWatch):
    """The X watch of Amber-T2T's gate test on the engine's outputs, with the fields of
    the report and consumer ports checked whenever their valid is high."""

    def __init__(self, dut, window):
        super().__init__(dut, window, X_OUTPUTS)
        self.valid_cycles = dict.fromkeys(X_QUALIFIED, 0)
        self.accesses = 0

    def sample(self, dut):
        if all(known(getattr(dut, name).value) for name in ("psel", "penable", "pready")):
            self.accesses += 1
        for valid, fields in X_QUALIFIED.items():
            if known(getattr(dut, valid).value) != 1:
                continue
            self.valid_cycles[valid] += 1
            for name in fields:
                value = getattr(dut, name).value
                if not value.is_resolvable:
                    self._flag(name, value)


@cocotb.test()
async def oe_x_check(dut):
    # Macro contents must start unknown, or this test proves little
    macros = [m for m in os.environ.get("GATE_MACROS", "").split(";") if m]
    assert macros, "GATE_MACROS names no macro instance"
    for instance in macros:
        word = find_memory(dut, instance)[0].value
        assert not word.is_resolvable, "%s word 0 starts at %s" % (instance, word)
    dut._log.info("word 0 of %d macros starts unknown", len(macros))

    env = GateOeEnv(dut, seed=5, watchdog_cycles=X_WINDOW + 4000, wait_init=False)
    watch = XWatch(dut, X_WINDOW)
    watch_task = cocotb.start_soon(watch.run())
    await env.start()
    apb = RawApb(env)
    problems = []

    # Registers from the first cycle after reset, against the model's reset values
    for addr in (REG["ID"], REG["VERSION"], REG["CTRL"], REG["STATUS"], REG["IRQ_STATUS"],
                 REG["IRQ_MASK"], REG["MAX_FRAME"], REG["MSS"], REG["TICK_PERIOD"],
                 REG["WAIT_BOUND"], REG["LOCAL_IP"], REG["CONN_SEL"], REG["LIVE"],
                 REG["HMSG_STATUS"], REG["HREP_STATUS"], REG["RAW_TX_STATUS"],
                 REG["RAW_RX_INFO"], REG["CNT_BASE"]):
        value, err = await apb.read(addr)
        want, want_err, mask = env.model.reg_read(0, addr)
        if addr == REG["STATUS"]:
            mask = 0
        if known(err) != want_err or known(value) is None \
                or (known(value) ^ want) & mask:
            problems.append("read 0x%03x: %s pslverr %s, model 0x%x pslverr %d" % (
                addr, value, err, want, want_err))
    for addr in UNMAPPED[:2]:
        _, err = await apb.read(addr)
        if known(err) != 1:
            problems.append("read of unmapped 0x%x: pslverr %s" % (addr, err))
    for _ in range(100):
        status, _ = await apb.read(REG["STATUS"])
        if known(status) is not None and known(status) & 1:
            break
    else:
        problems.append("INIT_DONE never read as 1 (STATUS %s)" % status)
    dut._log.info("registers read, INIT_DONE seen %d cycles after reset", watch.checked)

    # Traffic through the buffers and FIFOs, whose failures are reported beside the X findings
    if not problems:
        try:
            await traffic(env, problems)
        except AssertionError as error:
            problems.append(str(error))
        problems += env.errors
    for name, cycles in watch.valid_cycles.items():
        if not cycles:
            problems.append("%s never high in the window" % name)
    if watch.done:
        problems.append("traffic ran past the %d-cycle X window" % watch.window)
    else:
        dut._log.info("traffic ended %d cycles after reset, %d report and %d consumer cycles",
                      watch.checked, watch.valid_cycles["rep_valid"],
                      watch.valid_cycles["cons_valid"])

    await finish_x_check(dut, watch, watch_task, apb, problems,
                         " of the X-tolerant master (%d in all) and traffic through the stores"
                         % watch.accesses)
