// Accept unit of the order-entry engine: admission, SND.NXT, groups and rewinds.
// Beats, resolves and gate rejects are registered at their edge and applied in the next
// cycle in the order admission, resolve, gate reject, resolve timeout, abort, OPEN, each on
// the state left by the ones before. The TX buffer, the descriptor state, the descriptor
// RAMs, the gate queue and the report walker sit in submodules.
module amb_oe_accept (
    clk,
    rst_n,
    msg_valid,
    msg_first,
    msg_ready,
    msg_data,
    msg_conn,
    msg_len,
    msg_tag,
    msg_spec,
    msg_group,
    msg_sum_valid,
    msg_sum,
    res_valid,
    res_group,
    res_commit,
    rep_valid,
    rep_ready,
    rep_conn,
    rep_tag,
    rep_reason,
    gate_rej_valid,
    gate_rej_session,
    gate_rej_tcp,
    gate_rej_seq,
    or_init_done,
    or_gate_enable,
    or_gate_window,
    or_session,
    or_iss,
    or_txb_base,
    or_txb_log2,
    or_mdesc_base,
    or_mdesc_log2,
    or_hmsg_valid,
    or_hmsg_conn,
    or_hmsg_len,
    or_hmsg_tag,
    or_hmsg_rdata,
    acc_hmsg_rd_en,
    acc_hmsg_rd_addr,
    acc_hmsg_taken,
    acc_hrep_valid,
    acc_hrep_conn,
    acc_hrep_tag,
    acc_hrep_reason,
    con_state,
    con_send_limit,
    con_snd_una,
    con_open_valid,
    con_open_conn,
    con_abort_valid,
    con_abort_conn,
    con_look_valid,
    con_look_conn,
    con_look_desc,
    acc_snd_nxt,
    acc_head,
    acc_conn_idle,
    acc_adm_write,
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
    acc_rewind_seq,
    acc_rewind_desc,
    acc_rewind_wait,
    acc_reject_valid,
    acc_reject_conn,
    acc_look_valid,
    acc_look_found,
    acc_look_desc,
    acc_gate_hold,
    acc_gate_seq,
    acc_group_open,
    sch_desc_rd,
    sch_desc_idx,
    sch_find_valid,
    sch_find_conn,
    sch_find_desc,
    acc_find_valid,
    acc_find_found,
    acc_find_desc,
    acc_desc_valid,
    acc_desc_live,
    acc_desc_seq,
    acc_desc_len,
    acc_desc_sum,
    acc_desc_row,
    acc_desc_ready,
    acc_desc_sent,
    otx_txb_rd,
    otx_txb_row,
    acc_txb_rvalid,
    acc_txb_rdata,
    otx_wire_valid,
    otx_wire_desc,
    acc_wire_hold,
    acc_wire_poison,
    otx_end_valid,
    otx_end_conn,
    otx_end_kind,
    otx_end_desc,
    otx_end_seq,
    otx_end_poison,
    otx_end_first,
    otx_timeout_valid,
    otx_timeout_desc,
    acc_ev_drop_state,
    acc_ev_drop_length,
    acc_ev_drop_spec_busy,
    acc_ev_drop_desc,
    acc_ev_drop_buffer,
    acc_ev_cancelled,
    acc_ev_resolve_timeout,
    acc_ev_gate_reject,
    acc_ev_gate_ignored,
    acc_ev_underrun,
    acc_ev_sum_mismatch
);

  `include "amb_oe_defs.vh"
  `include "amb_oe_seq.vh"
  `include "amb_oe_pos.vh"

  // Round robin steps the connection index modulo 2^CONN_W, so AMB_OE_CONNS must be
  // exactly 2^AMB_OE_CONN_W
  localparam integer C = AMB_OE_CONNS;
  localparam integer CONN_W = AMB_OE_CONN_W;
  localparam integer AW = AMB_OE_MDESC_AW;
  localparam integer P = AMB_OE_DPOS_W;
  localparam integer ROW_AW = AMB_OE_TXB_AW;
  localparam integer LOG2_W = AMB_OE_LOG2_W;
  localparam integer SEQ_W = AMB_OE_SEQ_W;
  localparam integer LEN_W = AMB_OE_LEN_W;
  localparam integer ROWS_W = LEN_W - 3;
  localparam integer TAG_W = AMB_OE_TAG_W;
  localparam integer SUM_W = AMB_OE_SUM_W;
  localparam integer GROUP_W = AMB_OE_GROUP_W;
  localparam integer REASON_W = AMB_OE_REASON_W;
  localparam integer STATE_W = AMB_OE_STATE_W;
  localparam integer KIND_W = AMB_OE_KIND_W;
  localparam integer POISON_W = AMB_OE_POISON_W;
  localparam integer SESSION_W = AMB_OE_GATE_SESSION_W;
  localparam integer WIN_W = AMB_OE_GATE_WINDOW_W;
  localparam integer HMSG_AW = AMB_OE_HMSG_AW;
  localparam integer DATA_W = AMB_OE_DATA_W;
  localparam integer ROW_W = AMB_OE_ROW_W;
  localparam integer QAW = AMB_OE_GATE_QUEUE_AW;
  localparam integer DQ_AW = AMB_OE_DROP_REP_AW;

  // Zero padding of a message's row count to a ring's row count and row index
  localparam integer ROWS_PAD = ROW_AW + 1 - ROWS_W;
  localparam integer ROW_PAD = ROW_AW - ROWS_W;
  localparam [DQ_AW:0] DQ_HELD_MAX = 2;

  input wire clk;
  input wire rst_n;

  // Message port
  input wire msg_valid;
  input wire msg_first;
  output wire msg_ready;
  input wire [DATA_W-1:0] msg_data;
  input wire [CONN_W-1:0] msg_conn;
  input wire [LEN_W-1:0] msg_len;
  input wire [TAG_W-1:0] msg_tag;
  input wire msg_spec;
  input wire [GROUP_W-1:0] msg_group;
  input wire msg_sum_valid;
  input wire [SUM_W-1:0] msg_sum;
  input wire res_valid;
  input wire [GROUP_W-1:0] res_group;
  input wire res_commit;

  // Report port
  output wire rep_valid;
  input wire rep_ready;
  output wire [CONN_W-1:0] rep_conn;
  output wire [TAG_W-1:0] rep_tag;
  output wire [REASON_W-1:0] rep_reason;

  // Gate rejects
  input wire gate_rej_valid;
  input wire [SESSION_W-1:0] gate_rej_session;
  input wire gate_rej_tcp;
  input wire [SEQ_W-1:0] gate_rej_seq;

  // Configuration
  input wire or_init_done;
  input wire or_gate_enable;
  input wire [WIN_W-1:0] or_gate_window;
  input wire [C*SESSION_W-1:0] or_session;
  input wire [C*SEQ_W-1:0] or_iss;
  input wire [C*ROW_AW-1:0] or_txb_base;
  input wire [C*LOG2_W-1:0] or_txb_log2;
  input wire [C*AW-1:0] or_mdesc_base;
  input wire [C*LOG2_W-1:0] or_mdesc_log2;

  // Host messages
  input wire or_hmsg_valid;
  input wire [CONN_W-1:0] or_hmsg_conn;
  input wire [LEN_W-1:0] or_hmsg_len;
  input wire [TAG_W-1:0] or_hmsg_tag;
  input wire [DATA_W-1:0] or_hmsg_rdata;
  output wire acc_hmsg_rd_en;
  output wire [HMSG_AW-1:0] acc_hmsg_rd_addr;
  output reg acc_hmsg_taken;
  output wire acc_hrep_valid;
  output wire [CONN_W-1:0] acc_hrep_conn;
  output wire [TAG_W-1:0] acc_hrep_tag;
  output wire [REASON_W-1:0] acc_hrep_reason;

  // Connection unit
  input wire [C*STATE_W-1:0] con_state;
  input wire [C*LEN_W-1:0] con_send_limit;
  input wire [C*SEQ_W-1:0] con_snd_una;
  input wire con_open_valid;
  input wire [CONN_W-1:0] con_open_conn;
  input wire con_abort_valid;
  input wire [CONN_W-1:0] con_abort_conn;
  input wire con_look_valid;
  input wire [CONN_W-1:0] con_look_conn;
  input wire [P-1:0] con_look_desc;
  output wire [C*SEQ_W-1:0] acc_snd_nxt;
  output wire [C*P-1:0] acc_head;
  output wire [C-1:0] acc_conn_idle;
  output reg acc_adm_write;
  output reg acc_adm_valid;
  output reg [CONN_W-1:0] acc_adm_conn;
  output reg [P-1:0] acc_adm_desc;
  output reg [SEQ_W-1:0] acc_adm_seq;
  output reg [LEN_W-1:0] acc_adm_len;
  output reg [SUM_W-1:0] acc_adm_sum;
  output reg [ROW_AW-1:0] acc_adm_row;
  output reg acc_adm_ready;
  output reg acc_ready_valid;
  output reg [AW-1:0] acc_ready_desc;
  output reg acc_rewind_valid;
  output reg [CONN_W-1:0] acc_rewind_conn;
  output reg [SEQ_W-1:0] acc_rewind_seq;
  output reg [P-1:0] acc_rewind_desc;
  output wire [C-1:0] acc_rewind_wait;
  output reg acc_reject_valid;
  output reg [CONN_W-1:0] acc_reject_conn;
  output wire acc_look_valid;
  output wire acc_look_found;
  output wire [P-1:0] acc_look_desc;
  output wire [C-1:0] acc_gate_hold;
  output wire [C*SEQ_W-1:0] acc_gate_seq;
  output wire [C-1:0] acc_group_open;

  // Scheduler
  input wire sch_desc_rd;
  input wire [AW-1:0] sch_desc_idx;
  input wire sch_find_valid;
  input wire [CONN_W-1:0] sch_find_conn;
  input wire [P-1:0] sch_find_desc;
  output wire acc_find_valid;
  output wire acc_find_found;
  output wire [P-1:0] acc_find_desc;
  output wire acc_desc_valid;
  output wire acc_desc_live;
  output wire [SEQ_W-1:0] acc_desc_seq;
  output wire [LEN_W-1:0] acc_desc_len;
  output wire [SUM_W-1:0] acc_desc_sum;
  output wire [ROW_AW-1:0] acc_desc_row;
  output wire acc_desc_ready;
  output wire acc_desc_sent;

  // Transmitter
  input wire otx_txb_rd;
  input wire [ROW_AW-1:0] otx_txb_row;
  output wire acc_txb_rvalid;
  output wire [ROW_W-1:0] acc_txb_rdata;
  input wire otx_wire_valid;
  input wire [AW-1:0] otx_wire_desc;
  output wire acc_wire_hold;
  output wire [POISON_W-1:0] acc_wire_poison;
  input wire otx_end_valid;
  input wire [CONN_W-1:0] otx_end_conn;
  input wire [KIND_W-1:0] otx_end_kind;
  input wire [AW-1:0] otx_end_desc;
  input wire [SEQ_W-1:0] otx_end_seq;
  input wire [POISON_W-1:0] otx_end_poison;
  input wire otx_end_first;
  input wire otx_timeout_valid;
  input wire [AW-1:0] otx_timeout_desc;

  // Counter pulses
  output reg acc_ev_drop_state;
  output reg acc_ev_drop_length;
  output reg acc_ev_drop_spec_busy;
  output reg acc_ev_drop_desc;
  output reg acc_ev_drop_buffer;
  output wire acc_ev_cancelled;
  output wire acc_ev_resolve_timeout;
  output reg acc_ev_gate_reject;
  output reg acc_ev_gate_ignored;
  output reg acc_ev_underrun;
  output reg acc_ev_sum_mismatch;

  function [ROW_AW-1:0] row_mask;
    input [LOG2_W-1:0] log2;
    begin
      row_mask = (log2 >= ROW_AW[LOG2_W-1:0]) ? {ROW_AW{1'b1}} :
          (({{(ROW_AW - 1) {1'b0}}, 1'b1} << log2) - 1'b1);
    end
  endfunction

  // Input stage
  reg init_q;
  reg fb_valid_q;
  reg [CONN_W-1:0] fb_conn_q;
  reg [LEN_W-1:0] fb_len_q;
  reg [TAG_W-1:0] fb_tag_q;
  reg fb_spec_q;
  reg [GROUP_W-1:0] fb_group_q;
  reg fb_cut_q;
  reg [SUM_W-1:0] fb_sum_q;
  reg pw_valid_q;
  reg [DATA_W-1:0] pw_data_q;
  reg rs_valid_q;
  reg [GROUP_W-1:0] rs_group_q;
  reg rs_commit_q;
  reg rj_valid_q;
  reg [SESSION_W-1:0] rj_session_q;
  reg [SEQ_W-1:0] rj_seq_q;

  wire [DQ_AW:0] dq_held;
  assign msg_ready = init_q && dq_held <= DQ_HELD_MAX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b0;
      fb_valid_q <= 1'b0;
      fb_conn_q <= {CONN_W{1'b0}};
      fb_len_q <= {LEN_W{1'b0}};
      fb_tag_q <= {TAG_W{1'b0}};
      fb_spec_q <= 1'b0;
      fb_group_q <= {GROUP_W{1'b0}};
      fb_cut_q <= 1'b0;
      fb_sum_q <= {SUM_W{1'b0}};
      pw_valid_q <= 1'b0;
      pw_data_q <= {DATA_W{1'b0}};
      rs_valid_q <= 1'b0;
      rs_group_q <= {GROUP_W{1'b0}};
      rs_commit_q <= 1'b0;
      rj_valid_q <= 1'b0;
      rj_session_q <= {SESSION_W{1'b0}};
      rj_seq_q <= {SEQ_W{1'b0}};
    end else begin
      init_q <= or_init_done;
      fb_valid_q <= msg_valid && msg_first && msg_ready;
      if (msg_valid && msg_first) begin
        fb_conn_q  <= msg_conn;
        fb_len_q   <= msg_len;
        fb_tag_q   <= msg_tag;
        fb_spec_q  <= msg_spec;
        fb_group_q <= msg_group;
        fb_cut_q   <= msg_sum_valid;
        fb_sum_q   <= msg_sum;
      end
      pw_valid_q <= msg_valid && !msg_first && init_q;
      pw_data_q <= msg_data;
      rs_valid_q <= res_valid && init_q;
      rs_group_q <= res_group;
      rs_commit_q <= res_commit;
      rj_valid_q <= gate_rej_valid && gate_rej_tcp && or_gate_enable && init_q;
      rj_session_q <= gate_rej_session;
      rj_seq_q <= gate_rej_seq;
    end
  end

  // Per-connection state
  reg [SEQ_W-1:0] nxt_q[0:C-1];
  reg [P-1:0] tail_q[0:C-1];
  reg [P-1:0] count_q[0:C-1];
  reg [ROW_AW-1:0] rtail_q[0:C-1];
  reg [ROW_AW:0] rows_q[0:C-1];
  reg open_q[0:C-1];
  reg [GROUP_W-1:0] ogroup_q[0:C-1];
  reg [SEQ_W-1:0] oseq_q[0:C-1];
  reg rwn_q[0:C-1];
  reg [SEQ_W-1:0] rwn_seq_q[0:C-1];
  reg [P-1:0] rwn_desc_q[0:C-1];
  reg rwp_q[0:C-1];
  reg [SEQ_W-1:0] rwp_seq_q[0:C-1];
  reg [P-1:0] rwp_desc_q[0:C-1];
  reg [CONN_W-1:0] rw_rr_q;

  // Host message state
  reg hs_busy_q;
  wire fh_busy;
  wire fh_copied;

  // Admission, source first then host
  wire hm_go = !fb_valid_q && or_hmsg_valid && !hs_busy_q && !fh_busy && init_q &&
      dq_held <= DQ_HELD_MAX;
  wire a_valid = fb_valid_q || hm_go;
  wire a_host = !fb_valid_q;
  wire [CONN_W-1:0] a_conn = fb_valid_q ? fb_conn_q : or_hmsg_conn;
  wire [LEN_W-1:0] a_len = fb_valid_q ? fb_len_q : or_hmsg_len;
  wire [TAG_W-1:0] a_tag = fb_valid_q ? fb_tag_q : or_hmsg_tag;
  wire a_spec = fb_valid_q && fb_spec_q;
  wire [GROUP_W-1:0] a_group = fb_group_q;
  wire a_cut = fb_valid_q && fb_cut_q;
  wire [SUM_W-1:0] a_sum = fb_valid_q ? fb_sum_q : {SUM_W{1'b0}};

  wire [STATE_W-1:0] a_state = con_state[a_conn*STATE_W+:STATE_W];
  wire [LEN_W-1:0] a_limit = con_send_limit[a_conn*LEN_W+:LEN_W];
  wire [LOG2_W-1:0] a_dlog2 = or_mdesc_log2[a_conn*LOG2_W+:LOG2_W];
  wire [LOG2_W-1:0] a_rlog2 = or_txb_log2[a_conn*LOG2_W+:LOG2_W];
  wire [P-1:0] a_dsize = (a_dlog2 >= AW[LOG2_W-1:0]) ? AMB_OE_MDESC[P-1:0] :
      ({{AW{1'b0}}, 1'b1} << a_dlog2);
  wire [ROW_AW:0] a_rsize = (a_rlog2 >= ROW_AW[LOG2_W-1:0]) ? AMB_OE_TXB_ROWS[ROW_AW:0] :
      ({{ROW_AW{1'b0}}, 1'b1} << a_rlog2);
  wire [ROWS_W-1:0] a_rows = a_len[LEN_W-1:3] + {{(ROWS_W - 1) {1'b0}}, a_len[2:0] != 3'd0};
  wire [ROW_AW:0] a_free = a_rsize - rows_q[a_conn];

  wire bad_state = !(a_state == AMB_OE_ST_ESTABLISHED || a_state == AMB_OE_ST_CLOSE_WAIT);
  wire bad_length = a_len == {LEN_W{1'b0}} || a_len > a_limit;
  wire spec_busy = open_q[a_conn] && !(a_spec && a_group == ogroup_q[a_conn]);
  wire no_desc = count_q[a_conn] >= a_dsize;
  wire no_buffer = a_free < {{ROWS_PAD{1'b0}}, a_rows};
  wire a_ok = a_valid && !bad_state && !bad_length && !spec_busy && !no_desc && !no_buffer;
  wire [REASON_W-1:0] a_drop_reason = bad_state ? AMB_OE_RSN_DROP_STATE :
      bad_length ? AMB_OE_RSN_DROP_LENGTH : spec_busy ? AMB_OE_RSN_DROP_SPEC_BUSY :
      no_desc ? AMB_OE_RSN_DROP_DESC : AMB_OE_RSN_DROP_BUFFER;

  wire [P-1:0] a_desc = tail_q[a_conn];
  wire [ROW_AW-1:0] a_row = rtail_q[a_conn];
  wire [SEQ_W-1:0] a_seq = nxt_q[a_conn];
  wire [ROW_AW-1:0] a_rmask = row_mask(a_rlog2);

  // Gate reject match
  wire gq_hit;
  wire [CONN_W-1:0] gq_hit_conn;
  wire [AW-1:0] gq_hit_desc;
  wire [SEQ_W-1:0] gq_hit_seq;
  wire gq_hit_first;
  wire lk_gate_live;
  // A reject of a message the peer has already acknowledged is stale
  wire gr_unacked = seq_le(con_snd_una[gq_hit_conn*SEQ_W+:SEQ_W], gq_hit_seq);
  wire gr_go = rj_valid_q && gq_hit && gq_hit_first && lk_gate_live && gr_unacked;
  wire [CONN_W-1:0] gr_conn = gq_hit_conn;

  // Resolve timeout
  wire dto_hit;
  wire [GROUP_W-1:0] dto_group;

  // Group and rewind effects per connection
  wire [C-1:0] adm_on;
  wire [C-1:0] rs_cov;
  wire [C-1:0] gr_on;
  wire [C-1:0] to_cov;
  wire [C-1:0] ab_on;
  wire [C-1:0] rw_now;
  wire [C-1:0] wk_dirty;
  wire [SEQ_W-1:0] nxt_d[0:C-1];
  wire [P-1:0] tail_a[0:C-1];
  wire open_d[0:C-1];
  wire [GROUP_W-1:0] ogroup_a[0:C-1];
  wire [SEQ_W-1:0] oseq_a[0:C-1];

  genvar g;
  generate
    for (g = 0; g < C; g = g + 1) begin : g_conn
      wire [AW-1:0] dmask = pos_mask(or_mdesc_log2[g*LOG2_W+:LOG2_W]);
      wire opens;
      wire open_a;
      wire open_r;
      wire open_g;
      wire [SEQ_W-1:0] nxt_a;
      wire [SEQ_W-1:0] nxt_r;
      wire [SEQ_W-1:0] nxt_g;
      wire [SEQ_W-1:0] nxt_t;

      assign adm_on[g] = a_ok && a_conn == g[CONN_W-1:0];
      assign opens = adm_on[g] && a_spec && !open_q[g];
      assign open_a = open_q[g] || (adm_on[g] && a_spec);
      assign ogroup_a[g] = opens ? a_group : ogroup_q[g];
      assign oseq_a[g] = opens ? a_seq : oseq_q[g];
      assign tail_a[g] = adm_on[g] ? pos_next(tail_q[g], dmask) : tail_q[g];
      assign nxt_a = adm_on[g] ? nxt_q[g] + {{(SEQ_W - LEN_W) {1'b0}}, a_len} : nxt_q[g];

      // Resolve
      assign rs_cov[g] = rs_valid_q && open_a && ogroup_a[g] == rs_group_q;
      assign open_r = open_a && !rs_cov[g];
      assign nxt_r = (rs_cov[g] && !rs_commit_q) ? oseq_a[g] : nxt_a;

      // Gate reject
      assign gr_on[g] = gr_go && gr_conn == g[CONN_W-1:0];
      assign open_g = open_r && !gr_on[g];
      // A cancel and a reject on one connection rewind to the lower of the two
      assign nxt_g = (gr_on[g] && !seq_le(nxt_r, gq_hit_seq)) ? gq_hit_seq : nxt_r;

      // Timeout
      assign to_cov[g] = dto_hit && open_g && ogroup_a[g] == dto_group;
      assign nxt_t = to_cov[g] ? oseq_a[g] : nxt_g;

      // Abort, then OPEN
      assign ab_on[g] = con_abort_valid && con_abort_conn == g[CONN_W-1:0];
      assign open_d[g] = open_g && !to_cov[g] && !ab_on[g] &&
          !(con_open_valid && con_open_conn == g[CONN_W-1:0]);
      assign nxt_d[g] = (con_open_valid && con_open_conn == g[CONN_W-1:0]) ?
          or_iss[g*SEQ_W+:SEQ_W] + 1'b1 : nxt_t;

      assign rw_now[g] = (rs_cov[g] && !rs_commit_q) || gr_on[g] || to_cov[g];
      assign wk_dirty[g] = rw_now[g] || ab_on[g];
      assign acc_snd_nxt[g*SEQ_W+:SEQ_W] = nxt_q[g];
      assign acc_conn_idle[g] = count_q[g] == {P{1'b0}};
      assign acc_group_open[g] = open_q[g];
    end
  endgenerate

  // Walker frees
  wire fr_valid;
  wire [CONN_W-1:0] fr_conn;
  wire [AW-1:0] fr_desc;
  wire [ROWS_W-1:0] fr_rows;
  wire hf_valid;
  wire [CONN_W-1:0] hf_conn;
  wire [AW-1:0] hf_desc;
  wire [ROWS_W-1:0] hf_rows;

  // Rewinds wait per connection, and one a cycle goes to the connection unit
  function [CONN_W:0] pick;
    input [C-1:0] req;
    input [CONN_W-1:0] from;
    integer n;
    reg [CONN_W-1:0] idx;
    begin
      pick = {(CONN_W + 1) {1'b0}};
      for (n = C - 1; n >= 0; n = n - 1) begin
        idx = from + n[CONN_W-1:0];
        if (req[idx]) begin
          pick = {1'b1, idx};
        end
      end
    end
  endfunction

  wire [C-1:0] rw_ready;
  generate
    for (g = 0; g < C; g = g + 1) begin : g_rw
      assign rw_ready[g] = rwp_q[g] && !rwn_q[g];
      assign acc_rewind_wait[g] = rwn_q[g] || rwp_q[g];
    end
  endgenerate
  wire [CONN_W:0] rw_pick = pick(rw_ready, rw_rr_q);
  wire rw_any = rw_pick[CONN_W];
  wire [CONN_W-1:0] rw_c = rw_pick[CONN_W-1:0];

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < C; c = c + 1) begin
        nxt_q[c] <= {SEQ_W{1'b0}};
        tail_q[c] <= {P{1'b0}};
        count_q[c] <= {P{1'b0}};
        rtail_q[c] <= {ROW_AW{1'b0}};
        rows_q[c] <= {(ROW_AW + 1) {1'b0}};
        open_q[c] <= 1'b0;
        ogroup_q[c] <= {GROUP_W{1'b0}};
        oseq_q[c] <= {SEQ_W{1'b0}};
        rwn_q[c] <= 1'b0;
        rwn_seq_q[c] <= {SEQ_W{1'b0}};
        rwn_desc_q[c] <= {P{1'b0}};
        rwp_q[c] <= 1'b0;
        rwp_seq_q[c] <= {SEQ_W{1'b0}};
        rwp_desc_q[c] <= {P{1'b0}};
      end
      rw_rr_q <= {CONN_W{1'b0}};
      acc_rewind_valid <= 1'b0;
      acc_rewind_conn <= {CONN_W{1'b0}};
      acc_rewind_seq <= {SEQ_W{1'b0}};
      acc_rewind_desc <= {P{1'b0}};
    end else begin
      for (c = 0; c < C; c = c + 1) begin
        nxt_q[c] <= nxt_d[c];
        tail_q[c] <= tail_a[c];
        open_q[c] <= open_d[c];
        ogroup_q[c] <= ogroup_a[c];
        oseq_q[c] <= oseq_a[c];
        count_q[c] <= count_q[c] + {{AW{1'b0}}, adm_on[c]} -
            {{AW{1'b0}}, fr_valid && fr_conn == c[CONN_W-1:0]} -
            {{AW{1'b0}}, hf_valid && hf_conn == c[CONN_W-1:0]};
        rows_q[c] <= rows_q[c] + (adm_on[c] ? {{ROWS_PAD{1'b0}}, a_rows} : {(ROW_AW + 1) {1'b0}}) -
            ((fr_valid && fr_conn == c[CONN_W-1:0]) ?
                {{ROWS_PAD{1'b0}}, fr_rows} : {(ROW_AW + 1) {1'b0}}) -
            ((hf_valid && hf_conn == c[CONN_W-1:0]) ?
                {{ROWS_PAD{1'b0}}, hf_rows} : {(ROW_AW + 1) {1'b0}});
        if (adm_on[c]) begin
          rtail_q[c] <= (a_row & ~a_rmask) | ((a_row + {{ROW_PAD{1'b0}}, a_rows}) & a_rmask);
        end

        // A region written while idle moves the tails to its base
        if (((tail_q[c][AW-1:0] ^ or_mdesc_base[c*AW+:AW]) & ~pos_mask(
                or_mdesc_log2[c*LOG2_W+:LOG2_W]
            )) != {AW{1'b0}}) begin
          tail_q[c] <= {1'b0, or_mdesc_base[c*AW+:AW]};
        end
        if (((rtail_q[c] ^ or_txb_base[c*ROW_AW+:ROW_AW]) &
             ~row_mask(or_txb_log2[c*LOG2_W+:LOG2_W])) != {ROW_AW{1'b0}}) begin
          rtail_q[c] <= or_txb_base[c*ROW_AW+:ROW_AW];
        end

        // A new rewind is merged into the waiting one in the next cycle, keeping the
        // earlier sequence number
        rwn_q[c] <= rw_now[c];
        if (rw_now[c]) begin
          rwn_seq_q[c]  <= nxt_d[c];
          rwn_desc_q[c] <= tail_a[c];
        end
        if (rwn_q[c]) begin
          rwp_q[c] <= 1'b1;
          if (!rwp_q[c] || seq_le(rwn_seq_q[c], rwp_seq_q[c])) begin
            rwp_seq_q[c]  <= rwn_seq_q[c];
            rwp_desc_q[c] <= rwn_desc_q[c];
          end
        end else if (rw_any && rw_c == c[CONN_W-1:0]) begin
          rwp_q[c] <= 1'b0;
        end
        if (con_open_valid && con_open_conn == c[CONN_W-1:0]) begin
          rwn_q[c] <= 1'b0;
          rwp_q[c] <= 1'b0;
        end
      end

      acc_rewind_valid <= rw_any;
      if (rw_any) begin
        rw_rr_q <= rw_c + 1'b1;
        acc_rewind_conn <= rw_c;
        acc_rewind_seq <= rwp_seq_q[rw_c];
        acc_rewind_desc <= rwp_desc_q[rw_c];
      end
    end
  end

  // Admission outputs, host state and counter pulses
  wire ddn_valid;
  wire [AW-1:0] ddn_desc;
  wire lk_ready_live;
  wire lk_ready_cut;
  wire end_data = otx_end_valid &&
      (otx_end_kind == AMB_OE_KIND_DATA || otx_end_kind == AMB_OE_KIND_RESEND);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_adm_valid <= 1'b0;
      acc_adm_write <= 1'b0;
      acc_adm_conn <= {CONN_W{1'b0}};
      acc_adm_desc <= {P{1'b0}};
      acc_adm_seq <= {SEQ_W{1'b0}};
      acc_adm_len <= {LEN_W{1'b0}};
      acc_adm_sum <= {SUM_W{1'b0}};
      acc_adm_row <= {ROW_AW{1'b0}};
      acc_adm_ready <= 1'b0;
      acc_ready_valid <= 1'b0;
      acc_ready_desc <= {AW{1'b0}};
      acc_hmsg_taken <= 1'b0;
      hs_busy_q <= 1'b0;
      acc_ev_drop_state <= 1'b0;
      acc_ev_drop_length <= 1'b0;
      acc_ev_drop_spec_busy <= 1'b0;
      acc_ev_drop_desc <= 1'b0;
      acc_ev_drop_buffer <= 1'b0;
      acc_ev_gate_reject <= 1'b0;
      acc_ev_gate_ignored <= 1'b0;
      acc_reject_valid <= 1'b0;
      acc_reject_conn <= {CONN_W{1'b0}};
      acc_ev_underrun <= 1'b0;
      acc_ev_sum_mismatch <= 1'b0;
    end else begin
      // The scheduler sees only a message still live after its admission cycle, while
      // the descriptor RAM and the walker take every admission
      acc_adm_write <= a_ok;
      acc_adm_valid <= a_ok && !wk_dirty[a_conn];
      if (a_ok) begin
        acc_adm_conn  <= a_conn;
        acc_adm_desc  <= a_desc;
        acc_adm_seq   <= a_seq;
        acc_adm_len   <= a_len;
        acc_adm_sum   <= a_sum;
        acc_adm_row   <= a_row;
        acc_adm_ready <= a_cut && !wk_dirty[a_conn];
      end
      acc_ready_valid <= ddn_valid && lk_ready_live && !lk_ready_cut;
      acc_ready_desc  <= ddn_desc;

      // A host send is held until the cycle after the taken pulse
      acc_hmsg_taken  <= (hm_go && !a_ok) || fh_copied;
      if (hm_go) begin
        hs_busy_q <= 1'b1;
      end else if (acc_hmsg_taken) begin
        hs_busy_q <= 1'b0;
      end

      acc_ev_drop_state <= a_valid && bad_state;
      acc_ev_drop_length <= a_valid && !bad_state && bad_length;
      acc_ev_drop_spec_busy <= a_valid && !bad_state && !bad_length && spec_busy;
      acc_ev_drop_desc <= a_valid && !bad_state && !bad_length && !spec_busy && no_desc;
      acc_ev_drop_buffer <= a_valid && !bad_state && !bad_length && !spec_busy && !no_desc &&
          no_buffer;
      acc_ev_gate_reject <= gr_go;
      acc_ev_gate_ignored <= rj_valid_q && !gr_go;

      // Every reject that finds its frame, for the acknowledgement that frame carried
      acc_reject_valid <= rj_valid_q && gq_hit;
      acc_reject_conn <= gq_hit_conn;

      acc_ev_underrun <= end_data && otx_end_poison == AMB_OE_POISON_UNDERRUN;
      acc_ev_sum_mismatch <= end_data && otx_end_poison == AMB_OE_POISON_SUM;
    end
  end

  // TX buffer
  wire dlt_valid;
  wire [AW-1:0] dlt_desc;
  wire dsb_valid;
  wire [AW-1:0] dsb_desc;
  wire sw_valid;
  wire [AW-1:0] sw_desc;
  wire [SUM_W-1:0] sw_sum;
  // Queue levels, overflow flags and the live flops are for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] pq_count;
  wire [2:0] pad_count;
  wire pq_overflow;
  wire pad_overflow;
  wire [2:0] store_dq_count;
  wire [2:0] store_sq_count;
  wire store_overflow;
  wire [QAW:0] gq_count;
  wire gq_overflow;
  wire [AMB_OE_MDESC-1:0] desc_live;
  wire [DQ_AW:0] dq_count;
  wire unused_first = otx_end_first;
  /* verilator lint_on UNUSEDSIGNAL */

  amb_oe_accept_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .pw_valid(pw_valid_q),
      .pw_data(pw_data_q),
      .fs_first(fb_valid_q),
      .fs_start(a_ok && !a_host),
      .fs_desc(a_desc[AW-1:0]),
      .fs_row(a_row),
      .fs_mask(a_rmask),
      .fs_len(a_len),
      .fs_cut(a_cut),
      .fs_sum(a_sum),
      .fh_start(a_ok && a_host),
      .fh_desc(a_desc[AW-1:0]),
      .fh_row(a_row),
      .fh_mask(a_rmask),
      .fh_len(a_len),
      .acc_hmsg_rd_en(acc_hmsg_rd_en),
      .acc_hmsg_rd_addr(acc_hmsg_rd_addr),
      .or_hmsg_rdata(or_hmsg_rdata),
      .fh_busy(fh_busy),
      .fh_copied(fh_copied),
      .otx_txb_rd(otx_txb_rd),
      .otx_txb_row(otx_txb_row),
      .acc_txb_rvalid(acc_txb_rvalid),
      .acc_txb_rdata(acc_txb_rdata),
      .dlt_valid(dlt_valid),
      .dlt_desc(dlt_desc),
      .dsb_valid(dsb_valid),
      .dsb_desc(dsb_desc),
      .ddn_valid(ddn_valid),
      .ddn_desc(ddn_desc),
      .sw_valid(sw_valid),
      .sw_desc(sw_desc),
      .sw_sum(sw_sum),
      .pq_count(pq_count),
      .pad_count(pad_count),
      .pq_overflow(pq_overflow),
      .pad_overflow(pad_overflow)
  );

  // Persist and scheduler look-up requests, searched against the state after their own
  // cycle
  reg look_valid_q;
  reg [CONN_W-1:0] look_conn_q;
  reg [P-1:0] look_from_q;
  reg find_valid_q;
  reg [CONN_W-1:0] find_conn_q;
  reg [P-1:0] find_from_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
      look_conn_q  <= {CONN_W{1'b0}};
      look_from_q  <= {P{1'b0}};
      find_valid_q <= 1'b0;
      find_conn_q  <= {CONN_W{1'b0}};
      find_from_q  <= {P{1'b0}};
    end else begin
      look_valid_q <= con_look_valid;
      look_conn_q  <= con_look_conn;
      look_from_q  <= con_look_desc;
      find_valid_q <= sch_find_valid;
      find_conn_q  <= sch_find_conn;
      find_from_q  <= sch_find_desc;
    end
  end

  // Descriptor state
  wire [AW-1:0] lk_walk_desc;
  wire lk_walk_live;
  wire [REASON_W-1:0] lk_walk_reason;
  wire [AW-1:0] lk_sched_desc;
  wire lk_sched_live;
  wire lk_sched_ready;
  wire lk_sched_sent;
  wire lk_sched_done;
  wire lk_end_good;
  wire lk_end_live;

  amb_oe_accept_desc u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .dadm_valid(a_ok),
      .dadm_desc(a_desc[AW-1:0]),
      .dadm_spec(a_spec),
      .dadm_group(a_group),
      .dadm_cut(a_cut),
      .drs_valid(rs_valid_q),
      .drs_group(rs_group_q),
      .drs_commit(rs_commit_q),
      .otx_timeout_valid(otx_timeout_valid),
      .otx_timeout_desc(otx_timeout_desc),
      .dto_hit(dto_hit),
      .dto_group(dto_group),
      .dgr_valid(gr_go),
      .dgr_desc(gq_hit_desc),
      .dgr_tail(tail_a[gr_conn][AW-1:0]),
      .dgr_base(or_mdesc_base[gr_conn*AW+:AW]),
      .dgr_mask(pos_mask(or_mdesc_log2[gr_conn*LOG2_W+:LOG2_W])),
      .dab_valid(con_abort_valid),
      .dab_base(or_mdesc_base[con_abort_conn*AW+:AW]),
      .dab_mask(pos_mask(or_mdesc_log2[con_abort_conn*LOG2_W+:LOG2_W])),
      .dfr_valid(fr_valid),
      .dfr_desc(fr_desc),
      .dhf_valid(hf_valid),
      .dhf_desc(hf_desc),
      .dlt_valid(dlt_valid),
      .dlt_desc(dlt_desc),
      .dsb_valid(dsb_valid),
      .dsb_desc(dsb_desc),
      .ddn_valid(ddn_valid),
      .ddn_desc(ddn_desc),
      .otx_end_valid(otx_end_valid),
      .otx_end_kind(otx_end_kind),
      .otx_end_desc(otx_end_desc),
      .otx_end_poison(otx_end_poison),
      .otx_wire_valid(otx_wire_valid),
      .otx_wire_desc(otx_wire_desc),
      .acc_wire_hold(acc_wire_hold),
      .acc_wire_poison(acc_wire_poison),
      .lk_gate_desc(gq_hit_desc),
      .lk_gate_live(lk_gate_live),
      .lk_end_good(lk_end_good),
      .lk_end_live(lk_end_live),
      .lk_walk_desc(lk_walk_desc),
      .lk_walk_live(lk_walk_live),
      .lk_walk_reason(lk_walk_reason),
      .lk_sched_desc(lk_sched_desc),
      .lk_sched_live(lk_sched_live),
      .lk_sched_ready(lk_sched_ready),
      .lk_sched_sent(lk_sched_sent),
      .lk_sched_done(lk_sched_done),
      .lk_ready_desc(ddn_desc),
      .lk_ready_live(lk_ready_live),
      .lk_ready_cut(lk_ready_cut),
      .dlk_valid(look_valid_q),
      .dlk_from(look_from_q),
      .dlk_tail(tail_q[look_conn_q]),
      .dlk_base(or_mdesc_base[look_conn_q*AW+:AW]),
      .dlk_mask(pos_mask(or_mdesc_log2[look_conn_q*LOG2_W+:LOG2_W])),
      .acc_look_valid(acc_look_valid),
      .acc_look_found(acc_look_found),
      .acc_look_desc(acc_look_desc),
      .dfd_valid(find_valid_q),
      .dfd_from(find_from_q),
      .dfd_tail(tail_q[find_conn_q]),
      .dfd_base(or_mdesc_base[find_conn_q*AW+:AW]),
      .dfd_mask(pos_mask(or_mdesc_log2[find_conn_q*LOG2_W+:LOG2_W])),
      .acc_find_valid(acc_find_valid),
      .acc_find_found(acc_find_found),
      .acc_find_desc(acc_find_desc),
      .dlive(desc_live)
  );

  // Descriptor RAMs, written in the cycle after admission
  amb_oe_accept_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .dw_valid(acc_adm_write),
      .dw_desc(acc_adm_desc[AW-1:0]),
      .dw_seq(acc_adm_seq),
      .dw_len(acc_adm_len),
      .dw_row(acc_adm_row),
      .dw_sum(acc_adm_sum),
      .sw_valid(sw_valid),
      .sw_desc(sw_desc),
      .sw_sum(sw_sum),
      .sch_desc_rd(sch_desc_rd),
      .sch_desc_idx(sch_desc_idx),
      .lk_sched_desc(lk_sched_desc),
      .lk_sched_live(lk_sched_live),
      .lk_sched_ready(lk_sched_ready),
      .lk_sched_sent(lk_sched_sent),
      .lk_sched_done(lk_sched_done),
      .acc_desc_valid(acc_desc_valid),
      .acc_desc_live(acc_desc_live),
      .acc_desc_seq(acc_desc_seq),
      .acc_desc_len(acc_desc_len),
      .acc_desc_sum(acc_desc_sum),
      .acc_desc_row(acc_desc_row),
      .acc_desc_ready(acc_desc_ready),
      .acc_desc_sent(acc_desc_sent),
      .dq_count(store_dq_count),
      .sq_count(store_sq_count),
      .store_overflow(store_overflow)
  );

  // Gate frame queue
  amb_oe_gate_queue u_gate_queue (
      .clk(clk),
      .rst_n(rst_n),
      .gq_enable(or_gate_enable && init_q),
      .gq_window(or_gate_window),
      .gq_push(end_data),
      .gq_push_session(or_session[otx_end_conn*SESSION_W+:SESSION_W]),
      .gq_push_conn(otx_end_conn),
      .gq_push_seq(otx_end_seq),
      .gq_push_desc(otx_end_desc),
      .gq_push_first(otx_end_poison == AMB_OE_POISON_NONE && !lk_end_good),
      .gq_push_live(lk_end_live),
      .gq_free_a_valid(fr_valid),
      .gq_free_a_desc(fr_desc),
      .gq_free_b_valid(hf_valid),
      .gq_free_b_desc(hf_desc),
      .gq_rej_valid(rj_valid_q),
      .gq_rej_session(rj_session_q),
      .gq_rej_seq(rj_seq_q),
      .gq_hit(gq_hit),
      .gq_hit_conn(gq_hit_conn),
      .gq_hit_desc(gq_hit_desc),
      .gq_hit_seq(gq_hit_seq),
      .gq_hit_first(gq_hit_first),
      .gq_hold(acc_gate_hold),
      .gq_hold_seq(acc_gate_seq),
      .gq_count(gq_count),
      .gq_overflow(gq_overflow)
  );

  // Report walker
  wire [C*P-1:0] tail_vec;
  wire [ROWS_W-1:0] hw_rows = acc_adm_len[LEN_W-1:3] +
      {{(ROWS_W - 1) {1'b0}}, acc_adm_len[2:0] != 3'd0};
  reg adm_host_q;
  reg [TAG_W-1:0] adm_tag_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_host_q <= 1'b0;
      adm_tag_q  <= {TAG_W{1'b0}};
    end else if (a_ok) begin
      adm_host_q <= a_host;
      adm_tag_q  <= a_tag;
    end
  end
  generate
    for (g = 0; g < C; g = g + 1) begin : g_tail
      assign tail_vec[g*P+:P] = tail_q[g];
    end
  endgenerate

  amb_oe_accept_walker u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .or_mdesc_base(or_mdesc_base),
      .or_mdesc_log2(or_mdesc_log2),
      .wk_tail(tail_vec),
      .con_snd_una(con_snd_una),
      .con_abort_valid(con_abort_valid),
      .con_abort_conn(con_abort_conn),
      .wk_dirty(wk_dirty),
      .ww_valid(acc_adm_write),
      .ww_desc(acc_adm_desc[AW-1:0]),
      .ww_tag(adm_tag_q),
      .ww_host(adm_host_q),
      .ww_end(acc_adm_seq + {{(SEQ_W - LEN_W) {1'b0}}, acc_adm_len}),
      .ww_rows(hw_rows),
      .lk_walk_desc(lk_walk_desc),
      .lk_walk_live(lk_walk_live),
      .lk_walk_reason(lk_walk_reason),
      .dq_push(a_valid && !a_ok),
      .dq_conn(a_conn),
      .dq_tag(a_tag),
      .dq_reason(a_drop_reason),
      .dq_host(a_host),
      .dq_count(dq_count),
      .dq_held(dq_held),
      .rep_valid(rep_valid),
      .rep_ready(rep_ready),
      .rep_conn(rep_conn),
      .rep_tag(rep_tag),
      .rep_reason(rep_reason),
      .acc_hrep_valid(acc_hrep_valid),
      .acc_hrep_conn(acc_hrep_conn),
      .acc_hrep_tag(acc_hrep_tag),
      .acc_hrep_reason(acc_hrep_reason),
      .acc_ev_cancelled(acc_ev_cancelled),
      .acc_ev_resolve_timeout(acc_ev_resolve_timeout),
      .acc_head(acc_head),
      .fr_valid(fr_valid),
      .fr_conn(fr_conn),
      .fr_desc(fr_desc),
      .fr_rows(fr_rows),
      .hf_valid(hf_valid),
      .hf_conn(hf_conn),
      .hf_desc(hf_desc),
      .hf_rows(hf_rows)
  );

endmodule
