// LP normalize and round in P3. The magnitude is shifted left by its
// leading-zero count, or by less on the denormal grid, or right when the sum
// lies below the grid altogether. Rounding selects the packed exponent and
// fraction or its increment, so a fraction carry moves the exponent for free,
// and the increment is chosen to nearest even or, for stochastic rounding, by
// the carry of the 16 bits below the fraction plus the random value. Special
// values, overflow, output flush and the INT8 result are selected last.
module erm_round_lp (
    input wire clk,

    // Step control
    input wire [9:0] rnd_ctl_p3,

    // Sum and limits, P3
    input wire [50:0] rnd_mag_p3,
    input wire [ 1:0] rnd_mag_res_p3,
    input wire        rnd_sign_p3,
    input wire        rnd_zero_p3,
    input wire [ 5:0] rnd_lz_p3,
    input wire        rnd_normal_p3,
    input wire        rnd_below_p3,
    input wire [ 5:0] rnd_lshift_p3,
    input wire [ 5:0] rnd_rshift_p3,
    input wire [10:0] rnd_exp_base_p3,

    // Row summary, P3
    input wire rnd_sticky_p3,
    input wire rnd_nan_p3,
    input wire rnd_inf_p3,
    input wire rnd_inf_neg_p3,
    input wire rnd_nv_p3,
    input wire rnd_zero_neg_p3,

    // Stochastic rounding, P3
    input wire        rnd_sr_p3,
    input wire [15:0] rnd_rand_p3,

    // Registered result
    output reg  [31:0] rnd_r_out,
    output wire [ 3:0] rnd_rpar_out,
    output reg  [ 3:0] rnd_flags_out,

    // Rounding residue check, P3
    output wire rnd_chk_p3
);

  `include "erm_dpas_defs.vh"
  `include "erm_mod3.vh"

  localparam integer MAG_W = 51;
  localparam integer FRAC_W = 23;
  localparam integer EXP_W = 11;
  localparam integer GUARD = MAG_W - 25;
  localparam [7:0] EXP_MAX = 8'hFF;

  wire rnd_valid_p3 = rnd_ctl_p3[ERM_CTL_VALID];
  wire rnd_int8_p3 = (rnd_ctl_p3[ERM_CTL_FMT_LSB+:4] == ERM_FMT_INT8)
      | (rnd_ctl_p3[ERM_CTL_FMT_LSB+:4] == ERM_FMT_INT4);
  wire rnd_mxint8_p3 = rnd_ctl_p3[ERM_CTL_MX] & (rnd_ctl_p3[ERM_CTL_FMT_LSB+:4] == ERM_FMT_INT8);
  wire rnd_int_p3 = rnd_int8_p3 & ~rnd_mxint8_p3;
  wire rnd_out_flush_p3 = rnd_ctl_p3[ERM_CTL_OUTFLUSH];

  // Normalize. The right shift is registered as one less than its amount, so
  // that both shifters drop the hidden bit position, which the exponent select
  // already accounts for.
  localparam integer NORM_W = MAG_W - 1;

  wire [NORM_W-1:0] rnd_left_p3 = rnd_mag_p3[NORM_W-1:0] << rnd_lshift_p3;
  wire [NORM_W-1:0] rnd_right_p3 = rnd_mag_p3[MAG_W-1:1] >> rnd_rshift_p3;
  wire [NORM_W-1:0] rnd_rlost_mask_p3 = ~({NORM_W{1'b1}} << rnd_rshift_p3);
  wire rnd_rlost_p3 = rnd_mag_p3[0] | |(rnd_mag_p3[MAG_W-1:1] & rnd_rlost_mask_p3);
  wire [NORM_W-1:0] rnd_norm_p3 = rnd_below_p3 ? rnd_right_p3 : rnd_left_p3;

  wire [FRAC_W-1:0] rnd_frac_p3 = rnd_norm_p3[NORM_W-1-:FRAC_W];
  wire rnd_guard_p3 = rnd_norm_p3[GUARD];
  wire rnd_rest_p3 = |rnd_norm_p3[GUARD-1:0] | (rnd_below_p3 & rnd_rlost_p3);

  // Round up decision. Stochastic rounding adds r to the 16 bits below the
  // kept LSB and rounds up on the carry out. An integer result never reads it.
  wire [ERM_SR_W-1:0] rnd_tail_p3 = rnd_norm_p3[GUARD-:ERM_SR_W];
  wire [ERM_SR_W:0] rnd_sr_sum_p3 = {1'b0, rnd_tail_p3} + {1'b0, rnd_rand_p3};
  wire rnd_sr_up_p3 = rnd_sr_sum_p3[ERM_SR_W];
  wire rnd_near_up_p3 = rnd_guard_p3 & (rnd_rest_p3 | rnd_frac_p3[0]);
  wire rnd_up_p3 = rnd_sr_p3 ? rnd_sr_up_p3 : rnd_near_up_p3;

  // Overflow and the denormal result are found from the carry, not from the
  // sum, and the decision only selects the incremented word, to keep both off
  // the incrementer path.
  wire [EXP_W-1:0] rnd_exp_p3 = rnd_exp_base_p3 - {{(EXP_W - 6) {1'b0}}, rnd_lz_p3};
  wire rnd_exp_big_p3 = ~rnd_exp_p3[EXP_W-1] & |rnd_exp_p3[EXP_W-2:8];
  wire rnd_exp_max_p3 = ~rnd_exp_big_p3 & (&rnd_exp_p3[7:0]);
  wire rnd_exp_top_p3 = ~rnd_exp_big_p3 & (rnd_exp_p3[7:0] == 8'hFE);
  wire [7:0] rnd_exp_pre_p3 = rnd_normal_p3 ? rnd_exp_p3[7:0] : 8'd0;
  wire rnd_carry_p3 = rnd_up_p3 & (&rnd_frac_p3);
  wire [30:0] rnd_kept_p3 = {rnd_exp_pre_p3, rnd_frac_p3};
  wire [30:0] rnd_kept_inc_p3 = rnd_kept_p3 + 31'd1;
  wire [30:0] rnd_packed_p3 = rnd_up_p3 ? rnd_kept_inc_p3 : rnd_kept_p3;

  wire rnd_ovf_p3 = rnd_normal_p3 & (rnd_exp_big_p3 | rnd_exp_max_p3
      | (rnd_exp_top_p3 & rnd_carry_p3));
  wire rnd_inexact_p3 = rnd_guard_p3 | rnd_rest_p3 | rnd_sticky_p3;
  wire rnd_denorm_out_p3 = ~rnd_normal_p3 & ~rnd_carry_p3 & (|rnd_frac_p3 | rnd_up_p3);
  wire rnd_flush_p3 = rnd_out_flush_p3 & rnd_denorm_out_p3;

  // Result select
  reg [31:0] rnd_r_p3;
  reg [3:0] rnd_flags_p3;

  always @(*) begin
    rnd_r_p3 = {rnd_sign_p3, rnd_packed_p3};
    rnd_flags_p3 = 4'd0;
    rnd_flags_p3[ERM_FLAG_NX] = rnd_inexact_p3;
    rnd_flags_p3[ERM_FLAG_UF] = ~rnd_normal_p3 & rnd_inexact_p3;
    if (rnd_int_p3) begin
      rnd_r_p3 = rnd_mag_p3[31:0];
      rnd_flags_p3 = 4'd0;
    end else if (rnd_nan_p3) begin
      rnd_r_p3 = ERM_FP32_QNAN;
      rnd_flags_p3 = 4'd0;
      rnd_flags_p3[ERM_FLAG_NV] = rnd_nv_p3;
    end else if (rnd_inf_p3) begin
      rnd_r_p3 = {rnd_inf_neg_p3, EXP_MAX, {FRAC_W{1'b0}}};
      rnd_flags_p3 = 4'd0;
    end else if (rnd_zero_p3) begin
      // A zero sum is never tiny, and only addend sticky bits make it inexact
      rnd_r_p3 = {rnd_zero_neg_p3, 31'd0};
      rnd_flags_p3 = 4'd0;
      rnd_flags_p3[ERM_FLAG_NX] = rnd_sticky_p3;
    end else if (rnd_ovf_p3) begin
      rnd_r_p3 = {rnd_sign_p3, EXP_MAX, {FRAC_W{1'b0}}};
      rnd_flags_p3 = 4'd0;
      rnd_flags_p3[ERM_FLAG_OF] = 1'b1;
      rnd_flags_p3[ERM_FLAG_NX] = 1'b1;
    end else if (rnd_flush_p3) begin
      rnd_r_p3 = {rnd_sign_p3, 31'd0};
      rnd_flags_p3[ERM_FLAG_UF] = 1'b1;
      rnd_flags_p3[ERM_FLAG_NX] = 1'b1;
    end
  end

  // Residue of the result below the sign bit, predicted from the magnitude
  // residue. The magnitude bits that miss the fraction field are masked beside
  // the shifters, the field is scaled by 2^k, and the packed exponent and the
  // increment are added on top.
  localparam integer MID_SHIFT_W = 7;
  localparam integer INT_W = 32;
  localparam [MAG_W-1:0] LEFT_KEEP = {1'b0, {(MAG_W - 1) {1'b1}}};
  localparam [MAG_W-1:0] LEFT_LOW = {{(MAG_W - GUARD - 1) {1'b0}}, {(GUARD + 1) {1'b1}}};
  localparam [MID_SHIFT_W-1:0] RIGHT_BASE = 7'd28;
  localparam [1:0] NAN_RES = 2'd1;

  // Each shift direction and INT8 get their own masked residue tree, so the
  // late below bit only picks one of three results and stays off the worst
  // path.
  wire [MAG_W-1:0] rnd_mid_left_p3 = (LEFT_KEEP >> rnd_lshift_p3) & ~(LEFT_LOW >> rnd_lshift_p3);
  wire [MAG_W-1:0] rnd_mid_right_p3 = {MAG_W{1'b1}}
      << (RIGHT_BASE + {{(MID_SHIFT_W - 6) {1'b0}}, rnd_rshift_p3});
  wire [1:0] rnd_out_left_res_p3;
  wire [1:0] rnd_out_right_res_p3;
  wire [1:0] rnd_out_int_res_p3;

  erm_mod3 #(
      .WIDTH(MAG_W)
  ) u_out_left_res (
      .mod3_in (rnd_mag_p3 & ~rnd_mid_left_p3),
      .mod3_out(rnd_out_left_res_p3)
  );

  erm_mod3 #(
      .WIDTH(MAG_W)
  ) u_out_right_res (
      .mod3_in (rnd_mag_p3 & ~rnd_mid_right_p3),
      .mod3_out(rnd_out_right_res_p3)
  );

  erm_mod3 #(
      .WIDTH(MAG_W - INT_W)
  ) u_out_int_res (
      .mod3_in (rnd_mag_p3[MAG_W-1:INT_W]),
      .mod3_out(rnd_out_int_res_p3)
  );

  wire [1:0] rnd_field_left_res_p3 = erm_mod3_mul(
      erm_mod3_sub(rnd_mag_res_p3, rnd_out_left_res_p3), erm_mod3_pow2(~rnd_lshift_p3[0])
  );
  wire [1:0] rnd_field_right_res_p3 = erm_mod3_mul(
      erm_mod3_sub(rnd_mag_res_p3, rnd_out_right_res_p3), erm_mod3_pow2(rnd_rshift_p3[0])
  );
  wire [1:0] rnd_field_int_res_p3 = erm_mod3_sub(rnd_mag_res_p3, rnd_out_int_res_p3);
  wire [1:0] rnd_field_res_p3 = rnd_int_p3 ? rnd_field_int_res_p3
      : rnd_below_p3 ? rnd_field_right_res_p3 : rnd_field_left_res_p3;

  wire [1:0] rnd_base_res_p3;
  wire [1:0] rnd_lz_res_p3;

  erm_mod3 #(
      .WIDTH(EXP_W)
  ) u_base_res (
      .mod3_in (rnd_exp_base_p3),
      .mod3_out(rnd_base_res_p3)
  );

  erm_mod3 #(
      .WIDTH(6)
  ) u_lz_res (
      .mod3_in (rnd_lz_p3),
      .mod3_out(rnd_lz_res_p3)
  );

  // The exponent field weighs 2^23, which is 2 modulo 3
  wire [1:0] rnd_exp_res_p3 = rnd_normal_p3 ? erm_mod3_sub(rnd_base_res_p3, rnd_lz_res_p3) : 2'd0;
  wire [1:0] rnd_packed_res_p3 = erm_mod3_add(
      erm_mod3_add(rnd_field_res_p3, erm_mod3_mul(rnd_exp_res_p3, 2'd2)), {1'b0, rnd_up_p3}
  );

  reg [1:0] rnd_pred_res_p3;

  always @(*) begin
    if (rnd_int_p3) rnd_pred_res_p3 = rnd_field_res_p3;
    else if (rnd_nan_p3) rnd_pred_res_p3 = NAN_RES;
    else if (rnd_inf_p3 | rnd_zero_p3 | rnd_ovf_p3 | rnd_flush_p3) rnd_pred_res_p3 = 2'd0;
    else rnd_pred_res_p3 = rnd_packed_res_p3;
  end

  // The INT8 result uses bit 31 as well, which weighs 2 modulo 3
  wire [1:0] rnd_r_low_res_p3;

  erm_mod3 #(
      .WIDTH(31)
  ) u_r_res (
      .mod3_in (rnd_r_p3[30:0]),
      .mod3_out(rnd_r_low_res_p3)
  );

  wire [1:0] rnd_r_res_p3 = erm_mod3_add(rnd_r_low_res_p3, {rnd_int_p3 & rnd_r_p3[31], 1'b0});

  assign rnd_chk_p3 = rnd_valid_p3 & (rnd_r_res_p3 != rnd_pred_res_p3);

  // Result byte parity
  wire [3:0] rnd_rpar_p3;

  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < 4; byte_idx = byte_idx + 1) begin : g_rpar
      assign rnd_rpar_p3[byte_idx] = ^rnd_r_p3[8*byte_idx+:8];
    end
  endgenerate

  // Result registers
  reg [3:0] rnd_rpar_q;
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

  assign rnd_rpar_out = rnd_rpar_q ^ {3'd0, rnd_flags_err};

endmodule
