// One LP lane of one stage, the fused sum of the A by B element products and
// the incoming FP32 partial (or the INT32 sum for INT8 and INT4), rounded once
// to nearest even or stochastically. M0 unpacks, M1 finishes the products, P0
// and P1 align every addend into the window, P2 adds, and P3 rounds and packs.
// E2M1 and MXINT8 products are summed exactly into one addend, and on an mx
// row the scale sum XA + XB - 254 moves every product's field top at P0.
module erm_cell_lp (
    input wire clk,
    input wire rst_n,

    // Step controls
    input wire [9:0] cell_ctl_m0,
    input wire [9:0] cell_ctl_m1,
    input wire [9:0] cell_ctl_p0,
    input wire [9:0] cell_ctl_p1,
    input wire [9:0] cell_ctl_p2,
    input wire [9:0] cell_ctl_p3,

    // Operands
    input wire [31:0] cell_a_m0,
    input wire [ 3:0] cell_apar_m0,
    input wire [31:0] cell_b_m0,
    input wire [ 3:0] cell_bpar_m0,
    input wire [31:0] cell_c_p0,
    input wire [ 3:0] cell_cpar_p0,

    // Block scales of the row and lane, M0
    input wire [7:0] cell_ascale_m0,
    input wire       cell_aspar_m0,
    input wire [7:0] cell_bscale_m0,
    input wire       cell_bspar_m0,

    // Position and stochastic rounding fields of the row, P1
    input wire [ 2:0] cell_stage,
    input wire [ 3:0] cell_lane,
    input wire        cell_sr_p1,
    input wire [15:0] cell_seed_p1,
    input wire [ 2:0] cell_row_p1,

    // Registered result
    output wire [31:0] cell_r_out,
    output wire [ 3:0] cell_rpar_out,
    output wire [ 3:0] cell_flags_out,

    // Check vectors per step
    output wire [15:0] cell_chk_m0,
    output wire [15:0] cell_chk_m1,
    output wire [15:0] cell_chk_p0,
    output wire [15:0] cell_chk_p1,
    output wire [15:0] cell_chk_p2,
    output wire [15:0] cell_chk_p3
);

  `include "erm_dpas_defs.vh"

  localparam integer SLICES = 4;
  localparam integer TOP_W = 10;
  localparam integer TERM_W = ERM_LP_SUM_W;

  wire cell_valid_m0 = cell_ctl_m0[ERM_CTL_VALID];
  wire cell_valid_m1 = cell_ctl_m1[ERM_CTL_VALID];
  wire cell_valid_p0 = cell_ctl_p0[ERM_CTL_VALID];

  // Operand parity
  wire [3:0] cell_apar_calc_m0;
  wire [3:0] cell_bpar_calc_m0;
  wire [3:0] cell_cpar_calc_p0;

  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < 4; byte_idx = byte_idx + 1) begin : g_par
      assign cell_apar_calc_m0[byte_idx] = ^cell_a_m0[8*byte_idx+:8];
      assign cell_bpar_calc_m0[byte_idx] = ^cell_b_m0[8*byte_idx+:8];
      assign cell_cpar_calc_p0[byte_idx] = ^cell_c_p0[8*byte_idx+:8];
    end
  endgenerate

  // Scale bytes count as A and B parity on mx rows
  wire cell_mx_m0 = cell_ctl_m0[ERM_CTL_MX];
  wire cell_aspar_err_m0 = cell_mx_m0 & (^{cell_ascale_m0, cell_aspar_m0});
  wire cell_bspar_err_m0 = cell_mx_m0 & (^{cell_bscale_m0, cell_bspar_m0});

  wire cell_apar_err_m0 = cell_valid_m0 & (|(cell_apar_calc_m0 ^ cell_apar_m0) | cell_aspar_err_m0);
  wire cell_bpar_err_m0 = cell_valid_m0 & (|(cell_bpar_calc_m0 ^ cell_bpar_m0) | cell_bspar_err_m0);
  wire cell_ppar_err_p0 = cell_valid_p0 & |(cell_cpar_calc_p0 ^ cell_cpar_p0);

  // Check vectors
  wire cell_mulres_err_p0;
  wire cell_side_err_m1;
  wire cell_side_err_p0;
  wire cell_aln_chk_p1;
  wire cell_aln_chk_p2;
  wire cell_add_chk_p3;
  wire cell_rnd_chk_p3;
  wire cell_sr_chk_p2;
  wire cell_sr_chk_p3;

  assign cell_chk_m0 = ({{(ERM_CHK_W - 1) {1'b0}}, cell_apar_err_m0} << ERM_CHK_APAR)
      | ({{(ERM_CHK_W - 1) {1'b0}}, cell_bpar_err_m0} << ERM_CHK_BPAR);
  assign cell_chk_m1 = {{(ERM_CHK_W - 1) {1'b0}}, cell_side_err_m1} << ERM_CHK_ALNRES;
  assign cell_chk_p0 = ({{(ERM_CHK_W - 1) {1'b0}}, cell_ppar_err_p0} << ERM_CHK_PPAR)
      | ({{(ERM_CHK_W - 1) {1'b0}}, cell_mulres_err_p0} << ERM_CHK_MULRES)
      | ({{(ERM_CHK_W - 1) {1'b0}}, cell_side_err_p0} << ERM_CHK_ALNRES);
  assign cell_chk_p1 = {{(ERM_CHK_W - 1) {1'b0}}, cell_aln_chk_p1} << ERM_CHK_ALNRES;
  assign cell_chk_p2 = {{(ERM_CHK_W - 1) {1'b0}}, cell_aln_chk_p2 | cell_sr_chk_p2}
      << ERM_CHK_ALNRES;
  assign cell_chk_p3 = ({{(ERM_CHK_W - 1) {1'b0}}, cell_add_chk_p3} << ERM_CHK_ADDRES)
      | ({{(ERM_CHK_W - 1) {1'b0}}, cell_rnd_chk_p3 | cell_sr_chk_p3} << ERM_CHK_RNDRES);

  // M0 unpack
  wire [SLICES*12-1:0] cell_mul_x_m0;
  wire [SLICES*12-1:0] cell_mul_y_m0;
  wire [SLICES-1:0] cell_slice_en_m0;
  wire [SLICES*TOP_W-1:0] cell_prod_exp_m0;
  wire [SLICES-1:0] cell_prod_sign_m0;
  wire cell_nan_m0;
  wire cell_snan_m0;
  wire cell_inv_m0;
  wire cell_inf_pos_m0;
  wire cell_inf_neg_m0;
  wire cell_zero_neg_m0;
  wire [TOP_W-1:0] cell_scale_sum_m0;
  wire cell_scale_nan_m0;

  erm_unpack_lp u_unpack (
      .unp_fmt      (cell_ctl_m0[ERM_CTL_FMT_LSB+:4]),
      .unp_in_flush (cell_ctl_m0[ERM_CTL_INFLUSH]),
      .unp_a_signed (cell_ctl_m0[ERM_CTL_ASIGNED]),
      .unp_b_signed (cell_ctl_m0[ERM_CTL_BSIGNED]),
      .unp_mx       (cell_mx_m0),
      .unp_a        (cell_a_m0),
      .unp_b        (cell_b_m0),
      .unp_ascale   (cell_ascale_m0),
      .unp_bscale   (cell_bscale_m0),
      .unp_mul_x    (cell_mul_x_m0),
      .unp_mul_y    (cell_mul_y_m0),
      .unp_slice_en (cell_slice_en_m0),
      .unp_prod_exp (cell_prod_exp_m0),
      .unp_prod_sign(cell_prod_sign_m0),
      .unp_scale_sum(cell_scale_sum_m0),
      .unp_scale_nan(cell_scale_nan_m0),
      .unp_nan      (cell_nan_m0),
      .unp_snan     (cell_snan_m0),
      .unp_inv      (cell_inv_m0),
      .unp_inf_pos  (cell_inf_pos_m0),
      .unp_inf_neg  (cell_inf_neg_m0),
      .unp_zero_neg (cell_zero_neg_m0)
  );

  // M1 and P0 slice enables
  wire [3:0] cell_fmt_m1 = cell_ctl_m1[ERM_CTL_FMT_LSB+:4];
  wire cell_half_m1 = (cell_fmt_m1 == ERM_FMT_BF16) | (cell_fmt_m1 == ERM_FMT_FP16);
  wire cell_quad_m1 = (cell_fmt_m1 == ERM_FMT_E4M3) | (cell_fmt_m1 == ERM_FMT_E5M2)
      | (cell_fmt_m1 == ERM_FMT_E2M3) | (cell_fmt_m1 == ERM_FMT_E3M2)
      | (cell_fmt_m1 == ERM_FMT_INT8);
  wire [SLICES-1:0] cell_slice_en_m1 = {{2{cell_quad_m1}}, {2{cell_half_m1 | cell_quad_m1}}};

  wire [3:0] cell_fmt_p0 = cell_ctl_p0[ERM_CTL_FMT_LSB+:4];
  wire cell_half_p0 = (cell_fmt_p0 == ERM_FMT_BF16) | (cell_fmt_p0 == ERM_FMT_FP16);
  wire cell_quad_p0 = (cell_fmt_p0 == ERM_FMT_E4M3) | (cell_fmt_p0 == ERM_FMT_E5M2)
      | (cell_fmt_p0 == ERM_FMT_E2M3) | (cell_fmt_p0 == ERM_FMT_E3M2)
      | (cell_fmt_p0 == ERM_FMT_INT8);
  wire [SLICES-1:0] cell_slice_en_p0 = {{2{cell_quad_p0}}, {2{cell_half_p0 | cell_quad_p0}}};

  wire [SLICES-1:0] cell_mul_en_m0 = {SLICES{cell_valid_m0}} & cell_slice_en_m0;
  wire [SLICES-1:0] cell_mul_en_m1 = {SLICES{cell_valid_m1}} & cell_slice_en_m1;
  wire [SLICES-1:0] cell_mul_en_p0 = {SLICES{cell_valid_p0}} & cell_slice_en_p0;

  // Dot unit enables and the slice 0 select, INT4 and E2M1
  wire [3:0] cell_fmt_m0 = cell_ctl_m0[ERM_CTL_FMT_LSB+:4];
  wire cell_e2m1_m0 = (cell_fmt_m0 == ERM_FMT_E2M1);
  wire cell_dot_en_m0 = cell_valid_m0 & ((cell_fmt_m0 == ERM_FMT_INT4) | cell_e2m1_m0);
  wire cell_dot_en_m1 = cell_valid_m1 & ((cell_fmt_m1 == ERM_FMT_INT4)
      | (cell_fmt_m1 == ERM_FMT_E2M1));
  wire cell_dot_sel_p0 = cell_valid_p0 & ((cell_fmt_p0 == ERM_FMT_INT4)
      | (cell_fmt_p0 == ERM_FMT_E2M1));

  // Multiplier
  wire [SLICES*24-1:0] cell_mul_s_p0;
  wire [SLICES*24-1:0] cell_mul_c_p0;
  wire [SLICES*2-1:0] cell_mul_res_p0;
  wire [SLICES-1:0] cell_mul_res_err_p0;

  erm_mul_lp u_mul (
      .clk            (clk),
      .rst_n          (rst_n),
      .mul_en_m0      (cell_mul_en_m0),
      .mul_en_m1      (cell_mul_en_m1),
      .mul_x_m0       (cell_mul_x_m0),
      .mul_y_m0       (cell_mul_y_m0),
      .mul_dot_en_m0  (cell_dot_en_m0),
      .mul_dot_en_m1  (cell_dot_en_m1),
      .mul_dot_sel_p0 (cell_dot_sel_p0),
      .mul_a_m0       (cell_a_m0),
      .mul_b_m0       (cell_b_m0),
      .mul_a_signed_m0(cell_ctl_m0[ERM_CTL_ASIGNED]),
      .mul_b_signed_m0(cell_ctl_m0[ERM_CTL_BSIGNED]),
      .mul_e2m1_m0    (cell_e2m1_m0),
      .mul_in_flush_m0(cell_ctl_m0[ERM_CTL_INFLUSH]),
      .mul_s_p0       (cell_mul_s_p0),
      .mul_c_p0       (cell_mul_c_p0),
      .mul_res_p0     (cell_mul_res_p0),
      .mul_res_err_p0 (cell_mul_res_err_p0)
  );

  // Bit 0 carries the dot unit's check on an INT4 or E2M1 row
  wire [SLICES-1:0] cell_mulres_mask_p0 = cell_mul_en_p0 | {{(SLICES - 1) {1'b0}}, cell_dot_sel_p0};

  assign cell_mulres_err_p0 = |(cell_mul_res_err_p0 & cell_mulres_mask_p0);

  // Product side data beside the multiplier, M0 to M1 to P0, with one parity
  // bit per slice and one over the special values. The parity is carried, not
  // regenerated, so a flip in M1 is still seen in P0.
  reg [SLICES*TOP_W-1:0] cell_prod_exp_m1;
  reg [SLICES-1:0] cell_prod_sign_m1;
  reg [SLICES-1:0] cell_prod_par_m1;
  reg cell_nan_m1;
  reg cell_snan_m1;
  reg cell_inv_m1;
  reg cell_inf_pos_m1;
  reg cell_inf_neg_m1;
  reg cell_zero_neg_m1;
  reg cell_spec_par_m1;
  reg [SLICES*TOP_W-1:0] cell_prod_exp_p0;
  reg [SLICES-1:0] cell_prod_sign_p0;
  reg [SLICES-1:0] cell_prod_par_p0;
  reg cell_nan_p0;
  reg cell_snan_p0;
  reg cell_inv_p0;
  reg cell_inf_pos_p0;
  reg cell_inf_neg_p0;
  reg cell_zero_neg_p0;
  reg cell_spec_par_p0;

  wire [SLICES-1:0] cell_prod_err_m1;
  wire [SLICES-1:0] cell_prod_err_p0;

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_side
      always @(posedge clk) begin
        if (cell_mul_en_m0[slice]) begin
          cell_prod_exp_m1[TOP_W*slice+:TOP_W] <= cell_prod_exp_m0[TOP_W*slice+:TOP_W];
          cell_prod_sign_m1[slice] <= cell_prod_sign_m0[slice];
          cell_prod_par_m1[slice] <= ^{
            cell_prod_exp_m0[TOP_W*slice+:TOP_W], cell_prod_sign_m0[slice]
          };
        end
        if (cell_mul_en_m1[slice]) begin
          cell_prod_exp_p0[TOP_W*slice+:TOP_W] <= cell_prod_exp_m1[TOP_W*slice+:TOP_W];
          cell_prod_sign_p0[slice] <= cell_prod_sign_m1[slice];
          cell_prod_par_p0[slice] <= cell_prod_par_m1[slice];
        end
      end

      assign cell_prod_err_m1[slice] = cell_mul_en_m1[slice] & ^{
        cell_prod_exp_m1[TOP_W*slice+:TOP_W], cell_prod_sign_m1[slice], cell_prod_par_m1[slice]
      };
      assign cell_prod_err_p0[slice] = cell_mul_en_p0[slice] & ^{
        cell_prod_exp_p0[TOP_W*slice+:TOP_W], cell_prod_sign_p0[slice], cell_prod_par_p0[slice]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (cell_valid_m0) begin
      cell_nan_m1 <= cell_nan_m0;
      cell_snan_m1 <= cell_snan_m0;
      cell_inv_m1 <= cell_inv_m0;
      cell_inf_pos_m1 <= cell_inf_pos_m0;
      cell_inf_neg_m1 <= cell_inf_neg_m0;
      cell_zero_neg_m1 <= cell_zero_neg_m0;
      cell_spec_par_m1 <= ^{
        cell_nan_m0, cell_snan_m0, cell_inv_m0, cell_inf_pos_m0, cell_inf_neg_m0, cell_zero_neg_m0
      };
    end
    if (cell_valid_m1) begin
      cell_nan_p0 <= cell_nan_m1;
      cell_snan_p0 <= cell_snan_m1;
      cell_inv_p0 <= cell_inv_m1;
      cell_inf_pos_p0 <= cell_inf_pos_m1;
      cell_inf_neg_p0 <= cell_inf_neg_m1;
      cell_zero_neg_p0 <= cell_zero_neg_m1;
      cell_spec_par_p0 <= cell_spec_par_m1;
    end
  end

  wire cell_spec_err_m1 = cell_valid_m1 & ^{
    cell_nan_m1,
    cell_snan_m1,
    cell_inv_m1,
    cell_inf_pos_m1,
    cell_inf_neg_m1,
    cell_zero_neg_m1,
    cell_spec_par_m1
  };
  wire cell_spec_err_p0 = cell_valid_p0 & ^{
    cell_nan_p0,
    cell_snan_p0,
    cell_inv_p0,
    cell_inf_pos_p0,
    cell_inf_neg_p0,
    cell_zero_neg_p0,
    cell_spec_par_p0
  };

  // Scale sum and NaN-scale bit, M0 to M1 to P0 under one parity bit
  reg [TOP_W-1:0] cell_scale_sum_m1;
  reg cell_scale_nan_m1;
  reg cell_scale_par_m1;
  reg [TOP_W-1:0] cell_scale_sum_p0;
  reg cell_scale_nan_p0;
  reg cell_scale_par_p0;

  always @(posedge clk) begin
    if (cell_valid_m0) begin
      cell_scale_sum_m1 <= cell_scale_sum_m0;
      cell_scale_nan_m1 <= cell_scale_nan_m0;
      cell_scale_par_m1 <= ^{cell_scale_sum_m0, cell_scale_nan_m0};
    end
    if (cell_valid_m1) begin
      cell_scale_sum_p0 <= cell_scale_sum_m1;
      cell_scale_nan_p0 <= cell_scale_nan_m1;
      cell_scale_par_p0 <= cell_scale_par_m1;
    end
  end

  wire cell_scale_err_m1 = cell_valid_m1
      & ^{cell_scale_sum_m1, cell_scale_nan_m1, cell_scale_par_m1};
  wire cell_scale_err_p0 = cell_valid_p0
      & ^{cell_scale_sum_p0, cell_scale_nan_p0, cell_scale_par_p0};

  assign cell_side_err_m1 = |cell_prod_err_m1 | cell_spec_err_m1 | cell_scale_err_m1;
  assign cell_side_err_p0 = |cell_prod_err_p0 | cell_spec_err_p0 | cell_scale_err_p0;

  // P0 and P1 alignment
  wire [5*TERM_W-1:0] cell_term_p2;
  wire [4:0] cell_inc_p2;
  wire cell_sticky_p2;
  wire [TOP_W-1:0] cell_top_p2;
  wire cell_nan_p2;
  wire cell_inf_p2;
  wire cell_inf_neg_p2;
  wire cell_nv_p2;
  wire cell_zero_neg_p2;
  wire [9:0] cell_term_res_p2;

  erm_align_lp u_align (
      .clk             (clk),
      .aln_ctl_p0      (cell_ctl_p0),
      .aln_ctl_p1      (cell_ctl_p1),
      .aln_ctl_p2      (cell_ctl_p2),
      .aln_mul_s_p0    (cell_mul_s_p0),
      .aln_mul_c_p0    (cell_mul_c_p0),
      .aln_mul_res_p0  (cell_mul_res_p0),
      .aln_prod_exp_p0 (cell_prod_exp_p0),
      .aln_prod_sign_p0(cell_prod_sign_p0),
      .aln_nan_p0      (cell_nan_p0),
      .aln_snan_p0     (cell_snan_p0),
      .aln_inv_p0      (cell_inv_p0),
      .aln_inf_pos_p0  (cell_inf_pos_p0),
      .aln_inf_neg_p0  (cell_inf_neg_p0),
      .aln_zero_neg_p0 (cell_zero_neg_p0),
      .aln_scale_sum_p0(cell_scale_sum_p0),
      .aln_scale_nan_p0(cell_scale_nan_p0),
      .aln_part_p0     (cell_c_p0),
      .aln_term_p2     (cell_term_p2),
      .aln_inc_p2      (cell_inc_p2),
      .aln_sticky_p2   (cell_sticky_p2),
      .aln_top_p2      (cell_top_p2),
      .aln_nan_p2      (cell_nan_p2),
      .aln_inf_p2      (cell_inf_p2),
      .aln_inf_neg_p2  (cell_inf_neg_p2),
      .aln_nv_p2       (cell_nv_p2),
      .aln_zero_neg_p2 (cell_zero_neg_p2),
      .aln_term_res_p2 (cell_term_res_p2),
      .aln_chk_p1      (cell_aln_chk_p1),
      .aln_chk_p2      (cell_aln_chk_p2)
  );

  // P2 add
  wire [TERM_W-2:0] cell_mag_p3;
  wire cell_sign_p3;
  wire cell_zero_p3;
  wire [5:0] cell_lz_p3;
  wire cell_normal_p3;
  wire cell_below_p3;
  wire [5:0] cell_lshift_p3;
  wire [5:0] cell_rshift_p3;
  wire [10:0] cell_exp_base_p3;
  wire cell_sticky_p3;
  wire cell_nan_p3;
  wire cell_inf_p3;
  wire cell_inf_neg_p3;
  wire cell_nv_p3;
  wire cell_zero_neg_p3;
  wire [1:0] cell_mag_res_p3;

  erm_add_lp u_add (
      .clk            (clk),
      .add_ctl_p2     (cell_ctl_p2),
      .add_ctl_p3     (cell_ctl_p3),
      .add_term_p2    (cell_term_p2),
      .add_inc_p2     (cell_inc_p2),
      .add_term_res_p2(cell_term_res_p2),
      .add_sticky_p2  (cell_sticky_p2),
      .add_top_p2     (cell_top_p2),
      .add_nan_p2     (cell_nan_p2),
      .add_inf_p2     (cell_inf_p2),
      .add_inf_neg_p2 (cell_inf_neg_p2),
      .add_nv_p2      (cell_nv_p2),
      .add_zero_neg_p2(cell_zero_neg_p2),
      .add_mag_p3     (cell_mag_p3),
      .add_sign_p3    (cell_sign_p3),
      .add_zero_p3    (cell_zero_p3),
      .add_lz_p3      (cell_lz_p3),
      .add_normal_p3  (cell_normal_p3),
      .add_below_p3   (cell_below_p3),
      .add_lshift_p3  (cell_lshift_p3),
      .add_rshift_p3  (cell_rshift_p3),
      .add_exp_base_p3(cell_exp_base_p3),
      .add_sticky_p3  (cell_sticky_p3),
      .add_nan_p3     (cell_nan_p3),
      .add_inf_p3     (cell_inf_p3),
      .add_inf_neg_p3 (cell_inf_neg_p3),
      .add_nv_p3      (cell_nv_p3),
      .add_zero_neg_p3(cell_zero_neg_p3),
      .add_mag_res_p3 (cell_mag_res_p3),
      .add_chk_p3     (cell_add_chk_p3)
  );

  // Random value of stochastic rounding, P1 and P2
  wire cell_sr_en_p3;
  wire [ERM_SR_W-1:0] cell_sr_rand_p3;

  erm_sr_lp u_sr (
      .clk        (clk),
      .sr_valid_p1(cell_ctl_p1[ERM_CTL_VALID]),
      .sr_valid_p2(cell_ctl_p2[ERM_CTL_VALID]),
      .sr_valid_p3(cell_ctl_p3[ERM_CTL_VALID]),
      .sr_stage   (cell_stage),
      .sr_lane    (cell_lane),
      .sr_en_p1   (cell_sr_p1),
      .sr_seed_p1 (cell_seed_p1),
      .sr_row_p1  (cell_row_p1),
      .sr_en_p3   (cell_sr_en_p3),
      .sr_rand_p3 (cell_sr_rand_p3),
      .sr_chk_p2  (cell_sr_chk_p2),
      .sr_chk_p3  (cell_sr_chk_p3)
  );

  // P3 round
  erm_round_lp u_round (
      .clk            (clk),
      .rnd_ctl_p3     (cell_ctl_p3),
      .rnd_mag_p3     (cell_mag_p3),
      .rnd_mag_res_p3 (cell_mag_res_p3),
      .rnd_sign_p3    (cell_sign_p3),
      .rnd_zero_p3    (cell_zero_p3),
      .rnd_lz_p3      (cell_lz_p3),
      .rnd_normal_p3  (cell_normal_p3),
      .rnd_below_p3   (cell_below_p3),
      .rnd_lshift_p3  (cell_lshift_p3),
      .rnd_rshift_p3  (cell_rshift_p3),
      .rnd_exp_base_p3(cell_exp_base_p3),
      .rnd_sticky_p3  (cell_sticky_p3),
      .rnd_nan_p3     (cell_nan_p3),
      .rnd_inf_p3     (cell_inf_p3),
      .rnd_inf_neg_p3 (cell_inf_neg_p3),
      .rnd_nv_p3      (cell_nv_p3),
      .rnd_zero_neg_p3(cell_zero_neg_p3),
      .rnd_sr_p3      (cell_sr_en_p3),
      .rnd_rand_p3    (cell_sr_rand_p3),
      .rnd_r_out      (cell_r_out),
      .rnd_rpar_out   (cell_rpar_out),
      .rnd_flags_out  (cell_flags_out),
      .rnd_chk_p3     (cell_rnd_chk_p3)
  );

endmodule
