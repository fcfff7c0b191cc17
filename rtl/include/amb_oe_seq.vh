// Sequence number order modulo 2^32 and the window test, included inside module bodies after
// amb_oe_defs.vh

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

// A message of len bytes from seq ends at or before una + wnd
function fits_window;
  input [AMB_OE_SEQ_W-1:0] seq;
  input [AMB_OE_LEN_W-1:0] len;
  input [AMB_OE_SEQ_W-1:0] una;
  input [AMB_OE_WND_W-1:0] wnd;
  reg [AMB_OE_SEQ_W-1:0] over;
  begin
    over = seq + {{(AMB_OE_SEQ_W - AMB_OE_LEN_W) {1'b0}}, len} - una;
    fits_window = (over[AMB_OE_SEQ_W-1:AMB_OE_WND_W] == {(AMB_OE_SEQ_W - AMB_OE_WND_W) {1'b0}}) &&
        (over[AMB_OE_WND_W-1:0] <= wnd);
  end
endfunction
