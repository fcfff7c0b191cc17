// TCP state of every connection.
// Each cycle we take at most one rewind, one gate reject, one segment event, one transmit
// event, one frame end, one timer expiry and one host command, each possibly on a different
// connection, and apply those that meet on one connection in that order, each reading what
// the one before left. The sequence comparisons are all made at the start of the cycle, so
// only selects run through that chain. Timers count down on the tick in parallel, and a
// scanner takes the expiry of one connection a cycle. Aborts queue so that one leaves a cycle.
// The persist timer tests the message at SND.MAX, whose length comes from an admission there
// or from a fixed-time search of the accept unit's live flags and a read of a RAM of message
// lengths that every admission writes.
module amb_oe_conn (
    clk,
    rst_n,
    or_tick,
    or_rto_init,
    or_rto_max,
    or_retry_limit,
    or_persist_time,
    or_time_wait,
    or_iss,
    or_mdesc_log2,
    or_cmd_valid,
    or_cmd,
    or_cmd_conn,
    acc_snd_nxt,
    acc_head,
    acc_rewind_valid,
    acc_rewind_conn,
    acc_rewind_seq,
    acc_rewind_desc,
    acc_rewind_wait,
    acc_reject_valid,
    acc_reject_conn,
    acc_adm_write,
    acc_adm_conn,
    acc_adm_desc,
    acc_adm_seq,
    acc_adm_len,
    acc_look_valid,
    acc_look_found,
    acc_look_desc,
    rcv_ev_valid,
    rcv_ev_conn,
    rcv_ev_seq,
    rcv_ev_ack,
    rcv_ev_flags,
    rcv_ev_wnd,
    rcv_ev_mss_valid,
    rcv_ev_mss,
    rcv_ev_len,
    rcv_ev_taken,
    rcv_ev_data,
    rcv_ev_fin,
    rcv_ev_drop,
    rcv_wnd_open,
    rcv_wnd_open_conn,
    sch_ev_valid,
    sch_ev_conn,
    sch_ev_kind,
    sch_ev_seq,
    sch_ev_len,
    sch_ev_desc,
    sch_ev_skip,
    sch_ev_jump,
    sch_ev_to,
    otx_end_valid,
    otx_end_conn,
    otx_end_kind,
    otx_end_desc,
    otx_end_seq,
    otx_end_poison,
    con_state,
    con_snd_una,
    con_snd_ptr,
    con_snd_max,
    con_snd_wnd,
    con_ptr_desc,
    con_look_valid,
    con_look_conn,
    con_look_desc,
    con_rcv_nxt,
    con_irs,
    con_peer_mss,
    con_send_limit,
    con_fin_seq,
    con_due_syn,
    con_due_fin,
    con_due_rst,
    con_due_ack,
    con_due_dupack,
    con_due_wupd,
    con_due_probe,
    con_open_valid,
    con_open_conn,
    con_abort_valid,
    con_abort_conn,
    con_timer,
    con_persist,
    con_retries,
    con_rto,
    con_ev_rto,
    con_ev_fast_retransmit,
    con_ev_aborts,
    con_ev_rst_drop,
    con_ev_syn_drop,
    con_ev_ack_unsent,
    con_ev_dup_acks,
    con_irq_state
);

  `include "amb_oe_defs.vh"
  `include "amb_oe_seq.vh"
  `include "amb_oe_pos.vh"

  localparam integer CONNS = AMB_OE_CONNS;
  localparam integer CW = AMB_OE_CONN_W;
  localparam integer SW = AMB_OE_SEQ_W;
  localparam integer WW = AMB_OE_WND_W;
  localparam integer DW = AMB_OE_MDESC_AW;
  localparam integer PW = AMB_OE_DPOS_W;
  localparam integer TW = AMB_OE_TIMER_W;
  localparam integer RW = AMB_OE_RETRY_W;
  localparam integer STW = AMB_OE_STATE_W;
  localparam integer LW = AMB_OE_LEN_W;
  localparam integer MSS_W = 16;
  localparam [MSS_W-1:0] MSS_DEFAULT = 16'd536;
  localparam [LW-1:0] SEND_LIMIT_MAX = AMB_OE_MSS_MAX[LW-1:0];

  // Message length word: bits 20:0 of the first sequence number, then the length
  localparam integer LOOK_SW = 21;
  localparam integer LOOK_W = LOOK_SW + LW;
  localparam integer LAT = AMB_OE_LOOK_LAT;
  localparam integer QUEUE = 4;
  localparam integer QUEUE_CW = 4;
  localparam [QUEUE_CW-1:0] QUEUE_FULL = QUEUE[QUEUE_CW-1:0];

  // Timer kinds
  localparam [1:0] TK_NONE = 2'd0;
  localparam [1:0] TK_RETX = 2'd1;
  localparam [1:0] TK_PERSIST = 2'd2;
  localparam [1:0] TK_TIME_WAIT = 2'd3;

  // Segment data classes from the receive unit
  localparam [1:0] DATA_IN_ORDER = 2'd1;
  localparam [1:0] DATA_OUT_OF_ORDER = 2'd2;
  localparam [1:0] DATA_OLD = 2'd3;

  localparam [1:0] DUP_TRIGGER = 2'd2;
  localparam [1:0] DUP_DONE = 2'd3;

  // Where SND.PTR or SND.MAX took its value from in this cycle so far
  localparam integer SRC_W = 3;
  localparam [SRC_W-1:0] SRC_START = 3'd0;
  localparam [SRC_W-1:0] SRC_REWIND = 3'd1;
  localparam [SRC_W-1:0] SRC_ACK = 3'd2;
  localparam [SRC_W-1:0] SRC_UNA = 3'd3;
  localparam [SRC_W-1:0] SRC_TX_END = 3'd4;
  localparam [SRC_W-1:0] SRC_TX_NEXT = 3'd5;
  localparam [SRC_W-1:0] SRC_LATE = 3'd6;

  // Where PTR.DESC took its value from
  localparam [1:0] PD_START = 2'd0;
  localparam [1:0] PD_HEAD = 2'd1;
  localparam [1:0] PD_REWIND = 2'd2;
  localparam [1:0] PD_LATE = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire or_tick;
  input wire [TW-1:0] or_rto_init;
  input wire [TW-1:0] or_rto_max;
  input wire [RW-1:0] or_retry_limit;
  input wire [TW-1:0] or_persist_time;
  input wire [TW-1:0] or_time_wait;
  input wire [CONNS*SW-1:0] or_iss;
  input wire [CONNS*AMB_OE_LOG2_W-1:0] or_mdesc_log2;
  input wire or_cmd_valid;
  input wire [AMB_OE_CMD_W-1:0] or_cmd;
  input wire [CW-1:0] or_cmd_conn;

  input wire [CONNS*SW-1:0] acc_snd_nxt;
  input wire [CONNS*PW-1:0] acc_head;
  input wire acc_rewind_valid;
  input wire [CW-1:0] acc_rewind_conn;
  input wire [SW-1:0] acc_rewind_seq;
  input wire [PW-1:0] acc_rewind_desc;
  input wire [CONNS-1:0] acc_rewind_wait;
  input wire acc_reject_valid;
  input wire [CW-1:0] acc_reject_conn;
  input wire acc_adm_write;
  input wire [CW-1:0] acc_adm_conn;
  // The lengths RAM takes the index alone
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PW-1:0] acc_adm_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SW-1:0] acc_adm_seq;
  input wire [LW-1:0] acc_adm_len;
  input wire acc_look_valid;
  input wire acc_look_found;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PW-1:0] acc_look_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire rcv_ev_valid;
  input wire [CW-1:0] rcv_ev_conn;
  input wire [SW-1:0] rcv_ev_seq;
  input wire [SW-1:0] rcv_ev_ack;
  input wire [AMB_OE_FLAGS_W-1:0] rcv_ev_flags;
  input wire [WW-1:0] rcv_ev_wnd;
  input wire rcv_ev_mss_valid;
  input wire [MSS_W-1:0] rcv_ev_mss;
  input wire [LW-1:0] rcv_ev_len;
  input wire [LW-1:0] rcv_ev_taken;
  input wire [1:0] rcv_ev_data;
  input wire rcv_ev_fin;
  input wire rcv_ev_drop;
  input wire rcv_wnd_open;
  input wire [CW-1:0] rcv_wnd_open_conn;

  input wire sch_ev_valid;
  input wire [CW-1:0] sch_ev_conn;
  input wire [AMB_OE_KIND_W-1:0] sch_ev_kind;
  input wire [SW-1:0] sch_ev_seq;
  input wire [LW-1:0] sch_ev_len;
  input wire [PW-1:0] sch_ev_desc;
  input wire sch_ev_skip;
  input wire sch_ev_jump;
  input wire [PW-1:0] sch_ev_to;

  input wire otx_end_valid;
  input wire [CW-1:0] otx_end_conn;
  input wire [AMB_OE_KIND_W-1:0] otx_end_kind;
  input wire [DW-1:0] otx_end_desc;
  input wire [SW-1:0] otx_end_seq;
  input wire [AMB_OE_POISON_W-1:0] otx_end_poison;

  output reg [CONNS*STW-1:0] con_state;
  output reg [CONNS*SW-1:0] con_snd_una;
  output reg [CONNS*SW-1:0] con_snd_ptr;
  output reg [CONNS*SW-1:0] con_snd_max;
  output reg [CONNS*WW-1:0] con_snd_wnd;
  output reg [CONNS*PW-1:0] con_ptr_desc;
  output reg con_look_valid;
  output reg [CW-1:0] con_look_conn;
  output reg [PW-1:0] con_look_desc;
  output reg [CONNS*SW-1:0] con_rcv_nxt;
  output reg [CONNS*SW-1:0] con_irs;
  output reg [CONNS*MSS_W-1:0] con_peer_mss;
  output reg [CONNS*LW-1:0] con_send_limit;
  output reg [CONNS*SW-1:0] con_fin_seq;
  output reg [CONNS-1:0] con_due_syn;
  output reg [CONNS-1:0] con_due_fin;
  output reg [CONNS-1:0] con_due_rst;
  output reg [CONNS-1:0] con_due_ack;
  output reg [CONNS-1:0] con_due_dupack;
  output reg [CONNS-1:0] con_due_wupd;
  output reg [CONNS-1:0] con_due_probe;
  output reg con_open_valid;
  output reg [CW-1:0] con_open_conn;
  output reg con_abort_valid;
  output reg [CW-1:0] con_abort_conn;
  output reg [CONNS*TW-1:0] con_timer;
  output reg [CONNS-1:0] con_persist;
  output reg [CONNS*RW-1:0] con_retries;
  output reg [CONNS*TW-1:0] con_rto;
  output reg con_ev_rto;
  output reg con_ev_fast_retransmit;
  output reg con_ev_aborts;
  output reg con_ev_rst_drop;
  output reg con_ev_syn_drop;
  output reg con_ev_ack_unsent;
  output reg con_ev_dup_acks;
  output reg con_irq_state;

  // a before b + n, in one three-operand sum so that the add does not come before the compare
  function seq_lt_sum;
    input [SW-1:0] a;
    input [SW-1:0] b;
    input [SW-1:0] n;
    reg [SW-1:0] diff;
    begin
      diff = b + n - a;
      seq_lt_sum = (diff != {SW{1'b0}}) && !diff[SW-1];
    end
  endfunction

  // Position of a descriptor index that lies at or after the ring's head
  function [PW-1:0] ring_place;
    input [DW-1:0] index;
    input [PW-1:0] head;
    begin
      ring_place = {head[DW] ^ (index < head[DW-1:0]), index};
    end
  endfunction

  function data_state;
    input [STW-1:0] state;
    begin
      data_state = (state == AMB_OE_ST_ESTABLISHED) || (state == AMB_OE_ST_FIN_WAIT_1) ||
          (state == AMB_OE_ST_CLOSING) || (state == AMB_OE_ST_CLOSE_WAIT) ||
          (state == AMB_OE_ST_LAST_ACK);
    end
  endfunction

  function synchronized;
    input [STW-1:0] state;
    begin
      synchronized = (state != AMB_OE_ST_CLOSED) && (state != AMB_OE_ST_SYN_SENT);
    end
  endfunction

  function fin_state;
    input [STW-1:0] state;
    begin
      fin_state = (state == AMB_OE_ST_FIN_WAIT_1) || (state == AMB_OE_ST_CLOSING) ||
          (state == AMB_OE_ST_LAST_ACK);
    end
  endfunction

  // The timer a connection's state asks for
  function [1:0] timer_want;
    input [STW-1:0] state;
    input [SW-1:0] una;
    input [SW-1:0] ptr;
    input [SW-1:0] max;
    input [SW-1:0] nxt;
    input fits;
    begin
      if (state == AMB_OE_ST_TIME_WAIT) begin
        timer_want = TK_TIME_WAIT;
      end else if (state == AMB_OE_ST_CLOSED) begin
        timer_want = TK_NONE;
      end else if (seq_lt(una, max)) begin
        timer_want = TK_RETX;
      end else if (data_state(state) && seq_lt(ptr, nxt) && !fits) begin
        timer_want = TK_PERSIST;
      end else begin
        timer_want = TK_NONE;
      end
    end
  endfunction

  // Per-connection flops not seen by other units
  reg [CONNS*SW-1:0] cn_wl1;
  reg [CONNS*SW-1:0] cn_wl2;
  reg [CONNS*2-1:0] cn_dup;
  reg [CONNS-1:0] cn_fin_sent;
  reg [CONNS*2-1:0] cn_tmr_kind;
  reg [CONNS-1:0] cn_tmr_expired;
  reg [CONNS-1:0] cn_tmr_waited;
  reg [CONNS-1:0] cn_rearm;
  reg [CONNS*PW-1:0] cn_head;
  reg [CONNS-1:0] cn_abort_pend;
  reg [CW-1:0] cn_scan;
  reg [CONNS-1:0] cn_wire_ack;
  reg [CONNS-1:0] cn_wire_wupd;
  reg [CONNS*LW-1:0] cn_rest_len;
  reg [CONNS-1:0] cn_rest_known;
  reg [CONNS*PW-1:0] cn_max_desc;
  reg [CONNS-1:0] cn_look_void;

  // Next values
  reg [CONNS*STW-1:0] state_d;
  reg [CONNS*SW-1:0] una_d;
  reg [CONNS*SW-1:0] ptr_d;
  reg [CONNS*SW-1:0] max_d;
  reg [CONNS*WW-1:0] wnd_d;
  reg [CONNS*SW-1:0] wl1_d;
  reg [CONNS*SW-1:0] wl2_d;
  reg [CONNS*PW-1:0] pdesc_d;
  reg [CONNS*SW-1:0] rnxt_d;
  reg [CONNS*SW-1:0] irs_d;
  reg [CONNS*MSS_W-1:0] mss_d;
  reg [CONNS*SW-1:0] fseq_d;
  reg [CONNS-1:0] fsent_d;
  reg [CONNS*2-1:0] dup_d;
  reg [CONNS*TW-1:0] rto_d;
  reg [CONNS*RW-1:0] retries_d;
  reg [CONNS-1:0] syn_d;
  reg [CONNS-1:0] fin_d;
  reg [CONNS-1:0] rst_d;
  reg [CONNS-1:0] ack_d;
  reg [CONNS-1:0] dupack_d;
  reg [CONNS-1:0] wupd_d;
  reg [CONNS-1:0] probe_d;
  reg [CONNS-1:0] wire_ack_d;
  reg [CONNS-1:0] wire_wupd_d;
  reg [CONNS*LW-1:0] rest_len_d;
  reg [CONNS-1:0] rest_known_d;
  reg [CONNS*PW-1:0] max_desc_d;
  reg [CONNS-1:0] look_void_d;
  reg [CONNS-1:0] look_want;
  reg look_prio_want;
  reg [PW-1:0] look_prio_desc;
  reg [CONNS*2-1:0] tkind_d;
  reg [CONNS*TW-1:0] tcount_d;
  reg [CONNS-1:0] texp_d;
  reg [CONNS-1:0] waited_d;
  reg [CONNS-1:0] rearm_d;
  reg [CONNS-1:0] persist_d;
  reg [CONNS-1:0] abort_new;
  reg [CONNS-1:0] state_changed;
  reg ev_rto;
  reg ev_fast;
  reg ev_rst_drop;
  reg ev_syn_drop;
  reg ev_ack_unsent;
  reg ev_dup_acks;
  reg open_fire;

  // Working copy of one connection
  reg [STW-1:0] st;
  reg [SW-1:0] una;
  reg [SW-1:0] ptr;
  reg [SW-1:0] max;
  reg [WW-1:0] wnd;
  reg [SW-1:0] wl1;
  reg [SW-1:0] wl2;
  reg [PW-1:0] pdesc;
  reg [SW-1:0] rnxt;
  reg [SW-1:0] irs;
  reg [MSS_W-1:0] mss;
  reg [SW-1:0] fseq;
  reg fsent;
  reg [1:0] dup;
  reg [TW-1:0] rto;
  reg [RW-1:0] retries;
  reg [SW-1:0] nxt;
  reg [SW-1:0] iss;
  reg [PW-1:0] head;
  reg head_moved;
  reg [AMB_OE_LOG2_W-1:0] ring_log2;
  reg rearm;
  reg aborted;
  reg rewound;
  reg frame_dropped;
  reg touched;
  reg expire_due;
  reg expire;

  // Owed flags: held ones may be cleared by a transmit event, and ones raised this cycle
  // are kept apart so that a frame formed before them never clears them
  reg own_syn;
  reg own_fin;
  reg own_rst;
  reg own_ack;
  reg own_dupack;
  reg own_wupd;
  reg own_probe;
  reg set_syn;
  reg set_fin;
  reg set_rst;
  reg set_ack;
  reg set_dupack;
  reg set_wupd;
  reg set_probe;

  // What the data frame on the wire settled, owed again if it leaves poisoned
  reg wire_ack;
  reg wire_wupd;

  // Bytes from SND.MAX to the end of its message, and MAX.DESC
  reg adm_at_max;
  reg [LW-1:0] fit_len;
  reg max_fits;
  reg rest_known;
  reg [LW-1:0] rest_len;
  reg [PW-1:0] mdesc;
  reg look_void;

  reg [SW-1:0] una_before;
  reg new_ack;
  reg una_moved;
  reg [TW-1:0] rto_double;
  reg [1:0] want;
  reg [TW-1:0] tcount;
  reg [TW-1:0] tload;

  wire [AMB_OE_FLAGS_W-1:0] seg_flags = rcv_ev_flags;
  wire seg_rst = seg_flags[AMB_OE_FLAG_RST];
  wire seg_syn = seg_flags[AMB_OE_FLAG_SYN];
  wire seg_ack = seg_flags[AMB_OE_FLAG_ACK];
  wire seg_fin = seg_flags[AMB_OE_FLAG_FIN];
  wire tx_data = (sch_ev_kind == AMB_OE_KIND_DATA) || (sch_ev_kind == AMB_OE_KIND_RESEND);
  wire end_data = (otx_end_kind == AMB_OE_KIND_DATA) || (otx_end_kind == AMB_OE_KIND_RESEND);
  wire end_resend = otx_end_valid && end_data &&
      ((otx_end_poison == AMB_OE_POISON_UNDERRUN) || (otx_end_poison == AMB_OE_POISON_SUM));

  // Sequence orders between event fields, shared by every connection
  wire [SW-1:0] tx_len = {{(SW - LW) {1'b0}}, sch_ev_len};
  wire [SW-1:0] tx_one = {{(SW - 1) {1'b0}}, 1'b1};
  wire [SW-1:0] tx_end = sch_ev_seq + tx_len;
  wire [SW-1:0] tx_next = sch_ev_seq + tx_one;
  wire rewind_before_ack = seq_lt(acc_rewind_seq, rcv_ev_ack);
  wire rewind_before_tx_end = seq_lt_sum(acc_rewind_seq, sch_ev_seq, tx_len);
  wire rewind_before_tx_next = seq_lt_sum(acc_rewind_seq, sch_ev_seq, tx_one);
  wire ack_before_tx_end = seq_lt_sum(rcv_ev_ack, sch_ev_seq, tx_len);
  wire ack_before_tx_next = seq_lt_sum(rcv_ev_ack, sch_ev_seq, tx_one);
  wire poison_before_rewind = seq_lt(otx_end_seq, acc_rewind_seq);
  wire poison_before_ack = seq_lt(otx_end_seq, rcv_ev_ack);
  wire poison_before_tx_end = seq_lt_sum(otx_end_seq, sch_ev_seq, tx_len);
  wire poison_before_tx_next = seq_lt_sum(otx_end_seq, sch_ev_seq, tx_one);
  wire tx_from_rewind = !seq_lt(sch_ev_seq, acc_rewind_seq);

  // Orders against the state of one connection, indexed by the value's source
  reg [SW-1:0] poison_seq;
  reg [SRC_W-1:0] ptr_src;
  reg [SRC_W-1:0] max_src;
  reg [1:0] pdesc_src;
  reg ptr_before_rewind;
  reg rewind_before_max;
  reg rewind_at_max;
  reg fin_before_ack;
  reg poison_before_una;
  reg poison_before_nxt;
  reg [7:0] ptr_before_ack;
  reg [7:0] max_before_ack;
  reg [7:0] una_before_max;
  reg [7:0] ptr_before_tx_end;
  reg [7:0] max_before_tx_end;
  reg [7:0] max_before_tx_next;
  reg [7:0] poison_before_ptr;
  reg [3:0] pdesc_is_tx;
  reg [PW-1:0] tx_desc_next;

  // Persist look-up. A frame event that moves SND.MAX asks at once on a path of its own, whose
  // answer waits in the hold register. Other wants are picked round robin, only while the
  // queue has a place for every answer still to come. A held answer is read ahead of the
  // queue in a cycle without an admission write, and the word is compared with SND.MAX in the
  // next cycle. Requests, answers and reads of a connection whose length was dropped or set
  // since they were made are void (cn_look_void, one cycle late, so a request made at the edge
  // that registered the void is spared).
  reg look_req_prio;
  reg [LAT-1:0] look_tag_asked;
  reg [LAT-1:0] look_tag_live;
  reg [LAT-1:0] look_tag_prio;
  reg [LAT*CW-1:0] look_tag_conn;
  reg look_hold_valid;
  reg [CW-1:0] look_hold_conn;
  reg [DW-1:0] look_hold_desc;
  reg [QUEUE-1:0] look_queue_used;
  reg [QUEUE-1:0] look_queue_live;
  reg [QUEUE*CW-1:0] look_queue_conn;
  reg [QUEUE*DW-1:0] look_queue_desc;
  reg look_read_valid;
  reg [CW-1:0] look_read_conn;
  reg [LOOK_SW-1:0] look_read_max;
  reg [CW-1:0] look_turn;
  wire [LOOK_W-1:0] look_word;

  reg [LAT-1:0] look_tag_void;
  reg [QUEUE-1:0] look_queue_void;
  reg [CONNS-1:0] look_busy;
  reg look_prio_busy;
  reg [QUEUE_CW-1:0] look_rr_count;
  reg look_pick;
  reg [CW-1:0] look_pick_conn;
  reg look_later;
  reg [CW-1:0] look_later_conn;
  integer w;
  integer q;

  // While a rewind waits in the accept unit, SND.MAX and MAX.DESC can still name messages its
  // cancel removed, and new admissions can reuse their sequence numbers. A connection whose
  // rewind waits or is on acc_rewind_* therefore neither asks nor takes an answer.
  reg [CONNS-1:0] look_rewind_hold;

  always @* begin
    look_rewind_hold = acc_rewind_wait;
    if (acc_rewind_valid) begin
      look_rewind_hold[acc_rewind_conn] = 1'b1;
    end
  end

  // Void entries and connections with a request on its way
  always @* begin
    look_busy = {CONNS{1'b0}};
    look_prio_busy = look_hold_valid || (con_look_valid && look_req_prio);
    look_rr_count = {{(QUEUE_CW - 1) {1'b0}}, con_look_valid && !look_req_prio};
    if (con_look_valid) begin
      look_busy[con_look_conn] = 1'b1;
    end
    for (q = 0; q < LAT; q = q + 1) begin
      look_tag_void[q] = cn_look_void[look_tag_conn[q*CW+:CW]];
      if (look_tag_live[q]) begin
        look_busy[look_tag_conn[q*CW+:CW]] = 1'b1;
      end
      if (look_tag_asked[q] && look_tag_prio[q]) begin
        look_prio_busy = 1'b1;
      end
      if (look_tag_asked[q] && !look_tag_prio[q]) begin
        look_rr_count = look_rr_count + 1'b1;
      end
    end
    for (q = 0; q < QUEUE; q = q + 1) begin
      look_queue_void[q] = cn_look_void[look_queue_conn[q*CW+:CW]];
      if (look_queue_used[q]) begin
        look_rr_count = look_rr_count + 1'b1;
      end
      if (look_queue_used[q] && look_queue_live[q]) begin
        look_busy[look_queue_conn[q*CW+:CW]] = 1'b1;
      end
    end
    if (look_hold_valid) begin
      look_busy[look_hold_conn] = 1'b1;
    end
    if (look_read_valid) begin
      look_busy[look_read_conn] = 1'b1;
    end
  end

  // Round robin pick: first wanting connection from the turn on, else the first of all
  always @* begin
    look_pick = 1'b0;
    look_pick_conn = {CW{1'b0}};
    look_later = 1'b0;
    look_later_conn = {CW{1'b0}};
    for (w = CONNS - 1; w >= 0; w = w - 1) begin
      if (look_want[w]) begin
        look_pick = 1'b1;
        look_pick_conn = w[CW-1:0];
        if (w[CW-1:0] >= look_turn) begin
          look_later = 1'b1;
          look_later_conn = w[CW-1:0];
        end
      end
    end
    if (look_later) begin
      look_pick_conn = look_later_conn;
    end
  end

  wire look_prio_go = look_prio_want && !look_prio_busy;
  wire look_rr_go = look_pick && !look_prio_go && look_rr_count < QUEUE_FULL;

  // Answer of the request made LAT cycles ago
  wire [CW-1:0] look_answer_conn = look_tag_conn[(LAT-1)*CW+:CW];
  wire look_answer = acc_look_valid && acc_look_found && look_tag_live[LAT-1] &&
      !look_tag_void[LAT-1] && !look_rewind_hold[look_answer_conn];
  wire look_answer_hold = look_answer && look_tag_prio[LAT-1];
  wire look_answer_queue = look_answer && !look_tag_prio[LAT-1];

  // Read in a cycle without an admission write, the held answer first
  wire look_hold_live = look_hold_valid && !cn_look_void[look_hold_conn];
  wire look_head_live = look_queue_used[0] && look_queue_live[0] && !look_queue_void[0];
  wire look_rd = !acc_adm_write && (look_hold_live || look_head_live);
  wire [CW-1:0] look_rd_conn = look_hold_live ? look_hold_conn : look_queue_conn[CW-1:0];
  wire [DW-1:0] look_rd_desc = look_hold_live ? look_hold_desc : look_queue_desc[DW-1:0];
  wire look_hold_pop = look_hold_valid && (!look_hold_live || !acc_adm_write);
  wire look_queue_pop = look_queue_used[0] &&
      (!look_head_live || (!acc_adm_write && !look_hold_live));

  // Queue: the head leaves when read or void, and an answer goes to the first free place
  reg [QUEUE-1:0] queue_used_d;
  reg [QUEUE-1:0] queue_live_d;
  reg [QUEUE*CW-1:0] queue_conn_d;
  reg [QUEUE*DW-1:0] queue_desc_d;
  reg queue_placed;

  always @* begin
    queue_used_d = look_queue_used;
    queue_live_d = look_queue_live & ~look_queue_void;
    queue_conn_d = look_queue_conn;
    queue_desc_d = look_queue_desc;
    if (look_queue_pop) begin
      queue_used_d = queue_used_d >> 1;
      queue_live_d = queue_live_d >> 1;
      queue_conn_d = queue_conn_d >> CW;
      queue_desc_d = queue_desc_d >> DW;
    end
    queue_placed = 1'b0;
    for (q = 0; q < QUEUE; q = q + 1) begin
      if (look_answer_queue && !queue_used_d[q] && !queue_placed) begin
        queue_placed = 1'b1;
        queue_used_d[q] = 1'b1;
        queue_live_d[q] = 1'b1;
        queue_conn_d[q*CW+:CW] = look_answer_conn;
        queue_desc_d[q*DW+:DW] = acc_look_desc[DW-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      con_look_valid <= 1'b0;
      con_look_conn <= {CW{1'b0}};
      con_look_desc <= {PW{1'b0}};
      look_req_prio <= 1'b0;
      look_turn <= {CW{1'b0}};
      look_tag_asked <= {LAT{1'b0}};
      look_tag_live <= {LAT{1'b0}};
      look_tag_prio <= {LAT{1'b0}};
      look_tag_conn <= {(LAT * CW) {1'b0}};
      look_hold_valid <= 1'b0;
      look_hold_conn <= {CW{1'b0}};
      look_hold_desc <= {DW{1'b0}};
      look_queue_used <= {QUEUE{1'b0}};
      look_queue_live <= {QUEUE{1'b0}};
      look_queue_conn <= {(QUEUE * CW) {1'b0}};
      look_queue_desc <= {(QUEUE * DW) {1'b0}};
      look_read_valid <= 1'b0;
      look_read_conn <= {CW{1'b0}};
      look_read_max <= {LOOK_SW{1'b0}};
    end else begin
      // Request
      con_look_valid <= look_prio_go || look_rr_go;
      look_req_prio <= look_prio_go;
      if (look_prio_go) begin
        con_look_conn <= sch_ev_conn;
        con_look_desc <= look_prio_desc;
      end else if (look_rr_go) begin
        con_look_conn <= look_pick_conn;
        con_look_desc <= max_desc_d[look_pick_conn*PW+:PW];
        look_turn <= look_pick_conn + 1'b1;
      end

      // Requests on their way to the answer
      look_tag_asked <= {look_tag_asked[LAT-2:0], con_look_valid};
      look_tag_live <= {look_tag_live[LAT-2:0] & ~look_tag_void[LAT-2:0], con_look_valid};
      look_tag_prio <= {look_tag_prio[LAT-2:0], look_req_prio};
      look_tag_conn <= {look_tag_conn[(LAT-1)*CW-1:0], con_look_conn};

      // Held answer and queue
      if (look_answer_hold) begin
        look_hold_valid <= 1'b1;
        look_hold_conn <= look_answer_conn;
        look_hold_desc <= acc_look_desc[DW-1:0];
      end else if (look_hold_pop) begin
        look_hold_valid <= 1'b0;
      end
      look_queue_used <= queue_used_d;
      look_queue_live <= queue_live_d;
      look_queue_conn <= queue_conn_d;
      look_queue_desc <= queue_desc_d;

      // Read
      look_read_valid <= look_rd;
      if (look_rd) begin
        look_read_conn <= look_rd_conn;
        look_read_max <= con_snd_max[look_rd_conn*SW+:LOOK_SW];
      end
    end
  end

  amb_ram_sp #(
      .WIDTH(LOOK_W),
      .DEPTH(AMB_OE_MDESC),
      .AW(DW)
  ) u_lengths (
      .clk(clk),
      .ram_en(acc_adm_write || look_rd),
      .ram_we(acc_adm_write),
      .ram_addr(acc_adm_write ? acc_adm_desc[DW-1:0] : look_rd_desc),
      .ram_wdata({acc_adm_seq[LOOK_SW-1:0], acc_adm_len}),
      .ram_rdata(look_word)
  );

  // Compare. A message that holds SND.MAX gives the rest of its length. Any other word
  // changes nothing, and the connection asks again while it still wants.
  wire [LOOK_SW-1:0] look_seq = look_word[LOOK_W-1:LW];
  wire [LW-1:0] look_len = look_word[LW-1:0];
  wire [LOOK_SW-1:0] look_dist = look_read_max - look_seq;
  wire look_back = look_read_valid && !cn_look_void[look_read_conn];
  wire look_near = look_dist[LOOK_SW-1:LW] == {(LOOK_SW - LW) {1'b0}};
  wire look_hit = look_back && look_near && look_dist[LW-1:0] < look_len;
  wire [LW-1:0] look_rest = look_len - look_dist[LW-1:0];

  // A frame event's own request needs its connection's SND.NXT past the frame
  wire [SW-1:0] tx_conn_nxt = acc_snd_nxt[sch_ev_conn*SW+:SW];
  wire tx_end_before_nxt = seq_lt(tx_end, tx_conn_nxt);

  // A jump passes positions from sch_ev_desc up to sch_ev_to, none of them live when the
  // look-up searched. The walker may have moved PTR.DESC forward among them since, so a
  // jump applies to any PTR.DESC inside that span. The walker frees at most one
  // descriptor every 2 cycles of one connection, so from a region of 8 up the span and
  // PTR.DESC stay within a lap of positions. A smaller region needs PTR.DESC still at
  // sch_ev_desc, and a rewind's ring tail always lies past the span.
  wire [AMB_OE_LOG2_W-1:0] jump_log2 = or_mdesc_log2[sch_ev_conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W];
  wire jump_wide = jump_log2 >= 4'd3;
  wire [PW-1:0] jump_span = pos_dist(sch_ev_desc, sch_ev_to, jump_log2);
  wire [PW-1:0] jump_ptr_desc = con_ptr_desc[sch_ev_conn*PW+:PW];
  wire [PW-1:0] jump_head = acc_head[sch_ev_conn*PW+:PW];
  wire [3:0] jump_over;

  assign jump_over[PD_START] = jump_wide ?
      pos_dist(sch_ev_desc, jump_ptr_desc, jump_log2) < jump_span : jump_ptr_desc == sch_ev_desc;
  assign jump_over[PD_HEAD] = jump_wide ?
      pos_dist(sch_ev_desc, jump_head, jump_log2) < jump_span : jump_head == sch_ev_desc;
  assign jump_over[PD_REWIND] = 1'b0;
  assign jump_over[PD_LATE] = 1'b0;

  integer c;

  always @* begin
    state_d = con_state;
    una_d = con_snd_una;
    ptr_d = con_snd_ptr;
    max_d = con_snd_max;
    wnd_d = con_snd_wnd;
    wl1_d = cn_wl1;
    wl2_d = cn_wl2;
    pdesc_d = con_ptr_desc;
    rnxt_d = con_rcv_nxt;
    irs_d = con_irs;
    mss_d = con_peer_mss;
    fseq_d = con_fin_seq;
    fsent_d = cn_fin_sent;
    dup_d = cn_dup;
    rto_d = con_rto;
    retries_d = con_retries;
    syn_d = con_due_syn;
    fin_d = con_due_fin;
    rst_d = con_due_rst;
    ack_d = con_due_ack;
    dupack_d = con_due_dupack;
    wupd_d = con_due_wupd;
    probe_d = con_due_probe;
    wire_ack_d = cn_wire_ack;
    wire_wupd_d = cn_wire_wupd;
    rest_len_d = cn_rest_len;
    rest_known_d = cn_rest_known;
    max_desc_d = cn_max_desc;
    look_void_d = {CONNS{1'b0}};
    look_prio_want = 1'b0;
    look_prio_desc = {PW{1'b0}};
    tkind_d = cn_tmr_kind;
    tcount_d = con_timer;
    texp_d = cn_tmr_expired;
    waited_d = {CONNS{1'b0}};
    rearm_d = {CONNS{1'b0}};
    persist_d = {CONNS{1'b0}};
    abort_new = {CONNS{1'b0}};
    state_changed = {CONNS{1'b0}};
    ev_rto = 1'b0;
    ev_fast = 1'b0;
    ev_rst_drop = 1'b0;
    ev_syn_drop = 1'b0;
    ev_ack_unsent = 1'b0;
    ev_dup_acks = 1'b0;
    open_fire = 1'b0;

    for (c = 0; c < CONNS; c = c + 1) begin
      st = con_state[c*STW+:STW];
      una = con_snd_una[c*SW+:SW];
      ptr = con_snd_ptr[c*SW+:SW];
      max = con_snd_max[c*SW+:SW];
      wnd = con_snd_wnd[c*WW+:WW];
      wl1 = cn_wl1[c*SW+:SW];
      wl2 = cn_wl2[c*SW+:SW];
      pdesc = con_ptr_desc[c*PW+:PW];
      rnxt = con_rcv_nxt[c*SW+:SW];
      irs = con_irs[c*SW+:SW];
      mss = con_peer_mss[c*MSS_W+:MSS_W];
      fseq = con_fin_seq[c*SW+:SW];
      fsent = cn_fin_sent[c];
      dup = cn_dup[c*2+:2];
      rto = con_rto[c*TW+:TW];
      retries = con_retries[c*RW+:RW];
      nxt = acc_snd_nxt[c*SW+:SW];
      iss = or_iss[c*SW+:SW];
      head = acc_head[c*PW+:PW];
      head_moved = head != cn_head[c*PW+:PW];
      ring_log2 = or_mdesc_log2[c*AMB_OE_LOG2_W+:AMB_OE_LOG2_W];
      own_syn = con_due_syn[c];
      own_fin = con_due_fin[c];
      own_rst = con_due_rst[c];
      own_ack = con_due_ack[c];
      own_dupack = con_due_dupack[c];
      own_wupd = con_due_wupd[c];
      own_probe = con_due_probe[c];
      set_syn = 1'b0;
      set_fin = 1'b0;
      set_rst = 1'b0;
      set_ack = 1'b0;
      set_dupack = 1'b0;
      set_wupd = 1'b0;
      set_probe = 1'b0;
      wire_ack = cn_wire_ack[c];
      wire_wupd = cn_wire_wupd[c];
      rearm = 1'b0;
      aborted = 1'b0;
      new_ack = 1'b0;
      una_before = una;
      una_moved = 1'b0;
      rto_double = {TW{1'b0}};

      // Timer kind asked for by the state at the start of the cycle. The persist timer runs
      // only with nothing in flight, where SND.PTR is SND.MAX, so the message at SND.MAX is
      // tested. It counts as fitting while its length is not known, and an admission at
      // SND.MAX in this cycle already gives the length.
      adm_at_max = acc_adm_write && acc_adm_conn == c[CW-1:0] &&
          acc_adm_seq == con_snd_max[c*SW+:SW];
      fit_len = cn_rest_known[c] ? cn_rest_len[c*LW+:LW] : acc_adm_len;
      max_fits = !(cn_rest_known[c] || adm_at_max) ||
          fits_window(con_snd_max[c*SW+:SW], fit_len, con_snd_una[c*SW+:SW],
                      con_snd_wnd[c*WW+:WW]);
      look_want[c] = data_state(con_state[c*STW+:STW]) &&
          seq_lt(con_snd_max[c*SW+:SW], nxt) && !cn_rest_known[c] && !adm_at_max &&
          !look_busy[c] && !look_rewind_hold[c];
      want = timer_want(
        con_state[c*STW+:STW],
        con_snd_una[c*SW+:SW],
        con_snd_ptr[c*SW+:SW],
        con_snd_max[c*SW+:SW],
        nxt,
        max_fits
      );

      // The walker has freed the descriptor at PTR.DESC when its head was there a cycle ago
      // and has moved since. The head moves by at most one a cycle, so PTR.DESC is then
      // behind the head and is taken as the head. MAX.DESC follows the same rule, and a
      // look-up from the freed position is void. These are positions, so a PTR.DESC at the
      // tail of a full ring (the head's index, the other wrap bit) stays where it is.
      pdesc_src = PD_START;
      if (pdesc == cn_head[c*PW+:PW] && head_moved) begin
        pdesc = head;
        pdesc_src = PD_HEAD;
      end
      look_void = 1'b0;
      mdesc = cn_max_desc[c*PW+:PW];
      if (mdesc == cn_head[c*PW+:PW] && head_moved) begin
        mdesc = head;
        look_void = 1'b1;
      end

      // Every order the events below ask for is taken here, between the values SND.PTR,
      // SND.MAX and SND.UNA can hold in the cycle, so no comparison waits for an earlier
      // event's result. Only the selects run through the chain of events.
      ptr_src = SRC_START;
      max_src = SRC_START;
      poison_seq = otx_end_seq;
      ptr_before_rewind = seq_lt(ptr, acc_rewind_seq);
      rewind_before_max = seq_lt(acc_rewind_seq, max);
      rewind_at_max = !seq_lt(max, acc_rewind_seq);
      fin_before_ack = seq_lt(fseq, rcv_ev_ack);
      poison_before_una = seq_lt(poison_seq, una);
      poison_before_nxt = seq_lt(poison_seq, nxt);

      ptr_before_ack = 8'd0;
      ptr_before_ack[SRC_START] = seq_lt(ptr, rcv_ev_ack);
      ptr_before_ack[SRC_REWIND] = rewind_before_ack;
      max_before_ack = 8'd0;
      max_before_ack[SRC_START] = seq_lt(max, rcv_ev_ack);
      max_before_ack[SRC_REWIND] = rewind_before_ack;
      una_before_max = 8'd0;
      una_before_max[SRC_START] = seq_lt(una, max);
      una_before_max[SRC_REWIND] = seq_lt(una, acc_rewind_seq);

      ptr_before_tx_end = 8'd0;
      ptr_before_tx_end[SRC_START] = seq_lt_sum(ptr, sch_ev_seq, tx_len);
      ptr_before_tx_end[SRC_REWIND] = rewind_before_tx_end;
      ptr_before_tx_end[SRC_ACK] = ack_before_tx_end;
      ptr_before_tx_end[SRC_UNA] = seq_lt_sum(una, sch_ev_seq, tx_len);
      max_before_tx_end = 8'd0;
      max_before_tx_end[SRC_START] = seq_lt_sum(max, sch_ev_seq, tx_len);
      max_before_tx_end[SRC_REWIND] = rewind_before_tx_end;
      max_before_tx_end[SRC_ACK] = ack_before_tx_end;
      max_before_tx_next = 8'd0;
      max_before_tx_next[SRC_START] = seq_lt_sum(max, sch_ev_seq, tx_one);
      max_before_tx_next[SRC_REWIND] = rewind_before_tx_next;
      max_before_tx_next[SRC_ACK] = ack_before_tx_next;

      poison_before_ptr = 8'd0;
      poison_before_ptr[SRC_START] = seq_lt(poison_seq, ptr);
      poison_before_ptr[SRC_REWIND] = poison_before_rewind;
      poison_before_ptr[SRC_ACK] = poison_before_ack;
      poison_before_ptr[SRC_UNA] = poison_before_una;
      poison_before_ptr[SRC_TX_END] = poison_before_tx_end;
      poison_before_ptr[SRC_TX_NEXT] = poison_before_tx_next;

      pdesc_is_tx = 4'd0;
      pdesc_is_tx[PD_START] = con_ptr_desc[c*PW+:PW] == sch_ev_desc;
      pdesc_is_tx[PD_HEAD] = head == sch_ev_desc;
      pdesc_is_tx[PD_REWIND] = acc_rewind_desc == sch_ev_desc;
      tx_desc_next = pos_next(sch_ev_desc, pos_mask(ring_log2));

      // Rewind. One that reaches a CLOSED or SYN_SENT connection left the accept unit before
      // the last OPEN dropped the waiting ones, so it belongs to the old connection.
      rewound = acc_rewind_valid && acc_rewind_conn == c[CW-1:0] &&
          synchronized(con_state[c*STW+:STW]);
      if (rewound) begin
        if (!ptr_before_rewind) begin
          ptr = acc_rewind_seq;
          ptr_src = SRC_REWIND;
          pdesc = acc_rewind_desc;
          pdesc_src = PD_REWIND;
        end
        if (rewind_before_max) begin
          max = acc_rewind_seq;
          max_src = SRC_REWIND;
        end
        if (rewind_at_max) begin
          mdesc = acc_rewind_desc;
        end
      end

      // Gate reject of a frame, whose acknowledgement never reached the peer
      if (acc_reject_valid && acc_reject_conn == c[CW-1:0] && synchronized(st)) begin
        set_ack = 1'b1;
      end

      // Segment
      if (rcv_ev_valid && rcv_ev_conn == c[CW-1:0]) begin
        if (st == AMB_OE_ST_SYN_SENT) begin
          if (seg_rst) begin
            ev_rst_drop = 1'b1;
          end else if (seg_syn && seg_ack && rcv_ev_ack == una + 1'b1) begin
            st = AMB_OE_ST_ESTABLISHED;
            irs = rcv_ev_seq;
            rnxt = rcv_ev_seq + 1'b1;
            una = rcv_ev_ack;
            una_moved = 1'b1;
            if (ptr_before_ack[ptr_src]) begin
              ptr = una;
              ptr_src = SRC_ACK;
            end
            if (max_before_ack[max_src]) begin
              max = una;
              max_src = SRC_ACK;
            end
            wnd = rcv_ev_wnd;
            wl1 = rcv_ev_seq;
            wl2 = rcv_ev_ack;
            mss = rcv_ev_mss_valid ? rcv_ev_mss : MSS_DEFAULT;
            rto = or_rto_init;
            retries = {RW{1'b0}};
            dup = 2'd0;
            own_syn = 1'b0;
            set_ack = 1'b1;
            rearm = 1'b1;
          end else if (seg_syn) begin
            ev_syn_drop = 1'b1;
          end
        end else if (st != AMB_OE_ST_CLOSED) begin
          if (seg_rst) begin
            if (rcv_ev_seq == rnxt) begin
              aborted = 1'b1;
            end else begin
              ev_rst_drop = 1'b1;
            end
          end else if (seg_syn) begin
            ev_syn_drop = 1'b1;
          end else if (rcv_ev_drop) begin
            ev_ack_unsent = 1'b1;
            set_dupack = 1'b1;
          end else begin
            // Acknowledgement
            if (seg_ack) begin
              if (seq_lt(una, rcv_ev_ack)) begin
                una = rcv_ev_ack;
                una_moved = 1'b1;
                new_ack = 1'b1;
                rto = or_rto_init;
                retries = {RW{1'b0}};
                dup = 2'd0;
                rearm = 1'b1;
                if (ptr_before_ack[ptr_src]) begin
                  ptr = una;
                  ptr_src = SRC_ACK;
                end
                if (max_before_ack[max_src]) begin
                  max = una;
                  max_src = SRC_ACK;
                end
              end else if (rcv_ev_ack == una && rcv_ev_len == {LW{1'b0}} && !seg_fin &&
                           rcv_ev_wnd == wnd && una_before_max[max_src]) begin
                ev_dup_acks = 1'b1;
                if (dup == DUP_TRIGGER) begin
                  ev_fast = 1'b1;
                  ptr = una;
                  ptr_src = SRC_UNA;
                  pdesc = head;
                  pdesc_src = PD_HEAD;
                  if (fin_state(st) && fsent) begin
                    set_fin = 1'b1;
                  end
                end
                if (dup != DUP_DONE) begin
                  dup = dup + 1'b1;
                end
              end else if (rcv_ev_ack == una) begin
                dup = 2'd0;
              end
              if (!seq_lt(
                      rcv_ev_ack, una_before
                  ) && (seq_lt(
                      wl1, rcv_ev_seq
                  ) || (wl1 == rcv_ev_seq && !seq_lt(
                      rcv_ev_ack, wl2
                  )))) begin
                wnd = rcv_ev_wnd;
                wl1 = rcv_ev_seq;
                wl2 = rcv_ev_ack;
              end

              // Our FIN acknowledged
              if (new_ack && fsent && fin_before_ack) begin
                own_fin = 1'b0;
                if (st == AMB_OE_ST_FIN_WAIT_1) begin
                  st = AMB_OE_ST_FIN_WAIT_2;
                end else if (st == AMB_OE_ST_CLOSING) begin
                  st = AMB_OE_ST_TIME_WAIT;
                end else if (st == AMB_OE_ST_LAST_ACK) begin
                  st = AMB_OE_ST_CLOSED;
                end
              end
            end

            // Data
            rnxt = rnxt + {{(SW - LW) {1'b0}}, rcv_ev_taken};
            if (rcv_ev_data == DATA_IN_ORDER || rcv_ev_data == DATA_OLD) begin
              set_ack = 1'b1;
            end
            if (rcv_ev_data == DATA_OUT_OF_ORDER) begin
              set_dupack = 1'b1;
            end

            // Peer FIN
            if (rcv_ev_fin && st != AMB_OE_ST_CLOSED) begin
              rnxt = rnxt + 1'b1;
              set_ack = 1'b1;
              if (st == AMB_OE_ST_ESTABLISHED) begin
                st = AMB_OE_ST_CLOSE_WAIT;
              end else if (st == AMB_OE_ST_FIN_WAIT_1) begin
                st = AMB_OE_ST_CLOSING;
              end else if (st == AMB_OE_ST_FIN_WAIT_2) begin
                st = AMB_OE_ST_TIME_WAIT;
              end
            end else if (seg_fin) begin
              set_ack = 1'b1;
            end
          end
        end
      end
      if (rcv_wnd_open && rcv_wnd_open_conn == c[CW-1:0] && data_state(st)) begin
        set_wupd = 1'b1;
      end

      // Transmit event
      frame_dropped = rewound && tx_from_rewind;
      if (sch_ev_valid && sch_ev_conn == c[CW-1:0] && !aborted) begin
        if (sch_ev_skip) begin
          if (sch_ev_jump ? jump_over[pdesc_src] : pdesc_is_tx[pdesc_src]) begin
            pdesc = sch_ev_jump ? sch_ev_to : tx_desc_next;
            pdesc_src = PD_LATE;
          end
        end else if (tx_data) begin
          // A frame met by a rewind at or before its start leaves poisoned and changes
          // nothing, not even an owed ACK
          wire_ack  = 1'b0;
          wire_wupd = 1'b0;
          if (!frame_dropped) begin
            // An acknowledgement met in this cycle may already have passed the frame
            if (pdesc_is_tx[pdesc_src] && data_state(st)) begin
              if (ptr_before_tx_end[ptr_src]) begin
                ptr = tx_end;
                ptr_src = SRC_TX_END;
              end
              pdesc = tx_desc_next;
              pdesc_src = PD_LATE;
            end
            if (max_before_tx_end[max_src]) begin
              max = tx_end;
              max_src = SRC_TX_END;
              mdesc = tx_desc_next;
            end
            wire_ack  = own_ack;
            wire_wupd = own_wupd;
            own_ack   = 1'b0;
            own_wupd  = 1'b0;
          end
        end else if (sch_ev_kind == AMB_OE_KIND_SYN) begin
          own_syn = 1'b0;
          if (st == AMB_OE_ST_SYN_SENT) begin
            ptr = tx_next;
            ptr_src = SRC_TX_NEXT;
            if (max_before_tx_next[max_src]) begin
              max = tx_next;
              max_src = SRC_TX_NEXT;
            end
          end
        end else if (sch_ev_kind == AMB_OE_KIND_FIN) begin
          own_fin  = 1'b0;
          own_ack  = 1'b0;
          own_wupd = 1'b0;
          if (fin_state(st)) begin
            fseq = sch_ev_seq;
            fsent = 1'b1;
            ptr = tx_next;
            ptr_src = SRC_TX_NEXT;
            if (max_before_tx_next[max_src]) begin
              max = tx_next;
              max_src = SRC_TX_NEXT;
            end
          end
        end else if (sch_ev_kind == AMB_OE_KIND_RST) begin
          own_rst = 1'b0;
        end else if (sch_ev_kind == AMB_OE_KIND_PROBE) begin
          own_probe = 1'b0;
          own_ack   = 1'b0;
          own_wupd  = 1'b0;
        end else if (sch_ev_kind == AMB_OE_KIND_ACK) begin
          own_ack = 1'b0;
          own_dupack = 1'b0;
          own_wupd = 1'b0;
        end
      end

      // Poisoned frame end, owing again what the frame settled
      if (otx_end_valid && otx_end_conn == c[CW-1:0]) begin
        if (otx_end_poison != AMB_OE_POISON_NONE && synchronized(st)) begin
          set_ack  = set_ack || wire_ack;
          set_wupd = set_wupd || wire_wupd;
        end
        wire_ack  = 1'b0;
        wire_wupd = 1'b0;
      end

      // Frame end poisoned by the engine itself
      if (una_moved) begin
        poison_before_una = poison_before_ack;
      end
      if (end_resend && otx_end_conn == c[CW-1:0] && !aborted && data_state(
              st
          ) && !poison_before_una && poison_before_nxt && poison_before_ptr[ptr_src]) begin
        ptr = poison_seq;
        ptr_src = SRC_LATE;
        pdesc = ring_place(otx_end_desc, head);
        pdesc_src = PD_LATE;
      end

      // Timer expiry. One that meets another event of its connection waits for the
      // scanner's next visit once, and is then taken after that cycle's events unless an
      // acknowledgement moved SND.UNA or the connection was aborted. Waiting only once keeps
      // the expiry within two scanner rounds of the tick.
      touched = rewound || (rcv_ev_valid && rcv_ev_conn == c[CW-1:0]) ||
          (sch_ev_valid && sch_ev_conn == c[CW-1:0]) ||
          (otx_end_valid && otx_end_conn == c[CW-1:0]) ||
          (or_cmd_valid && or_cmd_conn == c[CW-1:0]);
      expire_due = cn_scan == c[CW-1:0] && cn_tmr_expired[c] && !cn_rearm[c] &&
          want == cn_tmr_kind[c*2+:2];
      expire = expire_due && (!touched || (cn_tmr_waited[c] && !aborted && !una_moved));
      if (expire) begin
        case (cn_tmr_kind[c*2+:2])
          TK_RETX: begin
            if (retries >= or_retry_limit) begin
              aborted = 1'b1;
              set_rst = 1'b1;
            end else begin
              ev_rto = 1'b1;
              ptr = una;
              ptr_src = SRC_UNA;
              pdesc = head;
              pdesc_src = PD_HEAD;
              if (st == AMB_OE_ST_SYN_SENT) begin
                set_syn = 1'b1;
              end
              if (fin_state(st) && fsent) begin
                set_fin = 1'b1;
              end
              rto_double = {rto[TW-2:0], 1'b0};
              if (rto[TW-1] || rto_double > or_rto_max) begin
                rto = or_rto_max;
              end else begin
                rto = rto_double;
              end
              retries = retries + 1'b1;
              rearm   = 1'b1;
            end
          end
          TK_PERSIST: begin
            set_probe = 1'b1;
            rearm = 1'b1;
          end
          TK_TIME_WAIT: begin
            st = AMB_OE_ST_CLOSED;
          end
          default: begin
          end
        endcase
      end

      // Host command
      if (or_cmd_valid && or_cmd_conn == c[CW-1:0] && !aborted) begin
        if (or_cmd == AMB_OE_CMD_OPEN && st == AMB_OE_ST_CLOSED) begin
          st = AMB_OE_ST_SYN_SENT;
          una = iss;
          ptr = iss + 1'b1;
          max = iss;
          wnd = {WW{1'b0}};
          wl1 = {SW{1'b0}};
          wl2 = {SW{1'b0}};
          pdesc = head;
          mdesc = head;
          rnxt = {SW{1'b0}};
          irs = {SW{1'b0}};
          mss = MSS_DEFAULT;
          fseq = {SW{1'b0}};
          fsent = 1'b0;
          dup = 2'd0;
          rto = or_rto_init;
          retries = {RW{1'b0}};
          {own_syn, own_fin, own_rst, own_ack, own_dupack, own_wupd, own_probe} = 7'd0;
          {set_fin, set_rst, set_ack, set_dupack, set_wupd, set_probe} = 6'd0;
          set_syn = 1'b1;
          rearm = 1'b1;
          open_fire = 1'b1;
        end else if (or_cmd == AMB_OE_CMD_CLOSE && st == AMB_OE_ST_ESTABLISHED) begin
          st = AMB_OE_ST_FIN_WAIT_1;
          set_fin = 1'b1;
        end else if (or_cmd == AMB_OE_CMD_CLOSE && st == AMB_OE_ST_CLOSE_WAIT) begin
          st = AMB_OE_ST_LAST_ACK;
          set_fin = 1'b1;
        end else if (or_cmd == AMB_OE_CMD_ABORT && st != AMB_OE_ST_CLOSED) begin
          aborted = 1'b1;
          set_rst = 1'b1;
        end
      end

      // Abort, and nothing but an RST is owed on a closed connection
      if (aborted) begin
        st = AMB_OE_ST_CLOSED;
        own_rst = 1'b0;
        abort_new[c] = 1'b1;
      end
      if (st == AMB_OE_ST_CLOSED) begin
        {own_syn, own_fin, own_ack, own_dupack, own_wupd, own_probe} = 6'd0;
        {set_syn, set_fin, set_ack, set_dupack, set_wupd, set_probe} = 6'd0;
        wire_ack = 1'b0;
        wire_wupd = 1'b0;
      end

      // Length of the message at SND.MAX. A look-up result and an admission at SND.MAX set
      // it, and every move of SND.MAX, a rewind at or before it and a state that sends no
      // data drop it. A frame event that moved SND.MAX asks for the next message at once.
      rest_known = cn_rest_known[c];
      rest_len = cn_rest_len[c*LW+:LW];
      if (look_read_conn == c[CW-1:0] && look_hit) begin
        rest_known = 1'b1;
        rest_len = look_rest;
      end
      if (adm_at_max) begin
        rest_known = 1'b1;
        rest_len = acc_adm_len;
        look_void = 1'b1;
      end
      if (max_src != SRC_START || (rewound && rewind_at_max) || !data_state(st)) begin
        rest_known = 1'b0;
        look_void = 1'b1;
      end
      if (sch_ev_conn == c[CW-1:0]) begin
        look_prio_want = max_src == SRC_TX_END && data_state(st) && tx_end_before_nxt &&
            !look_rewind_hold[c];
        look_prio_desc = mdesc;
      end
      rest_known_d[c] = rest_known;
      rest_len_d[c*LW+:LW] = rest_len;
      max_desc_d[c*PW+:PW] = mdesc;
      look_void_d[c] = look_void;

      // Timer, one cycle behind the state it follows
      tcount = con_timer[c*TW+:TW];
      case (want)
        TK_RETX: tload = con_rto[c*TW+:TW];
        TK_PERSIST: tload = or_persist_time;
        TK_TIME_WAIT: tload = or_time_wait;
        default: tload = {TW{1'b0}};
      endcase
      rearm_d[c] = rearm;
      persist_d[c] = want == TK_PERSIST;
      if (cn_rearm[c] || want != cn_tmr_kind[c*2+:2]) begin
        tkind_d[c*2+:2] = want;
        tcount_d[c*TW+:TW] = tload;
        texp_d[c] = 1'b0;
      end else if (or_tick && want != TK_NONE) begin
        if (tcount == {TW{1'b0}}) begin
          texp_d[c] = 1'b1;
        end else begin
          tcount_d[c*TW+:TW] = tcount - 1'b1;
        end
      end
      if (expire) begin
        texp_d[c] = 1'b0;
      end
      waited_d[c] = texp_d[c] && (cn_tmr_waited[c] || expire_due);

      state_changed[c] = (st != con_state[c*STW+:STW]);
      state_d[c*STW+:STW] = st;
      una_d[c*SW+:SW] = una;
      ptr_d[c*SW+:SW] = ptr;
      max_d[c*SW+:SW] = max;
      wnd_d[c*WW+:WW] = wnd;
      wl1_d[c*SW+:SW] = wl1;
      wl2_d[c*SW+:SW] = wl2;
      pdesc_d[c*PW+:PW] = pdesc;
      rnxt_d[c*SW+:SW] = rnxt;
      irs_d[c*SW+:SW] = irs;
      mss_d[c*MSS_W+:MSS_W] = mss;
      fseq_d[c*SW+:SW] = fseq;
      fsent_d[c] = fsent;
      dup_d[c*2+:2] = dup;
      rto_d[c*TW+:TW] = rto;
      retries_d[c*RW+:RW] = retries;
      syn_d[c] = own_syn || set_syn;
      fin_d[c] = own_fin || set_fin;
      rst_d[c] = own_rst || set_rst;
      ack_d[c] = own_ack || set_ack;
      dupack_d[c] = own_dupack || set_dupack;
      wupd_d[c] = own_wupd || set_wupd;
      probe_d[c] = own_probe || set_probe;
      wire_ack_d[c] = wire_ack;
      wire_wupd_d[c] = wire_wupd;
    end
  end

  // Abort queue, lowest connection first
  wire [CONNS-1:0] abort_all = cn_abort_pend | abort_new;
  reg [CONNS-1:0] abort_pick;
  reg [CW-1:0] abort_pick_conn;
  integer a;

  always @* begin
    abort_pick = {CONNS{1'b0}};
    abort_pick_conn = {CW{1'b0}};
    for (a = CONNS - 1; a >= 0; a = a - 1) begin
      if (abort_all[a]) begin
        abort_pick = {CONNS{1'b0}};
        abort_pick[a] = 1'b1;
        abort_pick_conn = a[CW-1:0];
      end
    end
  end

  // Send limit
  reg [CONNS*LW-1:0] limit_d;
  integer l;

  always @* begin
    for (l = 0; l < CONNS; l = l + 1) begin
      if (mss_d[l*MSS_W+:MSS_W] < {{(MSS_W - LW) {1'b0}}, SEND_LIMIT_MAX}) begin
        limit_d[l*LW+:LW] = mss_d[l*MSS_W+:LW];
      end else begin
        limit_d[l*LW+:LW] = SEND_LIMIT_MAX;
      end
    end
  end

  // State registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      con_state <= {CONNS{AMB_OE_ST_CLOSED}};
      con_snd_una <= {(CONNS * SW) {1'b0}};
      con_snd_ptr <= {(CONNS * SW) {1'b0}};
      con_snd_max <= {(CONNS * SW) {1'b0}};
      con_snd_wnd <= {(CONNS * WW) {1'b0}};
      cn_wl1 <= {(CONNS * SW) {1'b0}};
      cn_wl2 <= {(CONNS * SW) {1'b0}};
      con_ptr_desc <= {(CONNS * PW) {1'b0}};
      con_rcv_nxt <= {(CONNS * SW) {1'b0}};
      con_irs <= {(CONNS * SW) {1'b0}};
      con_peer_mss <= {CONNS{MSS_DEFAULT}};
      con_send_limit <= {CONNS{MSS_DEFAULT[LW-1:0]}};
      con_fin_seq <= {(CONNS * SW) {1'b0}};
      cn_fin_sent <= {CONNS{1'b0}};
      cn_dup <= {(CONNS * 2) {1'b0}};
      con_rto <= {(CONNS * TW) {1'b0}};
      con_retries <= {(CONNS * RW) {1'b0}};
      con_due_syn <= {CONNS{1'b0}};
      con_due_fin <= {CONNS{1'b0}};
      con_due_rst <= {CONNS{1'b0}};
      con_due_ack <= {CONNS{1'b0}};
      con_due_dupack <= {CONNS{1'b0}};
      con_due_wupd <= {CONNS{1'b0}};
      con_due_probe <= {CONNS{1'b0}};
      cn_tmr_kind <= {(CONNS * 2) {1'b0}};
      con_timer <= {(CONNS * TW) {1'b0}};
      con_persist <= {CONNS{1'b0}};
      cn_tmr_expired <= {CONNS{1'b0}};
      cn_tmr_waited <= {CONNS{1'b0}};
      cn_head <= {(CONNS * PW) {1'b0}};
      cn_rearm <= {CONNS{1'b0}};
      cn_abort_pend <= {CONNS{1'b0}};
      cn_scan <= {CW{1'b0}};
      cn_wire_ack <= {CONNS{1'b0}};
      cn_wire_wupd <= {CONNS{1'b0}};
      cn_rest_len <= {(CONNS * LW) {1'b0}};
      cn_rest_known <= {CONNS{1'b0}};
      cn_max_desc <= {(CONNS * PW) {1'b0}};
      cn_look_void <= {CONNS{1'b0}};
    end else begin
      con_state <= state_d;
      con_snd_una <= una_d;
      con_snd_ptr <= ptr_d;
      con_snd_max <= max_d;
      con_snd_wnd <= wnd_d;
      cn_wl1 <= wl1_d;
      cn_wl2 <= wl2_d;
      con_ptr_desc <= pdesc_d;
      con_rcv_nxt <= rnxt_d;
      con_irs <= irs_d;
      con_peer_mss <= mss_d;
      con_send_limit <= limit_d;
      con_fin_seq <= fseq_d;
      cn_fin_sent <= fsent_d;
      cn_dup <= dup_d;
      con_rto <= rto_d;
      con_retries <= retries_d;
      con_due_syn <= syn_d;
      con_due_fin <= fin_d;
      con_due_rst <= rst_d;
      con_due_ack <= ack_d;
      con_due_dupack <= dupack_d;
      con_due_wupd <= wupd_d;
      con_due_probe <= probe_d;
      cn_tmr_kind <= tkind_d;
      con_timer <= tcount_d;
      con_persist <= persist_d;
      cn_tmr_expired <= texp_d;
      cn_tmr_waited <= waited_d;
      cn_head <= acc_head;
      cn_rearm <= rearm_d;
      cn_abort_pend <= abort_all & ~abort_pick;
      cn_scan <= cn_scan + 1'b1;
      cn_wire_ack <= wire_ack_d;
      cn_wire_wupd <= wire_wupd_d;
      cn_rest_len <= rest_len_d;
      cn_rest_known <= rest_known_d;
      cn_max_desc <= max_desc_d;
      cn_look_void <= look_void_d;
    end
  end

  // Pulses to the other units
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      con_open_valid <= 1'b0;
      con_open_conn <= {CW{1'b0}};
      con_abort_valid <= 1'b0;
      con_abort_conn <= {CW{1'b0}};
      con_ev_rto <= 1'b0;
      con_ev_fast_retransmit <= 1'b0;
      con_ev_aborts <= 1'b0;
      con_ev_rst_drop <= 1'b0;
      con_ev_syn_drop <= 1'b0;
      con_ev_ack_unsent <= 1'b0;
      con_ev_dup_acks <= 1'b0;
      con_irq_state <= 1'b0;
    end else begin
      con_open_valid <= open_fire;
      con_open_conn <= or_cmd_conn;
      con_abort_valid <= |abort_all;
      con_abort_conn <= abort_pick_conn;
      con_ev_rto <= ev_rto;
      con_ev_fast_retransmit <= ev_fast;
      con_ev_aborts <= |abort_all;
      con_ev_rst_drop <= ev_rst_drop;
      con_ev_syn_drop <= ev_syn_drop;
      con_ev_ack_unsent <= ev_ack_unsent;
      con_ev_dup_acks <= ev_dup_acks;
      con_irq_state <= |state_changed;
    end
  end

endmodule
