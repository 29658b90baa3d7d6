// DP normalization in P2. The magnitude is shifted left by its leading-zero
// count, or by less so that it stops on the denormal grid, or right when the
// whole frame lies below the grid, so P3 can round at one fixed position per
// format. The residue of the shifted significand is predicted here from the
// sum residue and the bits shifted out, and P3 checks it.
module erm_fma_dp_norm (
    input wire clk,

    // Step control
    input wire [8:0] nrm_ctl_p2,

    // Magnitude and frame exponent, P2
    input wire [164:0] nrm_mag_p2,
    input wire [ 12:0] nrm_exp_base_p2,
    input wire [ 12:0] nrm_limit_p2,
    input wire [  1:0] nrm_res_p2,

    // Registered normalized significand
    output reg [164:0] nrm_sig_p3,
    output reg         nrm_lost_p3,
    output reg         nrm_zero_p3,
    output reg [ 12:0] nrm_exp_p3,
    output reg [  1:0] nrm_res_p3,
    output reg         nrm_par_p3
);

  `include "erm_dpas_defs.vh"
  `include "erm_mod3.vh"

  localparam integer MAG_W = 165;
  localparam integer SHIFT_W = 8;

  wire nrm_valid_p2 = nrm_ctl_p2[ERM_CTL_VALID];

  // Leading zeros
  wire [SHIFT_W-1:0] nrm_lz_p2;
  wire nrm_zero_p2;

  erm_lzc #(
      .WIDTH(MAG_W),
      .CNT_W(SHIFT_W)
  ) u_lzc (
      .lzc_in   (nrm_mag_p2),
      .lzc_count(nrm_lz_p2),
      .lzc_zero (nrm_zero_p2)
  );

  // Shift amounts. A negative limit means a right shift by its magnitude,
  // which saturates because 255 places clear the frame anyway.
  wire nrm_below_p2 = nrm_limit_p2[12];
  wire [12:0] nrm_rdist_p2 = 13'd0 - nrm_limit_p2;
  wire [SHIFT_W-1:0] nrm_rshift_p2 = (|nrm_rdist_p2[12:SHIFT_W]) ? {SHIFT_W{1'b1}}
      : nrm_rdist_p2[SHIFT_W-1:0];
  wire nrm_limit_small_p2 = ~|nrm_limit_p2[12:SHIFT_W] & (nrm_limit_p2[SHIFT_W-1:0] < nrm_lz_p2);
  wire [SHIFT_W-1:0] nrm_lshift_p2 = nrm_below_p2 ? {SHIFT_W{1'b0}}
      : nrm_limit_small_p2 ? nrm_limit_p2[SHIFT_W-1:0] : nrm_lz_p2;

  // Shifters
  wire [MAG_W-1:0] nrm_left_p2 = nrm_mag_p2 << nrm_lshift_p2;
  wire [MAG_W-1:0] nrm_right_p2 = nrm_mag_p2 >> nrm_rshift_p2;
  wire [MAG_W-1:0] nrm_rmask_p2 = ~({MAG_W{1'b1}} << nrm_rshift_p2);
  wire nrm_rlost_p2 = |(nrm_mag_p2 & nrm_rmask_p2);

  // Significand residue. A left shift never drops a one, and a right shift
  // keeps (mag - lost) / 2^shift.
  wire [1:0] nrm_rlost_res_p2;

  erm_mod3 #(
      .WIDTH(MAG_W)
  ) u_rlost_mod3 (
      .mod3_in (nrm_mag_p2 & nrm_rmask_p2),
      .mod3_out(nrm_rlost_res_p2)
  );

  wire [1:0] nrm_right_res_p2 = erm_mod3_mul(
      erm_mod3_sub(nrm_res_p2, nrm_rlost_res_p2), erm_mod3_pow2(nrm_rshift_p2[0])
  );
  wire [1:0] nrm_left_res_p2 = erm_mod3_mul(nrm_res_p2, erm_mod3_pow2(nrm_lshift_p2[0]));

  wire nrm_lost_p2 = nrm_below_p2 & nrm_rlost_p2;
  wire [12:0] nrm_exp_p2 = nrm_exp_base_p2 - {{(13 - SHIFT_W) {1'b0}}, nrm_lshift_p2};

  always @(posedge clk) begin
    if (nrm_valid_p2) begin
      nrm_sig_p3  <= nrm_below_p2 ? nrm_right_p2 : nrm_left_p2;
      nrm_lost_p3 <= nrm_lost_p2;
      nrm_zero_p3 <= nrm_zero_p2;
      nrm_exp_p3  <= nrm_exp_p2;
      nrm_res_p3  <= nrm_below_p2 ? nrm_right_res_p2 : nrm_left_res_p2;
      nrm_par_p3  <= ^{nrm_lost_p2, nrm_zero_p2, nrm_exp_p2};
    end
  end

endmodule
