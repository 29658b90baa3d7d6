// DP adder in P1. The carry-save product meets the aligned addend in one 3:2
// row, and a carry-select adder of four 42-bit blocks forms the frame sum for
// carry in 0 and 1 together. For a subtraction the addend enters inverted, and
// the magnitude is the complement of the carry-in-0 sum when that is negative
// and the carry-in-1 sum otherwise, so we never need a second pass to negate.
// P2 checks the magnitude residue predicted from the operand residues.
module erm_fma_dp_add (
    input wire clk,

    // Step control
    input wire [8:0] add_ctl_p1,

    // Product and aligned addend, P1
    input wire [105:0] add_mul_s_p1,
    input wire [105:0] add_mul_c_p1,
    input wire         add_mul_wrap_p1,
    input wire [163:0] add_addend_p1,
    input wire         add_sub_p1,
    input wire         add_sign_p1,
    input wire [  1:0] add_mul_res_p1,
    input wire [  1:0] add_aln_res_p1,

    // Registered magnitude and sign
    output reg [164:0] add_mag_p2,
    output reg         add_sign_p2,
    output reg [  1:0] add_res_p2,

    // Sum residue or sign copy wrong, P2, not masked
    output wire add_err_p2
);

  `include "erm_dpas_defs.vh"
  `include "erm_mod3.vh"

  localparam integer SUM_W = 168;
  localparam integer BLOCK_W = 42;
  localparam integer BLOCKS = SUM_W / BLOCK_W;
  localparam integer PROD_W = 106;
  localparam integer PROD_LSB = 3;
  localparam integer MAG_W = 165;

  wire add_valid_p1 = add_ctl_p1[ERM_CTL_VALID];

  // Rows in the frame. The pair overshoots the product by 2^106 when its own
  // sum carried out, so the sum row is extended with that carry to take the
  // overshoot back modulo 2^SUM_W.
  wire [SUM_W-1:0] add_row_s_p1 = {
    {(SUM_W - PROD_W - PROD_LSB) {add_mul_wrap_p1}}, add_mul_s_p1, {PROD_LSB{1'b0}}
  };
  wire [SUM_W-1:0] add_row_c_p1 = {
    {(SUM_W - PROD_W - PROD_LSB) {1'b0}}, add_mul_c_p1, {PROD_LSB{1'b0}}
  };
  wire [SUM_W-1:0] add_row_a_p1 = {{(SUM_W - 164) {1'b0}}, add_addend_p1} ^ {SUM_W{add_sub_p1}};

  // 3:2 row
  wire [SUM_W-1:0] add_u_p1;
  wire [SUM_W-1:0] add_v_p1;

  erm_csa_32 #(
      .WIDTH(SUM_W)
  ) u_csa (
      .csa_a    (add_row_s_p1),
      .csa_b    (add_row_c_p1),
      .csa_c    (add_row_a_p1),
      .csa_sum  (add_u_p1),
      .csa_carry(add_v_p1)
  );

  // Block sums
  wire [ SUM_W-1:0] add_sum0_p1;
  wire [ SUM_W-1:0] add_sum1_p1;
  wire [BLOCKS-1:0] add_cout0_p1;
  wire [BLOCKS-1:0] add_cout1_p1;

  genvar block;
  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
      wire [BLOCK_W:0] add_block0;
      wire [BLOCK_W:0] add_block1;

      assign add_block0 = {1'b0, add_u_p1[block*BLOCK_W+:BLOCK_W]}
          + {1'b0, add_v_p1[block*BLOCK_W+:BLOCK_W]};
      assign add_block1 = {1'b0, add_u_p1[block*BLOCK_W+:BLOCK_W]}
          + {1'b0, add_v_p1[block*BLOCK_W+:BLOCK_W]} + {{BLOCK_W{1'b0}}, 1'b1};

      assign add_sum0_p1[block*BLOCK_W+:BLOCK_W] = add_block0[BLOCK_W-1:0];
      assign add_sum1_p1[block*BLOCK_W+:BLOCK_W] = add_block1[BLOCK_W-1:0];
      assign add_cout0_p1[block] = add_block0[BLOCK_W];
      assign add_cout1_p1[block] = add_block1[BLOCK_W];
    end
  endgenerate

  // Block carries
  reg [BLOCKS-1:0] add_cin0_p1;
  reg [BLOCKS-1:0] add_cin1_p1;
  integer index;

  always @(*) begin
    add_cin0_p1[0] = 1'b0;
    add_cin1_p1[0] = 1'b1;
    for (index = 1; index < BLOCKS; index = index + 1) begin
      add_cin0_p1[index] = add_cin0_p1[index-1] ? add_cout1_p1[index-1] : add_cout0_p1[index-1];
      add_cin1_p1[index] = add_cin1_p1[index-1] ? add_cout1_p1[index-1] : add_cout0_p1[index-1];
    end
  end

  wire [SUM_W-1:0] add_total0_p1;
  wire [SUM_W-1:0] add_total1_p1;

  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_select
      assign add_total0_p1[block*BLOCK_W+:BLOCK_W] = add_cin0_p1[block]
          ? add_sum1_p1[block*BLOCK_W+:BLOCK_W] : add_sum0_p1[block*BLOCK_W+:BLOCK_W];
      assign add_total1_p1[block*BLOCK_W+:BLOCK_W] = add_cin1_p1[block]
          ? add_sum1_p1[block*BLOCK_W+:BLOCK_W] : add_sum0_p1[block*BLOCK_W+:BLOCK_W];
    end
  endgenerate

  // Magnitude and sign
  wire add_neg_p1 = add_sub_p1 & add_total0_p1[SUM_W-1];
  wire [SUM_W-1:0] add_mag_full_p1 = ~add_sub_p1 ? add_total0_p1
      : add_neg_p1 ? ~add_total0_p1 : add_total1_p1;

  // Magnitude residue. The frame holds 8P + A, 8P - A or A - 8P exactly,
  // and 8 is 2 modulo 3. The choice between the last two follows the sign
  // of the sum, as the magnitude mux does.
  wire [1:0] add_prod_res_p1 = erm_mod3_add(add_mul_res_p1, add_mul_res_p1);
  wire [1:0] add_sum_res_p1 = erm_mod3_add(add_prod_res_p1, add_aln_res_p1);
  wire [1:0] add_diff_res_p1 = erm_mod3_sub(add_prod_res_p1, add_aln_res_p1);
  wire [1:0] add_rdiff_res_p1 = erm_mod3_sub(add_aln_res_p1, add_prod_res_p1);
  wire [1:0] add_res_p1 = ~add_sub_p1 ? add_sum_res_p1
      : add_neg_p1 ? add_rdiff_res_p1 : add_diff_res_p1;

  // The top bits are the sign positions of the frame. They are zero in a
  // correct sum and are registered only for the checks, because a wrong wrap
  // can move the low bits by a multiple of 3 (2^165 - 2^109). The sign is
  // kept a second time inverted, so that synthesis does not merge the two
  // flops.
  reg [SUM_W-MAG_W-1:0] add_mag_top_p2;
  reg add_sign_inv_p2;

  always @(posedge clk) begin
    if (add_valid_p1) begin
      add_mag_p2      <= add_mag_full_p1[MAG_W-1:0];
      add_mag_top_p2  <= add_mag_full_p1[SUM_W-1:MAG_W];
      add_sign_p2     <= add_sign_p1 ^ add_neg_p1;
      add_sign_inv_p2 <= ~(add_sign_p1 ^ add_neg_p1);
      add_res_p2      <= add_res_p1;
    end
  end

  // P2 check
  wire [1:0] add_mag_res_p2;

  erm_mod3 #(
      .WIDTH(SUM_W)
  ) u_mag_mod3 (
      .mod3_in ({add_mag_top_p2, add_mag_p2}),
      .mod3_out(add_mag_res_p2)
  );

  // A flip that clears a pair bit above a small product makes an addition
  // negative, and the sum then wraps by 2^168 (1 modulo 3), which cancels the
  // flip for an even frame position. Nonzero top bits catch it here rather
  // than in P3.
  assign add_err_p2 = (add_mag_res_p2 != add_res_p2) | (|add_mag_top_p2)
      | (add_sign_p2 == add_sign_inv_p2);

endmodule
