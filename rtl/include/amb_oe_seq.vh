// Sequence number order modulo 2^32, included inside module bodies after amb_oe_defs.vh

function seq_lt;
  input [AMB_OE_SEQ_W-1:0] a;
  input [AMB_OE_SEQ_W-1:0] b;
  reg [AMB_OE_SEQ_W-1:0] diff;
  begin
    diff   = b - a;
    seq_lt = (diff != {AMB_OE_SEQ_W{1'b0}}) && !diff[AMB_OE_SEQ_W-1];
  end
endfunction

function seq_le;
  input [AMB_OE_SEQ_W-1:0] a;
  input [AMB_OE_SEQ_W-1:0] b;
  reg [AMB_OE_SEQ_W-1:0] diff;
  begin
    diff   = b - a;
    seq_le = !diff[AMB_OE_SEQ_W-1];
  end
endfunction
