// Connection entries of the host registers: the ten staging words, and the per-connection
// entry flops that a WRITE command fills from them and a READ command copies back. The
// entries reset to the equal split of every store.
module amb_oe_regs_entries (
    clk,
    rst_n,
    ent_stage_we,
    ent_stage_index,
    ent_wdata,
    ent_read,
    ent_write,
    ent_conn,
    ent_stage_rdata,
    ent_regions_ok,
    or_peer_ip,
    or_peer_port,
    or_local_port,
    or_peer_mac,
    or_vlan_en,
    or_tci,
    or_session,
    or_iss,
    or_txb_base,
    or_txb_log2,
    or_mdesc_base,
    or_mdesc_log2,
    or_rxb_base,
    or_rxb_log2,
    or_rseg_base,
    or_rseg_log2
);

  `include "amb_oe_defs.vh"
  `include "amb_oe_regmap.vh"

  localparam integer DW = AMB_OE_APB_DW;
  localparam integer CONNS = AMB_OE_CONNS;
  localparam integer CW = AMB_OE_CONN_W;
  localparam integer STAGE_INDEX_W = 4;

  input wire clk;
  input wire rst_n;
  input wire ent_stage_we;
  input wire [STAGE_INDEX_W-1:0] ent_stage_index;
  input wire [DW-1:0] ent_wdata;
  input wire ent_read;
  input wire ent_write;
  input wire [CW-1:0] ent_conn;
  output wire [DW-1:0] ent_stage_rdata;
  output wire ent_regions_ok;
  output reg [CONNS*AMB_OE_IP_W-1:0] or_peer_ip;
  output reg [CONNS*AMB_OE_PORT_W-1:0] or_peer_port;
  output reg [CONNS*AMB_OE_PORT_W-1:0] or_local_port;
  output reg [CONNS*AMB_OE_MAC_W-1:0] or_peer_mac;
  output reg [CONNS-1:0] or_vlan_en;
  output reg [CONNS*AMB_OE_TCI_W-1:0] or_tci;
  output reg [CONNS*AMB_OE_GATE_SESSION_W-1:0] or_session;
  output reg [CONNS*AMB_OE_SEQ_W-1:0] or_iss;
  output reg [CONNS*AMB_OE_TXB_AW-1:0] or_txb_base;
  output reg [CONNS*AMB_OE_LOG2_W-1:0] or_txb_log2;
  output reg [CONNS*AMB_OE_MDESC_AW-1:0] or_mdesc_base;
  output reg [CONNS*AMB_OE_LOG2_W-1:0] or_mdesc_log2;
  output reg [CONNS*AMB_OE_RXB_AW-1:0] or_rxb_base;
  output reg [CONNS*AMB_OE_LOG2_W-1:0] or_rxb_log2;
  output reg [CONNS*AMB_OE_RSEG_AW-1:0] or_rseg_base;
  output reg [CONNS*AMB_OE_LOG2_W-1:0] or_rseg_log2;

  reg [DW-1:0] or_stage_q[0:AMB_OE_STAGE_WORDS-1];

  assign ent_stage_rdata = or_stage_q[ent_stage_index];

  // A region is refused when unaligned or larger than its store, which also covers one that
  // runs past the store's end
  function region_ok;
    input [DW-1:0] word;
    input [4:0] base_w;
    reg [AMB_OE_LOG2_W-1:0] log2;
    reg [DW-1:0] base;
    begin
      log2 = word[AMB_OE_REGION_LOG2_LSB+:AMB_OE_LOG2_W];
      base = word & ~({DW{1'b1}} << base_w);
      region_ok = ({1'b0, log2} <= base_w) && ((base & ~({DW{1'b1}} << log2)) == {DW{1'b0}});
    end
  endfunction

  wire or_txb_ok = region_ok(or_stage_q[AMB_OE_STAGE_TXB], AMB_OE_TXB_AW[4:0]);
  wire or_mdesc_ok = region_ok(or_stage_q[AMB_OE_STAGE_MDESC], AMB_OE_MDESC_AW[4:0]);
  wire or_rxb_ok = region_ok(or_stage_q[AMB_OE_STAGE_RXB], AMB_OE_RXB_AW[4:0]);
  wire or_rseg_ok = region_ok(or_stage_q[AMB_OE_STAGE_RSEG], AMB_OE_RSEG_AW[4:0]);

  assign ent_regions_ok = or_txb_ok && or_mdesc_ok && or_rxb_ok && or_rseg_ok;

  // Entry words as a READ gives them
  reg [DW-1:0] or_entry_word[0:AMB_OE_STAGE_WORDS-1];

  always @(*) begin
    or_entry_word[AMB_OE_STAGE_PEER_IP] = or_peer_ip[ent_conn*AMB_OE_IP_W+:AMB_OE_IP_W];
    or_entry_word[AMB_OE_STAGE_PORTS] = {
      or_local_port[ent_conn*AMB_OE_PORT_W+:AMB_OE_PORT_W],
      or_peer_port[ent_conn*AMB_OE_PORT_W+:AMB_OE_PORT_W]
    };
    or_entry_word[AMB_OE_STAGE_PEER_MAC_LO] = or_peer_mac[ent_conn*AMB_OE_MAC_W+:DW];
    or_entry_word[AMB_OE_STAGE_PEER_MAC_HI] = {
      or_tci[ent_conn*AMB_OE_TCI_W+:AMB_OE_TCI_W],
      or_peer_mac[ent_conn*AMB_OE_MAC_W+DW+:AMB_OE_MAC_W-DW]
    };
    or_entry_word[AMB_OE_STAGE_OPTIONS] = {DW{1'b0}};
    or_entry_word[AMB_OE_STAGE_OPTIONS][AMB_OE_OPT_VLAN_EN] = or_vlan_en[ent_conn];
    or_entry_word[AMB_OE_STAGE_OPTIONS][AMB_OE_OPT_SESSION_LSB+:AMB_OE_GATE_SESSION_W] =
        or_session[ent_conn*AMB_OE_GATE_SESSION_W+:AMB_OE_GATE_SESSION_W];
    or_entry_word[AMB_OE_STAGE_ISS] = or_iss[ent_conn*AMB_OE_SEQ_W+:AMB_OE_SEQ_W];
    or_entry_word[AMB_OE_STAGE_TXB] = {DW{1'b0}};
    or_entry_word[AMB_OE_STAGE_TXB][AMB_OE_TXB_AW-1:0] =
        or_txb_base[ent_conn*AMB_OE_TXB_AW+:AMB_OE_TXB_AW];
    or_entry_word[AMB_OE_STAGE_TXB][AMB_OE_REGION_LOG2_LSB+:AMB_OE_LOG2_W] =
        or_txb_log2[ent_conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W];
    or_entry_word[AMB_OE_STAGE_MDESC] = {DW{1'b0}};
    or_entry_word[AMB_OE_STAGE_MDESC][AMB_OE_MDESC_AW-1:0] =
        or_mdesc_base[ent_conn*AMB_OE_MDESC_AW+:AMB_OE_MDESC_AW];
    or_entry_word[AMB_OE_STAGE_MDESC][AMB_OE_REGION_LOG2_LSB+:AMB_OE_LOG2_W] =
        or_mdesc_log2[ent_conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W];
    or_entry_word[AMB_OE_STAGE_RXB] = {DW{1'b0}};
    or_entry_word[AMB_OE_STAGE_RXB][AMB_OE_RXB_AW-1:0] =
        or_rxb_base[ent_conn*AMB_OE_RXB_AW+:AMB_OE_RXB_AW];
    or_entry_word[AMB_OE_STAGE_RXB][AMB_OE_REGION_LOG2_LSB+:AMB_OE_LOG2_W] =
        or_rxb_log2[ent_conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W];
    or_entry_word[AMB_OE_STAGE_RSEG] = {DW{1'b0}};
    or_entry_word[AMB_OE_STAGE_RSEG][AMB_OE_RSEG_AW-1:0] =
        or_rseg_base[ent_conn*AMB_OE_RSEG_AW+:AMB_OE_RSEG_AW];
    or_entry_word[AMB_OE_STAGE_RSEG][AMB_OE_REGION_LOG2_LSB+:AMB_OE_LOG2_W] =
        or_rseg_log2[ent_conn*AMB_OE_LOG2_W+:AMB_OE_LOG2_W];
  end

  // Staging words: host writes, and a READ command copies the entry in
  genvar word_g;
  generate
    for (word_g = 0; word_g < AMB_OE_STAGE_WORDS; word_g = word_g + 1) begin : g_stage
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          or_stage_q[word_g] <= {DW{1'b0}};
        end else if (ent_read) begin
          or_stage_q[word_g] <= or_entry_word[word_g];
        end else if (ent_stage_we && (ent_stage_index == word_g)) begin
          or_stage_q[word_g] <= ent_wdata;
        end
      end
    end
  endgenerate

  // Connection entries, reset to the equal split of every store
  genvar conn_g;
  generate
    for (conn_g = 0; conn_g < CONNS; conn_g = conn_g + 1) begin : g_entry
      localparam [AMB_OE_TXB_AW-1:0] TXB_RESET = conn_g << AMB_OE_TXB_LOG2_RESET;
      localparam [AMB_OE_MDESC_AW-1:0] MDESC_RESET = conn_g << AMB_OE_MDESC_LOG2_RESET;
      localparam [AMB_OE_RXB_AW-1:0] RXB_RESET = conn_g << AMB_OE_RXB_LOG2_RESET;
      localparam [AMB_OE_RSEG_AW-1:0] RSEG_RESET = conn_g << AMB_OE_RSEG_LOG2_RESET;
      wire entry_write = ent_write && (ent_conn == conn_g);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          or_peer_ip[conn_g*AMB_OE_IP_W+:AMB_OE_IP_W] <= {AMB_OE_IP_W{1'b0}};
          or_peer_port[conn_g*AMB_OE_PORT_W+:AMB_OE_PORT_W] <= {AMB_OE_PORT_W{1'b0}};
          or_local_port[conn_g*AMB_OE_PORT_W+:AMB_OE_PORT_W] <= {AMB_OE_PORT_W{1'b0}};
          or_peer_mac[conn_g*AMB_OE_MAC_W+:AMB_OE_MAC_W] <= {AMB_OE_MAC_W{1'b0}};
          or_tci[conn_g*AMB_OE_TCI_W+:AMB_OE_TCI_W] <= {AMB_OE_TCI_W{1'b0}};
          or_vlan_en[conn_g] <= 1'b0;
          or_session[conn_g*AMB_OE_GATE_SESSION_W+:AMB_OE_GATE_SESSION_W] <=
              {AMB_OE_GATE_SESSION_W{1'b0}};
          or_iss[conn_g*AMB_OE_SEQ_W+:AMB_OE_SEQ_W] <= {AMB_OE_SEQ_W{1'b0}};
          or_txb_base[conn_g*AMB_OE_TXB_AW+:AMB_OE_TXB_AW] <= TXB_RESET;
          or_txb_log2[conn_g*AMB_OE_LOG2_W+:AMB_OE_LOG2_W] <= AMB_OE_TXB_LOG2_RESET;
          or_mdesc_base[conn_g*AMB_OE_MDESC_AW+:AMB_OE_MDESC_AW] <= MDESC_RESET;
          or_mdesc_log2[conn_g*AMB_OE_LOG2_W+:AMB_OE_LOG2_W] <= AMB_OE_MDESC_LOG2_RESET;
          or_rxb_base[conn_g*AMB_OE_RXB_AW+:AMB_OE_RXB_AW] <= RXB_RESET;
          or_rxb_log2[conn_g*AMB_OE_LOG2_W+:AMB_OE_LOG2_W] <= AMB_OE_RXB_LOG2_RESET;
          or_rseg_base[conn_g*AMB_OE_RSEG_AW+:AMB_OE_RSEG_AW] <= RSEG_RESET;
          or_rseg_log2[conn_g*AMB_OE_LOG2_W+:AMB_OE_LOG2_W] <= AMB_OE_RSEG_LOG2_RESET;
        end else if (entry_write) begin
          or_peer_ip[conn_g*AMB_OE_IP_W+:AMB_OE_IP_W] <= or_stage_q[AMB_OE_STAGE_PEER_IP];
          or_peer_port[conn_g*AMB_OE_PORT_W+:AMB_OE_PORT_W] <=
              or_stage_q[AMB_OE_STAGE_PORTS][AMB_OE_PORT_W-1:0];
          or_local_port[conn_g*AMB_OE_PORT_W+:AMB_OE_PORT_W] <=
              or_stage_q[AMB_OE_STAGE_PORTS][DW-1:AMB_OE_PORT_W];
          or_peer_mac[conn_g*AMB_OE_MAC_W+:AMB_OE_MAC_W] <= {
            or_stage_q[AMB_OE_STAGE_PEER_MAC_HI][AMB_OE_MAC_W-DW-1:0],
            or_stage_q[AMB_OE_STAGE_PEER_MAC_LO]
          };
          or_tci[conn_g*AMB_OE_TCI_W+:AMB_OE_TCI_W] <=
              or_stage_q[AMB_OE_STAGE_PEER_MAC_HI][DW-1:DW-AMB_OE_TCI_W];
          or_vlan_en[conn_g] <= or_stage_q[AMB_OE_STAGE_OPTIONS][AMB_OE_OPT_VLAN_EN];
          or_session[conn_g*AMB_OE_GATE_SESSION_W+:AMB_OE_GATE_SESSION_W] <=
              or_stage_q[AMB_OE_STAGE_OPTIONS][AMB_OE_OPT_SESSION_LSB+:AMB_OE_GATE_SESSION_W];
          or_iss[conn_g*AMB_OE_SEQ_W+:AMB_OE_SEQ_W] <= or_stage_q[AMB_OE_STAGE_ISS];
          or_txb_base[conn_g*AMB_OE_TXB_AW+:AMB_OE_TXB_AW] <=
              or_stage_q[AMB_OE_STAGE_TXB][AMB_OE_TXB_AW-1:0];
          or_txb_log2[conn_g*AMB_OE_LOG2_W+:AMB_OE_LOG2_W] <=
              or_stage_q[AMB_OE_STAGE_TXB][AMB_OE_REGION_LOG2_LSB+:AMB_OE_LOG2_W];
          or_mdesc_base[conn_g*AMB_OE_MDESC_AW+:AMB_OE_MDESC_AW] <=
              or_stage_q[AMB_OE_STAGE_MDESC][AMB_OE_MDESC_AW-1:0];
          or_mdesc_log2[conn_g*AMB_OE_LOG2_W+:AMB_OE_LOG2_W] <=
              or_stage_q[AMB_OE_STAGE_MDESC][AMB_OE_REGION_LOG2_LSB+:AMB_OE_LOG2_W];
          or_rxb_base[conn_g*AMB_OE_RXB_AW+:AMB_OE_RXB_AW] <=
              or_stage_q[AMB_OE_STAGE_RXB][AMB_OE_RXB_AW-1:0];
          or_rxb_log2[conn_g*AMB_OE_LOG2_W+:AMB_OE_LOG2_W] <=
              or_stage_q[AMB_OE_STAGE_RXB][AMB_OE_REGION_LOG2_LSB+:AMB_OE_LOG2_W];
          or_rseg_base[conn_g*AMB_OE_RSEG_AW+:AMB_OE_RSEG_AW] <=
              or_stage_q[AMB_OE_STAGE_RSEG][AMB_OE_RSEG_AW-1:0];
          or_rseg_log2[conn_g*AMB_OE_LOG2_W+:AMB_OE_LOG2_W] <=
              or_stage_q[AMB_OE_STAGE_RSEG][AMB_OE_REGION_LOG2_LSB+:AMB_OE_LOG2_W];
        end
      end
    end
  endgenerate

endmodule
