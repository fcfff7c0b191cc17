"""Risk gate model self-tests against hand-worked cases of the interface specification.

The specification leaves these open, so the model marks them and no test checks them:

- SESSION_VALID, SESSION, TCP and SEQ of a frame rejected with MAX_FRAME, HEADER, IP_CSUM
  or TRUNCATED, on the reject port and in the log,
- CLASS of a FRAMING failure whose length or type field lies outside the payload, and of
  one at a payload shorter than FIRST_OFFSET,
- the cycle in which RELEASE_UNDERFLOW counts, so CNT_CLEAR is not written while a RELEASE
  or FILL command is busy.
"""

import sys
import zlib
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from model import amb_net  # noqa: E402
from model import amb_rg_model as M  # noqa: E402
from model.amb_rg_model import R  # noqa: E402
from tb import rg_env as E  # noqa: E402

X = 1000     # message value of the first standard instrument
XI = 10      # its index


class Bench:
    """Drives the model alone, with host accesses and frames at chosen cycles."""

    def __init__(self, delay=14, limits=None, sessions=None, default_pass=False):
        self.model = M.RgModel(delay=delay)
        self.model.reset(100)
        self.cycle = self.model.init_done_cycle + 10
        self.ways = {}
        for index, session in (sessions or E.standard_sessions()).items():
            self.table(M.SESSION, index, session.entry())
            for d, desc in enumerate(E.standard_descriptors()):
                self.table(M.DESC, index * 16 + d, desc.entry())
        for value, index in E.INSTRUMENTS:
            key = (E.KEY_SPACE << 64) | value
            bucket = amb_net.bucket(0, 0, key) & 0x3FF
            way = self.ways.get(bucket, 0)
            self.ways[bucket] = way + 1
            self.table(M.KEY0, bucket * 4 + way, M.key_entry(value, E.KEY_SPACE, index))
            self.table(M.LIMIT, index, (limits or {}).get(index, E.open_limit()).entry())
        if default_pass:
            self.write(M.REG_DEFAULT_ACTION, 1)

    def write(self, addr, value):
        err = self.model.reg_write(addr, value, self.cycle)
        self.cycle += 2
        return err

    def read(self, addr):
        value = self.model.reg_read(addr, self.cycle)
        self.cycle += 3
        return value

    def table(self, table, index, entry=0, write=True):
        for word in range(16):
            assert self.write(M.REG_TBL_DATA0 + 4 * word, (entry >> (32 * word)) & M.MASK32) == 0
        self.write(M.REG_TBL_INDEX, index)
        self.write(M.REG_TBL_CMD, table | (M.TBL_CMD_WRITE if write else 0))
        err = self.model.tbl_err
        self.cycle += 4
        self.model.table_done(self.cycle)
        return err

    def staged(self):
        return self.model.staging_entry()

    def frame(self, data, gap=4, **kwargs):
        frame = self.model.rx_frame(data, self.cycle, **kwargs)
        self.cycle = frame.term_cycle + gap
        return frame

    def settle(self, extra=60):
        self.cycle += extra
        self.model.settle(self.cycle)

    def counter(self, name):
        return self.model.counter(name)


def udp(*messages, **kwargs):
    return E.udp_frame(b"".join(messages), **kwargs)


# Passing, committing and the worked exposure example
def test_pass_commits_open_quantity():
    b = Bench()
    f = b.frame(udp(E.order(X, E.BUY, qty=100)))
    b.settle()
    assert f.outcome == "pass" and f.good_fcs_out and f.committed
    assert b.model.committed_exposure(XI) == M.Exposure(100, 0, 0)
    for name, value in (("RX_FRAMES", 1), ("RX_OK", 1), ("FRAMES_PASSED", 1), ("MSG_NEW", 1),
                        ("MSG_CHECK_PASS", 1), ("FRAMES_REJECTED", 0), ("TX_POISONED", 0)):
        assert b.counter(name) == value, name


def test_second_order_counts_the_first():
    b = Bench(limits={XI: E.open_limit(max_open_buy=150)})
    first = b.frame(udp(E.order(X, E.BUY, qty=100)), gap=3)
    second = b.frame(udp(E.order(X, E.BUY, qty=100)))
    b.settle()
    assert first.outcome == "pass"
    assert second.outcome == "reject" and second.reason == R["OPEN"]
    assert b.model.committed_exposure(XI).open_buy == 100


def test_rejected_first_frame_frees_the_second():
    b = Bench(limits={XI: E.open_limit(max_open_buy=150)})
    first = b.frame(udp(E.order(X, E.BUY, qty=100), E.block()), gap=3)
    second = b.frame(udp(E.order(X, E.BUY, qty=100)))
    b.settle()
    assert first.reason == R["BLOCK"] and first.record["msg_index"] == 1
    assert first.verdict_cycle < second.messages[0].read_cycle
    assert second.outcome == "pass"
    assert b.model.committed_exposure(XI).open_buy == 100


def test_discarded_charge_counts_until_its_verdict():
    b = Bench(limits={XI: E.open_limit(max_open_buy=150)})
    first = b.frame(udp(E.order(X, E.BUY, qty=100), E.block()), gap=3)
    # A second frame checked before the first one's verdict sees the pending charge
    b.model.queue[-1].verdict_cycle += 40
    b.model.last_verdict = b.model.queue[-1].verdict_cycle
    second = b.frame(udp(E.order(X, E.BUY, qty=100)))
    b.settle(120)
    assert first.verdict_cycle >= second.messages[0].read_cycle
    assert second.reason == R["OPEN"]
    assert b.model.committed_exposure(XI).open_buy == 0


def test_two_orders_in_one_frame():
    b = Bench(limits={XI: E.open_limit(max_open_buy=150)})
    f = b.frame(udp(E.order(X, E.BUY, qty=100), E.order(X, E.BUY, qty=50)))
    g = b.frame(udp(E.order(X, E.BUY, qty=100), E.order(X, E.BUY, qty=51)))
    b.settle()
    assert f.outcome == "pass"
    assert g.reason == R["OPEN"] and g.record["msg_index"] == 0


# Verdict cycle
def test_verdict_cycle_of_a_frame_without_orders():
    b = Bench(default_pass=True)
    f = b.frame(E.arp_frame())
    b.settle()
    assert f.mac_cycle == f.term_cycle + 3
    assert f.verdict_cycle == f.term_cycle + 6
    assert f.outcome == "pass" and b.counter("FRAMES_ARP") == 1


def test_verdict_cycle_of_a_last_field_in_the_last_payload_byte():
    b = Bench()
    f = b.frame(udp(E.heartbeat(), E.order(X, E.BUY, qty=5), pad=False))
    assert f.length == 70
    msg = f.messages[1]
    assert msg.last_cycle == M.byte_cycle(f.start_cycle, 65)
    assert msg.extract_cycle == msg.last_cycle + 4
    assert f.verdict_cycle == msg.last_cycle + 13
    assert f.fcs_cycle == msg.last_cycle
    b.settle()
    assert f.outcome == "pass" and not f.late


def test_late_verdict_with_a_smaller_delay():
    b = Bench(delay=13)
    f = b.frame(udp(E.heartbeat(), E.order(X, E.BUY, qty=5), pad=False))
    b.settle()
    assert f.late and f.outcome == "reject" and f.reason == R["LATE"]
    assert f.record["msg_valid"] == 0
    assert b.counter("LATE_VERDICT") == 1 and b.counter("REJ_LATE") == 1
    assert not f.committed and b.model.committed_exposure(XI).open_buy == 0


def test_back_to_back_verdicts_are_one_cycle_apart():
    b = Bench()
    f = b.frame(udp(*[E.order(X, E.BUY, qty=1)] * 2), gap=0)
    b.model.queue[-1].verdict_cycle += 30
    b.model.last_verdict = b.model.queue[-1].verdict_cycle
    g = b.frame(E.arp_frame())
    assert g.verdict_cycle == f.verdict_cycle + 1


# Frame reasons
def test_preamble_and_init_frames_are_poisoned():
    b = Bench(default_pass=True)
    bad = bytes([0x55] * 3 + [0x54] + [0x55] * 2 + [0xD5])
    f = b.frame(udp(E.order(X, E.BUY)), preamble=bad)
    b.settle()
    assert f.reason == R["PREAMBLE"] and f.poisoned and f.mac_cycle == f.start_cycle + 3
    assert b.counter("RX_PREAMBLE_ERR") == 1 and b.counter("RX_FRAMES") == 0
    early = M.RgModel()
    early.reset(0)
    g = early.rx_frame(arp := E.arp_frame(), 50)
    early.settle(200)
    assert arp and g.reason == R["INIT"] and g.poisoned
    assert early.counter("RX_INIT_DROP") == 1 and early.counter("REJ_INIT") == 1


def test_runt_oversize_and_bad_fcs():
    b = Bench(default_pass=True)
    runt = b.frame(E.udp_frame(b"", pad=False))
    bad = b.frame(udp(E.order(X, E.BUY, qty=7), bad_fcs=True))
    b.write(M.REG_MAX_FRAME, 100)
    big = b.frame(udp(E.heartbeat() * 8))
    b.settle()
    assert runt.reason == R["RUNT"] and runt.poisoned
    assert bad.outcome == "inbound" and not bad.poisoned and not bad.committed
    assert big.reason == R["MAX_FRAME"]
    assert b.counter("RX_FCS_ERR") == 1 and b.counter("RX_RUNT") == 1
    assert b.counter("RX_OVERSIZE") == 1
    assert b.model.committed_exposure(XI).open_buy == 0


def test_default_action_and_arp():
    b = Bench()
    other = b.frame(udp(E.order(X), dport=7777))
    arp = b.frame(E.arp_frame())
    b.settle()
    assert other.reason == R["DEFAULT"] and other.record["session_valid"] == 0
    assert arp.outcome == "pass"
    b.write(M.REG_DEFAULT_ACTION, 1)
    again = b.frame(udp(E.order(X), dport=7777))
    b.settle()
    assert again.outcome == "pass" and b.counter("FRAMES_DEFAULT_PASS") == 1


def test_header_faults():
    b = Bench(default_pass=True)
    base = udp(E.order(X))
    body = bytearray(base[:-4])
    body[20] |= 0x20                                   # MF
    frag = b.frame(E.refresh_ip_checksum(E.with_fcs(body)))
    body = bytearray(base[:-4])
    body[24] ^= 0xFF                                   # header checksum
    csum = b.frame(E.with_fcs(body))
    tagged = E.udp_frame(E.order(X), vlan=5)
    double = bytearray(tagged[:-4])
    double[16:18] = b"\x81\x00"
    second_tag = b.frame(E.with_fcs(double))
    b.settle()
    assert frag.reason == R["HEADER"]
    assert csum.reason == R["IP_CSUM"]
    assert second_tag.reason == R["HEADER"]


# Messages
def test_cap_counts_only_new_and_replace():
    b = Bench()
    capped = b.frame(udp(*[E.order(X, qty=1)] * 9))
    cancels = b.frame(udp(*([E.cancel(X)] * 40 + [E.order(X, qty=1)] * 8)))
    b.settle()
    assert capped.reason == R["CAP"] and capped.record["msg_index"] == 8
    assert capped.record["class"] == M.NEW
    assert cancels.outcome == "pass"
    assert b.counter("MSG_CANCEL") == 40 and b.counter("MSG_NEW") == 17


def test_framing_faults():
    b = Bench()
    short = bytes([7, E.T_NEW]) + bytes(5)
    f = b.frame(udp(E.heartbeat(), short))
    g = b.frame(udp(E.order(X, qty=1), b"\x10\x01\x00"))
    b.settle()
    assert f.reason == R["FRAMING"] and f.record["msg_index"] == 1
    assert g.reason == R["FRAMING"] and g.record["msg_index"] == 1


def test_unknown_type():
    b = Bench()
    f = b.frame(udp(E.heartbeat(), E.unknown()))
    g = b.frame(udp(E.unknown(), dport=E.ANY_PORT, sport=123))
    b.settle()
    assert f.reason == R["UNKNOWN_TYPE"] and f.record["class"] == M.PASS
    assert f.record["msg_index"] == 1
    assert g.outcome == "pass"
    assert b.counter("MSG_UNKNOWN") == 2 and b.counter("MSG_PASS") == 1


def test_lowest_index_wins_and_per_order_before_cumulative():
    b = Bench(limits={XI: E.open_limit(max_open_buy=10, max_qty=20)})
    f = b.frame(udp(E.order(X, qty=11), E.order(X, qty=21)))
    g = b.frame(udp(E.order(X, qty=21)))
    b.settle()
    assert f.reason == R["OPEN"] and f.record["msg_index"] == 0
    assert g.messages[0].per_order == R["QTY"] and g.messages[0].cumulative == R["OPEN"]
    assert g.reason == R["QTY"] and g.record["instr_valid"] == 1 and g.record["instr"] == XI


@pytest.mark.parametrize("price,qty,reason", [
    (11000, 10, None), (11001, 10, R["COLLAR"]),
    (10000, 100, None), (10000, 101, R["QTY"]), (10000, 0, R["QTY"]),
    (10000, 5, None), (-1, 10, None),
])
def test_per_order_limits_at_the_edge(price, qty, reason):
    limit = E.open_limit(max_qty=100, ref_price=10000, buy_band=1000, sell_band=1000,
                         max_notional=1100000)
    b = Bench(limits={XI: limit})
    f = b.frame(udp(E.order(X, E.BUY, price=price, qty=qty)))
    b.settle()
    assert f.reason == (reason or 0)


def test_notional_and_sell_collar_edges():
    limit = E.open_limit(max_notional=100000, ref_price=10000, sell_band=1000)
    b = Bench(limits={XI: limit})
    at = b.frame(udp(E.order(X, E.SELL, price=10000, qty=10)))
    over = b.frame(udp(E.order(X, E.SELL, price=10000, qty=11)))
    low = b.frame(udp(E.order(X, E.SELL, price=8999, qty=1)))
    edge = b.frame(udp(E.order(X, E.SELL, price=9000, qty=1)))
    b.settle()
    assert at.outcome == "pass" and over.reason == R["NOTIONAL"]
    assert low.reason == R["COLLAR"] and edge.outcome == "pass"


def test_position_check_for_buys_and_sells():
    limit = E.open_limit(max_long=100, max_short=50)
    b = Bench(limits={XI: limit})
    b.table(M.FILL, XI, M.command_entry(0, 30))
    assert b.model.committed_exposure(XI) == M.Exposure(0, 0, 30)
    buy_ok = b.frame(udp(E.order(X, E.BUY, qty=70)))
    buy_over = b.frame(udp(E.order(X, E.BUY, qty=1)))
    sell_ok = b.frame(udp(E.order(X, E.SELL, qty=80)))
    sell_over = b.frame(udp(E.order(X, E.SELL, qty=1)))
    b.settle()
    assert buy_ok.outcome == "pass" and buy_over.reason == R["POSITION"]
    assert sell_ok.outcome == "pass" and sell_over.reason == R["POSITION"]


def test_side_codes_and_fixed_sides():
    b = Bench()
    f = b.frame(udp(E.order(X, side=0x41)))
    b.settle()
    assert f.reason == R["SIDE"]


# TCP
def test_tcp_sequence_rules():
    b = Bench()
    syn = b.frame(E.tcp_frame(b"", 999, flags="S"))
    new = b.frame(E.tcp_frame(E.order(X, qty=5), 1000))
    again = b.frame(E.tcp_frame(E.order(X, qty=5), 1000))
    gap = b.frame(E.tcp_frame(E.order(X, qty=5), 2000))
    synp = b.frame(E.tcp_frame(E.order(X, qty=5), 1016, flags="S"))
    b.settle()
    assert syn.outcome == "pass" and new.outcome == "pass" and new.tcp_class == "new"
    assert again.outcome == "pass" and again.tcp_class == "retrans" and not again.committed
    assert gap.reason == R["SEQUENCE"] and gap.record["tcp"] == 1 and gap.record["seq"] == 2000
    assert synp.reason == R["SYN_PAYLOAD"]
    assert b.model.tcp_state(E.S_TCP) == (1016, True)
    assert b.model.committed_exposure(XI).open_buy == 5
    assert b.counter("TCP_RETRANS") == 1 and b.counter("FRAMES_PASSED") == 3
    rst = b.frame(E.tcp_frame(b"", 1016, flags="R"))
    after = b.frame(E.tcp_frame(E.order(X, qty=5), 1016))
    b.settle()
    assert rst.outcome == "pass" and after.reason == R["SEQUENCE"]


def test_retransmission_ignores_cumulative_results():
    b = Bench(limits={XI: E.open_limit(max_open_buy=10)})
    b.frame(E.tcp_frame(b"", 99, flags="S"))
    first = b.frame(E.tcp_frame(E.order(X, qty=10), 100))
    again = b.frame(E.tcp_frame(E.order(X, qty=10), 100))
    b.settle()
    assert first.outcome == "pass"
    assert again.messages[0].cumulative == R["OPEN"] and again.outcome == "pass"
    assert b.counter("MSG_CHECK_FAIL") == 1


def test_host_sequence_command():
    b = Bench()
    assert b.table(M.TCP_SEQ, E.S_TCP, 5000 | 1 << 32) == 0
    f = b.frame(E.tcp_frame(E.order(X, qty=5), 5000))
    b.settle()
    assert f.outcome == "pass" and b.model.tcp_state(E.S_TCP) == (5016, True)
    b.table(M.TCP_SEQ, E.S_TCP, write=False)
    assert b.staged() == 5016 | 1 << 32


# Host commands, registers and the log
def test_release_fill_and_underflow():
    b = Bench()
    b.frame(udp(E.order(X, E.BUY, qty=100)))
    b.settle()
    b.table(M.RELEASE, XI, M.command_entry(0, 40))
    assert b.model.committed_exposure(XI).open_buy == 60
    b.table(M.FILL, XI, M.command_entry(0, 70))
    assert b.model.committed_exposure(XI) == M.Exposure(0, 0, 70)
    assert b.counter("RELEASE_UNDERFLOW") == 1
    b.table(M.EXPOSURE, XI, write=False)
    assert b.staged() == M.Exposure(0, 0, 70).entry()


def test_table_errors():
    b = Bench()
    assert b.table(9, 0) == M.ERR_TABLE
    assert b.table(M.SESSION, 32) == M.ERR_INDEX
    assert b.table(M.RELEASE, 0, write=False) == M.ERR_REFUSED
    bad = E.layout_session(tcp=True, any_src_port=True).entry()
    assert b.table(M.SESSION, 5, bad) == M.ERR_ENTRY
    assert b.table(M.DESC, 512) == M.ERR_INDEX


def test_register_access_rules():
    b = Bench()
    assert b.read(M.REG_ID) == (0x414D5247, 0)
    assert b.read(0x034) == (0, 1)
    assert b.write(M.REG_ID, 1) == 1
    assert b.write(M.REG_LOG_POP, 1) == 1
    assert b.read(M.REG_DELAY) == (14, 0)
    assert b.read(M.REG_MAX_FRAME) == (1522, 0)
    assert b.read(M.REG_CNT_BASE + 4 * 50) == (0, 0)
    assert b.read(M.REG_CNT_BASE + 4 * 51) == (0, 1)


def test_log_entry_count_and_irq_timing():
    b = Bench()
    f = b.frame(udp(E.block()))
    b.settle()
    v = f.verdict_cycle
    assert b.model.log_count(v) == 0 and b.model.log_count(v + 1) == 1
    assert not b.model.irq(v + 1) and b.model.irq(v + 2)
    head0 = b.read(M.REG_LOG_HEAD0)[0]
    assert head0 & 0x1F == R["BLOCK"] and head0 >> 25 & 1 == 1 and head0 >> 24 & 1 == 1
    assert b.write(M.REG_IRQ_MASK, 1) == 0
    b.cycle += 4
    assert not b.model.irq(b.cycle)
    assert b.write(M.REG_LOG_POP, 1) == 0
    assert b.read(M.REG_LOG_STATUS) == (0, 0)


def test_log_overflow():
    b = Bench()
    frames = [b.frame(udp(E.block())) for _ in range(34)]
    b.settle()
    assert b.model.log_count(b.cycle) == 32
    assert b.counter("LOG_OVERFLOW") == 2 and not frames[-1].logged and frames[31].logged


def test_rate_bucket():
    sessions = E.standard_sessions()
    sessions[E.S_UDP] = E.layout_session(rate_refill=5000, rate_burst=2)
    b = Bench(sessions=sessions)
    f = b.frame(udp(*[E.order(X, qty=1)] * 3))
    g = b.frame(udp(E.order(X, qty=1), E.order(X, qty=1)))
    b.settle()
    assert f.reason == R["RATE"] and f.record["msg_index"] == 2
    assert g.outcome == "pass"
    h = b.frame(udp(E.order(X, qty=1)))
    b.settle()
    assert h.reason == R["RATE"]
    b.cycle += 5000
    k = b.frame(udp(E.order(X, qty=1)))
    b.settle()
    assert k.outcome == "pass"


def test_kill_judged_at_each_check():
    b = Bench()
    b.write(M.REG_CTRL, M.CTRL_KILL)
    f = b.frame(udp(E.order(X, qty=1)))
    g = b.frame(udp(*[E.cancel(X)] * 12))
    b.settle()
    assert f.reason == R["KILL"] and g.outcome == "pass"
    b.write(M.REG_CTRL, 0)
    h = b.frame(udp(E.order(X, qty=1)))
    b.settle()
    assert h.outcome == "pass"


def test_kill_pin_synchronizer():
    b = Bench()
    c = b.cycle
    b.model.kill_pin(True, c)
    assert not b.model.kill_pin_status(c + 2) and b.model.kill_pin_status(c + 3)
    b.model.kill_pin(False, c + 5)
    b.model.reg_write(M.REG_KILL_CLEAR, 1, c + 20)
    assert b.model.kill_pin_status(c + 20) and not b.model.kill_pin_status(c + 21)


def test_poisoned_fcs_value():
    b = Bench()
    f = b.frame(udp(E.block()))
    b.settle()
    want = (zlib.crc32(f.data[:-4]) ^ M.MASK32).to_bytes(4, "little")
    assert f.expected_fcs() == want and want != f.data[-4:]


# Message header in L, cut messages, aborted frames and tokens
def cut_frame(payload, keep):
    """A UDP frame whose bytes stop keep bytes into the payload, with the IPv4 total length
    of the whole payload and a good FCS."""
    whole = udp(payload, pad=False)
    start = E.l4_payload_offset(whole)
    return E.with_fcs(whole[:start + keep])


def test_header_after_the_role_fields_sets_l():
    sessions = E.standard_sessions()
    sessions[E.S_UDP] = E.layout_session(len_offset=7, type_offset=6)
    b = Bench(sessions=sessions)
    roles = dict(instr=M.RoleField(0, 2, enable=True), side=M.RoleField(2, 1, enable=True),
                 price=M.RoleField(3, 2, signed=True, enable=True),
                 qty=M.RoleField(5, 1, enable=True))
    b.table(M.DESC, E.S_UDP * 16 + 12, E.order_descriptor(0x33, M.NEW, **roles).entry())
    message = (X).to_bytes(2, "big") + bytes([E.BUY]) + (10000).to_bytes(2, "big") \
        + bytes([4, 0x33, 8])
    heartbeat = bytes(6) + bytes([E.T_PASS, 8])
    f = b.frame(udp(heartbeat * 3, message))
    start = E.l4_payload_offset(f.data)
    msg = f.messages[3]
    assert msg.checked and msg.last_cycle == M.byte_cycle(f.start_cycle, start + 24 + 7)
    assert f.verdict_cycle == msg.last_cycle + 13
    b.settle()
    assert f.outcome == "pass" and b.model.committed_exposure(XI).open_buy == 4


def test_desc_failure_makes_no_charge():
    b = Bench(limits={XI: E.open_limit(max_open_buy=150)})
    no_price = E.order(X, qty=100, type_code=E.T_NO_PRICE)
    first = b.frame(udp(no_price), gap=3)
    b.model.queue[-1].verdict_cycle += 40
    b.model.last_verdict = b.model.queue[-1].verdict_cycle
    second = b.frame(udp(E.order(X, qty=100)))
    b.settle(120)
    assert first.reason == R["DESC"] and not first.messages[0].charge
    # The second frame's verdict waits for the first one's, so only its checks count
    assert first.verdict_cycle >= second.messages[0].read_cycle
    assert second.messages[0].cumulative is None and second.reason == R["LATE"]


def test_cut_message_leaves_after_the_frame_end():
    b = Bench()
    payload = E.heartbeat() * 3 + E.order(X, qty=5)
    f = b.frame(cut_frame(payload, 24 + 10))
    msg = f.messages[3]
    last = M.byte_cycle(f.start_cycle, f.length - 5)
    assert msg.cut and msg.checked and msg.extract_cycle == last + 4
    assert f.verdict_cycle == last + 13
    b.settle()
    assert f.outcome == "reject" and f.reason == R["TRUNCATED"] and f.poisoned
    assert f.late == (f.verdict_cycle >= f.fcs_cycle + 14)
    assert b.counter("LATE_VERDICT") == int(f.late) and b.counter("REJ_LATE") == 0
    assert b.counter("MSG_PASS") == 3 and b.counter("MSG_NEW") == 1
    assert b.counter("MSG_CHECK_PASS") == 0 and b.counter("MSG_CHECK_FAIL") == 0
    assert not f.committed and b.model.committed_exposure(XI).open_buy == 0


def test_cut_before_the_key_never_leaves_extraction():
    b = Bench()
    payload = E.heartbeat() * 3 + E.order(X, qty=5)
    f = b.frame(cut_frame(payload, 24 + 4))
    msg = f.messages[3]
    assert msg.cut and not msg.checked and msg.extract_cycle is None
    assert f.verdict_cycle == f.mac_cycle + 3
    b.settle()
    assert f.reason == R["TRUNCATED"]


def test_aborted_frame_counts_its_messages_and_holds_its_charge():
    b = Bench(limits={XI: E.open_limit(max_open_buy=150)})
    data = udp(E.order(X, qty=100), E.order(X, qty=7))
    start = E.l4_payload_offset(data)
    f = b.frame(data, gap=1, abort_at=start + 16 + 13)
    assert f.aborted and f.messages[0].checked and f.messages[1].cut
    assert f.messages[1].extract_cycle == M.byte_cycle(f.start_cycle, start + 16 + 8) + 4
    assert f.verdict_cycle == f.messages[1].extract_cycle + 9
    b.model.queue[-1].verdict_cycle += 20
    b.model.last_verdict = b.model.queue[-1].verdict_cycle
    second = b.frame(udp(E.order(X, qty=100)))
    b.settle()
    assert f.outcome == "abort" and f.record is None and not f.committed
    assert f.verdict_cycle >= second.messages[0].read_cycle
    assert second.messages[0].cumulative == R["OPEN"]
    for name, value in (("RX_FRAMES", 2), ("RX_ABORT", 1), ("RX_OK", 1), ("MSG_NEW", 3),
                        ("FRAMES_REJECTED", 1), ("FRAMES_PASSED", 0), ("MSG_CHECK_PASS", 1),
                        ("MSG_CHECK_FAIL", 1)):
        assert b.counter(name) == value, name
    assert b.model.committed_exposure(XI).open_buy == 0


def test_refill_phase_and_refill_before_take():
    sessions = E.standard_sessions()
    sessions[E.S_UDP] = E.layout_session(rate_refill=100, rate_burst=2)
    b = Bench(sessions=sessions)
    a = b.model.buckets[E.S_UDP][-1]["fill"]
    model = b.model
    model.takes[E.S_UDP] += [(a + 20, 2), (a + 200, 1)]
    assert model.tokens_at(E.S_UDP, a + 1) == 2
    assert model.tokens_at(E.S_UDP, a + 21) == 0
    assert model.tokens_at(E.S_UDP, a + 100) == 0 and model.tokens_at(E.S_UDP, a + 101) == 1
    # Refill to 2 first, then the take in the same cycle leaves 1
    assert model.tokens_at(E.S_UDP, a + 200) == 1 and model.tokens_at(E.S_UDP, a + 201) == 1


def test_a_late_rejected_frame_counts_in_late_verdict():
    b = Bench(delay=13)
    f = b.frame(udp(E.block(), E.order(X, E.BUY, qty=5), pad=False))
    b.settle()
    assert f.late and f.reason == R["BLOCK"] and f.poisoned
    assert b.counter("LATE_VERDICT") == 1 and b.counter("REJ_LATE") == 0
    assert b.counter("REJ_BLOCK") == 1


def test_max_frame_stops_at_2048():
    b = Bench()
    b.write(M.REG_MAX_FRAME, 3000)
    assert b.read(M.REG_MAX_FRAME) == (2048, 0)
    b.write(M.REG_MAX_FRAME, 2047)
    assert b.read(M.REG_MAX_FRAME) == (2047, 0)


# Exact counters
def counts(b, names=M.COUNTERS):
    return {name: b.counter(name) for name in names if b.counter(name)}


def test_cut_message_counts_by_the_bytes_before_the_fcs():
    payload = E.heartbeat() * 3 + E.order(X, qty=5)
    check = ("MSG_NEW", "MSG_CHECK_PASS", "MSG_CHECK_FAIL")
    for keep in range(24, 24 + 17):
        b = Bench()
        b.frame(cut_frame(payload, keep))
        b.settle()
        got = counts(b, check)
        if keep < 24 + 2:
            assert got == {}, keep
        elif keep < 24 + 16:
            assert got == {"MSG_NEW": 1}, keep
        else:
            assert got == {"MSG_NEW": 1, "MSG_CHECK_PASS": 1}, keep


def test_whole_record_of_a_cut_message_is_judged():
    b = Bench()
    past_end = bytes([16, E.T_PAST_END]) + E.order(X)[2:]
    f = b.frame(cut_frame(E.heartbeat() * 3 + past_end, 24 + 12))
    b.settle()
    msg = f.messages[3]
    assert msg.cut and msg.whole and msg.checked and msg.per_order == R["DESC"]
    assert f.reason == R["TRUNCATED"] and not msg.charge
    assert counts(b, ("MSG_NEW", "MSG_CHECK_PASS", "MSG_CHECK_FAIL")) == {
        "MSG_NEW": 1, "MSG_CHECK_FAIL": 1}


def test_whole_record_of_a_cut_message_fails_open_and_charges_nothing():
    b = Bench(limits={XI: E.open_limit(max_open_buy=4)})
    padded = bytes([20, E.T_NEW]) + E.order(X, qty=5)[2:] + bytes(4)
    f = b.frame(cut_frame(E.heartbeat() * 3 + padded, 24 + 16))
    b.settle()
    msg = f.messages[3]
    assert msg.cut and msg.whole and msg.cumulative == R["OPEN"] and not msg.charge
    assert b.counter("MSG_CHECK_FAIL") == 1 and b.counter("MSG_CHECK_PASS") == 0


def test_max_frame_stops_extraction_before_its_word():
    data = udp(E.heartbeat() * 3, E.order(X, qty=4), E.heartbeat())
    start = E.l4_payload_offset(data)
    base = start + 24
    for limit, new, check in ((base + 1, 0, 0), (base + 2, 1, 0), (base + 16, 1, 0),
                              (base + 17, 1, 0), (base + 18, 1, 1)):
        b = Bench()
        b.write(M.REG_MAX_FRAME, limit)
        f = b.frame(data)
        b.settle()
        assert f.reason == R["MAX_FRAME"]
        assert b.counter("MSG_NEW") == new and b.counter("MSG_CHECK_PASS") == check, limit


def test_each_counter_counts_in_its_own_cycle():
    b = Bench()
    f = b.frame(udp(E.order(X, qty=1), E.cancel(X), E.block()))
    b.settle()
    s = f.start_cycle
    start = E.l4_payload_offset(f.data)
    msg = f.messages[0]
    when = {"RX_FRAMES": s + 3, "RX_OK": f.mac_cycle, "MSG_NEW": msg.header_cycle + 4,
            "MSG_CANCEL": M.byte_cycle(s, start + 17) + 4,
            "MSG_BLOCK": M.byte_cycle(s, start + 25) + 4,
            "MSG_CHECK_PASS": msg.extract_cycle + 8, "FRAMES_REJECTED": f.verdict_cycle,
            "REJ_BLOCK": f.verdict_cycle, "TX_POISONED": f.fcs_cycle + 14}
    assert msg.header_cycle == M.byte_cycle(s, start + 1)
    for name, cycle in when.items():
        index = M.COUNTER_INDEX[name]
        assert b.model.counter_at(index, cycle) == 0, name
        assert b.model.counter_at(index, cycle + 1) == 1, name


def test_clear_loses_the_events_of_its_own_cycle():
    for offset in (-1, 0, 1):
        b = Bench()
        f = b.frame(udp(E.order(X, qty=1)))
        b.cycle = f.verdict_cycle + offset
        b.write(M.REG_CTRL, M.CTRL_CNT_CLEAR)
        b.settle()
        assert b.counter("FRAMES_PASSED") == int(offset < 0), offset
        assert b.counter("TX_POISONED") == 0 and b.counter("RX_OK") == 0


def test_counters_read_while_frames_are_in_flight():
    b = Bench()
    f = b.frame(udp(E.order(X, qty=1), E.order(X + 1, qty=1), E.heartbeat() * 20))
    e = f.messages[1].extract_cycle
    value, _ = b.model.reg_read(M.REG_CNT_BASE + 4 * M.COUNTER_INDEX["MSG_CHECK_PASS"], e + 9)
    assert value == 2 and not f.decided and e + 9 < f.verdict_cycle
    value, _ = b.model.reg_read(M.REG_CNT_BASE + 4 * M.COUNTER_INDEX["FRAMES_PASSED"], e + 9)
    assert value == 0


def test_clear_while_a_release_is_busy_is_not_modelled():
    b = Bench()
    for word in range(16):
        b.write(M.REG_TBL_DATA0 + 4 * word, (M.command_entry(0, 5) >> (32 * word)) & M.MASK32)
    b.write(M.REG_TBL_INDEX, XI)
    b.write(M.REG_TBL_CMD, M.RELEASE | M.TBL_CMD_WRITE)
    with pytest.raises(M.ModelUndefined):
        b.write(M.REG_CTRL, M.CTRL_CNT_CLEAR)
