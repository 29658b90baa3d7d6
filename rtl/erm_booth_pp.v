// Booth partial-product rows with sign-extension and negation correction
module erm_booth_pp #(
    parameter integer WIDTH  = 12,
    parameter integer DIGITS = (WIDTH + 1) / 2,
    parameter integer ROWS   = DIGITS + 1,
    parameter integer ROW_W  = 2 * WIDTH + 1
) (
    input wire [DIGITS-1:0] pp_neg,
    input wire [DIGITS-1:0] pp_one,
    input wire [DIGITS-1:0] pp_two,
    input wire [ WIDTH-1:0] pp_y,

    // Row r is pp_rows[r*ROW_W +: ROW_W], rows sum to x * y + 2^(2*WIDTH)
    output wire [ROWS*ROW_W-1:0] pp_rows
);

  localparam integer MAG_W = WIDTH + 1;
  localparam integer PAD_W = ROW_W - MAG_W;

  // Each row stores its sign inverted and borrows 2^(WIDTH + 2i) from this
  // constant. The constant also adds 2^(2*WIDTH), so the rows sum to a
  // positive value below 2^ROW_W and no carry is lost in the tree.
  function automatic [ROW_W-1:0] pp_fill;
    input integer digits;
    integer index;
    begin
      pp_fill = {ROW_W{1'b0}};
      pp_fill[2*WIDTH] = 1'b1;
      for (index = 0; index < digits; index = index + 1) begin
        pp_fill = pp_fill - ({{(ROW_W - 1) {1'b0}}, 1'b1} << (WIDTH + 2 * index));
      end
    end
  endfunction

  localparam [ROW_W-1:0] PP_FILL = pp_fill(DIGITS);

  // Digit rows
  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_row
      wire [MAG_W-1:0] pp_mag;
      wire [MAG_W-1:0] pp_sel;

      assign pp_mag = ({MAG_W{pp_one[digit]}} & {pp_y[WIDTH-1], pp_y})
          | ({MAG_W{pp_two[digit]}} & {pp_y, 1'b0});
      assign pp_sel = pp_mag ^ {MAG_W{pp_neg[digit]}};

      assign pp_rows[digit*ROW_W+:ROW_W] =
          {{PAD_W{1'b0}}, ~pp_sel[MAG_W-1], pp_sel[MAG_W-2:0]} << (2 * digit);
    end
  endgenerate

  // Negation correction row
  reg [ROW_W-1:0] pp_negation;
  integer bit_index;

  always @* begin
    pp_negation = {ROW_W{1'b0}};
    for (bit_index = 0; bit_index < DIGITS; bit_index = bit_index + 1) begin
      pp_negation[2*bit_index] = pp_neg[bit_index];
    end
  end

  assign pp_rows[DIGITS*ROW_W+:ROW_W] = PP_FILL | pp_negation;

endmodule
