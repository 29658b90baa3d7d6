// Radix-8 Booth partial-product rows with sign-extension and negation correction
module erm_booth8_pp #(
    parameter integer WIDTH  = 53,
    parameter integer DIGITS = WIDTH / 3 + 1,
    parameter integer ROWS   = DIGITS + 1,
    parameter integer ROW_W  = 2 * WIDTH
) (
    input wire [DIGITS-1:0] pp_neg,
    input wire [DIGITS-1:0] pp_one,
    input wire [DIGITS-1:0] pp_two,
    input wire [DIGITS-1:0] pp_three,
    input wire [DIGITS-1:0] pp_four,

    // Multiplicand and its triple
    input wire [WIDTH-1:0] pp_y,
    input wire [WIDTH+1:0] pp_y3,

    // Row r is pp_rows[r*ROW_W +: ROW_W], rows sum to x * y modulo 2^ROW_W
    output wire [ROWS*ROW_W-1:0] pp_rows
);

  localparam integer MAG_W = WIDTH + 2;
  localparam integer PAD_W = ROW_W - MAG_W - 1;

  // Each row stores its sign inverted and borrows 2^(MAG_W + 3i) from this constant
  function automatic [ROW_W-1:0] pp_fill;
    input integer digits;
    integer index;
    begin
      pp_fill = {ROW_W{1'b0}};
      for (index = 0; index < digits; index = index + 1) begin
        pp_fill = pp_fill - ({{(ROW_W - 1) {1'b0}}, 1'b1} << (MAG_W + 3 * index));
      end
    end
  endfunction

  localparam [ROW_W-1:0] PP_FILL = pp_fill(DIGITS);

  wire [MAG_W-1:0] pp_y1 = {2'b00, pp_y};
  wire [MAG_W-1:0] pp_y2 = {1'b0, pp_y, 1'b0};
  wire [MAG_W-1:0] pp_y4 = {pp_y, 2'b00};

  // Digit rows. The top rows run past ROW_W and are cut, which is harmless
  // because the sum is only needed modulo 2^ROW_W.
  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_row
      wire [MAG_W-1:0] pp_mag;
      wire [MAG_W-1:0] pp_sel;

      assign pp_mag = ({MAG_W{pp_one[digit]}} & pp_y1) | ({MAG_W{pp_two[digit]}} & pp_y2)
          | ({MAG_W{pp_three[digit]}} & pp_y3) | ({MAG_W{pp_four[digit]}} & pp_y4);
      assign pp_sel = pp_mag ^ {MAG_W{pp_neg[digit]}};
      assign pp_rows[digit*ROW_W+:ROW_W] = {{PAD_W{1'b0}}, ~pp_neg[digit], pp_sel} << (3 * digit);
    end
  endgenerate

  // Negation correction row
  reg [ROW_W-1:0] pp_negation;
  integer bit_index;

  always @* begin
    pp_negation = {ROW_W{1'b0}};
    for (bit_index = 0; bit_index < DIGITS; bit_index = bit_index + 1) begin
      pp_negation[3*bit_index] = pp_neg[bit_index];
    end
  end

  assign pp_rows[DIGITS*ROW_W+:ROW_W] = PP_FILL | pp_negation;

endmodule
