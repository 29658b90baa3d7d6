// LP adder for step P2. The five window terms go through a carry-save tree
// with their +1 carries injected into free carry bits, and two carry-propagate
// adders give S and S - 1 side by side, so the magnitude is a select rather
// than a second add. The leading-zero count of the magnitude and the exponent
// limits of the denormal grid are registered for P3.
module erm_add_lp (
    input wire clk,

    // Step controls
    input wire [9:0] add_ctl_p2,
    input wire [9:0] add_ctl_p3,

    // Terms and row summary, P2
    input wire [259:0] add_term_p2,
    input wire [  4:0] add_inc_p2,
    input wire [  9:0] add_term_res_p2,
    input wire         add_sticky_p2,
    input wire [  9:0] add_top_p2,
    input wire         add_nan_p2,
    input wire         add_inf_p2,
    input wire         add_inf_neg_p2,
    input wire         add_nv_p2,
    input wire         add_zero_neg_p2,

    // Registered sum
    output reg [50:0] add_mag_p3,
    output reg        add_sign_p3,
    output reg        add_zero_p3,
    output reg [ 5:0] add_lz_p3,

    // Normalization for P3
    output reg        add_normal_p3,
    output reg        add_below_p3,
    output reg [ 5:0] add_lshift_p3,
    output reg [ 5:0] add_rshift_p3,
    output reg [10:0] add_exp_base_p3,

    // Row summary, passed on
    output reg add_sticky_p3,
    output reg add_nan_p3,
    output reg add_inf_p3,
    output reg add_inf_neg_p3,
    output reg add_nv_p3,
    output reg add_zero_neg_p3,

    // Predicted residue and P3 check
    output wire [1:0] add_mag_res_p3,
    output wire       add_chk_p3
);

  `include "erm_dpas_defs.vh"
  `include "erm_mod3.vh"

  localparam integer SUM_W = ERM_LP_SUM_W;
  localparam integer MAG_W = SUM_W - 1;
  localparam integer LZ_W = 6;
  localparam integer EXP_W = 11;

  // With E carried as T + 512, a magnitude normalized to bit MAG_W-1 has the
  // biased FP32 exponent E - 383 - lz, so L = E - 384 is the largest shift
  // that stays normal. Every exponent below is signed in 11 bits, which holds
  // the scaled range.
  localparam [EXP_W-1:0] LIM_OFS = 11'd384;
  localparam [EXP_W-1:0] RSHIFT_OFS = 11'd383;
  localparam [EXP_W-1:0] RSHIFT_MAX = 11'd63;

  wire add_valid_p2 = add_ctl_p2[ERM_CTL_VALID];
  wire [3:0] add_fmt_p2 = add_ctl_p2[ERM_CTL_FMT_LSB+:4];
  wire add_int_p2 = ((add_fmt_p2 == ERM_FMT_INT8) & ~add_ctl_p2[ERM_CTL_MX])
      | (add_fmt_p2 == ERM_FMT_INT4);

  wire [SUM_W-1:0] add_t0_p2 = add_term_p2[0*SUM_W+:SUM_W];
  wire [SUM_W-1:0] add_t1_p2 = add_term_p2[1*SUM_W+:SUM_W];
  wire [SUM_W-1:0] add_t2_p2 = add_term_p2[2*SUM_W+:SUM_W];
  wire [SUM_W-1:0] add_t3_p2 = add_term_p2[3*SUM_W+:SUM_W];
  wire [SUM_W-1:0] add_t4_p2 = add_term_p2[4*SUM_W+:SUM_W];

  // 3:2 carry row with carry in
  function automatic [SUM_W-1:0] carry_row;
    input [SUM_W-2:0] x;
    input [SUM_W-2:0] y;
    input [SUM_W-2:0] z;
    input cin;
    begin
      carry_row = {(x & y) | (x & z) | (y & z), cin};
    end
  endfunction

  // Carry-save tree
  wire [SUM_W-1:0] add_s1_p2 = add_t0_p2 ^ add_t1_p2 ^ add_t2_p2;
  wire [SUM_W-1:0] add_c1_p2 = carry_row(
      add_t0_p2[SUM_W-2:0], add_t1_p2[SUM_W-2:0], add_t2_p2[SUM_W-2:0], add_inc_p2[0]
  );

  wire [SUM_W-1:0] add_u1_p2 = {{(SUM_W - 1) {1'b0}}, add_inc_p2[1]};
  wire [SUM_W-1:0] add_s2_p2 = add_t3_p2 ^ add_t4_p2 ^ add_u1_p2;
  wire [SUM_W-1:0] add_c2_p2 = carry_row(
      add_t3_p2[SUM_W-2:0], add_t4_p2[SUM_W-2:0], add_u1_p2[SUM_W-2:0], add_inc_p2[2]
  );

  wire [SUM_W-1:0] add_s3_p2 = add_s1_p2 ^ add_c1_p2 ^ add_s2_p2;
  wire [SUM_W-1:0] add_c3_p2 = carry_row(
      add_s1_p2[SUM_W-2:0], add_c1_p2[SUM_W-2:0], add_s2_p2[SUM_W-2:0], add_inc_p2[3]
  );

  wire [SUM_W-1:0] add_s4_p2 = add_s3_p2 ^ add_c3_p2 ^ add_c2_p2;
  wire [SUM_W-1:0] add_c4_p2 = carry_row(
      add_s3_p2[SUM_W-2:0], add_c3_p2[SUM_W-2:0], add_c2_p2[SUM_W-2:0], add_inc_p2[4]
  );

  // One more row of all ones gives S - 1 for the negative case, whose
  // magnitude fits below the sign bit
  wire [MAG_W-1:0] add_s5_p2 = ~(add_s4_p2[MAG_W-1:0] ^ add_c4_p2[MAG_W-1:0]);
  wire [MAG_W-1:0] add_c5_p2 = {add_s4_p2[MAG_W-2:0] | add_c4_p2[MAG_W-2:0], 1'b0};

  // Carry-propagate adds
  wire [SUM_W-1:0] add_sum_p2 = add_s4_p2 + add_c4_p2;
  wire [MAG_W-1:0] add_sum_m1_p2 = add_s5_p2 + add_c5_p2;

  wire add_neg_p2 = add_sum_p2[SUM_W-1];
  wire [MAG_W-1:0] add_mag_p2 = (add_neg_p2 & ~add_int_p2) ? ~add_sum_m1_p2 : add_sum_p2[MAG_W-1:0];

  // Leading zeros of the magnitude
  wire [LZ_W-1:0] add_lz_p2;
  wire add_zero_p2;

  erm_lzc #(
      .WIDTH(MAG_W),
      .CNT_W(LZ_W)
  ) u_lzc (
      .lzc_in   (add_mag_p2),
      .lzc_count(add_lz_p2),
      .lzc_zero (add_zero_p2)
  );

  // Exponent limits, from E alone
  wire [EXP_W-1:0] add_lim_p2 = {1'b0, add_top_p2} - LIM_OFS;
  wire add_lim_neg_p2 = add_lim_p2[EXP_W-1];
  wire add_lim_big_p2 = ~add_lim_neg_p2 & |add_lim_p2[EXP_W-2:LZ_W];

  // Right shift below the grid, less one, for L < 0
  wire [EXP_W-1:0] add_rshift_full_p2 = RSHIFT_OFS - {1'b0, add_top_p2};
  wire [LZ_W-1:0] add_rshift_sat_p2 = (add_rshift_full_p2 > RSHIFT_MAX) ? {LZ_W{1'b1}}
      : add_rshift_full_p2[LZ_W-1:0];

  // The sum is normal when the leading-zero shift keeps the exponent at 1 or
  // above, that is when a magnitude bit at or above MAG_W-1-L is set. The mask
  // comes from E alone, so the test runs beside the leading-zero count rather
  // than after it. Otherwise the shift stops at the denormal grid.
  wire [MAG_W-1:0] add_norm_mask_p2 = add_lim_neg_p2 ? {MAG_W{1'b0}}
      : add_lim_big_p2 ? {MAG_W{1'b1}}
      : ~({1'b0, {(MAG_W - 1) {1'b1}}} >> add_lim_p2[LZ_W-1:0]);
  wire add_normal_p2 = |(add_mag_p2 & add_norm_mask_p2);
  wire [LZ_W-1:0] add_lshift_p2 = add_normal_p2 ? add_lz_p2 : add_lim_p2[LZ_W-1:0];

  // Residue of the signed sum. Read as a signed 52-bit value, a term loses
  // 2^52 for its sign bit, which is 1 modulo 3, and its +1 carry adds one.
  wire [9:0] add_term_sres_p2;

  genvar term;
  generate
    for (term = 0; term < 5; term = term + 1) begin : g_sum_res
      assign add_term_sres_p2[2*term+:2] = erm_mod3_add(
          erm_mod3_sub(
              add_term_res_p2[2*term+:2], {1'b0, add_term_p2[SUM_W*term+SUM_W-1]}
          ),
          {
            1'b0, add_inc_p2[term]
          }
      );
    end
  endgenerate

  wire [1:0] add_sum_res_p2 = erm_mod3_add(
      erm_mod3_add(
          erm_mod3_add(
              add_term_sres_p2[1:0], add_term_sres_p2[3:2]
          ),
          erm_mod3_add(
              add_term_sres_p2[5:4], add_term_sres_p2[7:6])
      ),
      add_term_sres_p2[9:8]
  );

  // P2 to P3 registers. The normalization results come last in P2, so they
  // are kept twice rather than under a parity bit, which would put an XOR
  // tree behind the leading-zero count.
  localparam integer NORM_CTL_W = 3 + 2 * LZ_W;

  reg [1:0] add_sum_res_p3;
  reg add_side_par_p3;
  reg [NORM_CTL_W-1:0] add_norm_copy_p3;

  wire [LZ_W-1:0] add_rshift_p2 = add_rshift_sat_p2;
  wire [EXP_W-1:0] add_exp_base_p2 = add_lim_p2 + 11'd1;

  always @(posedge clk) begin
    if (add_valid_p2) begin
      add_mag_p3 <= add_mag_p2;
      add_sum_res_p3 <= add_sum_res_p2;
      add_sign_p3 <= add_neg_p2;
      add_zero_p3 <= add_zero_p2;
      add_lz_p3 <= add_lz_p2;
      add_normal_p3 <= add_normal_p2;
      add_below_p3 <= add_lim_neg_p2;
      add_lshift_p3 <= add_lshift_p2;
      add_rshift_p3 <= add_rshift_p2;
      add_exp_base_p3 <= add_exp_base_p2;
      add_sticky_p3 <= add_sticky_p2;
      add_nan_p3 <= add_nan_p2;
      add_inf_p3 <= add_inf_p2;
      add_inf_neg_p3 <= add_inf_neg_p2;
      add_nv_p3 <= add_nv_p2;
      add_zero_neg_p3 <= add_zero_neg_p2;
      add_norm_copy_p3 <= {add_neg_p2, add_zero_p2, add_lz_p2, add_normal_p2, add_lshift_p2};
      add_side_par_p3 <= ^{
        add_lim_neg_p2,
        add_rshift_p2,
        add_exp_base_p2,
        add_sticky_p2,
        add_nan_p2,
        add_inf_p2,
        add_inf_neg_p2,
        add_nv_p2,
        add_zero_neg_p2
      };
    end
  end

  // P3 check of the registered magnitude. A negative float sum is kept as
  // its magnitude, and an integer sum as its 51-bit pattern, which adds 2^51
  // (2 modulo 3) when negative.
  wire add_valid_p3 = add_ctl_p3[ERM_CTL_VALID];
  wire [3:0] add_fmt_p3 = add_ctl_p3[ERM_CTL_FMT_LSB+:4];
  wire add_int_p3 = ((add_fmt_p3 == ERM_FMT_INT8) & ~add_ctl_p3[ERM_CTL_MX])
      | (add_fmt_p3 == ERM_FMT_INT4);
  wire [1:0] add_mag_res_chk_p3;

  erm_mod3 #(
      .WIDTH(MAG_W)
  ) u_mag_res (
      .mod3_in (add_mag_p3),
      .mod3_out(add_mag_res_chk_p3)
  );

  assign add_mag_res_p3 = add_int_p3 ? erm_mod3_add(
      add_sum_res_p3, {add_sign_p3, 1'b0}
  ) : add_sign_p3 ? erm_mod3_sub(
      2'd0, add_sum_res_p3
  ) : add_sum_res_p3;

  wire add_side_err_p3 = ^{
    add_side_par_p3,
    add_below_p3,
    add_rshift_p3,
    add_exp_base_p3,
    add_sticky_p3,
    add_nan_p3,
    add_inf_p3,
    add_inf_neg_p3,
    add_nv_p3,
    add_zero_neg_p3
  };
  wire add_norm_err_p3 = add_norm_copy_p3
      != {add_sign_p3, add_zero_p3, add_lz_p3, add_normal_p3, add_lshift_p3};

  assign add_chk_p3 = add_valid_p3
      & ((add_mag_res_chk_p3 != add_mag_res_p3) | add_side_err_p3 | add_norm_err_p3);

endmodule
