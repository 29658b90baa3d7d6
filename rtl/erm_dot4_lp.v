// INT4 dot product of the A and B dwords over M0 and M1. M0 lays out the
// Baugh-Wooley bits of the eight 5-bit products as rows, biased so that they
// sum to the dot product plus 2^12, and compresses them to CUT_ROWS rows. M1
// finishes a 13-bit carry-save pair, and P0 widens it to 24 bits with the bias
// turned into 2^24, so the pair stands in for a multiplier slice's pair and is
// checked against the residue of the element products in the same way.
module erm_dot4_lp #(
    parameter integer CUT_ROWS = 3
) (
    input wire clk,

    input wire dot_en_m0,
    input wire dot_en_m1,

    input wire [31:0] dot_a_m0,
    input wire [31:0] dot_b_m0,
    input wire        dot_a_signed_m0,
    input wire        dot_b_signed_m0,

    // (s + c) = dot product + 2^24, exactly
    output wire [23:0] dot_s_p0,
    output wire [23:0] dot_c_p0,

    output wire [1:0] dot_res_p0,
    output wire       dot_res_err_p0
);

  `include "erm_dpas_defs.vh"
  `include "erm_mod3.vh"

  localparam integer ELEMS = ERM_INT4_ELEMS;
  localparam integer ELEM_W = 4;
  localparam integer ELEM_ROWS = 5;
  localparam integer ROWS = ELEMS * ELEM_ROWS;
  localparam integer OUT_W = 24;
  localparam integer RES_W = 2;

  // The dot product lies in -960 to 1,800, so with 2^12 added the rows sum to
  // 3,136 to 5,896. That is positive and below 2^13, so a 13-bit tree loses
  // no carry.
  localparam integer PAIR_W = 13;
  localparam integer BIAS_BIT = 12;

  // The pair carries 2^12 on top of the product, 1 modulo 3
  localparam [RES_W-1:0] OFFSET_RES = erm_mod3_pow2(1'b0);

  // M0 rows and element residues
  wire [ROWS*PAIR_W-1:0] dot_rows_m0;
  wire [ELEMS*RES_W-1:0] dot_prod_res_m0;

  genvar elem;
  generate
    for (elem = 0; elem < ELEMS; elem = elem + 1) begin : g_elem
      wire [ELEM_W-1:0] dot_a_elem_m0 = dot_a_m0[ELEM_W*elem+:ELEM_W];
      wire [ELEM_W-1:0] dot_b_elem_m0 = dot_b_m0[ELEM_W*elem+:ELEM_W];

      // Bit 4 of the extended element, weight -16
      wire dot_a_neg_m0 = dot_a_signed_m0 & dot_a_elem_m0[ELEM_W-1];
      wire dot_b_neg_m0 = dot_b_signed_m0 & dot_b_elem_m0[ELEM_W-1];

      // A negative cross term is stored inverted, which adds 2^4 to 2^7 per
      // group and 2^12 - 2^8 over the eight products. Element 0 adds the last
      // 2^8 in bit 8 of its top row, so the rows sum to the dot product + 2^12.
      wire [ELEM_W-1:0] dot_a_cross_m0 = ~({ELEM_W{dot_a_neg_m0}} & dot_b_elem_m0);
      wire [ELEM_W-1:0] dot_b_cross_m0 = ~({ELEM_W{dot_b_neg_m0}} & dot_a_elem_m0);
      wire dot_bias_m0 = (elem == 0);

      wire [ELEM_ROWS*PAIR_W-1:0] dot_elem_rows_m0 = {
        {4'd0, dot_bias_m0, dot_b_cross_m0, 4'd0},
        {6'd0, {ELEM_W{dot_a_elem_m0[3]}} & dot_b_elem_m0, 3'd0},
        {7'd0, {ELEM_W{dot_a_elem_m0[2]}} & dot_b_elem_m0, 2'd0},
        {8'd0, {ELEM_W{dot_a_elem_m0[1]}} & dot_b_elem_m0, 1'd0},
        {
          4'd0,
          dot_a_neg_m0 & dot_b_neg_m0,
          dot_a_cross_m0,
          {ELEM_W{dot_a_elem_m0[0]}} & dot_b_elem_m0
        }
      };

      assign dot_rows_m0[ELEM_ROWS*PAIR_W*elem+:ELEM_ROWS*PAIR_W] = dot_elem_rows_m0;

      // A set bit 4 takes 16 off the unsigned element, 1 modulo 3
      wire [RES_W-1:0] dot_a_raw_res_m0;
      wire [RES_W-1:0] dot_b_raw_res_m0;

      erm_mod3 #(
          .WIDTH(ELEM_W)
      ) u_a_res (
          .mod3_in (dot_a_elem_m0),
          .mod3_out(dot_a_raw_res_m0)
      );

      erm_mod3 #(
          .WIDTH(ELEM_W)
      ) u_b_res (
          .mod3_in (dot_b_elem_m0),
          .mod3_out(dot_b_raw_res_m0)
      );

      wire [RES_W-1:0] dot_a_res_m0 = erm_mod3_sub(dot_a_raw_res_m0, {1'b0, dot_a_neg_m0});
      wire [RES_W-1:0] dot_b_res_m0 = erm_mod3_sub(dot_b_raw_res_m0, {1'b0, dot_b_neg_m0});

      assign dot_prod_res_m0[RES_W*elem+:RES_W] = erm_mod3_mul(dot_a_res_m0, dot_b_res_m0);
    end
  endgenerate

  // Sum of the product residues. Every residue starts at an even bit, where
  // the weights of the tree are 1 and 2 again.
  wire [RES_W-1:0] dot_res_m0;

  erm_mod3 #(
      .WIDTH(ELEMS * RES_W)
  ) u_sum_res (
      .mod3_in (dot_prod_res_m0),
      .mod3_out(dot_res_m0)
  );

  // M0 first compressor levels
  wire [CUT_ROWS*PAIR_W-1:0] dot_cut_m0;

  erm_csa_tree #(
      .WIDTH   (PAIR_W),
      .ROWS_IN (ROWS),
      .ROWS_OUT(CUT_ROWS)
  ) u_tree_m0 (
      .csa_rows_in (dot_rows_m0),
      .csa_rows_out(dot_cut_m0)
  );

  reg [CUT_ROWS*PAIR_W-1:0] dot_cut_m1;
  reg [RES_W-1:0] dot_res_m1;

  always @(posedge clk) begin
    if (dot_en_m0) begin
      dot_cut_m1 <= dot_cut_m0;
      dot_res_m1 <= dot_res_m0;
    end
  end

  // M1 remaining levels
  wire [2*PAIR_W-1:0] dot_pair_m1;

  erm_csa_tree #(
      .WIDTH   (PAIR_W),
      .ROWS_IN (CUT_ROWS),
      .ROWS_OUT(2)
  ) u_tree_m1 (
      .csa_rows_in (dot_cut_m1),
      .csa_rows_out(dot_pair_m1)
  );

  reg [PAIR_W-1:0] dot_s_q;
  reg [PAIR_W-1:0] dot_c_q;
  reg [ RES_W-1:0] dot_res_q;

  always @(posedge clk) begin
    if (dot_en_m1) begin
      dot_s_q   <= dot_pair_m1[PAIR_W-1:0];
      dot_c_q   <= dot_pair_m1[2*PAIR_W-1:PAIR_W];
      dot_res_q <= dot_res_m1;
    end
  end

  // P0 widening. Adding 2^24 - 2^12 as ones in bits 23 to 12 of s meets only
  // bit 12 of the pair, so one full adder with a constant one finishes it.
  wire dot_top_sum_p0 = ~(dot_s_q[BIAS_BIT] ^ dot_c_q[BIAS_BIT]);
  wire dot_top_carry_p0 = dot_s_q[BIAS_BIT] | dot_c_q[BIAS_BIT];

  assign dot_s_p0 = {{(OUT_W - BIAS_BIT - 1) {1'b1}}, dot_top_sum_p0, dot_s_q[BIAS_BIT-1:0]};
  assign dot_c_p0 = {
    {(OUT_W - BIAS_BIT - 2) {1'b0}}, dot_top_carry_p0, 1'b0, dot_c_q[BIAS_BIT-1:0]
  };
  assign dot_res_p0 = dot_res_q;

  // P0 pair residue, checked on the registers. The widening adds 2^24 - 2^12,
  // a multiple of 3, so the outputs have the same residue.
  wire [RES_W-1:0] dot_s_res_p0;
  wire [RES_W-1:0] dot_c_res_p0;

  erm_mod3 #(
      .WIDTH(PAIR_W)
  ) u_s_res (
      .mod3_in (dot_s_q),
      .mod3_out(dot_s_res_p0)
  );

  erm_mod3 #(
      .WIDTH(PAIR_W)
  ) u_c_res (
      .mod3_in (dot_c_q),
      .mod3_out(dot_c_res_p0)
  );

  // The code 3 is never written, so it flags a flipped residue register
  wire [RES_W-1:0] dot_pair_res_p0 = erm_mod3_add(dot_s_res_p0, dot_c_res_p0);
  wire [RES_W-1:0] dot_expect_res_p0 = erm_mod3_add(dot_res_q, OFFSET_RES);

  assign dot_res_err_p0 = (dot_pair_res_p0 != dot_expect_res_p0) | (dot_res_q == 2'd3);

endmodule
