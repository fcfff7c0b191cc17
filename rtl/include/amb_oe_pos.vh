// Descriptor positions, included inside module bodies after amb_oe_defs.vh

// Index mask of an aligned region of 2^log2 descriptors
function [AMB_OE_MDESC_AW-1:0] pos_mask;
  input [AMB_OE_LOG2_W-1:0] log2;
  begin
    pos_mask = ~({AMB_OE_MDESC_AW{1'b1}} << log2);
  end
endfunction

// The wrap bit flips where the index leaves the region's last descriptor
function [AMB_OE_DPOS_W-1:0] pos_next;
  input [AMB_OE_DPOS_W-1:0] pos;
  input [AMB_OE_MDESC_AW-1:0] mask;
  reg [AMB_OE_MDESC_AW-1:0] index;
  begin
    index = pos[AMB_OE_MDESC_AW-1:0];
    pos_next = {pos[AMB_OE_MDESC_AW] ^ ((index & mask) == mask),
                (index & ~mask) | ((index + 1'b1) & mask)};
  end
endfunction

// Steps from position a forward to position b in ring order, in a region of 2^log2
function [AMB_OE_DPOS_W-1:0] pos_dist;
  input [AMB_OE_DPOS_W-1:0] a;
  input [AMB_OE_DPOS_W-1:0] b;
  input [AMB_OE_LOG2_W-1:0] log2;
  reg [AMB_OE_DPOS_W-1:0] lap;
  reg [AMB_OE_DPOS_W-1:0] place_a;
  reg [AMB_OE_DPOS_W-1:0] place_b;
  begin
    lap = {{(AMB_OE_DPOS_W - 1) {1'b0}}, 1'b1} <<
        ((log2 > AMB_OE_MDESC_AW[AMB_OE_LOG2_W-1:0]) ? AMB_OE_MDESC_AW[AMB_OE_LOG2_W-1:0] : log2);
    place_a = ({AMB_OE_DPOS_W{a[AMB_OE_MDESC_AW]}} & lap) |
        ({1'b0, a[AMB_OE_MDESC_AW-1:0]} & (lap - 1'b1));
    place_b = ({AMB_OE_DPOS_W{b[AMB_OE_MDESC_AW]}} & lap) |
        ({1'b0, b[AMB_OE_MDESC_AW-1:0]} & (lap - 1'b1));
    pos_dist = (place_b - place_a) & ((lap << 1) - 1'b1);
  end
endfunction
