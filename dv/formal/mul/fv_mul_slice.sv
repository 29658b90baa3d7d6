// Slice carry-save pair sums to x * y + 2^(2*WIDTH) through both registers,
// and its residue check stays silent
module fv_mul_slice #(
    parameter integer WIDTH    = 6,
    parameter integer CUT_ROWS = 3,
    parameter integer CHECK_RESIDUE  = 1
) (
    input wire clk,

    input wire fv_en_m0,
    input wire fv_en_m1,
    input wire [WIDTH-1:0] fv_x_m0,
    input wire [WIDTH-1:0] fv_y_m0
);

  localparam integer ROW_W = 2 * WIDTH + 1;
  localparam integer SUM_W = 2 * WIDTH + 4;

  wire [ROW_W-1:0] fv_s_p0;
  wire [ROW_W-1:0] fv_c_p0;
  wire [1:0] fv_res_p0;
  wire fv_res_err_p0;

  erm_mul_slice #(
      .WIDTH   (WIDTH),
      .CUT_ROWS(CUT_ROWS)
  ) u_dut (
      .clk             (clk),
      .slice_en_m0     (fv_en_m0),
      .slice_en_m1     (fv_en_m1),
      .slice_x_m0      (fv_x_m0),
      .slice_y_m0      (fv_y_m0),
      .slice_s_p0      (fv_s_p0),
      .slice_c_p0      (fv_c_p0),
      .slice_res_p0    (fv_res_p0),
      .slice_res_err_p0(fv_res_err_p0)
  );

  // Expected products in the M1 and P0 registers. They are kept at product
  // width so that no unreachable value can enter the induction.
  localparam integer PROD_W = 2 * WIDTH;

  wire signed [PROD_W-1:0] fv_x_wide = $signed({{WIDTH{fv_x_m0[WIDTH-1]}}, fv_x_m0});
  wire signed [PROD_W-1:0] fv_y_wide = $signed({{WIDTH{fv_y_m0[WIDTH-1]}}, fv_y_m0});
  wire [SUM_W-1:0] fv_offset = {{(SUM_W - 1) {1'b0}}, 1'b1} << PROD_W;

  reg fv_valid_m1 = 1'b0;
  reg fv_valid_p0 = 1'b0;
  reg signed [PROD_W-1:0] fv_product_m1;
  reg signed [PROD_W-1:0] fv_product_p0;
  reg [1:0] fv_held = 2'd0;
  reg [1:0] fv_m1_age = 2'd0;

  always @(posedge clk) begin
    if (fv_en_m0) begin
      fv_valid_m1   <= 1'b1;
      fv_product_m1 <= fv_x_wide * fv_y_wide;
    end
    if (fv_en_m1) begin
      fv_valid_p0   <= fv_valid_m1;
      fv_product_p0 <= fv_product_m1;
    end
    if (fv_en_m1) fv_held <= 2'd0;
    else if (fv_held != 2'd3) fv_held <= fv_held + 2'd1;
    if (fv_en_m0) fv_m1_age <= 2'd0;
    else if (fv_m1_age != 2'd3) fv_m1_age <= fv_m1_age + 2'd1;
  end

  wire [SUM_W-1:0] fv_product_m1_wide = {
    {(SUM_W - PROD_W) {fv_product_m1[PROD_W-1]}}, fv_product_m1
  };
  wire [SUM_W-1:0] fv_product_p0_wide = {
    {(SUM_W - PROD_W) {fv_product_p0[PROD_W-1]}}, fv_product_p0
  };
  wire [SUM_W-1:0] fv_expect_m1 = fv_product_m1_wide + fv_offset;
  wire [SUM_W-1:0] fv_expect_p0 = fv_product_p0_wide + fv_offset;

  // The M1 rows carry the same exact sum, which makes the proof inductive
  reg [SUM_W-1:0] fv_cut_sum;
  integer index;

  always @* begin
    fv_cut_sum = {SUM_W{1'b0}};
    for (index = 0; index < CUT_ROWS; index = index + 1) begin
      fv_cut_sum = fv_cut_sum + {{(SUM_W - ROW_W) {1'b0}}, u_dut.slice_cut_m1[index*ROW_W+:ROW_W]};
    end
  end

  wire [SUM_W-1:0] fv_pair_sum = {{(SUM_W - ROW_W) {1'b0}}, fv_s_p0} + {{(SUM_W - ROW_W) {1'b0}}, fv_c_p0};

  // Residues of the expected products, bit by bit from the top. The sign
  // bit weighs -2^(PROD_W-1), which is 2 * 2^(PROD_W-1) mod 3, so it enters
  // as digit 2.
  function automatic [1:0] fv_mod3;
    input [PROD_W-1:0] value;
    reg [2:0] remainder;
    integer index;
    begin
      remainder = value[PROD_W-1] ? 3'd2 : 3'd0;
      for (index = PROD_W - 2; index >= 0; index = index - 1) begin
        remainder = {remainder[1:0], 1'b0} + {2'd0, value[index]};
        if (remainder >= 3'd3) remainder = remainder - 3'd3;
      end
      fv_mod3 = remainder[1:0];
    end
  endfunction

  wire [1:0] fv_res_m1 = fv_mod3(fv_product_m1);
  wire [1:0] fv_res_expect_p0 = fv_mod3(fv_product_p0);

  always @* begin
    if (fv_valid_m1) assert (fv_cut_sum == fv_expect_m1);
    if (fv_valid_p0) assert (fv_pair_sum == fv_expect_p0);
  end

  // A product residue is a hard multiplier identity for the solver. The w8
  // tasks leave these out, as their base case ran past ten minutes under
  // make formal-mul-mul_slice.
  always @* begin
    if (CHECK_RESIDUE != 0) begin
      if (fv_valid_m1) assert (u_dut.slice_res_m1 == fv_res_m1);
      if (fv_valid_p0) assert (fv_res_p0 == fv_res_expect_p0);
      if (fv_valid_p0) assert (!fv_res_err_p0);
    end
  end

  // Extreme and negative products at the output, P0 held behind a newer M1,
  // and an M1 row set held for two cycles before P0 takes it
  wire [SUM_W-1:0] fv_min_square = ({{(SUM_W - 1) {1'b0}}, 1'b1} << (2 * WIDTH - 2)) + fv_offset;

  always @* begin
    cover (fv_valid_p0 && fv_expect_p0 == fv_min_square);
    cover (fv_valid_p0 && fv_held == 2'd2 && fv_expect_p0 != fv_expect_m1);
    cover (fv_valid_p0 && fv_expect_p0 < fv_offset);
    cover (fv_valid_m1 && fv_en_m1 && fv_m1_age == 2'd2 && fv_expect_m1 != fv_expect_p0);
  end

endmodule
