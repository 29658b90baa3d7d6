// One signed WIDTH x WIDTH multiplier slice over M0 and M1. M0 encodes x,
// builds the Booth rows and compresses them to CUT_ROWS rows, and M1 finishes
// the tree into a carry-save pair one bit wider than the product. The pair sums
// to exactly x * y + 2^(2*WIDTH), so in P0 we compare its residue with the
// product of the operand residues, which travels beside the rows.
module erm_mul_slice #(
    parameter integer WIDTH    = 12,
    parameter integer CUT_ROWS = 4
) (
    input wire clk,

    input wire slice_en_m0,
    input wire slice_en_m1,

    input wire [WIDTH-1:0] slice_x_m0,
    input wire [WIDTH-1:0] slice_y_m0,

    output wire [2*WIDTH:0] slice_s_p0,
    output wire [2*WIDTH:0] slice_c_p0,

    // Product residue and mismatch
    output wire [1:0] slice_res_p0,
    output wire       slice_res_err_p0
);

  `include "erm_mod3.vh"

  localparam integer DIGITS = (WIDTH + 1) / 2;
  localparam integer ROWS = DIGITS + 1;
  localparam integer SUM_W = 2 * WIDTH + 1;
  localparam integer RES_W = 2;

  // A set sign bit takes 2^WIDTH off the unsigned value
  localparam [RES_W-1:0] SIGN_RES = erm_mod3_pow2((WIDTH % 2) == 1);

  // The pair carries 2^(2*WIDTH) on top of the product
  localparam [RES_W-1:0] OFFSET_RES = erm_mod3_pow2(1'b0);

  // M0 operand residues
  wire [RES_W-1:0] slice_x_raw_res_m0;
  wire [RES_W-1:0] slice_y_raw_res_m0;

  erm_mod3 #(
      .WIDTH(WIDTH)
  ) u_x_res (
      .mod3_in (slice_x_m0),
      .mod3_out(slice_x_raw_res_m0)
  );

  erm_mod3 #(
      .WIDTH(WIDTH)
  ) u_y_res (
      .mod3_in (slice_y_m0),
      .mod3_out(slice_y_raw_res_m0)
  );

  wire [RES_W-1:0] slice_x_res_m0 = erm_mod3_sub(
      slice_x_raw_res_m0, slice_x_m0[WIDTH-1] ? SIGN_RES : 2'd0
  );
  wire [RES_W-1:0] slice_y_res_m0 = erm_mod3_sub(
      slice_y_raw_res_m0, slice_y_m0[WIDTH-1] ? SIGN_RES : 2'd0
  );
  wire [RES_W-1:0] slice_res_m0 = erm_mod3_mul(slice_x_res_m0, slice_y_res_m0);

  // M0 Booth digits
  wire [DIGITS-1:0] slice_neg_m0;
  wire [DIGITS-1:0] slice_one_m0;
  wire [DIGITS-1:0] slice_two_m0;

  erm_booth_enc #(
      .WIDTH (WIDTH),
      .DIGITS(DIGITS)
  ) u_booth_enc (
      .booth_x  (slice_x_m0),
      .booth_neg(slice_neg_m0),
      .booth_one(slice_one_m0),
      .booth_two(slice_two_m0)
  );

  // M0 partial-product rows
  wire [ROWS*SUM_W-1:0] slice_rows_m0;

  erm_booth_pp #(
      .WIDTH (WIDTH),
      .DIGITS(DIGITS),
      .ROWS  (ROWS),
      .ROW_W (SUM_W)
  ) u_booth_pp (
      .pp_neg (slice_neg_m0),
      .pp_one (slice_one_m0),
      .pp_two (slice_two_m0),
      .pp_y   (slice_y_m0),
      .pp_rows(slice_rows_m0)
  );

  // M0 first compressor levels
  wire [CUT_ROWS*SUM_W-1:0] slice_cut_m0;

  erm_csa_tree #(
      .WIDTH   (SUM_W),
      .ROWS_IN (ROWS),
      .ROWS_OUT(CUT_ROWS)
  ) u_tree_m0 (
      .csa_rows_in (slice_rows_m0),
      .csa_rows_out(slice_cut_m0)
  );

  reg [CUT_ROWS*SUM_W-1:0] slice_cut_m1;
  reg [RES_W-1:0] slice_res_m1;

  always @(posedge clk) begin
    if (slice_en_m0) begin
      slice_cut_m1 <= slice_cut_m0;
      slice_res_m1 <= slice_res_m0;
    end
  end

  // M1 remaining levels
  wire [2*SUM_W-1:0] slice_pair_m1;

  erm_csa_tree #(
      .WIDTH   (SUM_W),
      .ROWS_IN (CUT_ROWS),
      .ROWS_OUT(2)
  ) u_tree_m1 (
      .csa_rows_in (slice_cut_m1),
      .csa_rows_out(slice_pair_m1)
  );

  reg [SUM_W-1:0] slice_s_q;
  reg [SUM_W-1:0] slice_c_q;
  reg [RES_W-1:0] slice_res_q;

  always @(posedge clk) begin
    if (slice_en_m1) begin
      slice_s_q   <= slice_pair_m1[SUM_W-1:0];
      slice_c_q   <= slice_pair_m1[2*SUM_W-1:SUM_W];
      slice_res_q <= slice_res_m1;
    end
  end

  assign slice_s_p0   = slice_s_q;
  assign slice_c_p0   = slice_c_q;
  assign slice_res_p0 = slice_res_q;

  // P0 pair residue, the two vectors are reduced apart and never resolved
  wire [RES_W-1:0] slice_s_res_p0;
  wire [RES_W-1:0] slice_c_res_p0;

  erm_mod3 #(
      .WIDTH(SUM_W)
  ) u_s_res (
      .mod3_in (slice_s_q),
      .mod3_out(slice_s_res_p0)
  );

  erm_mod3 #(
      .WIDTH(SUM_W)
  ) u_c_res (
      .mod3_in (slice_c_q),
      .mod3_out(slice_c_res_p0)
  );

  // The offset is added on the register side, off the reduction path. The
  // code 3 is never written, so it flags a flipped residue register outright.
  wire [RES_W-1:0] slice_pair_res_p0 = erm_mod3_add(slice_s_res_p0, slice_c_res_p0);
  wire [RES_W-1:0] slice_expect_res_p0 = erm_mod3_add(slice_res_q, OFFSET_RES);

  assign slice_res_err_p0 = (slice_pair_res_p0 != slice_expect_res_p0) | (slice_res_q == 2'd3);

endmodule
