// One DP lane of one stage, a fused multiply-add of A, B and the incoming
// partial in binary64, or in binary32 on the same datapath. M0 to M2 form the
// carry-save product in a radix-8 Booth array, P0 aligns the partial to it, P1
// adds, P2 normalizes and P3 rounds and packs. Operand parity is checked in M0
// and partial parity in P0, a residue follows the significand to the packed
// result, and every side register carries parity checked in the next step.
module erm_cell_dp (
    input wire clk,
    input wire rst_n,

    // Step controls, whose block scaling bit the DP build ignores
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [9:0] cell_ctl_m0,
    input wire [9:0] cell_ctl_m1,
    input wire [9:0] cell_ctl_m2,
    input wire [9:0] cell_ctl_p0,
    input wire [9:0] cell_ctl_p1,
    input wire [9:0] cell_ctl_p2,
    input wire [9:0] cell_ctl_p3,
    /* verilator lint_on UNUSEDSIGNAL */

    // Operands
    input wire [63:0] cell_a_m0,
    input wire [ 7:0] cell_apar_m0,
    input wire [63:0] cell_b_m0,
    input wire [ 7:0] cell_bpar_m0,
    input wire [63:0] cell_c_p0,
    input wire [ 7:0] cell_cpar_p0,

    // Registered result
    output wire [63:0] cell_r_out,
    output wire [ 7:0] cell_rpar_out,
    output wire [ 3:0] cell_flags_out,

    // Check vectors per step
    output wire [15:0] cell_chk_m0,
    output wire [15:0] cell_chk_m1,
    output wire [15:0] cell_chk_m2,
    output wire [15:0] cell_chk_p0,
    output wire [15:0] cell_chk_p1,
    output wire [15:0] cell_chk_p2,
    output wire [15:0] cell_chk_p3
);

  `include "erm_dpas_defs.vh"

  function automatic [ERM_CHK_W-1:0] chk_bit;
    input fail;
    input integer check_type;
    begin
      chk_bit = {{(ERM_CHK_W - 1) {1'b0}}, fail} << check_type;
    end
  endfunction

  // Product exponent offsets to the top of the alignment frame and to frame bit 0
  localparam [12:0] PROD_SHIFT_OFS = 13'd108;
  localparam [12:0] PROD_REF_OFS = 13'd3;

  wire cell_valid_m0 = cell_ctl_m0[ERM_CTL_VALID];
  wire cell_valid_m1 = cell_ctl_m1[ERM_CTL_VALID];
  wire cell_valid_m2 = cell_ctl_m2[ERM_CTL_VALID];
  wire cell_valid_p0 = cell_ctl_p0[ERM_CTL_VALID];
  wire cell_valid_p1 = cell_ctl_p1[ERM_CTL_VALID];
  wire cell_valid_p2 = cell_ctl_p2[ERM_CTL_VALID];
  wire cell_valid_p3 = cell_ctl_p3[ERM_CTL_VALID];
  wire cell_fp32_m0 = (cell_ctl_m0[ERM_CTL_FMT_LSB+:4] == ERM_FMT_FP32);

  // Operand parity
  wire [7:0] cell_apar_calc_m0;
  wire [7:0] cell_bpar_calc_m0;
  wire [7:0] cell_cpar_calc_p0;

  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < 8; byte_idx = byte_idx + 1) begin : g_par
      assign cell_apar_calc_m0[byte_idx] = ^cell_a_m0[8*byte_idx+:8];
      assign cell_bpar_calc_m0[byte_idx] = ^cell_b_m0[8*byte_idx+:8];
      assign cell_cpar_calc_p0[byte_idx] = ^cell_c_p0[8*byte_idx+:8];
    end
  endgenerate

  wire cell_apar_err_m0 = cell_valid_m0 & |(cell_apar_calc_m0 ^ cell_apar_m0);
  wire cell_bpar_err_m0 = cell_valid_m0 & |(cell_bpar_calc_m0 ^ cell_bpar_m0);
  wire cell_ppar_err_p0 = cell_valid_p0 & |(cell_cpar_calc_p0 ^ cell_cpar_p0);

  // M0 unpack
  wire cell_a_sign_m0;
  wire [12:0] cell_a_exp_m0;
  wire [52:0] cell_a_sig_m0;
  wire cell_a_zero_m0;
  wire cell_a_inf_m0;
  wire cell_a_nan_m0;
  wire cell_a_snan_m0;
  wire cell_b_sign_m0;
  wire [12:0] cell_b_exp_m0;
  wire [52:0] cell_b_sig_m0;
  wire cell_b_zero_m0;
  wire cell_b_inf_m0;
  wire cell_b_nan_m0;
  wire cell_b_snan_m0;

  erm_fma_dp_unpack u_unpack_a (
      .unp_fp32    (cell_fp32_m0),
      .unp_in_flush(cell_ctl_m0[ERM_CTL_INFLUSH]),
      .unp_x       (cell_a_m0),
      .unp_sign    (cell_a_sign_m0),
      .unp_exp     (cell_a_exp_m0),
      .unp_sig     (cell_a_sig_m0),
      .unp_zero    (cell_a_zero_m0),
      .unp_inf     (cell_a_inf_m0),
      .unp_nan     (cell_a_nan_m0),
      .unp_snan    (cell_a_snan_m0)
  );

  erm_fma_dp_unpack u_unpack_b (
      .unp_fp32    (cell_fp32_m0),
      .unp_in_flush(cell_ctl_m0[ERM_CTL_INFLUSH]),
      .unp_x       (cell_b_m0),
      .unp_sign    (cell_b_sign_m0),
      .unp_exp     (cell_b_exp_m0),
      .unp_sig     (cell_b_sig_m0),
      .unp_zero    (cell_b_zero_m0),
      .unp_inf     (cell_b_inf_m0),
      .unp_nan     (cell_b_nan_m0),
      .unp_snan    (cell_b_snan_m0)
  );

  // Triple of B
  wire [54:0] cell_b3_m0;

  erm_fma_dp_triple #(
      .WIDTH(53)
  ) u_triple (
      .tri_y (cell_b_sig_m0),
      .tri_y3(cell_b3_m0)
  );

  // Multiplier
  wire [105:0] cell_mul_s_p0;
  wire [105:0] cell_mul_c_p0;
  wire cell_mul_wrap_p0;
  wire [1:0] cell_mul_res_p0;
  wire cell_mul_res_err_p0;
  wire cell_mul_y3_err_m1;

  erm_mul_dp u_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .mul_en_m0     (cell_valid_m0),
      .mul_en_m1     (cell_valid_m1),
      .mul_en_m2     (cell_valid_m2),
      .mul_x_m0      (cell_a_sig_m0),
      .mul_y_m0      (cell_b_sig_m0),
      .mul_y3_m0     (cell_b3_m0),
      .mul_s_p0      (cell_mul_s_p0),
      .mul_c_p0      (cell_mul_c_p0),
      .mul_wrap_p0   (cell_mul_wrap_p0),
      .mul_res_p0    (cell_mul_res_p0),
      .mul_res_err_p0(cell_mul_res_err_p0),
      .mul_y3_err_m1 (cell_mul_y3_err_m1)
  );

  // Product side data
  wire [12:0] cell_prod_exp_m0 = cell_a_exp_m0 + cell_b_exp_m0;
  wire cell_prod_inv_m0 = (cell_a_inf_m0 & cell_b_zero_m0) | (cell_a_zero_m0 & cell_b_inf_m0);

  reg [12:0] cell_prod_exp_m1;
  reg cell_prod_sign_m1;
  reg cell_prod_zero_m1;
  reg cell_prod_inf_m1;
  reg cell_prod_nan_m1;
  reg cell_prod_snan_m1;
  reg cell_prod_inv_m1;
  reg cell_prod_par_m1;

  wire cell_prod_sign_m0 = cell_a_sign_m0 ^ cell_b_sign_m0;
  wire cell_prod_zero_m0 = cell_a_zero_m0 | cell_b_zero_m0;
  wire cell_prod_inf_m0 = cell_a_inf_m0 | cell_b_inf_m0;
  wire cell_prod_nan_m0 = cell_a_nan_m0 | cell_b_nan_m0;
  wire cell_prod_snan_m0 = cell_a_snan_m0 | cell_b_snan_m0;

  always @(posedge clk) begin
    if (cell_valid_m0) begin
      cell_prod_exp_m1 <= cell_prod_exp_m0;
      cell_prod_sign_m1 <= cell_prod_sign_m0;
      cell_prod_zero_m1 <= cell_prod_zero_m0;
      cell_prod_inf_m1 <= cell_prod_inf_m0;
      cell_prod_nan_m1 <= cell_prod_nan_m0;
      cell_prod_snan_m1 <= cell_prod_snan_m0;
      cell_prod_inv_m1 <= cell_prod_inv_m0;
      cell_prod_par_m1  <= ^{
        cell_prod_exp_m0,
        cell_prod_sign_m0,
        cell_prod_zero_m0,
        cell_prod_inf_m0,
        cell_prod_nan_m0,
        cell_prod_snan_m0,
        cell_prod_inv_m0
      };
    end
  end

  wire cell_prod_par_err_m1 = cell_prod_par_m1 ^ (^{
    cell_prod_exp_m1,
    cell_prod_sign_m1,
    cell_prod_zero_m1,
    cell_prod_inf_m1,
    cell_prod_nan_m1,
    cell_prod_snan_m1,
    cell_prod_inv_m1
  });

  reg [12:0] cell_prod_shift_m2;
  reg [12:0] cell_prod_ref_m2;
  reg cell_prod_sign_m2;
  reg cell_prod_zero_m2;
  reg cell_prod_inf_m2;
  reg cell_prod_nan_m2;
  reg cell_prod_snan_m2;
  reg cell_prod_inv_m2;
  reg cell_prod_par_m2;

  wire [12:0] cell_prod_shift_m1 = cell_prod_exp_m1 + PROD_SHIFT_OFS;
  wire [12:0] cell_prod_ref_m1 = cell_prod_exp_m1 - PROD_REF_OFS;

  always @(posedge clk) begin
    if (cell_valid_m1) begin
      cell_prod_shift_m2 <= cell_prod_shift_m1;
      cell_prod_ref_m2 <= cell_prod_ref_m1;
      cell_prod_sign_m2 <= cell_prod_sign_m1;
      cell_prod_zero_m2 <= cell_prod_zero_m1;
      cell_prod_inf_m2 <= cell_prod_inf_m1;
      cell_prod_nan_m2 <= cell_prod_nan_m1;
      cell_prod_snan_m2 <= cell_prod_snan_m1;
      cell_prod_inv_m2 <= cell_prod_inv_m1;
      cell_prod_par_m2   <= ^{
        cell_prod_shift_m1,
        cell_prod_ref_m1,
        cell_prod_sign_m1,
        cell_prod_zero_m1,
        cell_prod_inf_m1,
        cell_prod_nan_m1,
        cell_prod_snan_m1,
        cell_prod_inv_m1
      };
    end
  end

  wire cell_prod_par_err_m2 = cell_prod_par_m2 ^ (^{
    cell_prod_shift_m2,
    cell_prod_ref_m2,
    cell_prod_sign_m2,
    cell_prod_zero_m2,
    cell_prod_inf_m2,
    cell_prod_nan_m2,
    cell_prod_snan_m2,
    cell_prod_inv_m2
  });

  reg [12:0] cell_prod_shift_p0;
  reg [12:0] cell_prod_ref_p0;
  reg cell_prod_sign_p0;
  reg cell_prod_zero_p0;
  reg cell_prod_inf_p0;
  reg cell_prod_nan_p0;
  reg cell_prod_snan_p0;
  reg cell_prod_inv_p0;
  reg cell_prod_par_p0;

  always @(posedge clk) begin
    if (cell_valid_m2) begin
      cell_prod_shift_p0 <= cell_prod_shift_m2;
      cell_prod_ref_p0   <= cell_prod_ref_m2;
      cell_prod_sign_p0  <= cell_prod_sign_m2;
      cell_prod_zero_p0  <= cell_prod_zero_m2;
      cell_prod_inf_p0   <= cell_prod_inf_m2;
      cell_prod_nan_p0   <= cell_prod_nan_m2;
      cell_prod_snan_p0  <= cell_prod_snan_m2;
      cell_prod_inv_p0   <= cell_prod_inv_m2;
      cell_prod_par_p0   <= cell_prod_par_m2;
    end
  end

  wire cell_prod_par_err_p0 = cell_prod_par_p0 ^ (^{
    cell_prod_shift_p0,
    cell_prod_ref_p0,
    cell_prod_sign_p0,
    cell_prod_zero_p0,
    cell_prod_inf_p0,
    cell_prod_nan_p0,
    cell_prod_snan_p0,
    cell_prod_inv_p0
  });

  // P0 alignment
  wire [105:0] cell_mul_s_p1;
  wire [105:0] cell_mul_c_p1;
  wire cell_mul_wrap_p1;
  wire [163:0] cell_addend_p1;
  wire cell_sub_p1;
  wire cell_sign_p1;
  wire [12:0] cell_exp_base_p1;
  wire [12:0] cell_limit_p1;
  wire [1:0] cell_mul_res_p1;
  wire [1:0] cell_aln_res_p1;
  wire cell_aln_err_p1;
  wire cell_nan_p1;
  wire cell_nv_p1;
  wire cell_inf_p1;
  wire cell_inf_neg_p1;
  wire cell_zero_neg_p1;

  erm_fma_dp_align u_align (
      .clk              (clk),
      .aln_ctl_p0       (cell_ctl_p0[ERM_CTL_MX-1:0]),
      .aln_c_p0         (cell_c_p0),
      .aln_mul_s_p0     (cell_mul_s_p0),
      .aln_mul_c_p0     (cell_mul_c_p0),
      .aln_mul_wrap_p0  (cell_mul_wrap_p0),
      .aln_prod_sign_p0 (cell_prod_sign_p0),
      .aln_prod_shift_p0(cell_prod_shift_p0),
      .aln_prod_ref_p0  (cell_prod_ref_p0),
      .aln_prod_zero_p0 (cell_prod_zero_p0),
      .aln_prod_inf_p0  (cell_prod_inf_p0),
      .aln_prod_nan_p0  (cell_prod_nan_p0),
      .aln_prod_snan_p0 (cell_prod_snan_p0),
      .aln_prod_inv_p0  (cell_prod_inv_p0),
      .aln_mul_res_p0   (cell_mul_res_p0),
      .aln_mul_s_p1     (cell_mul_s_p1),
      .aln_mul_c_p1     (cell_mul_c_p1),
      .aln_mul_wrap_p1  (cell_mul_wrap_p1),
      .aln_addend_p1    (cell_addend_p1),
      .aln_sub_p1       (cell_sub_p1),
      .aln_sign_p1      (cell_sign_p1),
      .aln_exp_base_p1  (cell_exp_base_p1),
      .aln_limit_p1     (cell_limit_p1),
      .aln_mul_res_p1   (cell_mul_res_p1),
      .aln_res_p1       (cell_aln_res_p1),
      .aln_nan_p1       (cell_nan_p1),
      .aln_nv_p1        (cell_nv_p1),
      .aln_inf_p1       (cell_inf_p1),
      .aln_inf_neg_p1   (cell_inf_neg_p1),
      .aln_zero_neg_p1  (cell_zero_neg_p1),
      .aln_err_p1       (cell_aln_err_p1)
  );

  // P1 add
  wire [164:0] cell_mag_p2;
  wire cell_sign_p2;
  wire [1:0] cell_add_res_p2;
  wire cell_add_err_p2;

  erm_fma_dp_add u_add (
      .clk            (clk),
      .add_ctl_p1     (cell_ctl_p1[ERM_CTL_MX-1:0]),
      .add_mul_s_p1   (cell_mul_s_p1),
      .add_mul_c_p1   (cell_mul_c_p1),
      .add_mul_wrap_p1(cell_mul_wrap_p1),
      .add_addend_p1  (cell_addend_p1),
      .add_sub_p1     (cell_sub_p1),
      .add_sign_p1    (cell_sign_p1),
      .add_mul_res_p1 (cell_mul_res_p1),
      .add_aln_res_p1 (cell_aln_res_p1),
      .add_mag_p2     (cell_mag_p2),
      .add_sign_p2    (cell_sign_p2),
      .add_res_p2     (cell_add_res_p2),
      .add_err_p2     (cell_add_err_p2)
  );

  // Row summary, P1 to P3
  reg [12:0] cell_exp_base_p2;
  reg [12:0] cell_limit_p2;
  reg cell_nan_p2;
  reg cell_nv_p2;
  reg cell_inf_p2;
  reg cell_inf_neg_p2;
  reg cell_zero_neg_p2;
  reg cell_sign_p3;
  reg cell_nan_p3;
  reg cell_nv_p3;
  reg cell_inf_p3;
  reg cell_inf_neg_p3;
  reg cell_zero_neg_p3;
  reg cell_sum_par_p2;
  reg cell_sum_par_p3;

  always @(posedge clk) begin
    if (cell_valid_p1) begin
      cell_exp_base_p2 <= cell_exp_base_p1;
      cell_limit_p2 <= cell_limit_p1;
      cell_nan_p2 <= cell_nan_p1;
      cell_nv_p2 <= cell_nv_p1;
      cell_inf_p2 <= cell_inf_p1;
      cell_inf_neg_p2 <= cell_inf_neg_p1;
      cell_zero_neg_p2 <= cell_zero_neg_p1;
      cell_sum_par_p2 <= ^{
        cell_exp_base_p1,
        cell_limit_p1,
        cell_nan_p1,
        cell_nv_p1,
        cell_inf_p1,
        cell_inf_neg_p1,
        cell_zero_neg_p1
      };
    end
    if (cell_valid_p2) begin
      cell_sign_p3 <= cell_sign_p2;
      cell_nan_p3 <= cell_nan_p2;
      cell_nv_p3 <= cell_nv_p2;
      cell_inf_p3 <= cell_inf_p2;
      cell_inf_neg_p3 <= cell_inf_neg_p2;
      cell_zero_neg_p3 <= cell_zero_neg_p2;
      cell_sum_par_p3 <= ^{
        cell_sign_p2,
        cell_nan_p2,
        cell_nv_p2,
        cell_inf_p2,
        cell_inf_neg_p2,
        cell_zero_neg_p2
      };
    end
  end

  wire cell_sum_par_err_p2 = cell_sum_par_p2 ^ (^{
    cell_exp_base_p2,
    cell_limit_p2,
    cell_nan_p2,
    cell_nv_p2,
    cell_inf_p2,
    cell_inf_neg_p2,
    cell_zero_neg_p2
  });
  wire cell_sum_par_err_p3 = cell_sum_par_p3 ^ (^{
    cell_sign_p3,
    cell_nan_p3,
    cell_nv_p3,
    cell_inf_p3,
    cell_inf_neg_p3,
    cell_zero_neg_p3
  });

  // P2 normalize
  wire [164:0] cell_sig_p3;
  wire cell_lost_p3;
  wire cell_zero_p3;
  wire [12:0] cell_exp_p3;
  wire [1:0] cell_nrm_res_p3;
  wire cell_nrm_par_p3;

  erm_fma_dp_norm u_norm (
      .clk            (clk),
      .nrm_ctl_p2     (cell_ctl_p2[ERM_CTL_MX-1:0]),
      .nrm_mag_p2     (cell_mag_p2),
      .nrm_exp_base_p2(cell_exp_base_p2),
      .nrm_limit_p2   (cell_limit_p2),
      .nrm_res_p2     (cell_add_res_p2),
      .nrm_sig_p3     (cell_sig_p3),
      .nrm_lost_p3    (cell_lost_p3),
      .nrm_zero_p3    (cell_zero_p3),
      .nrm_exp_p3     (cell_exp_p3),
      .nrm_res_p3     (cell_nrm_res_p3),
      .nrm_par_p3     (cell_nrm_par_p3)
  );

  // P3 round
  wire cell_rnd_err_p3;

  erm_fma_dp_round u_round (
      .clk            (clk),
      .rnd_ctl_p3     (cell_ctl_p3[ERM_CTL_MX-1:0]),
      .rnd_sig_p3     (cell_sig_p3),
      .rnd_lost_p3    (cell_lost_p3),
      .rnd_zero_p3    (cell_zero_p3),
      .rnd_exp_p3     (cell_exp_p3),
      .rnd_sign_p3    (cell_sign_p3),
      .rnd_res_p3     (cell_nrm_res_p3),
      .rnd_par_p3     (cell_nrm_par_p3),
      .rnd_nan_p3     (cell_nan_p3),
      .rnd_nv_p3      (cell_nv_p3),
      .rnd_inf_p3     (cell_inf_p3),
      .rnd_inf_neg_p3 (cell_inf_neg_p3),
      .rnd_zero_neg_p3(cell_zero_neg_p3),
      .rnd_r_out      (cell_r_out),
      .rnd_rpar_out   (cell_rpar_out),
      .rnd_flags_out  (cell_flags_out),
      .rnd_err_p3     (cell_rnd_err_p3)
  );

  // Check vectors
  wire cell_mulres_m1 = cell_valid_m1 & cell_mul_y3_err_m1;
  wire cell_alnres_m1 = cell_valid_m1 & cell_prod_par_err_m1;
  wire cell_alnres_m2 = cell_valid_m2 & cell_prod_par_err_m2;
  wire cell_mulres_p0 = cell_valid_p0 & cell_mul_res_err_p0;
  wire cell_alnres_p0 = cell_valid_p0 & cell_prod_par_err_p0;
  wire cell_alnres_p1 = cell_valid_p1 & cell_aln_err_p1;
  wire cell_addres_p2 = cell_valid_p2 & (cell_add_err_p2 | cell_sum_par_err_p2);
  wire cell_rndres_p3 = cell_valid_p3 & (cell_rnd_err_p3 | cell_sum_par_err_p3);

  assign cell_chk_m0 = chk_bit(
      cell_apar_err_m0, ERM_CHK_APAR
  ) | chk_bit(
      cell_bpar_err_m0, ERM_CHK_BPAR
  );
  assign cell_chk_m1 = chk_bit(
      cell_mulres_m1, ERM_CHK_MULRES
  ) | chk_bit(
      cell_alnres_m1, ERM_CHK_ALNRES
  );
  assign cell_chk_m2 = chk_bit(cell_alnres_m2, ERM_CHK_ALNRES);
  assign cell_chk_p0 = chk_bit(
      cell_ppar_err_p0, ERM_CHK_PPAR
  ) | chk_bit(
      cell_mulres_p0, ERM_CHK_MULRES
  ) | chk_bit(
      cell_alnres_p0, ERM_CHK_ALNRES
  );
  assign cell_chk_p1 = chk_bit(cell_alnres_p1, ERM_CHK_ALNRES);
  assign cell_chk_p2 = chk_bit(cell_addres_p2, ERM_CHK_ADDRES);
  assign cell_chk_p3 = chk_bit(cell_rndres_p3, ERM_CHK_RNDRES);

endmodule
