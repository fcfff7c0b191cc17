// Search of the live flops for the first live descriptor of the range [from, tail) in ring
// order: the first live one at or after from in the region, else the first live one in
// the region below the tail when the range wraps. Stage 1 registers the lowest live index
// of every group of 32 and of the start group's part at or after from, and stage 2 picks
// the group and compares with the tail. Only the start group needs its own search,
// because every later group is searched whole.
module amb_oe_accept_find (
    clk,
    rst_n,
    fd_live,
    fd_valid,
    fd_from,
    fd_tail,
    fd_base,
    fd_mask,
    fd_answer_valid,
    fd_answer_found,
    fd_answer_desc
);

  `include "amb_oe_defs.vh"

  // The group search is the same 32-way tree as the bit search, so AMB_OE_MDESC must lie
  // between 64 and 1,024
  localparam integer N = AMB_OE_MDESC;
  localparam integer AW = AMB_OE_MDESC_AW;
  localparam integer P = AMB_OE_DPOS_W;
  localparam integer GROUPS = N / 32;
  localparam integer GROUP_AW = AW - 5;

  input wire clk;
  input wire rst_n;

  // Live flops
  input wire [N-1:0] fd_live;

  // Request, registered by the caller
  input wire fd_valid;
  input wire [P-1:0] fd_from;
  input wire [P-1:0] fd_tail;
  input wire [AW-1:0] fd_base;
  input wire [AW-1:0] fd_mask;

  // Answer, two edges after the request
  output reg fd_answer_valid;
  output reg fd_answer_found;
  output reg [P-1:0] fd_answer_desc;

  // Lowest set bit as a tree of halves, {any, index}
  function [5:0] first_set;
    input [31:0] bits;
    reg [15:0] any2;
    reg [15:0] idx2;
    reg [7:0] any4;
    reg [15:0] idx4;
    reg [3:0] any8;
    reg [11:0] idx8;
    reg [1:0] any16;
    reg [7:0] idx16;
    integer i;
    begin
      for (i = 0; i < 16; i = i + 1) begin
        any2[i] = bits[2*i] | bits[2*i+1];
        idx2[i] = !bits[2*i];
      end
      for (i = 0; i < 8; i = i + 1) begin
        any4[i] = any2[2*i] | any2[2*i+1];
        idx4[2*i+:2] = any2[2*i] ? {1'b0, idx2[2*i]} : {1'b1, idx2[2*i+1]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        any8[i] = any4[2*i] | any4[2*i+1];
        idx8[3*i+:3] = any4[2*i] ? {1'b0, idx4[4*i+:2]} : {1'b1, idx4[4*i+2+:2]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        any16[i] = any8[2*i] | any8[2*i+1];
        idx16[4*i+:4] = any8[2*i] ? {1'b0, idx8[6*i+:3]} : {1'b1, idx8[6*i+3+:3]};
      end
      first_set = {any16[0] | any16[1], any16[0] ? {1'b0, idx16[3:0]} : {1'b1, idx16[7:4]}};
    end
  endfunction

  // Live descriptors of the region, by group and by bit within a group
  wire [AW-1:0] look_rbase = fd_base & ~fd_mask;
  wire [GROUP_AW-1:0] look_fgroup = fd_from[AW-1:5];
  wire [31:0] look_bit_in;
  wire [GROUPS-1:0] look_grp_in;
  wire [N-1:0] look_in_region;
  wire [GROUPS-1:0] look_any_all;
  wire [GROUPS*5-1:0] look_idx_all;

  genvar g;
  generate
    for (g = 0; g < 32; g = g + 1) begin : g_look_bit
      wire [4:0] bit_index = g[4:0];
      assign look_bit_in[g] = ((bit_index ^ look_rbase[4:0]) & ~fd_mask[4:0]) == 5'd0;
    end
    for (g = 0; g < GROUPS; g = g + 1) begin : g_look_group
      wire [GROUP_AW-1:0] group_index = g[GROUP_AW-1:0];
      wire [5:0] first_all;
      assign look_grp_in[g] = ((group_index ^ look_rbase[AW-1:5]) & ~fd_mask[AW-1:5]) ==
          {GROUP_AW{1'b0}};
      assign look_in_region[g*32+:32] = fd_live[g*32+:32] & look_bit_in & {32{look_grp_in[g]}};
      assign first_all = first_set(look_in_region[g*32+:32]);
      assign look_any_all[g] = first_all[5];
      assign look_idx_all[g*5+:5] = first_all[4:0];
    end
  endgenerate

  // Start group from its first descriptor at or after from
  wire [31:0] look_start_bits = look_in_region[look_fgroup*32+:32] &
      ({32{1'b1}} << fd_from[4:0]);
  wire [5:0] look_first_start = first_set(look_start_bits);

  reg s1_valid_q;
  reg [P-1:0] s1_from_q;
  reg [P-1:0] s1_tail_q;
  reg [GROUPS-1:0] s1_any_all_q;
  reg [GROUPS*5-1:0] s1_idx_all_q;
  reg s1_any_start_q;
  reg [4:0] s1_idx_start_q;

  // Stage 2: the group, then the range check against the tail
  wire [GROUPS-1:0] s2_after = {GROUPS{1'b1}} << s1_from_q[AW-1:5] << 1;
  wire [31:0] s2_any_after;
  wire [31:0] s2_any_all;
  generate
    for (g = 0; g < 32; g = g + 1) begin : g_group_pad
      if (g < GROUPS) begin : g_used
        assign s2_any_after[g] = s1_any_all_q[g] && s2_after[g];
        assign s2_any_all[g] = s1_any_all_q[g];
      end else begin : g_unused
        assign s2_any_after[g] = 1'b0;
        assign s2_any_all[g] = 1'b0;
      end
    end
  endgenerate
  // Below 1,024 descriptors the upper group index bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] s2_group_after = first_set(s2_any_after);
  wire [5:0] s2_group_all = first_set(s2_any_all);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GROUP_AW-1:0] s2_after_index = s2_group_after[GROUP_AW-1:0];
  wire [GROUP_AW-1:0] s2_all_index = s2_group_all[GROUP_AW-1:0];
  wire [AW-1:0] s2_from_desc = s1_any_start_q ? {s1_from_q[AW-1:5], s1_idx_start_q} :
      {s2_after_index, s1_idx_all_q[s2_after_index*5+:5]};
  wire [AW-1:0] s2_all_desc = {s2_all_index, s1_idx_all_q[s2_all_index*5+:5]};
  wire s2_empty = s1_from_q == s1_tail_q;
  wire s2_wraps = s1_from_q[AW-1:0] >= s1_tail_q[AW-1:0];
  wire s2_from_ok = (s1_any_start_q || s2_group_after[5]) &&
      (s2_wraps || s2_from_desc < s1_tail_q[AW-1:0]);
  wire s2_all_ok = s2_wraps && s2_group_all[5] && s2_all_desc < s1_tail_q[AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_from_q <= {P{1'b0}};
      s1_tail_q <= {P{1'b0}};
      s1_any_all_q <= {GROUPS{1'b0}};
      s1_idx_all_q <= {GROUPS * 5{1'b0}};
      s1_any_start_q <= 1'b0;
      s1_idx_start_q <= 5'd0;
      fd_answer_valid <= 1'b0;
      fd_answer_found <= 1'b0;
      fd_answer_desc <= {P{1'b0}};
    end else begin
      s1_valid_q <= fd_valid;
      s1_from_q <= fd_from;
      s1_tail_q <= fd_tail;
      s1_any_all_q <= look_any_all;
      s1_idx_all_q <= look_idx_all;
      s1_any_start_q <= look_first_start[5];
      s1_idx_start_q <= look_first_start[4:0];

      // A descriptor below from lies past the region's end, so it takes the other wrap bit
      fd_answer_valid <= s1_valid_q;
      fd_answer_found <= !s2_empty && (s2_from_ok || s2_all_ok);
      fd_answer_desc <= s2_from_ok ? {s1_from_q[AW], s2_from_desc} :
          {!s1_from_q[AW], s2_all_desc};
    end
  end

endmodule
