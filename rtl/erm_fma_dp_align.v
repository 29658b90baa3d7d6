// DP alignment in P0. The partial is shifted right from the top of a 164-bit
// frame by its distance to the product, which sits at frame bit 3, and the bits
// shifted out are ORed into frame bit 0. A partial far above the product is
// clamped to the top, and the frame then takes its exponent. The special cases
// are resolved here, and the addend residue and side parity are checked in P1.
module erm_fma_dp_align (
    input wire clk,

    // Step control
    input wire [8:0] aln_ctl_p0,

    // Partial, P0
    input wire [63:0] aln_c_p0,

    // Product and side data, P0
    input wire [105:0] aln_mul_s_p0,
    input wire [105:0] aln_mul_c_p0,
    input wire         aln_mul_wrap_p0,
    input wire         aln_prod_sign_p0,
    input wire [ 12:0] aln_prod_shift_p0,
    input wire [ 12:0] aln_prod_ref_p0,
    input wire         aln_prod_zero_p0,
    input wire         aln_prod_inf_p0,
    input wire         aln_prod_nan_p0,
    input wire         aln_prod_snan_p0,
    input wire         aln_prod_inv_p0,
    input wire [  1:0] aln_mul_res_p0,

    // Registered product and addend
    output reg [105:0] aln_mul_s_p1,
    output reg [105:0] aln_mul_c_p1,
    output reg         aln_mul_wrap_p1,
    output reg [163:0] aln_addend_p1,
    output reg         aln_sub_p1,
    output reg         aln_sign_p1,
    output reg [ 12:0] aln_exp_base_p1,
    output reg [ 12:0] aln_limit_p1,
    output reg [  1:0] aln_mul_res_p1,
    output reg [  1:0] aln_res_p1,

    // Row summary
    output reg aln_nan_p1,
    output reg aln_nv_p1,
    output reg aln_inf_p1,
    output reg aln_inf_neg_p1,
    output reg aln_zero_neg_p1,

    // Addend residue or side parity wrong, P1, not masked
    output wire aln_err_p1
);

  `include "erm_dpas_defs.vh"
  `include "erm_mod3.vh"

  localparam integer FRAME_W = 164;
  localparam integer SIG_W = 53;
  localparam integer WIDE_W = FRAME_W + SIG_W;
  localparam integer SHIFT_W = 8;

  // Frame bit 0 sits 111 below the partial's own LSB when clamped. Bit 164 is
  // the normalized position, so the biased exponent of a result is
  // ref + 164 + bias - shift, and the shift stays normal up to ref + 164 - emin.
  localparam [12:0] CLAMP_REF = 13'd111;
  localparam [12:0] BASE_FP64 = 13'd1187;
  localparam [12:0] BASE_FP32 = 13'd291;
  localparam [12:0] LIMIT_FP64 = 13'd1186;
  localparam [12:0] LIMIT_FP32 = 13'd290;

  wire aln_valid_p0 = aln_ctl_p0[ERM_CTL_VALID];
  wire aln_fp32_p0 = (aln_ctl_p0[ERM_CTL_FMT_LSB+:4] == ERM_FMT_FP32);

  // Partial unpack
  wire aln_c_sign_p0;
  wire [12:0] aln_c_exp_p0;
  wire [52:0] aln_c_sig_p0;
  wire aln_c_zero_p0;
  wire aln_c_inf_p0;
  wire aln_c_nan_p0;
  wire aln_c_snan_p0;

  erm_fma_dp_unpack u_unpack_c (
      .unp_fp32    (aln_fp32_p0),
      .unp_in_flush(aln_ctl_p0[ERM_CTL_INFLUSH]),
      .unp_x       (aln_c_p0),
      .unp_sign    (aln_c_sign_p0),
      .unp_exp     (aln_c_exp_p0),
      .unp_sig     (aln_c_sig_p0),
      .unp_zero    (aln_c_zero_p0),
      .unp_inf     (aln_c_inf_p0),
      .unp_nan     (aln_c_nan_p0),
      .unp_snan    (aln_c_snan_p0)
  );

  // Shift distance from frame top
  wire [12:0] aln_dist_p0 = aln_prod_shift_p0 - aln_c_exp_p0;
  wire aln_dist_neg_p0 = aln_dist_p0[12];
  wire aln_dist_big_p0 = ~aln_dist_neg_p0 & |aln_dist_p0[11:SHIFT_W];

  // A zero product leaves the partial at the top, and a zero partial never
  // clamps. When clamped, the product keeps frame bit 3 and is overstated, but
  // it stays below the two guard bits under the partial and only acts as
  // sticky.
  wire aln_clamp_p0 = aln_prod_zero_p0 | (aln_dist_neg_p0 & ~aln_c_zero_p0);
  wire [SHIFT_W-1:0] aln_shift_p0 = (aln_clamp_p0 | aln_dist_neg_p0) ? {SHIFT_W{1'b0}}
      : aln_dist_big_p0 ? {SHIFT_W{1'b1}} : aln_dist_p0[SHIFT_W-1:0];

  // Alignment with sticky. From a distance of FRAME_W on the whole partial is
  // sticky, which also covers the saturated shift.
  wire [WIDE_W-1:0] aln_wide_p0 = {aln_c_sig_p0, {FRAME_W{1'b0}}} >> aln_shift_p0;
  wire aln_gone_p0 = ~aln_clamp_p0 & ~aln_dist_neg_p0 & (aln_dist_p0 >= FRAME_W[12:0]);
  wire aln_sticky_p0 = |aln_wide_p0[SIG_W-1:0] | (aln_gone_p0 & ~aln_c_zero_p0);
  wire [FRAME_W-1:0] aln_addend_p0 = {
    aln_wide_p0[WIDE_W-1:SIG_W+1], aln_wide_p0[SIG_W] | aln_sticky_p0
  };

  // Frame exponent
  wire [12:0] aln_ref_p0 = aln_clamp_p0 ? (aln_c_exp_p0 - CLAMP_REF) : aln_prod_ref_p0;
  wire [12:0] aln_exp_base_p0 = aln_ref_p0 + (aln_fp32_p0 ? BASE_FP32 : BASE_FP64);
  wire [12:0] aln_limit_p0 = aln_ref_p0 + (aln_fp32_p0 ? LIMIT_FP32 : LIMIT_FP64);

  // Special cases. An infinity times a zero is invalid even beside a quiet
  // NaN, and infinities of both signs raise nothing when a NaN is present.
  wire aln_any_nan_p0 = aln_prod_nan_p0 | aln_c_nan_p0;
  wire aln_prod_inf_only_p0 = aln_prod_inf_p0 & ~aln_prod_nan_p0 & ~aln_prod_inv_p0;
  wire aln_inf_clash_p0 = aln_prod_inf_only_p0 & aln_c_inf_p0 & (aln_prod_sign_p0 ^ aln_c_sign_p0);
  wire aln_nan_p0 = aln_any_nan_p0 | aln_prod_inv_p0 | aln_inf_clash_p0;
  wire aln_nv_p0 = aln_prod_snan_p0 | aln_c_snan_p0 | aln_prod_inv_p0
      | (aln_inf_clash_p0 & ~aln_any_nan_p0);
  wire aln_inf_p0 = ~aln_nan_p0 & (aln_prod_inf_only_p0 | aln_c_inf_p0);
  wire aln_inf_neg_p0 = aln_prod_inf_only_p0 ? aln_prod_sign_p0 : aln_c_sign_p0;

  // Only a sum of two negative zeros is negative zero
  wire aln_zero_neg_p0 = aln_prod_zero_p0 & aln_c_zero_p0 & aln_prod_sign_p0 & aln_c_sign_p0;

  // Addend residue. The frame holds floor(sig * 2^(111 - shift)), so its
  // residue is (sig - lost) * 2^(shift - 111), and 2^k is its own inverse
  // modulo 3. The residues of all low parts of the significand are formed while
  // the distance is computed, and the edge of the shift mask picks one. The
  // sticky adds one when it lands on a zero LSB.
  //
  // The prediction reads the significand straight from the partial fields,
  // because the unpacked one waits for the zero test of the whole fraction.
  // The two differ only for a partial read as zero, whose residue is forced to
  // zero at the end.
  wire [SIG_W-1:0] aln_c_field_p0 = aln_fp32_p0 ? {|aln_c_p0[30:23], aln_c_p0[22:0], 29'd0}
      : {|aln_c_p0[62:52], aln_c_p0[51:0]};
  wire [2*(SIG_W+1)-1:0] aln_c_pre_p0;

  erm_mod3_prefix_dp #(
      .WIDTH(SIG_W)
  ) u_c_prefix (
      .pre_in (aln_c_field_p0),
      .pre_out(aln_c_pre_p0)
  );

  wire [FRAME_W-1:0] aln_below_p0 = ~({FRAME_W{1'b1}} << aln_shift_p0);
  wire [SIG_W-1:0] aln_loss_mask_p0 = aln_below_p0[FRAME_W-1:FRAME_W-SIG_W];
  wire [FRAME_W-SIG_W-1:0] aln_below_unused;
  assign aln_below_unused = aln_below_p0[FRAME_W-SIG_W-1:0];
  wire [SIG_W:0] aln_edge_p0 = {aln_loss_mask_p0, 1'b1} & ~{1'b0, aln_loss_mask_p0};
  wire aln_lost_any_p0 = |(aln_c_field_p0 & aln_loss_mask_p0);
  wire aln_lsb_p0 = |(aln_c_field_p0 & aln_edge_p0[SIG_W-1:0]);

  reg [1:0] aln_lost_res_p0;
  integer part;

  always @(*) begin
    aln_lost_res_p0 = 2'd0;
    for (part = 0; part <= SIG_W; part = part + 1) begin
      aln_lost_res_p0 = aln_lost_res_p0 | ({2{aln_edge_p0[part]}} & aln_c_pre_p0[2*part+:2]);
    end
  end

  wire [1:0] aln_c_res_p0 = aln_c_pre_p0[2*SIG_W+:2];
  wire [1:0] aln_kept_res_p0 = erm_mod3_mul(
      erm_mod3_sub(aln_c_res_p0, aln_lost_res_p0), erm_mod3_pow2(~aln_shift_p0[0])
  );
  wire [1:0] aln_res_p0 = aln_c_zero_p0 ? 2'd0 : erm_mod3_add(
      aln_kept_res_p0, {1'b0, aln_lost_any_p0 & ~aln_lsb_p0}
  );

  // Side register parity
  wire aln_sub_p0 = aln_prod_sign_p0 ^ aln_c_sign_p0;
  wire aln_par_p0 = ^{
    aln_sub_p0,
    aln_prod_sign_p0,
    aln_exp_base_p0,
    aln_limit_p0,
    aln_nan_p0,
    aln_nv_p0,
    aln_inf_p0,
    aln_inf_neg_p0,
    aln_zero_neg_p0
  };
  reg aln_par_p1;

  always @(posedge clk) begin
    if (aln_valid_p0) begin
      aln_mul_s_p1 <= aln_mul_s_p0;
      aln_mul_c_p1 <= aln_mul_c_p0;
      aln_mul_wrap_p1 <= aln_mul_wrap_p0;
      aln_addend_p1 <= aln_addend_p0;
      aln_mul_res_p1 <= aln_mul_res_p0;
      aln_res_p1 <= aln_res_p0;
      aln_par_p1 <= aln_par_p0;
      aln_sub_p1 <= aln_sub_p0;
      aln_sign_p1 <= aln_prod_sign_p0;
      aln_exp_base_p1 <= aln_exp_base_p0;
      aln_limit_p1 <= aln_limit_p0;
      aln_nan_p1 <= aln_nan_p0;
      aln_nv_p1 <= aln_nv_p0;
      aln_inf_p1 <= aln_inf_p0;
      aln_inf_neg_p1 <= aln_inf_neg_p0;
      aln_zero_neg_p1 <= aln_zero_neg_p0;
    end
  end

  // P1 checks
  wire [1:0] aln_addend_res_p1;

  erm_mod3 #(
      .WIDTH(FRAME_W)
  ) u_addend_mod3 (
      .mod3_in (aln_addend_p1),
      .mod3_out(aln_addend_res_p1)
  );

  wire aln_par_err_p1 = aln_par_p1 ^ (^{
    aln_sub_p1,
    aln_sign_p1,
    aln_exp_base_p1,
    aln_limit_p1,
    aln_nan_p1,
    aln_nv_p1,
    aln_inf_p1,
    aln_inf_neg_p1,
    aln_zero_neg_p1
  });

  assign aln_err_p1 = (aln_addend_res_p1 != aln_res_p1) | aln_par_err_p1;

endmodule
