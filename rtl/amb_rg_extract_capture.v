// Role field capture, 1 to 8 bytes ending at a given byte of the 12-byte window
module amb_rg_extract_capture #(
    parameter integer WINDOW_BYTES = 12,
    parameter integer VALUE_BYTES  = 8
) (
    input wire [8*WINDOW_BYTES-1:0] cap_window,
    input wire [3:0] cap_end,
    input wire [2:0] cap_wm1,
    input wire cap_le,
    input wire cap_signed,
    output reg [8*VALUE_BYTES-1:0] cap_value
);

  localparam integer BYTE_W = 8;
  localparam integer SLOTS = 16;

  // Slots past the window read as zero, and only bytes outside the field land there
  wire [BYTE_W-1:0] slot_byte[0:SLOTS-1];

  genvar gb;
  generate
    for (gb = 0; gb < SLOTS; gb = gb + 1) begin : g_slot
      if (gb < WINDOW_BYTES) begin : g_win
        assign slot_byte[gb] = cap_window[gb*BYTE_W+:BYTE_W];
      end else begin : g_pad
        assign slot_byte[gb] = {BYTE_W{1'b0}};
      end
    end
  endgenerate

  // First byte and most significant byte
  wire [3:0] first_pos = cap_end - {1'b0, cap_wm1};
  wire [3:0] msb_pos = cap_le ? cap_end : first_pos;
  wire fill = cap_signed && slot_byte[msb_pos][BYTE_W-1];

  integer k;
  reg [3:0] pos;
  always @* begin
    cap_value = {BYTE_W * VALUE_BYTES{1'b0}};
    for (k = 0; k < VALUE_BYTES; k = k + 1) begin
      pos = cap_le ? first_pos + k[3:0] : cap_end - k[3:0];
      if (k[2:0] <= cap_wm1) begin
        cap_value[k*BYTE_W+:BYTE_W] = slot_byte[pos];
      end else begin
        cap_value[k*BYTE_W+:BYTE_W] = {BYTE_W{fill}};
      end
    end
  end

endmodule
