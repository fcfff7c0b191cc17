"""Top-level host frame, order queue and corner cases on the shared top build, and the
model's queue prediction on its own."""

import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(HERE))

from model import AmbModel  # noqa: E402
from model import amb_layout as L  # noqa: E402
from model import amb_scenario as S  # noqa: E402
from model.amb_model import QueueTimingUndefined  # noqa: E402
from tb.runner import run_top  # noqa: E402



@pytest.mark.parametrize("testcase,seed", [
    ("host_idle", 131),
    ("host_longest", 132),
    ("host_send_table_busy", 133),
    ("order_behind_host", 134),
    ("host_behind_order", 135),
    ("host_waits_for_orders", 136),
    ("wait_queue_full", 137),
    ("poison_queue_full", 138),
    ("host_holds_queue", 139),
    ("host_under_kill", 140),
    ("host_passes_waiting_order", 150),
    ("wait_queue_killed", 151),
    ("host_reset_mid_frame", 152),
    ("host_random_mix", 153),
    ("host_order_same_cycle", 154),
    ("kill_with_host_waiting", 155),
])
def test_host(testcase, seed):
    run_top("tb_top_host", testcase, seed)


@pytest.mark.parametrize("testcase,seed", [
    ("field_straddles_packet_end", 141),
    ("abort_after_order_start", 142),
])
def test_corners(testcase, seed):
    run_top("tb_top_corners", testcase, seed)


# Queue-full prediction and SEND refusal of the model, without a simulator
def _model(policy):
    model = AmbModel()
    rule = dict(buy_en=1, sell_en=1, buy_limit=200, sell_limit=100, min_qty=1, order_qty=10,
                buy_tmpl=0, sell_tmpl=1)
    for write in S.setup_writes({0x1111: (5, rule)}, policy=policy):
        assert model.table_write(*write) == L.ERR_NONE, write
    assert not model.bank_swap()
    return model


def _quotes(seq, count):
    return S.packet(seq, [S.quote(0x1111, "ask", 150, 5)] * count)


def test_model_wait_queue_full():
    model = _model(policy=1)
    out = model.rx_frame(_quotes(1, 12))
    assert [o.outcome for o in out.orders] == ["queued"] * 8 + ["queue_full"] * 4
    assert [o.oid for o in out.orders[:8]] == list(range(8))
    frame = _quotes(2, 10)
    out = model.rx_frame(frame[:-1] + bytes([frame[-1] ^ 1]))
    assert [o.fate for o in out.orders[:8]] == ["check_failed"] * 8
    counters = model.counters_dict()
    assert (counters["ORD_QUEUE_FULL"], counters["ORD_CHECK_FAILED"]) == (6, 8)

    # Orders of an earlier frame still queued leave the room to timing
    model.rx_frame(_quotes(3, 2), drain=False)
    out = model.rx_frame(_quotes(4, 6), drain=False)
    assert [o.outcome for o in out.orders] == ["queued"] * 6
    with pytest.raises(QueueTimingUndefined):
        model.rx_frame(_quotes(5, 1))


def test_model_poison_queue_not_predicted():
    model = _model(policy=0)
    out = model.rx_frame(_quotes(1, 12))
    assert [o.outcome for o in out.orders] == ["queued"] * 12
    out = model.rx_frame(_quotes(2, 12), queue_full=(9, 10, 11))
    assert [o.outcome for o in out.orders] == ["queued"] * 9 + ["queue_full"] * 3


def test_model_send_refused_while_table_busy():
    model = _model(policy=0)
    assert model.table_write(L.TBL_HOST_TX, 0, 0x01020304) == L.ERR_NONE
    model.reset(init_done=False)
    assert not model.reg_write(L.REG_TBL_CMD, L.TBL_STATE)
    assert model.reg_write(L.REG_HOST_TX_CTRL, L.HTX_CTRL_SEND | 4) is True
    assert model.reg_read(L.REG_HOST_TX_CTRL) == (0, False)
    model.finish_init()
    assert not model.reg_write(L.REG_HOST_TX_CTRL, L.HTX_CTRL_SEND | 4)
    assert model.host_frames == [bytes([4, 3, 2, 1]) + bytes(56)]
