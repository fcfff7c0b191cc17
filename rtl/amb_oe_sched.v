// Frame choice at every transmit frame boundary.
// First transmissions wait in an admission queue in admission order, and the head is
// sent when it sits at its connection's send pointer, is ready and fits the window, or
// leaves the queue for the backlog class. One descriptor read or look-up at a time
// prefetches a backlog candidate, connections taken round robin, and a look-up in
// amb_oe_accept passes a run of removed descriptors in one skip. Control segments and raw
// frames come next. Each class 2 and class 3 connection and the raw frames keep a wait
// count, and a wait past the bound joins a late queue whose front, once its frame is at
// hand, is the only frame chosen.
module amb_oe_sched (
    clk,
    rst_n,
    otx_idle,
    or_wait_bound,
    or_raw_pending,
    or_raw_len,
    con_state,
    con_snd_una,
    con_snd_ptr,
    con_snd_max,
    con_snd_wnd,
    con_ptr_desc,
    con_rcv_nxt,
    con_due_syn,
    con_due_fin,
    con_due_rst,
    con_due_ack,
    con_due_dupack,
    con_due_wupd,
    con_due_probe,
    con_persist,
    acc_snd_nxt,
    acc_group_open,
    rcv_wnd,
    acc_adm_valid,
    acc_adm_conn,
    acc_adm_desc,
    acc_adm_seq,
    acc_adm_len,
    acc_adm_sum,
    acc_adm_row,
    acc_adm_ready,
    acc_ready_valid,
    acc_ready_desc,
    acc_rewind_valid,
    acc_rewind_conn,
    acc_rewind_wait,
    acc_gate_hold,
    acc_gate_seq,
    acc_desc_valid,
    acc_desc_live,
    acc_desc_seq,
    acc_desc_len,
    acc_desc_sum,
    acc_desc_row,
    acc_desc_ready,
    acc_desc_sent,
    acc_find_valid,
    acc_find_found,
    acc_find_desc,
    sch_frm_valid,
    sch_frm_kind,
    sch_frm_conn,
    sch_frm_seq,
    sch_frm_ack,
    sch_frm_wnd,
    sch_frm_flags,
    sch_frm_desc,
    sch_frm_len,
    sch_frm_sum,
    sch_frm_row,
    sch_frm_first,
    sch_desc_rd,
    sch_desc_idx,
    sch_find_valid,
    sch_find_conn,
    sch_find_desc,
    sch_ev_valid,
    sch_ev_conn,
    sch_ev_kind,
    sch_ev_seq,
    sch_ev_len,
    sch_ev_desc,
    sch_ev_skip,
    sch_ev_jump,
    sch_ev_to
);

  `include "amb_oe_defs.vh"
  `include "amb_oe_seq.vh"

  localparam integer CONNS = AMB_OE_CONNS;
  localparam integer CW = AMB_OE_CONN_W;
  localparam integer SW = AMB_OE_SEQ_W;
  localparam integer WW = AMB_OE_WND_W;
  localparam integer DW = AMB_OE_MDESC_AW;
  localparam integer PW = AMB_OE_DPOS_W;
  localparam integer LW = AMB_OE_LEN_W;
  localparam integer RWD = AMB_OE_TXB_AW;
  localparam integer SUMW = AMB_OE_SUM_W;
  localparam integer STW = AMB_OE_STATE_W;
  localparam integer KW = AMB_OE_KIND_W;
  localparam integer FW = AMB_OE_FLAGS_W;
  localparam integer WTW = AMB_OE_WAIT_W;
  localparam integer AQ_DEPTH = 16;
  localparam integer AQ_AW = 4;

  // Waits: class 2 of connection c is wait c, class 3 is wait CONNS + c, raw frames the last
  localparam integer WAITS = 2 * CONNS + 1;
  localparam integer WIW = CW + 2;
  localparam integer WAIT_LAST = 2 * CONNS;
  localparam [WIW-1:0] WAIT_RAW = WAIT_LAST[WIW-1:0];

  localparam [FW-1:0] FL_ACK = 6'd1 << AMB_OE_FLAG_ACK;
  localparam [FW-1:0] FL_DATA = FL_ACK | (6'd1 << AMB_OE_FLAG_PSH);
  localparam [FW-1:0] FL_SYN = 6'd1 << AMB_OE_FLAG_SYN;
  localparam [FW-1:0] FL_FIN = FL_ACK | (6'd1 << AMB_OE_FLAG_FIN);
  localparam [FW-1:0] FL_RST = FL_ACK | (6'd1 << AMB_OE_FLAG_RST);

  // Backlog prefetch states
  localparam [1:0] PF_IDLE = 2'd0;
  localparam [1:0] PF_READ = 2'd1;
  localparam [1:0] PF_HOLD = 2'd2;
  localparam [1:0] PF_FIND = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire otx_idle;
  input wire [WTW-1:0] or_wait_bound;
  input wire or_raw_pending;
  input wire [LW-1:0] or_raw_len;

  input wire [CONNS*STW-1:0] con_state;
  input wire [CONNS*SW-1:0] con_snd_una;
  input wire [CONNS*SW-1:0] con_snd_ptr;
  input wire [CONNS*SW-1:0] con_snd_max;
  input wire [CONNS*WW-1:0] con_snd_wnd;
  input wire [CONNS*PW-1:0] con_ptr_desc;
  input wire [CONNS*SW-1:0] con_rcv_nxt;
  input wire [CONNS-1:0] con_due_syn;
  input wire [CONNS-1:0] con_due_fin;
  input wire [CONNS-1:0] con_due_rst;
  input wire [CONNS-1:0] con_due_ack;
  input wire [CONNS-1:0] con_due_dupack;
  input wire [CONNS-1:0] con_due_wupd;
  input wire [CONNS-1:0] con_due_probe;
  input wire [CONNS-1:0] con_persist;
  input wire [CONNS*SW-1:0] acc_snd_nxt;
  input wire [CONNS-1:0] acc_group_open;
  input wire [CONNS*WW-1:0] rcv_wnd;

  input wire acc_adm_valid;
  input wire [CW-1:0] acc_adm_conn;
  input wire [PW-1:0] acc_adm_desc;
  input wire [SW-1:0] acc_adm_seq;
  input wire [LW-1:0] acc_adm_len;
  input wire [SUMW-1:0] acc_adm_sum;
  input wire [RWD-1:0] acc_adm_row;
  input wire acc_adm_ready;
  input wire acc_ready_valid;
  input wire [DW-1:0] acc_ready_desc;
  input wire acc_rewind_valid;
  input wire [CW-1:0] acc_rewind_conn;
  input wire [CONNS-1:0] acc_rewind_wait;
  input wire [CONNS-1:0] acc_gate_hold;
  input wire [CONNS*SW-1:0] acc_gate_seq;

  input wire acc_desc_valid;
  input wire acc_desc_live;
  input wire [SW-1:0] acc_desc_seq;
  input wire [LW-1:0] acc_desc_len;
  input wire [SUMW-1:0] acc_desc_sum;
  input wire [RWD-1:0] acc_desc_row;
  input wire acc_desc_ready;
  input wire acc_desc_sent;
  input wire acc_find_valid;
  input wire acc_find_found;
  input wire [PW-1:0] acc_find_desc;

  output reg sch_frm_valid;
  output reg [KW-1:0] sch_frm_kind;
  output reg [CW-1:0] sch_frm_conn;
  output reg [SW-1:0] sch_frm_seq;
  output reg [SW-1:0] sch_frm_ack;
  output reg [WW-1:0] sch_frm_wnd;
  output reg [FW-1:0] sch_frm_flags;
  output reg [DW-1:0] sch_frm_desc;
  output reg [LW-1:0] sch_frm_len;
  output reg [SUMW-1:0] sch_frm_sum;
  output reg [RWD-1:0] sch_frm_row;
  output reg sch_frm_first;
  output reg sch_desc_rd;
  output reg [DW-1:0] sch_desc_idx;
  output reg sch_find_valid;
  output reg [CW-1:0] sch_find_conn;
  output reg [PW-1:0] sch_find_desc;
  output reg sch_ev_valid;
  output reg [CW-1:0] sch_ev_conn;
  output reg [KW-1:0] sch_ev_kind;
  output reg [SW-1:0] sch_ev_seq;
  output reg [LW-1:0] sch_ev_len;
  output reg [PW-1:0] sch_ev_desc;
  output reg sch_ev_skip;
  output reg sch_ev_jump;
  output reg [PW-1:0] sch_ev_to;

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

  // Round robin: the first request after the last grant, wrapping
  function [CW:0] rr_pick;
    input [CONNS-1:0] req;
    input [CW-1:0] last;
    integer i;
    reg [CW-1:0] idx;
    begin
      rr_pick = {(CW + 1) {1'b0}};
      for (i = CONNS; i >= 1; i = i - 1) begin
        idx = last + i[CW-1:0];
        if (req[idx]) begin
          rr_pick = {1'b1, idx};
        end
      end
    end
  endfunction

  // Connections the unit must not judge this cycle: a transmit event of ours or a rewind
  // is applied by the connection unit at the next edge, and a rewind still waiting in
  // amb_oe_accept has moved SND.NXT but not yet SND.PTR
  reg [CONNS-1:0] stale;
  integer s;

  always @* begin
    for (s = 0; s < CONNS; s = s + 1) begin
      stale[s] = (sch_ev_valid && sch_ev_conn == s[CW-1:0]) ||
          (acc_rewind_valid && acc_rewind_conn == s[CW-1:0]) || acc_rewind_wait[s];
    end
  end

  // Gate hold. A data frame waits while a gate queue entry of its connection at or after
  // its sequence number is open, so every reject matches the frame it belongs to. Class 1
  // sends at SND.PTR, so SND.PTR stands for the frame in the per-connection compare.
  wire [CONNS-1:0] gate_block;
  genvar gb;

  generate
    for (gb = 0; gb < CONNS; gb = gb + 1) begin : g_gate
      wire [SW-1:0] ahead = acc_gate_seq[gb*SW+:SW] - con_snd_ptr[gb*SW+:SW];
      assign gate_block[gb] = acc_gate_hold[gb] && !ahead[SW-1];
    end
  endgenerate

  wire boundary = otx_idle && !sch_frm_valid;

  // Wait counters and late queue front
  reg [WAITS*WTW-1:0] wait_count;
  reg [WAITS-1:0] late;
  reg [WAITS-1:0] queued;
  reg [WAITS*WIW-1:0] late_queue;
  reg [WIW-1:0] late_count;

  wire late_any = (late_count != {WIW{1'b0}});
  wire [WIW-1:0] late_front = late_queue[WIW-1:0];
  wire front_live = late_any && late[late_front];
  wire front2 = front_live && (late_front < CONNS[WIW-1:0]);
  wire front3 = front_live && (late_front >= CONNS[WIW-1:0]) && (late_front != WAIT_RAW);
  wire front4 = front_live && (late_front == WAIT_RAW);
  wire [CW-1:0] front_conn = late_front[CW-1:0];
  wire [CONNS-1:0] front_mask = {{(CONNS - 1) {1'b0}}, 1'b1} << front_conn;

  // Admission queue
  reg [CW-1:0] aq_conn[0:AQ_DEPTH-1];
  reg [PW-1:0] aq_desc[0:AQ_DEPTH-1];
  reg [SW-1:0] aq_seq[0:AQ_DEPTH-1];
  reg [LW-1:0] aq_len[0:AQ_DEPTH-1];
  reg [SUMW-1:0] aq_sum[0:AQ_DEPTH-1];
  reg [RWD-1:0] aq_row[0:AQ_DEPTH-1];
  reg [AQ_DEPTH-1:0] aq_ready;
  reg [AQ_DEPTH-1:0] aq_alive;
  reg [AQ_AW-1:0] aq_rd;
  reg [AQ_AW-1:0] aq_wr;
  reg [AQ_AW:0] aq_count;

  wire aq_empty = (aq_count == {(AQ_AW + 1) {1'b0}});
  wire aq_full = (aq_count == AQ_DEPTH[AQ_AW:0]);
  wire adm_killed = acc_rewind_valid && acc_rewind_conn == acc_adm_conn;

  // Head: the queue's oldest entry, or the new admission when the queue is empty
  wire hd_valid = aq_empty ? acc_adm_valid : 1'b1;
  wire hd_alive = aq_empty ? !adm_killed : aq_alive[aq_rd];
  wire [CW-1:0] hd_conn = aq_empty ? acc_adm_conn : aq_conn[aq_rd];
  wire [PW-1:0] hd_desc = aq_empty ? acc_adm_desc : aq_desc[aq_rd];
  wire [SW-1:0] hd_seq = aq_empty ? acc_adm_seq : aq_seq[aq_rd];
  wire [LW-1:0] hd_len = aq_empty ? acc_adm_len : aq_len[aq_rd];
  wire [SUMW-1:0] hd_sum = aq_empty ? acc_adm_sum : aq_sum[aq_rd];
  wire [RWD-1:0] hd_row = aq_empty ? acc_adm_row : aq_row[aq_rd];
  wire hd_ready = aq_empty ? acc_adm_ready :
      (aq_ready[aq_rd] || (acc_ready_valid && acc_ready_desc == aq_desc[aq_rd][DW-1:0]));

  wire [STW-1:0] hd_state = con_state[hd_conn*STW+:STW];
  wire [SW-1:0] hd_una = con_snd_una[hd_conn*SW+:SW];
  wire [SW-1:0] hd_ptr = con_snd_ptr[hd_conn*SW+:SW];
  wire [SW-1:0] hd_max = con_snd_max[hd_conn*SW+:SW];
  wire [WW-1:0] hd_wnd = con_snd_wnd[hd_conn*WW+:WW];
  wire [PW-1:0] hd_ptr_desc = con_ptr_desc[hd_conn*PW+:PW];

  wire c1_ok = hd_valid && hd_alive && !stale[hd_conn] && !gate_block[hd_conn] && data_state(
      hd_state
  ) && hd_desc == hd_ptr_desc && hd_seq == hd_ptr && !seq_lt(
      hd_seq, hd_max
  ) && hd_ready && fits_window(
      hd_seq, hd_len, hd_una, hd_wnd
  );

  // Backlog candidate
  reg [1:0] pf_state;
  reg [CW-1:0] pf_conn;
  reg [PW-1:0] pf_pos;
  reg pf_killed;
  reg pf_wait;
  reg [CW-1:0] pf_rr;
  reg [SW-1:0] pf_seq;
  reg [LW-1:0] pf_len;
  reg [SUMW-1:0] pf_sum;
  reg [RWD-1:0] pf_row;
  reg pf_sent;

  reg [CONNS-1:0] unsent;
  reg [CONNS-1:0] has_backlog;
  reg [CONNS-1:0] backlog;
  integer b;

  always @* begin
    for (b = 0; b < CONNS; b = b + 1) begin
      unsent[b] = seq_lt(con_snd_ptr[b*SW+:SW], acc_snd_nxt[b*SW+:SW]);
      has_backlog[b] = data_state(con_state[b*STW+:STW]) && !gate_block[b] && unsent[b];
      backlog[b] = has_backlog[b] && !stale[b];
    end
  end

  // A late class 2 front steers the read to its own connection
  wire [CONNS-1:0] pf_req = front2 ? (backlog & front_mask) : backlog;
  wire [CW:0] pf_pick = rr_pick(pf_req, pf_rr);
  wire pf_issue = (pf_state == PF_IDLE) && pf_pick[CW];
  wire [CW-1:0] pf_pick_conn = pf_pick[CW-1:0];

  wire [STW-1:0] pf_st = con_state[pf_conn*STW+:STW];
  wire [SW-1:0] pf_una = con_snd_una[pf_conn*SW+:SW];
  wire [WW-1:0] pf_wnd = con_snd_wnd[pf_conn*WW+:WW];
  wire [PW-1:0] pf_ptr_desc = con_ptr_desc[pf_conn*PW+:PW];
  wire [SW-1:0] rd_end = acc_desc_seq + {{(SW - LW) {1'b0}}, acc_desc_len};
  wire pf_return = (pf_state == PF_READ) && !pf_wait && acc_desc_valid;
  // Compare whole positions. In a small ring the walker can free the descriptor we read and
  // an admission can take its index with the other wrap bit before the data returns.
  wire pf_current = !pf_killed && !stale[pf_conn] && data_state(pf_st) && pf_ptr_desc == pf_pos;
  wire pf_skip = pf_return && pf_current && acc_desc_live && !seq_lt(pf_una, rd_end);
  wire pf_open = pf_return && pf_current && acc_desc_live && seq_lt(pf_una, rd_end);
  wire pf_find = pf_return && pf_current && !acc_desc_live;
  wire rd_gate = acc_gate_hold[pf_conn] && !seq_lt(acc_gate_seq[pf_conn*SW+:SW], acc_desc_seq);
  wire pf_sendable = acc_desc_ready && !rd_gate && fits_window(
      acc_desc_seq, acc_desc_len, pf_una, pf_wnd
  );
  wire pf_good = pf_open && pf_sendable;
  wire pf_fail = pf_open && !pf_sendable;

  // Look-up answer, current under the same terms as a read
  wire pf_answer = (pf_state == PF_FIND) && acc_find_valid;
  wire pf_jump = pf_answer && pf_current && acc_find_found;
  wire pf_lost = pf_answer && pf_current && !acc_find_found;

  wire pf_gate = acc_gate_hold[pf_conn] && !seq_lt(acc_gate_seq[pf_conn*SW+:SW], pf_seq);
  wire c2_ok = (pf_state == PF_HOLD) && !stale[pf_conn] && !pf_gate && data_state(
      pf_st
  ) && pf_ptr_desc == pf_pos && fits_window(
      pf_seq, pf_len, pf_una, pf_wnd
  );

  // A class 2 front whose candidate is not yet held is still looking for its frame and
  // holds nothing back. The other classes then go in their order, with no class 2
  // candidate, because the reads serve the front.
  wire front_held = front2 && (pf_state == PF_HOLD) && pf_conn == front_conn;
  wire late_hold = late_any && (!front2 || front_held);

  // Control segments
  reg [CONNS-1:0] owed;
  reg [CONNS-1:0] due_any;
  integer d;

  always @* begin
    for (d = 0; d < CONNS; d = d + 1) begin
      owed[d] = con_due_rst[d] ||
          (con_due_syn[d] && con_state[d*STW+:STW] == AMB_OE_ST_SYN_SENT) ||
          (synchronized(con_state[d*STW+:STW]) &&
          (con_due_probe[d] || con_due_ack[d] || con_due_dupack[d] || con_due_wupd[d] ||
           (con_due_fin[d] && !acc_group_open[d] && con_snd_ptr[d*SW+:SW] == acc_snd_nxt[d*SW+:SW]))
          );
      due_any[d] = owed[d] && !stale[d];
    end
  end

  reg [CW-1:0] c3_rr;
  wire [CONNS-1:0] c3_req = late_hold ? (due_any & {CONNS{front3}} & front_mask) : due_any;
  wire [CW:0] c3_pick = rr_pick(c3_req, c3_rr);
  wire c3_ok = c3_pick[CW];
  wire [CW-1:0] c3_conn = c3_pick[CW-1:0];
  wire [STW-1:0] c3_state = con_state[c3_conn*STW+:STW];
  wire c3_fin_ready = con_due_fin[c3_conn] && !acc_group_open[c3_conn] &&
      con_snd_ptr[c3_conn*SW+:SW] == acc_snd_nxt[c3_conn*SW+:SW];
  reg [KW-1:0] c3_kind;
  reg [SW-1:0] c3_seq;
  reg [FW-1:0] c3_flags;

  always @* begin
    if (con_due_rst[c3_conn]) begin
      c3_kind  = AMB_OE_KIND_RST;
      c3_seq   = con_snd_max[c3_conn*SW+:SW];
      c3_flags = FL_RST;
    end else if (c3_state == AMB_OE_ST_SYN_SENT) begin
      c3_kind  = AMB_OE_KIND_SYN;
      c3_seq   = con_snd_una[c3_conn*SW+:SW];
      c3_flags = FL_SYN;
    end else if (c3_fin_ready) begin
      c3_kind  = AMB_OE_KIND_FIN;
      c3_seq   = acc_snd_nxt[c3_conn*SW+:SW];
      c3_flags = FL_FIN;
    end else if (con_due_probe[c3_conn]) begin
      c3_kind  = AMB_OE_KIND_PROBE;
      c3_seq   = acc_snd_nxt[c3_conn*SW+:SW] - 1'b1;
      c3_flags = FL_ACK;
    end else begin
      c3_kind  = AMB_OE_KIND_ACK;
      c3_seq   = con_snd_ptr[c3_conn*SW+:SW];
      c3_flags = FL_ACK;
    end
  end

  // Raw frames, one per rise of the pending flag
  reg raw_taken;
  wire c4_ok = or_raw_pending && !raw_taken;

  // Choice. While the late queue holds the choice, only its front may be chosen.
  wire c2_due = c2_ok && !late_any;

  wire take1 = boundary && !late_hold && c1_ok;
  wire take2 = boundary && c2_ok && (late_any ? front2 && pf_conn == front_conn : !c1_ok);
  wire take3 = boundary && c3_ok && (late_hold || (!c1_ok && !c2_due));
  wire take4 = boundary && c4_ok && (late_hold ? front4 : !c1_ok && !c2_due && !c3_ok);
  wire take_other = take2 || take3 || take4;

  // The head leaves when sent, when it fails at a boundary, or when it was killed
  wire hd_pop = hd_valid && (take1 || (boundary && !c1_ok) || !hd_alive);
  wire aq_push = acc_adm_valid && !(aq_empty && hd_pop) && !aq_full;
  wire aq_pop = hd_pop && !aq_empty;

  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aq_rd <= {AQ_AW{1'b0}};
      aq_wr <= {AQ_AW{1'b0}};
      aq_count <= {(AQ_AW + 1) {1'b0}};
      aq_ready <= {AQ_DEPTH{1'b0}};
      aq_alive <= {AQ_DEPTH{1'b0}};
    end else begin
      for (q = 0; q < AQ_DEPTH; q = q + 1) begin
        if (acc_ready_valid && aq_desc[q][DW-1:0] == acc_ready_desc) begin
          aq_ready[q] <= 1'b1;
        end
        if (acc_rewind_valid && aq_conn[q] == acc_rewind_conn) begin
          aq_alive[q] <= 1'b0;
        end
      end
      if (aq_push) begin
        aq_ready[aq_wr] <= acc_adm_ready ||
            (acc_ready_valid && acc_ready_desc == acc_adm_desc[DW-1:0]);
        aq_alive[aq_wr] <= !adm_killed;
        aq_wr <= aq_wr + 1'b1;
      end
      if (aq_pop) begin
        aq_rd <= aq_rd + 1'b1;
      end
      aq_count <= aq_count + {{AQ_AW{1'b0}}, aq_push} - {{AQ_AW{1'b0}}, aq_pop};
    end
  end

  always @(posedge clk) begin
    if (aq_push) begin
      aq_conn[aq_wr] <= acc_adm_conn;
      aq_desc[aq_wr] <= acc_adm_desc;
      aq_seq[aq_wr]  <= acc_adm_seq;
      aq_len[aq_wr]  <= acc_adm_len;
      aq_sum[aq_wr]  <= acc_adm_sum;
      aq_row[aq_wr]  <= acc_adm_row;
    end
  end

  // Prefetch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_state <= PF_IDLE;
      pf_conn <= {CW{1'b0}};
      pf_pos <= {PW{1'b0}};
      pf_killed <= 1'b0;
      pf_wait <= 1'b0;
      pf_rr <= {CW{1'b0}};
      sch_desc_rd <= 1'b0;
      sch_desc_idx <= {DW{1'b0}};
      sch_find_valid <= 1'b0;
      sch_find_conn <= {CW{1'b0}};
      sch_find_desc <= {PW{1'b0}};
    end else begin
      sch_desc_rd <= pf_issue;
      pf_wait <= pf_issue;
      sch_find_valid <= pf_find;
      if (pf_find) begin
        sch_find_conn <= pf_conn;
        sch_find_desc <= pf_pos;
      end
      case (pf_state)
        PF_IDLE: begin
          if (pf_issue) begin
            pf_state <= PF_READ;
            pf_conn <= pf_pick_conn;
            pf_pos <= con_ptr_desc[pf_pick_conn*PW+:PW];
            pf_killed <= 1'b0;
            sch_desc_idx <= con_ptr_desc[pf_pick_conn*PW+:DW];
          end
        end
        PF_READ: begin
          if (stale[pf_conn]) begin
            pf_killed <= 1'b1;
          end
          if (pf_return) begin
            pf_state <= pf_good ? PF_HOLD : (pf_find ? PF_FIND : PF_IDLE);
            // Stay on a connection that is stepping over descriptors
            pf_rr <= pf_skip ? pf_conn - 1'b1 : pf_conn;
          end
        end
        PF_FIND: begin
          if (stale[pf_conn]) begin
            pf_killed <= 1'b1;
          end
          if (pf_answer) begin
            pf_state <= PF_IDLE;
            pf_rr <= pf_jump ? pf_conn - 1'b1 : pf_conn;
          end
        end
        PF_HOLD: begin
          if (take2 || !c2_ok || (front2 && pf_conn != front_conn)) begin
            pf_state <= PF_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (pf_good) begin
      pf_seq  <= acc_desc_seq;
      pf_len  <= acc_desc_len;
      pf_sum  <= acc_desc_sum;
      pf_row  <= acc_desc_row;
      pf_sent <= acc_desc_sent;
    end
  end

  // Round robin pointer and raw flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c3_rr <= {CW{1'b0}};
      raw_taken <= 1'b0;
    end else begin
      if (take3) begin
        c3_rr <= c3_conn;
      end
      if (take4) begin
        raw_taken <= 1'b1;
      end else if (!or_raw_pending) begin
        raw_taken <= 1'b0;
      end
    end
  end

  // Class 1 turns. The message at SND.PTR that was never sent keeps its class 1 turn, and
  // its class 2 wait stands still, while live entries of its connection are queued and none
  // of them has missed its turn since the backlog was last empty. A head that fails only
  // because an earlier message of its connection overflowed the queue is not counted as
  // missed. Class 2 sends that message in its round robin, and its wait counts once no
  // entry of the connection is left.
  localparam integer TCW = AQ_AW + 1;

  reg [CONNS*TCW-1:0] turn_count;
  reg [CONNS-1:0] turn_missed;
  reg [CONNS-1:0] turn_ahead;
  wire [CONNS-1:0] resend;

  wire adm_counted = aq_push && !adm_killed;
  wire head_counted = aq_pop && hd_alive;
  integer t;
  genvar r;

  generate
    for (r = 0; r < CONNS; r = r + 1) begin : g_resend
      assign resend[r] = seq_lt(con_snd_ptr[r*SW+:SW], con_snd_max[r*SW+:SW]);
    end
  endgenerate

  always @* begin
    for (t = 0; t < CONNS; t = t + 1) begin
      turn_ahead[t] = (turn_count[t*TCW+:TCW] != {TCW{1'b0}}) && !turn_missed[t] && !resend[t];
    end
  end

  wire head_missed = hd_pop && !take1 && hd_alive && (hd_seq == hd_ptr || !turn_ahead[hd_conn]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_count  <= {(CONNS * TCW) {1'b0}};
      turn_missed <= {CONNS{1'b0}};
    end else begin
      for (t = 0; t < CONNS; t = t + 1) begin
        if (acc_rewind_valid && acc_rewind_conn == t[CW-1:0]) begin
          turn_count[t*TCW+:TCW] <= {TCW{1'b0}};
        end else begin
          turn_count[t*TCW+:TCW] <= turn_count[t*TCW+:TCW] +
              {{(TCW - 1) {1'b0}}, adm_counted && acc_adm_conn == t[CW-1:0]} -
              {{(TCW - 1) {1'b0}}, head_counted && hd_conn == t[CW-1:0]};
        end
        if ((acc_rewind_valid && acc_rewind_conn == t[CW-1:0]) ||
            (head_missed && hd_conn == t[CW-1:0])) begin
          turn_missed[t] <= 1'b1;
        end else if (!stale[t] && !unsent[t]) begin
          turn_missed[t] <= 1'b0;
        end
      end
    end
  end

  // Wait inputs. A read that finds the message unready, outside the window or gated ends
  // the class 2 wait, and so does a look-up that finds no live descriptor, so a connection
  // that cannot send never holds the late front. A running persist timer ends it too,
  // because the message at SND.PTR then lies outside the window with nothing in flight.
  reg [WAITS-1:0] wait_ready;
  reg [WAITS-1:0] wait_owed;
  reg [WAITS-1:0] wait_sent;
  integer w;

  always @* begin
    for (w = 0; w < CONNS; w = w + 1) begin
      wait_ready[w] = backlog[w] && !turn_ahead[w];
      wait_owed[w] = has_backlog[w] && !turn_ahead[w] && !con_persist[w] &&
          !((pf_fail || pf_lost) && pf_conn == w[CW-1:0]);
      wait_sent[w] = (take1 && hd_conn == w[CW-1:0]) || (take2 && pf_conn == w[CW-1:0]);
      wait_ready[CONNS+w] = due_any[w];
      wait_owed[CONNS+w] = owed[w];
      wait_sent[CONNS+w] = take3 && c3_conn == w[CW-1:0];
    end
    wait_ready[WAIT_RAW] = c4_ok;
    wait_owed[WAIT_RAW]  = c4_ok;
    wait_sent[WAIT_RAW]  = take4;
  end

  // Late queue
  wire [WAITS-1:0] late_new = late & ~queued;
  reg late_push;
  reg [WIW-1:0] late_index;
  integer p;

  always @* begin
    late_push  = 1'b0;
    late_index = {WIW{1'b0}};
    for (p = WAITS - 1; p >= 0; p = p - 1) begin
      if (late_new[p]) begin
        late_push  = 1'b1;
        late_index = p[WIW-1:0];
      end
    end
  end

  // The front leaves one cycle after its late flag clears, and nothing is chosen in that
  // cycle. This keeps the queue update off the decision path.
  wire late_pop = late_any && !late[late_front];
  wire [WIW-1:0] late_slot = late_count - {{(WIW - 1) {1'b0}}, late_pop};

  // Wait counts. A queued wait is cleared for want of a frame only at the front, which
  // keeps its place when its frame is settled and another becomes due before its turn.
  integer n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= {(WAITS * WTW) {1'b0}};
      late <= {WAITS{1'b0}};
      queued <= {WAITS{1'b0}};
      late_count <= {WIW{1'b0}};
    end else begin
      for (n = 0; n < WAITS; n = n + 1) begin
        if (wait_sent[n] || (!wait_owed[n] && (!queued[n] || late_front == n[WIW-1:0]))) begin
          wait_count[n*WTW+:WTW] <= {WTW{1'b0}};
          late[n] <= 1'b0;
        end else if (wait_ready[n] && !late[n]) begin
          if (wait_count[n*WTW+:WTW] >= or_wait_bound) begin
            late[n] <= 1'b1;
          end else begin
            wait_count[n*WTW+:WTW] <= wait_count[n*WTW+:WTW] + 1'b1;
          end
        end
        if (late_push && late_index == n[WIW-1:0]) begin
          queued[n] <= 1'b1;
        end else if (late_pop && late_front == n[WIW-1:0]) begin
          queued[n] <= 1'b0;
        end
      end
      late_count <= late_count + {{(WIW - 1) {1'b0}}, late_push} - {{(WIW - 1) {1'b0}}, late_pop};
    end
  end

  always @(posedge clk) begin
    if (late_pop) begin
      late_queue <= {{WIW{1'b0}}, late_queue[WAITS*WIW-1:WIW]};
    end
    if (late_push) begin
      late_queue[late_slot*WIW+:WIW] <= late_index;
    end
  end

  // Frame and transmit event. A skip is dropped in a cycle that chooses a frame, and the
  // connection is read again.
  wire [CW-1:0] out_conn = take1 ? hd_conn : (take2 ? pf_conn : c3_conn);
  wire skip_sent = (pf_skip || pf_jump) && !(take1 || take_other);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_frm_valid <= 1'b0;
      sch_frm_kind  <= AMB_OE_KIND_NONE;
      sch_frm_first <= 1'b0;
      sch_ev_valid  <= 1'b0;
      sch_ev_kind   <= AMB_OE_KIND_NONE;
      sch_ev_skip   <= 1'b0;
      sch_ev_jump   <= 1'b0;
    end else begin
      sch_frm_valid <= take1 || take_other;
      sch_ev_valid  <= take1 || take2 || take3 || skip_sent;
      sch_ev_skip   <= skip_sent;
      sch_ev_jump   <= skip_sent && pf_jump;
      if (take1) begin
        sch_frm_kind  <= AMB_OE_KIND_DATA;
        sch_frm_first <= 1'b1;
        sch_ev_kind   <= AMB_OE_KIND_DATA;
      end else if (take2) begin
        sch_frm_kind  <= pf_sent ? AMB_OE_KIND_RESEND : AMB_OE_KIND_DATA;
        sch_frm_first <= !pf_sent;
        sch_ev_kind   <= pf_sent ? AMB_OE_KIND_RESEND : AMB_OE_KIND_DATA;
      end else if (take3) begin
        sch_frm_kind  <= c3_kind;
        sch_frm_first <= 1'b0;
        sch_ev_kind   <= c3_kind;
      end else if (take4) begin
        sch_frm_kind  <= AMB_OE_KIND_RAW;
        sch_frm_first <= 1'b0;
        sch_ev_kind   <= AMB_OE_KIND_NONE;
      end else begin
        sch_ev_kind <= AMB_OE_KIND_NONE;
      end
    end
  end

  always @(posedge clk) begin
    if (take1 || take_other) begin
      sch_frm_conn <= take4 ? {CW{1'b0}} : out_conn;
      sch_frm_ack  <= con_rcv_nxt[out_conn*SW+:SW];
      sch_frm_wnd  <= rcv_wnd[out_conn*WW+:WW];
    end
    if (take1) begin
      sch_frm_seq   <= hd_seq;
      sch_frm_flags <= FL_DATA;
      sch_frm_desc  <= hd_desc[DW-1:0];
      sch_frm_len   <= hd_len;
      sch_frm_sum   <= hd_sum;
      sch_frm_row   <= hd_row;
    end else if (take2) begin
      sch_frm_seq   <= pf_seq;
      sch_frm_flags <= FL_DATA;
      sch_frm_desc  <= pf_pos[DW-1:0];
      sch_frm_len   <= pf_len;
      sch_frm_sum   <= pf_sum;
      sch_frm_row   <= pf_row;
    end else if (take3) begin
      sch_frm_seq   <= c3_seq;
      sch_frm_flags <= c3_flags;
      sch_frm_desc  <= {DW{1'b0}};
      sch_frm_len   <= {LW{1'b0}};
      sch_frm_sum   <= {SUMW{1'b0}};
      sch_frm_row   <= {RWD{1'b0}};
      if (c3_kind == AMB_OE_KIND_SYN) begin
        sch_frm_ack <= {SW{1'b0}};
      end
    end else if (take4) begin
      sch_frm_seq   <= {SW{1'b0}};
      sch_frm_flags <= {FW{1'b0}};
      sch_frm_desc  <= {DW{1'b0}};
      sch_frm_len   <= or_raw_len;
      sch_frm_sum   <= {SUMW{1'b0}};
      sch_frm_row   <= {RWD{1'b0}};
    end

    if (take1) begin
      sch_ev_conn <= hd_conn;
      sch_ev_seq  <= hd_seq;
      sch_ev_len  <= hd_len;
      sch_ev_desc <= hd_desc;
    end else if (take2) begin
      sch_ev_conn <= pf_conn;
      sch_ev_seq  <= pf_seq;
      sch_ev_len  <= pf_len;
      sch_ev_desc <= pf_pos;
    end else if (take3) begin
      sch_ev_conn <= c3_conn;
      sch_ev_seq  <= c3_seq;
      sch_ev_len  <= {LW{1'b0}};
      sch_ev_desc <= {PW{1'b0}};
    end else if (pf_skip || pf_jump) begin
      sch_ev_conn <= pf_conn;
      sch_ev_seq  <= {SW{1'b0}};
      sch_ev_len  <= {LW{1'b0}};
      sch_ev_desc <= pf_pos;
    end
    if (pf_jump) begin
      sch_ev_to <= acc_find_desc;
    end
  end

endmodule
