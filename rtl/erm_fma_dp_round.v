// DP rounding and packing in P3. We round to nearest even at bit 112
// (binary64) or bit 141 (binary32) by incrementing the packed exponent and
// fraction together, so a fraction carry moves the exponent. The packed value
// and its increment are both formed ahead of the rounding decision to keep the
// sticky tree off the incrementer path. Residue checks cover the registered
// significand and the result magnitude.
module erm_fma_dp_round (
    input wire clk,

    // Step control
    input wire [8:0] rnd_ctl_p3,

    // Normalized significand, P3
    input wire [164:0] rnd_sig_p3,
    input wire         rnd_lost_p3,
    input wire         rnd_zero_p3,
    input wire [ 12:0] rnd_exp_p3,
    input wire         rnd_sign_p3,
    input wire [  1:0] rnd_res_p3,
    input wire         rnd_par_p3,

    // Row summary, P3
    input wire rnd_nan_p3,
    input wire rnd_nv_p3,
    input wire rnd_inf_p3,
    input wire rnd_inf_neg_p3,
    input wire rnd_zero_neg_p3,

    // Registered result
    output reg  [63:0] rnd_r_out,
    output wire [ 7:0] rnd_rpar_out,
    output reg  [ 3:0] rnd_flags_out,

    // Residue or side parity wrong, P3, not masked
    output wire rnd_err_p3
);

  `include "erm_dpas_defs.vh"
  `include "erm_mod3.vh"

  localparam integer TOP = 164;
  localparam integer LSB_FP64 = TOP - 52;
  localparam integer LSB_FP32 = TOP - 23;
  localparam [12:0] EXP_MAX_FP64 = 13'd2047;
  localparam [12:0] EXP_MAX_FP32 = 13'd255;

  // NaN and infinity residues
  localparam [1:0] RES_QNAN_FP64 = 2'd0;
  localparam [1:0] RES_INF_FP64 = 2'd1;
  localparam [1:0] RES_QNAN_FP32 = 2'd1;
  localparam [1:0] RES_INF_FP32 = 2'd0;

  wire rnd_valid_p3 = rnd_ctl_p3[ERM_CTL_VALID];
  wire rnd_fp32_p3 = (rnd_ctl_p3[ERM_CTL_FMT_LSB+:4] == ERM_FMT_FP32);
  wire rnd_out_flush_p3 = rnd_ctl_p3[ERM_CTL_OUTFLUSH];

  // Rounding bits
  wire rnd_normal_p3 = rnd_sig_p3[TOP];
  wire [51:0] rnd_frac64_p3 = rnd_sig_p3[TOP-1:LSB_FP64];
  wire [22:0] rnd_frac32_p3 = rnd_sig_p3[TOP-1:LSB_FP32];
  wire rnd_lsb_p3 = rnd_fp32_p3 ? rnd_sig_p3[LSB_FP32] : rnd_sig_p3[LSB_FP64];
  wire rnd_guard_p3 = rnd_fp32_p3 ? rnd_sig_p3[LSB_FP32-1] : rnd_sig_p3[LSB_FP64-1];
  wire rnd_rest64_p3 = |rnd_sig_p3[LSB_FP64-2:0];
  wire rnd_rest32_p3 = |rnd_sig_p3[LSB_FP32-2:0];
  wire rnd_rest_p3 = (rnd_fp32_p3 ? rnd_rest32_p3 : rnd_rest64_p3) | rnd_lost_p3;
  wire rnd_frac_ones_p3 = rnd_fp32_p3 ? (&rnd_frac32_p3) : (&rnd_frac64_p3);
  wire rnd_frac_any_p3 = rnd_fp32_p3 ? (|rnd_frac32_p3) : (|rnd_frac64_p3);
  wire rnd_up_p3 = rnd_guard_p3 & (rnd_rest_p3 | rnd_lsb_p3);
  wire rnd_carry_p3 = rnd_up_p3 & rnd_frac_ones_p3;
  wire rnd_inexact_p3 = rnd_guard_p3 | rnd_rest_p3;

  // Tininess after rounding
  wire rnd_reach64_p3 = (&rnd_sig_p3[TOP-1:LSB_FP64-1]) & rnd_sig_p3[LSB_FP64-2];
  wire rnd_reach32_p3 = (&rnd_sig_p3[TOP-1:LSB_FP32-1]) & rnd_sig_p3[LSB_FP32-2];
  wire rnd_reach_p3 = rnd_fp32_p3 ? rnd_reach32_p3 : rnd_reach64_p3;
  wire rnd_tiny_p3 = ~rnd_normal_p3 & ~rnd_reach_p3;

  // Packed value and its increment
  wire [10:0] rnd_exp_pre_p3 = rnd_normal_p3 ? rnd_exp_p3[10:0] : 11'd0;
  wire [62:0] rnd_packed_p3 = rnd_fp32_p3 ? {32'd0, rnd_exp_pre_p3[7:0], rnd_frac32_p3}
      : {rnd_exp_pre_p3[10:0], rnd_frac64_p3};
  wire [62:0] rnd_packed_inc_p3 = rnd_packed_p3 + 63'd1;
  wire [62:0] rnd_rounded_p3 = rnd_up_p3 ? rnd_packed_inc_p3 : rnd_packed_p3;

  // Overflow from the exponent before rounding and the fraction carry
  wire [12:0] rnd_exp_max_p3 = rnd_fp32_p3 ? EXP_MAX_FP32 : EXP_MAX_FP64;
  wire rnd_exp_over_p3 = ~rnd_exp_p3[12] & (rnd_exp_p3 >= rnd_exp_max_p3);
  wire rnd_exp_top_p3 = (rnd_exp_p3 == rnd_exp_max_p3 - 13'd1);
  wire rnd_ovf_p3 = rnd_normal_p3 & (rnd_exp_over_p3 | (rnd_exp_top_p3 & rnd_carry_p3));

  wire rnd_denorm_out_p3 = ~rnd_normal_p3 & ~rnd_carry_p3 & (rnd_frac_any_p3 | rnd_up_p3);
  wire rnd_flush_p3 = rnd_out_flush_p3 & rnd_denorm_out_p3;

  // Result select
  reg [63:0] rnd_r_p3;
  reg [3:0] rnd_flags_p3;
  reg rnd_res_sign_p3;
  reg [62:0] rnd_res_mag_p3;

  always @(*) begin
    rnd_res_sign_p3 = rnd_sign_p3;
    rnd_res_mag_p3 = rnd_rounded_p3;
    rnd_flags_p3 = 4'd0;
    rnd_flags_p3[ERM_FLAG_NX] = rnd_inexact_p3;
    rnd_flags_p3[ERM_FLAG_UF] = rnd_tiny_p3 & rnd_inexact_p3;
    if (rnd_nan_p3) begin
      rnd_res_sign_p3 = 1'b0;
      rnd_res_mag_p3 = rnd_fp32_p3 ? {32'd0, ERM_FP32_QNAN[30:0]} : ERM_FP64_QNAN[62:0];
      rnd_flags_p3 = 4'd0;
      rnd_flags_p3[ERM_FLAG_NV] = rnd_nv_p3;
    end else if (rnd_inf_p3 | rnd_ovf_p3) begin
      rnd_res_sign_p3 = rnd_inf_p3 ? rnd_inf_neg_p3 : rnd_sign_p3;
      rnd_res_mag_p3 = rnd_fp32_p3 ? {32'd0, 8'hFF, 23'd0} : {11'h7FF, 52'd0};
      rnd_flags_p3 = 4'd0;
      rnd_flags_p3[ERM_FLAG_OF] = ~rnd_inf_p3;
      rnd_flags_p3[ERM_FLAG_NX] = ~rnd_inf_p3;
    end else if (rnd_zero_p3) begin
      // An exact zero sum, the jammed sticky bit never cancels
      rnd_res_sign_p3 = rnd_zero_neg_p3;
      rnd_res_mag_p3 = 63'd0;
      rnd_flags_p3 = 4'd0;
    end else if (rnd_flush_p3) begin
      rnd_res_mag_p3 = 63'd0;
      rnd_flags_p3[ERM_FLAG_UF] = 1'b1;
      rnd_flags_p3[ERM_FLAG_NX] = 1'b1;
    end
    rnd_r_p3 = rnd_fp32_p3 ? {32'd0, rnd_res_sign_p3, rnd_res_mag_p3[30:0]}
        : {rnd_res_sign_p3, rnd_res_mag_p3};
  end

  // Significand residue in three pieces split at the two rounding positions,
  // which weigh 2^112 = 1 and 2^141 = 2 modulo 3. The middle piece weighs
  // 2^29 = 2 inside the binary64 significand.
  wire [1:0] rnd_low_res_p3;
  wire [1:0] rnd_mid_res_p3;
  wire [1:0] rnd_high_res_p3;

  erm_mod3 #(
      .WIDTH(LSB_FP64)
  ) u_low_mod3 (
      .mod3_in (rnd_sig_p3[LSB_FP64-1:0]),
      .mod3_out(rnd_low_res_p3)
  );

  erm_mod3 #(
      .WIDTH(LSB_FP32 - LSB_FP64)
  ) u_mid_mod3 (
      .mod3_in (rnd_sig_p3[LSB_FP32-1:LSB_FP64]),
      .mod3_out(rnd_mid_res_p3)
  );

  erm_mod3 #(
      .WIDTH(TOP + 1 - LSB_FP32)
  ) u_high_mod3 (
      .mod3_in (rnd_sig_p3[TOP:LSB_FP32]),
      .mod3_out(rnd_high_res_p3)
  );

  wire [1:0] rnd_sig_res_p3 = erm_mod3_add(
      erm_mod3_add(rnd_low_res_p3, rnd_mid_res_p3), erm_mod3_mul(rnd_high_res_p3, 2'd2)
  );

  // Predicted magnitude. Once the register matches its carried residue, the
  // kept significand's residue is that of the pieces above the rounding
  // position, which avoids waiting for the wide low piece. The packed word
  // adds the exponent field and removes the hidden bit at the hidden bit's
  // weight, which is 1 modulo 3 for binary64 and 2 for binary32.
  wire [1:0] rnd_weight_p3 = rnd_fp32_p3 ? 2'd2 : 2'd1;
  wire [1:0] rnd_kept_res_p3 = rnd_fp32_p3 ? rnd_high_res_p3 : erm_mod3_add(
      rnd_mid_res_p3, erm_mod3_mul(rnd_high_res_p3, 2'd2)
  );
  wire [1:0] rnd_exp_res_p3;

  erm_mod3 #(
      .WIDTH(11)
  ) u_exp_mod3 (
      .mod3_in (rnd_fp32_p3 ? {3'd0, rnd_exp_pre_p3[7:0]} : rnd_exp_pre_p3),
      .mod3_out(rnd_exp_res_p3)
  );

  wire [1:0] rnd_field_res_p3 = erm_mod3_mul(
      erm_mod3_sub(rnd_exp_res_p3, {1'b0, rnd_normal_p3}), rnd_weight_p3
  );
  wire [1:0] rnd_rounded_res_p3 = erm_mod3_add(
      erm_mod3_add(rnd_kept_res_p3, rnd_field_res_p3), {1'b0, rnd_up_p3}
  );

  reg [1:0] rnd_pred_res_p3;

  always @(*) begin
    if (rnd_nan_p3) rnd_pred_res_p3 = rnd_fp32_p3 ? RES_QNAN_FP32 : RES_QNAN_FP64;
    else if (rnd_inf_p3 | rnd_ovf_p3) rnd_pred_res_p3 = rnd_fp32_p3 ? RES_INF_FP32 : RES_INF_FP64;
    else if (rnd_zero_p3 | rnd_flush_p3) rnd_pred_res_p3 = 2'd0;
    else rnd_pred_res_p3 = rnd_rounded_res_p3;
  end

  // Magnitude residue. The upper half of the word is zero for binary32, so
  // the tree takes the whole word and stays off the format select.
  wire [1:0] rnd_mag_res_p3;

  erm_mod3 #(
      .WIDTH(63)
  ) u_mag_mod3 (
      .mod3_in (rnd_res_mag_p3),
      .mod3_out(rnd_mag_res_p3)
  );

  wire rnd_par_err_p3 = rnd_par_p3 ^ (^{rnd_lost_p3, rnd_zero_p3, rnd_exp_p3});

  assign rnd_err_p3 = (rnd_sig_res_p3 != rnd_res_p3) | (rnd_mag_res_p3 != rnd_pred_res_p3)
      | rnd_par_err_p3;

  // Result byte parity
  wire [7:0] rnd_rpar_p3;

  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < 8; byte_idx = byte_idx + 1) begin : g_rpar
      assign rnd_rpar_p3[byte_idx] = ^rnd_r_p3[8*byte_idx+:8];
    end
  endgenerate

  // Result registers
  reg [7:0] rnd_rpar_q;
  reg rnd_fpar_q;

  always @(posedge clk) begin
    if (rnd_valid_p3) begin
      rnd_r_out <= rnd_r_p3;
      rnd_rpar_q <= rnd_rpar_p3;
      rnd_flags_out <= rnd_flags_p3;
      rnd_fpar_q <= ^rnd_flags_p3;
    end
  end

  // No step of the cell follows the flags register, so a flip in it spoils
  // byte parity 0 of the result instead. The next stage or the drain then
  // reports a partial parity error for the row.
  wire rnd_flags_err = ^{rnd_flags_out, rnd_fpar_q};

  assign rnd_rpar_out = rnd_rpar_q ^ {7'd0, rnd_flags_err};

endmodule
