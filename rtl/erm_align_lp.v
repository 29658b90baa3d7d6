// LP addend preparation over steps P0 and P1. P0 resolves the carry-save
// products (or sums them exactly for E2M1 and MXINT8), unpacks the incoming
// partial, merges the special values and finds the largest field top E after
// adding the scale sum to the product tops. P1 shifts every addend into the
// 48-bit window below E, ORs its shifted-out bits into bit 0, and hands the
// adder two's complement terms with their +1 carries kept apart.
module erm_align_lp (
    input wire clk,

    // Step controls
    input wire [9:0] aln_ctl_p0,
    input wire [9:0] aln_ctl_p1,
    input wire [9:0] aln_ctl_p2,

    // Carry-save products, P0
    input wire [95:0] aln_mul_s_p0,
    input wire [95:0] aln_mul_c_p0,
    input wire [ 7:0] aln_mul_res_p0,

    // Product side data, P0
    input wire [39:0] aln_prod_exp_p0,
    input wire [ 3:0] aln_prod_sign_p0,
    input wire        aln_nan_p0,
    input wire        aln_snan_p0,
    input wire        aln_inv_p0,
    input wire        aln_inf_pos_p0,
    input wire        aln_inf_neg_p0,
    input wire        aln_zero_neg_p0,
    input wire [ 9:0] aln_scale_sum_p0,
    input wire        aln_scale_nan_p0,

    // Incoming partial, P0
    input wire [31:0] aln_part_p0,

    // Adder terms and row summary
    output reg [259:0] aln_term_p2,
    output reg [  4:0] aln_inc_p2,
    output reg         aln_sticky_p2,
    output reg [  9:0] aln_top_p2,
    output reg         aln_nan_p2,
    output reg         aln_inf_p2,
    output reg         aln_inf_neg_p2,
    output reg         aln_nv_p2,
    output reg         aln_zero_neg_p2,

    // Term residues and checks
    output reg  [9:0] aln_term_res_p2,
    output wire       aln_chk_p1,
    output wire       aln_chk_p2
);

  `include "erm_dpas_defs.vh"
  `include "erm_mod3.vh"

  localparam integer PRODS = 4;
  localparam integer TERMS = PRODS + 1;
  localparam integer PROD_W = 24;
  localparam integer TOP_W = 10;
  localparam integer WIN = ERM_LP_WIN;
  localparam integer SUM_W = ERM_LP_SUM_W;
  localparam integer SHIFT_W = 6;

  // Field top of the partial, T + 512 = ec + 386
  localparam [TOP_W-1:0] PART_TOP_OFS = 10'd386;

  // Field tops of the exact product sums before the scale sum, 512 plus
  // ERM_MX_TOP_E2M1 and ERM_MX_TOP_INT8
  localparam [TOP_W-1:0] SUM_TOP_E2M1 = 10'd521;
  localparam [TOP_W-1:0] SUM_TOP_INT8 = 10'd517;

  // Significand widths of the sums, which sit at the window top
  localparam integer SUM_SIG_E2M1 = ERM_MX_TOP_E2M1 + 2;
  localparam integer SUM_SIG_INT8 = ERM_MX_TOP_INT8 + 12;

  // Step P0

  wire aln_valid_p0 = aln_ctl_p0[ERM_CTL_VALID];
  wire [3:0] aln_fmt_p0 = aln_ctl_p0[ERM_CTL_FMT_LSB+:4];
  wire aln_in_flush_p0 = aln_ctl_p0[ERM_CTL_INFLUSH];
  wire aln_mx_p0 = aln_ctl_p0[ERM_CTL_MX];
  wire aln_int8_p0 = (aln_fmt_p0 == ERM_FMT_INT8);
  wire aln_e2m1_p0 = (aln_fmt_p0 == ERM_FMT_E2M1);
  wire aln_mxint8_p0 = aln_int8_p0 & aln_mx_p0;
  wire aln_sum_fmt_p0 = aln_e2m1_p0 | aln_mxint8_p0;
  wire aln_int_p0 = (aln_int8_p0 & ~aln_mx_p0) | (aln_fmt_p0 == ERM_FMT_INT4);
  wire aln_half_p0 = (aln_fmt_p0 == ERM_FMT_BF16) | (aln_fmt_p0 == ERM_FMT_FP16);
  wire aln_byte_p0 = (aln_fmt_p0 == ERM_FMT_E4M3) | (aln_fmt_p0 == ERM_FMT_E5M2)
      | (aln_fmt_p0 == ERM_FMT_E2M3) | (aln_fmt_p0 == ERM_FMT_E3M2);
  wire [PRODS-1:0] aln_used_p0 = {{2{aln_byte_p0}}, {2{aln_half_p0 | aln_byte_p0}}};

  // Product resolve
  wire [PRODS*PROD_W-1:0] aln_prod_p0;

  genvar prod;
  generate
    for (prod = 0; prod < PRODS; prod = prod + 1) begin : g_resolve
      assign aln_prod_p0[PROD_W*prod+:PROD_W] = aln_mul_s_p0[PROD_W*prod+:PROD_W]
          + aln_mul_c_p0[PROD_W*prod+:PROD_W];
    end
  endgenerate

  // Exact product sum of E2M1 (the dot pair in slot 0) and MXINT8 (all four
  // slice pairs), modulo 2^24
  function automatic [2*PROD_W-1:0] csa_row;
    input [PROD_W-1:0] x;
    input [PROD_W-1:0] y;
    input [PROD_W-1:0] z;
    begin
      csa_row = {
        (x[PROD_W-2:0] & y[PROD_W-2:0]) | (x[PROD_W-2:0] & z[PROD_W-2:0])
          | (y[PROD_W-2:0] & z[PROD_W-2:0]),
        1'b0,
        x ^ y ^ z
      };
    end
  endfunction

  wire [PROD_W-1:0] aln_s0_p0 = aln_mul_s_p0[0*PROD_W+:PROD_W];
  wire [PROD_W-1:0] aln_c0_p0 = aln_mul_c_p0[0*PROD_W+:PROD_W];
  wire [2*PROD_W-1:0] aln_row1_p0 = csa_row(aln_s0_p0, aln_c0_p0, aln_mul_s_p0[1*PROD_W+:PROD_W]);
  wire [2*PROD_W-1:0] aln_row2_p0 = csa_row(
      aln_mul_c_p0[1*PROD_W+:PROD_W], aln_mul_s_p0[2*PROD_W+:PROD_W], aln_mul_c_p0[2*PROD_W+:PROD_W]
  );
  wire [2*PROD_W-1:0] aln_row3_p0 = csa_row(
      aln_row1_p0[PROD_W-1:0], aln_row1_p0[2*PROD_W-1:PROD_W], aln_row2_p0[PROD_W-1:0]
  );
  wire [2*PROD_W-1:0] aln_row4_p0 = csa_row(
      aln_row2_p0[2*PROD_W-1:PROD_W], aln_mul_s_p0[3*PROD_W+:PROD_W], aln_mul_c_p0[3*PROD_W+:PROD_W]
  );
  wire [2*PROD_W-1:0] aln_row5_p0 = csa_row(
      aln_row3_p0[PROD_W-1:0], aln_row3_p0[2*PROD_W-1:PROD_W], aln_row4_p0[PROD_W-1:0]
  );
  wire [2*PROD_W-1:0] aln_row6_p0 = csa_row(
      aln_row5_p0[PROD_W-1:0], aln_row5_p0[2*PROD_W-1:PROD_W], aln_row4_p0[2*PROD_W-1:PROD_W]
  );

  wire [PROD_W-1:0] aln_sum_s_p0 = aln_mxint8_p0 ? aln_row6_p0[PROD_W-1:0] : aln_s0_p0;
  wire [PROD_W-1:0] aln_sum_c_p0 = aln_mxint8_p0 ? aln_row6_p0[2*PROD_W-1:PROD_W] : aln_c0_p0;

  // Magnitude from P and P - 1 side by side, as -P = ~(P - 1)
  wire [2*PROD_W-1:0] aln_dec_p0 = csa_row(aln_sum_s_p0, aln_sum_c_p0, {PROD_W{1'b1}});
  wire [PROD_W-1:0] aln_sum_p0 = aln_sum_s_p0 + aln_sum_c_p0;
  wire [PROD_W-1:0] aln_sum_m1_p0 = aln_dec_p0[PROD_W-1:0] + aln_dec_p0[2*PROD_W-1:PROD_W];
  wire aln_sum_neg_p0 = aln_sum_p0[PROD_W-1];
  wire [PROD_W-1:0] aln_sum_mag_p0 = aln_sum_neg_p0 ? ~aln_sum_m1_p0 : aln_sum_p0;

  // A zero sum is found from the pair without the carry chain. s + c is zero
  // modulo 2^24 exactly when every bit of s ^ c equals s | c one place below,
  // which is then the carry into that bit.
  wire aln_sum_zero_p0 = ~|((aln_sum_s_p0 ^ aln_sum_c_p0)
      ^ {aln_sum_s_p0[PROD_W-2:0] | aln_sum_c_p0[PROD_W-2:0], 1'b0});

  // Residue of the magnitude from the slice or dot residues
  wire [1:0] aln_quad_res_p0 = erm_mod3_add(
      erm_mod3_add(
          aln_mul_res_p0[1:0], aln_mul_res_p0[3:2]
      ),
      erm_mod3_add(
          aln_mul_res_p0[5:4], aln_mul_res_p0[7:6])
  );
  wire [1:0] aln_sum_res_p0 = aln_mxint8_p0 ? aln_quad_res_p0 : aln_mul_res_p0[1:0];
  wire [1:0] aln_sum_mag_res_p0 = aln_sum_neg_p0 ? erm_mod3_sub(
      2'd0, aln_sum_res_p0
  ) : aln_sum_res_p0;

  wire [PROD_W-1:0] aln_prod0_p0 = aln_sum_fmt_p0 ? aln_sum_mag_p0 : aln_prod_p0[PROD_W-1:0];
  wire [1:0] aln_res0_p0 = aln_sum_fmt_p0 ? aln_sum_mag_res_p0 : aln_mul_res_p0[1:0];

  // Partial unpack
  wire aln_part_sign_p0 = aln_part_p0[31];
  wire [7:0] aln_part_exp_p0 = aln_part_p0[30:23];
  wire [22:0] aln_part_frac_p0 = aln_part_p0[22:0];
  wire aln_part_denorm_p0 = ~|aln_part_exp_p0;
  wire aln_part_max_p0 = &aln_part_exp_p0;
  wire aln_part_zero_p0 = aln_part_denorm_p0 & (aln_in_flush_p0 | ~|aln_part_frac_p0);
  wire aln_part_nan_p0 = aln_part_max_p0 & |aln_part_frac_p0;
  wire aln_part_snan_p0 = aln_part_nan_p0 & ~aln_part_frac_p0[22];
  wire aln_part_inf_p0 = aln_part_max_p0 & ~|aln_part_frac_p0;
  wire [23:0] aln_part_sig_p0 = aln_part_zero_p0 ? 24'd0 : {~aln_part_denorm_p0, aln_part_frac_p0};
  wire [TOP_W-1:0] aln_part_top_p0 = aln_part_zero_p0 ? {TOP_W{1'b0}}
      : {2'd0, aln_part_denorm_p0 ? 8'd1 : aln_part_exp_p0} + PART_TOP_OFS;

  // Product field tops with the scale sum, which is zero without mx. A zero
  // product keeps top 0.
  wire [TOP_W-1:0] aln_sum_top_p0 = (aln_e2m1_p0 ? SUM_TOP_E2M1 : SUM_TOP_INT8) + aln_scale_sum_p0;
  wire [TERMS*TOP_W-1:0] aln_tops_p0;

  generate
    for (prod = 0; prod < PRODS; prod = prod + 1) begin : g_prod_top
      wire [TOP_W-1:0] aln_exp_p0 = aln_prod_exp_p0[TOP_W*prod+:TOP_W];
      wire [TOP_W-1:0] aln_scaled_p0 = aln_exp_p0 + aln_scale_sum_p0;
      wire aln_live_p0 = aln_used_p0[prod] & |aln_exp_p0;

      if (prod == 0) begin : g_sum_slot
        assign aln_tops_p0[TOP_W*prod+:TOP_W] = aln_sum_fmt_p0
            ? (aln_sum_zero_p0 ? {TOP_W{1'b0}} : aln_sum_top_p0)
            : (aln_live_p0 ? aln_scaled_p0 : {TOP_W{1'b0}});
      end else begin : g_prod_slot
        assign aln_tops_p0[TOP_W*prod+:TOP_W] = aln_live_p0 ? aln_scaled_p0 : {TOP_W{1'b0}};
      end
    end
  endgenerate
  assign aln_tops_p0[TOP_W*PRODS+:TOP_W] = aln_part_top_p0;

  // Largest field top, by pairwise compares so that the select is one level deep.
  // Each pair is compared once, and the lower term wins a tie.
  wire [TERMS-1:0] aln_top_sel_p0;
  wire [TOP_W-1:0] aln_top_pick_p0[0:TERMS];
  wire [TERMS*TERMS-1:0] aln_above_p0;

  genvar term;
  genvar other;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_top_sel
      wire [TOP_W-1:0] aln_mine_p0 = aln_tops_p0[TOP_W*term+:TOP_W];
      wire [TERMS-1:0] aln_wins_p0;
      for (other = 0; other < TERMS; other = other + 1) begin : g_cmp
        if (other < term) begin : g_lower
          assign aln_above_p0[TERMS*term+other] = aln_mine_p0 > aln_tops_p0[TOP_W*other+:TOP_W];
          assign aln_wins_p0[other] = aln_above_p0[TERMS*term+other];
        end else if (other > term) begin : g_upper
          assign aln_above_p0[TERMS*term+other] = 1'b0;
          assign aln_wins_p0[other] = ~aln_above_p0[TERMS*other+term];
        end else begin : g_self
          assign aln_above_p0[TERMS*term+other] = 1'b0;
          assign aln_wins_p0[other] = 1'b1;
        end
      end
      assign aln_top_sel_p0[term] = &aln_wins_p0;
      assign aln_top_pick_p0[term+1] = aln_top_pick_p0[term]
          | ({TOP_W{aln_top_sel_p0[term]}} & aln_mine_p0);
    end
  endgenerate
  assign aln_top_pick_p0[0] = {TOP_W{1'b0}};

  // Special values. A NaN scale is a quiet NaN operand of every product.
  wire aln_any_nan_p0 = aln_nan_p0 | aln_part_nan_p0;
  wire aln_all_nan_p0 = aln_any_nan_p0 | aln_scale_nan_p0;
  wire aln_any_snan_p0 = aln_snan_p0 | aln_part_snan_p0;
  wire aln_any_inf_pos_p0 = aln_inf_pos_p0 | (aln_part_inf_p0 & ~aln_part_sign_p0);
  wire aln_any_inf_neg_p0 = aln_inf_neg_p0 | (aln_part_inf_p0 & aln_part_sign_p0);
  wire aln_any_inf_both_p0 = aln_any_inf_pos_p0 & aln_any_inf_neg_p0;
  wire aln_res_nan_p0 = ~aln_int_p0 & (aln_all_nan_p0 | aln_inv_p0 | aln_any_inf_both_p0);
  wire aln_res_inf_p0 = ~aln_int_p0 & ~aln_res_nan_p0 & (aln_any_inf_pos_p0 | aln_any_inf_neg_p0);
  wire aln_res_nv_p0 = ~aln_int_p0
      & (aln_any_snan_p0 | aln_inv_p0 | (~aln_all_nan_p0 & aln_any_inf_both_p0));
  wire aln_res_zero_neg_p0 = aln_zero_neg_p0 & aln_part_zero_p0 & aln_part_sign_p0;

  // Registered partial and residue
  wire [31:0] aln_part_load_p0 = aln_int_p0 ? aln_part_p0 : {8'd0, aln_part_sig_p0};
  wire [1:0] aln_part_res_p0;

  erm_mod3 #(
      .WIDTH(32)
  ) u_part_res (
      .mod3_in (aln_part_load_p0),
      .mod3_out(aln_part_res_p0)
  );

  // P0 to P1 registers
  reg [PRODS*PROD_W-1:0] aln_prod_p1;
  reg [PRODS*2-1:0] aln_mul_res_p1;
  reg [PRODS-1:0] aln_prod_neg_p1;
  reg [PRODS*TOP_W-1:0] aln_prod_top_p1;
  reg [31:0] aln_part_p1;
  reg [1:0] aln_part_res_p1;
  reg aln_part_sign_p1;
  reg [TOP_W-1:0] aln_part_top_p1;
  reg [TOP_W-1:0] aln_top_p1;
  reg aln_nan_p1;
  reg aln_inf_p1;
  reg aln_inf_neg_p1;
  reg aln_nv_p1;
  reg aln_zero_neg_p1;
  reg aln_side_par_p1;

  wire [PRODS-1:0] aln_prod_neg_p0 = aln_sum_fmt_p0 ? {{(PRODS - 1) {1'b0}}, aln_sum_neg_p0}
      : aln_used_p0 & aln_prod_sign_p0;
  wire [TOP_W-1:0] aln_top_p0 = aln_top_pick_p0[TERMS];

  always @(posedge clk) begin
    if (aln_valid_p0) begin
      aln_prod_p1 <= {aln_prod_p0[PRODS*PROD_W-1:PROD_W], aln_prod0_p0};
      aln_mul_res_p1 <= {aln_mul_res_p0[PRODS*2-1:2], aln_res0_p0};
      aln_prod_neg_p1 <= aln_prod_neg_p0;
      aln_prod_top_p1 <= aln_tops_p0[PRODS*TOP_W-1:0];
      aln_part_p1 <= aln_part_load_p0;
      aln_part_res_p1 <= aln_part_res_p0;
      aln_part_sign_p1 <= aln_part_sign_p0;
      aln_part_top_p1 <= aln_part_top_p0;
      aln_top_p1 <= aln_top_p0;
      aln_nan_p1 <= aln_res_nan_p0;
      aln_inf_p1 <= aln_res_inf_p0;
      aln_inf_neg_p1 <= aln_any_inf_neg_p0;
      aln_nv_p1 <= aln_res_nv_p0;
      aln_zero_neg_p1 <= aln_res_zero_neg_p0;
      aln_side_par_p1 <= ^{
        aln_prod_neg_p0,
        aln_tops_p0[PRODS*TOP_W-1:0],
        aln_part_sign_p0,
        aln_part_top_p0,
        aln_top_p0,
        aln_res_nan_p0,
        aln_res_inf_p0,
        aln_any_inf_neg_p0,
        aln_res_nv_p0,
        aln_res_zero_neg_p0
      };
    end
  end

  // Step P1

  wire aln_valid_p1 = aln_ctl_p1[ERM_CTL_VALID];
  wire [3:0] aln_fmt_p1 = aln_ctl_p1[ERM_CTL_FMT_LSB+:4];
  wire aln_mx_p1 = aln_ctl_p1[ERM_CTL_MX];
  wire aln_int8_p1 = (aln_fmt_p1 == ERM_FMT_INT8) & ~aln_mx_p1;
  wire aln_mxint8_p1 = (aln_fmt_p1 == ERM_FMT_INT8) & aln_mx_p1;
  wire aln_int4_p1 = (aln_fmt_p1 == ERM_FMT_INT4);
  wire aln_e2m1_p1 = (aln_fmt_p1 == ERM_FMT_E2M1);
  wire aln_int_p1 = aln_int8_p1 | aln_int4_p1;
  wire aln_bf16_p1 = (aln_fmt_p1 == ERM_FMT_BF16);
  wire aln_fp16_p1 = (aln_fmt_p1 == ERM_FMT_FP16);
  wire aln_m3_p1 = (aln_fmt_p1 == ERM_FMT_E4M3) | (aln_fmt_p1 == ERM_FMT_E2M3);
  wire aln_m2_p1 = (aln_fmt_p1 == ERM_FMT_E5M2) | (aln_fmt_p1 == ERM_FMT_E3M2);
  wire aln_sum_fmt_p1 = aln_e2m1_p1 | aln_mxint8_p1;
  wire aln_quad_p1 = aln_m3_p1 | aln_m2_p1 | aln_int8_p1;
  wire aln_low_used_p1 = aln_quad_p1 | aln_bf16_p1 | aln_fp16_p1;
  wire [PRODS-1:0] aln_used_p1 = {
    {2{aln_quad_p1}}, aln_low_used_p1, aln_low_used_p1 | aln_int4_p1 | aln_sum_fmt_p1
  };

  // Product resolve check
  wire [PRODS-1:0] aln_prod_err_p1;

  generate
    for (prod = 0; prod < PRODS; prod = prod + 1) begin : g_prod_chk
      wire [PROD_W-1:0] aln_raw_p1 = aln_prod_p1[PROD_W*prod+:PROD_W];
      wire [1:0] aln_raw_res_p1;

      erm_mod3 #(
          .WIDTH(PROD_W)
      ) u_prod_res (
          .mod3_in (aln_raw_p1),
          .mod3_out(aln_raw_res_p1)
      );

      // 2^24 is 1 modulo 3, so the sign bit of the 24-bit pattern adds one
      assign aln_prod_err_p1[prod] = aln_used_p1[prod] & (aln_raw_res_p1 != erm_mod3_add(
          aln_mul_res_p1[2*prod+:2], {1'b0, aln_raw_p1[PROD_W-1]}
      ));
    end
  endgenerate

  wire aln_side_err_p1 = ^{
    aln_side_par_p1,
    aln_prod_neg_p1,
    aln_prod_top_p1,
    aln_part_sign_p1,
    aln_part_top_p1,
    aln_top_p1,
    aln_nan_p1,
    aln_inf_p1,
    aln_inf_neg_p1,
    aln_nv_p1,
    aln_zero_neg_p1
  };

  assign aln_chk_p1 = aln_valid_p1 & (|aln_prod_err_p1 | aln_side_err_p1);

  // Significands at the window top
  wire [TERMS*WIN-1:0] aln_sig_top_p1;
  wire [TERMS*TOP_W-1:0] aln_term_top_p1 = {aln_part_top_p1, aln_prod_top_p1};
  wire [TERMS-1:0] aln_term_neg_p1 = {aln_part_sign_p1, aln_prod_neg_p1};

  generate
    for (prod = 0; prod < PRODS; prod = prod + 1) begin : g_place
      wire [21:0] aln_prod_sig_p1 = aln_prod_p1[PROD_W*prod+:22];
      wire aln_bf16_used_p1 = (prod < 2) & aln_bf16_p1;
      wire aln_fp16_used_p1 = (prod < 2) & aln_fp16_p1;
      wire aln_e2m1_used_p1 = (prod == 0) & aln_e2m1_p1;
      wire aln_mxint8_used_p1 = (prod == 0) & aln_mxint8_p1;

      assign aln_sig_top_p1[WIN*prod+:WIN] =
          ({WIN{aln_bf16_used_p1}} & {aln_prod_sig_p1[15:0], 32'd0})
          | ({WIN{aln_fp16_used_p1}} & {aln_prod_sig_p1[21:0], 26'd0})
          | ({WIN{aln_m3_p1}} & {aln_prod_sig_p1[7:0], 40'd0})
          | ({WIN{aln_m2_p1}} & {aln_prod_sig_p1[5:0], 42'd0})
          | ({WIN{aln_e2m1_used_p1}} & {
        aln_prod_sig_p1[SUM_SIG_E2M1-1:0], {(WIN - SUM_SIG_E2M1) {1'b0}}
      }) | ({WIN{aln_mxint8_used_p1}} & {
        aln_prod_sig_p1[SUM_SIG_INT8-1:0], {(WIN - SUM_SIG_INT8) {1'b0}}
      });
    end
  endgenerate
  assign aln_sig_top_p1[WIN*PRODS+:WIN] = {aln_part_p1[23:0], 24'd0};

  // The element products and the partial move up by an even distance, so the
  // window keeps their residue. The exact sums move up by 37 (E2M1) or 31
  // (MXINT8) places, which doubles the residue.
  wire [TERMS*2-1:0] aln_win_res_p1;

  generate
    for (prod = 0; prod < PRODS; prod = prod + 1) begin : g_win_res
      wire [1:0] aln_used_res_p1 = (aln_used_p1[prod] & ~aln_int_p1)
          ? aln_mul_res_p1[2*prod+:2] : 2'd0;
      if (prod == 0) begin : g_sum_res
        assign aln_win_res_p1[2*prod+:2] = aln_sum_fmt_p1 ? erm_mod3_sub(
            2'd0, aln_used_res_p1
        ) : aln_used_res_p1;
      end else begin : g_prod_res
        assign aln_win_res_p1[2*prod+:2] = aln_used_res_p1;
      end
    end
  endgenerate
  assign aln_win_res_p1[2*PRODS+:2] = aln_part_res_p1;

  // Alignment with per-term sticky
  wire [TERMS-1:0] aln_sticky_p1;
  wire [TERMS*SUM_W-1:0] aln_term_p1;
  wire [TERMS-1:0] aln_inc_p1;
  wire [TERMS*2-1:0] aln_term_res_p1;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_align
      wire [WIN-1:0] aln_win_p1 = aln_sig_top_p1[WIN*term+:WIN];
      wire [TOP_W-1:0] aln_shift_p1 = aln_top_p1 - aln_term_top_p1[TOP_W*term+:TOP_W];
      wire aln_far_p1 = |aln_shift_p1[TOP_W-1:SHIFT_W];
      wire [WIN-1:0] aln_lost_mask_p1 = ~({WIN{1'b1}} << aln_shift_p1[SHIFT_W-1:0]);
      wire [WIN-1:0] aln_kept_p1 = aln_far_p1 ? {WIN{1'b0}}
          : (aln_win_p1 >> aln_shift_p1[SHIFT_W-1:0]);
      wire aln_lost_p1 = aln_far_p1 ? |aln_win_p1 : |(aln_win_p1 & aln_lost_mask_p1);
      wire [SUM_W-1:0] aln_mag_p1 = {
        {(SUM_W - WIN) {1'b0}}, aln_kept_p1[WIN-1:1], aln_kept_p1[0] | aln_lost_p1
      };
      wire [SUM_W-1:0] aln_fterm_p1 = aln_term_neg_p1[term] ? ~aln_mag_p1 : aln_mag_p1;
      wire [SUM_W-1:0] aln_iterm_p1;
      wire [1:0] aln_ires_p1;

      // Residue of the aligned term, predicted beside the shifter. The window
      // is kept * 2^shift + dropped, and 2^shift is its own inverse modulo 3.
      wire [WIN-1:0] aln_drop_mask_p1 = aln_far_p1 ? {WIN{1'b1}} : aln_lost_mask_p1;
      wire [WIN-1:0] aln_first_mask_p1 = aln_far_p1 ? {WIN{1'b0}}
          : ({aln_lost_mask_p1[WIN-2:0], 1'b1} & ~aln_lost_mask_p1);
      wire aln_kept_lsb_p1 = |(aln_win_p1 & aln_first_mask_p1);
      wire [1:0] aln_drop_res_p1;

      erm_mod3 #(
          .WIDTH(WIN)
      ) u_drop_res (
          .mod3_in (aln_win_p1 & aln_drop_mask_p1),
          .mod3_out(aln_drop_res_p1)
      );

      wire [1:0] aln_kept_res_p1 = erm_mod3_mul(
          erm_mod3_sub(aln_win_res_p1[2*term+:2], aln_drop_res_p1), erm_mod3_pow2(aln_shift_p1[0])
      );
      wire [1:0] aln_mag_res_p1 = erm_mod3_add(
          aln_kept_res_p1, {1'b0, aln_lost_p1 & ~aln_kept_lsb_p1}
      );

      // The one's complement over 52 bits negates the residue, as 2^52 - 1 is
      // a multiple of 3
      wire [1:0] aln_fres_p1 = aln_term_neg_p1[term] ? erm_mod3_sub(
          2'd0, aln_mag_res_p1
      ) : aln_mag_res_p1;

      // Sign extension of the 24-bit product adds 2^52 - 2^24 and that of the
      // 32-bit partial 2^52 - 2^32, both multiples of 3. INT4 uses product 0
      // alone, and the held slices behind the others are zeroed here.
      if (term < PRODS) begin : g_int_prod
        wire [PROD_W-1:0] aln_raw_p1 = aln_prod_p1[PROD_W*term+:PROD_W];
        wire [SUM_W-1:0] aln_ext_p1 = {{(SUM_W - PROD_W) {aln_raw_p1[PROD_W-1]}}, aln_raw_p1};
        wire [1:0] aln_ext_res_p1 = erm_mod3_add(
            aln_mul_res_p1[2*term+:2], {1'b0, aln_raw_p1[PROD_W-1]}
        );
        assign aln_iterm_p1 = aln_used_p1[term] ? aln_ext_p1 : {SUM_W{1'b0}};
        assign aln_ires_p1  = aln_used_p1[term] ? aln_ext_res_p1 : 2'd0;
      end else begin : g_int_part
        assign aln_iterm_p1 = {{(SUM_W - 32) {aln_part_p1[31]}}, aln_part_p1};
        assign aln_ires_p1  = aln_part_res_p1;
      end

      assign aln_sticky_p1[term] = aln_lost_p1;
      assign aln_term_p1[SUM_W*term+:SUM_W] = aln_int_p1 ? aln_iterm_p1 : aln_fterm_p1;
      assign aln_inc_p1[term] = ~aln_int_p1 & aln_term_neg_p1[term];
      assign aln_term_res_p1[2*term+:2] = aln_int_p1 ? aln_ires_p1 : aln_fres_p1;
    end
  endgenerate

  // P1 to P2 registers
  reg  aln_side_par_p2;

  wire aln_sticky_any_p1 = ~aln_int_p1 & |aln_sticky_p1;

  always @(posedge clk) begin
    if (aln_valid_p1) begin
      aln_term_p2 <= aln_term_p1;
      aln_term_res_p2 <= aln_term_res_p1;
      aln_inc_p2 <= aln_inc_p1;
      aln_sticky_p2 <= aln_sticky_any_p1;
      aln_top_p2 <= aln_top_p1;
      aln_nan_p2 <= aln_nan_p1;
      aln_inf_p2 <= aln_inf_p1;
      aln_inf_neg_p2 <= aln_inf_neg_p1;
      aln_nv_p2 <= aln_nv_p1;
      aln_zero_neg_p2 <= aln_zero_neg_p1;
      aln_side_par_p2 <= ^{
        aln_inc_p1,
        aln_sticky_any_p1,
        aln_top_p1,
        aln_nan_p1,
        aln_inf_p1,
        aln_inf_neg_p1,
        aln_nv_p1,
        aln_zero_neg_p1
      };
    end
  end

  // P2 term and summary checks
  wire aln_valid_p2 = aln_ctl_p2[ERM_CTL_VALID];
  wire [TERMS-1:0] aln_term_err_p2;

  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term_chk
      wire [1:0] aln_term_res_chk_p2;

      erm_mod3 #(
          .WIDTH(SUM_W)
      ) u_term_res (
          .mod3_in (aln_term_p2[SUM_W*term+:SUM_W]),
          .mod3_out(aln_term_res_chk_p2)
      );

      assign aln_term_err_p2[term] = aln_term_res_chk_p2 != aln_term_res_p2[2*term+:2];
    end
  endgenerate

  wire aln_side_err_p2 = ^{
    aln_side_par_p2,
    aln_inc_p2,
    aln_sticky_p2,
    aln_top_p2,
    aln_nan_p2,
    aln_inf_p2,
    aln_inf_neg_p2,
    aln_nv_p2,
    aln_zero_neg_p2
  };

  assign aln_chk_p2 = aln_valid_p2 & (|aln_term_err_p2 | aln_side_err_p2);

endmodule
