// Bound checker for erm_cell_dp
module erm_cell_dp_sva (
    input logic clk,
    input logic rst_n,

    input logic [9:0] cell_ctl_m0,
    input logic [9:0] cell_ctl_m1,
    input logic [9:0] cell_ctl_m2,
    input logic [9:0] cell_ctl_p0,
    input logic [9:0] cell_ctl_p1,
    input logic [9:0] cell_ctl_p2,
    input logic [9:0] cell_ctl_p3,

    input logic [105:0] cell_mul_s_p0,
    input logic [105:0] cell_mul_c_p0,
    input logic         cell_mul_wrap_p0,
    input logic [ 52:0] cell_a_sig_m0,
    input logic [ 52:0] cell_b_sig_m0,
    input logic [164:0] cell_sig_p3,
    input logic         cell_lost_p3,
    input logic         cell_zero_p3,
    input logic [  1:0] cell_mul_res_p0,
    input logic [  1:0] cell_aln_res_p1,
    input logic [  1:0] cell_add_res_p2,
    input logic [  1:0] cell_nrm_res_p3,
    input logic         cell_nan_p2,
    input logic         cell_nv_p2,

    input logic [63:0] cell_r_out,
    input logic [ 7:0] cell_rpar_out,
    input logic [ 3:0] cell_flags_out,

    input logic [15:0] cell_chk_m0,
    input logic [15:0] cell_chk_m1,
    input logic [15:0] cell_chk_m2,
    input logic [15:0] cell_chk_p0,
    input logic [15:0] cell_chk_p1,
    input logic [15:0] cell_chk_p2,
    input logic [15:0] cell_chk_p3
);

  `include "erm_dpas_defs.vh"

  // Cell check types
  localparam logic [15:0] CELL_MASK = (16'd1 << ERM_CHK_APAR) | (16'd1 << ERM_CHK_BPAR)
      | (16'd1 << ERM_CHK_PPAR) | (16'd1 << ERM_CHK_MULRES) | (16'd1 << ERM_CHK_ALNRES)
      | (16'd1 << ERM_CHK_ADDRES) | (16'd1 << ERM_CHK_RNDRES);

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  wire valid_m0 = cell_ctl_m0[ERM_CTL_VALID];
  wire valid_m1 = cell_ctl_m1[ERM_CTL_VALID];
  wire valid_m2 = cell_ctl_m2[ERM_CTL_VALID];
  wire valid_p0 = cell_ctl_p0[ERM_CTL_VALID];
  wire valid_p1 = cell_ctl_p1[ERM_CTL_VALID];
  wire valid_p2 = cell_ctl_p2[ERM_CTL_VALID];
  wire valid_p3 = cell_ctl_p3[ERM_CTL_VALID];

  // An invalid operation always has a NaN result, so the invalid bit never
  // travels without the NaN bit
  a_nv_with_nan :
  assert property (@(posedge clk) disable iff (!rst_n) valid_p2 && cell_nv_p2 |-> cell_nan_p2);

  wire fp32_p3 = (cell_ctl_p3[ERM_CTL_FMT_LSB+:4] == ERM_FMT_FP32);
  wire fp64_p3 = (cell_ctl_p3[ERM_CTL_FMT_LSB+:4] == ERM_FMT_FP64);

  wire [7:0] rpar_calc;
  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < 8; byte_idx = byte_idx + 1) begin : g_rpar
      assign rpar_calc[byte_idx] = ^cell_r_out[8*byte_idx+:8];
    end
  endgenerate

  // Modes of the result row
  logic fp32_q;
  logic fp64_q;
  logic flush_q;

  always @(posedge clk) begin
    if (valid_p3) begin
      fp32_q  <= fp32_p3;
      fp64_q  <= fp64_p3;
      flush_q <= cell_ctl_p3[ERM_CTL_OUTFLUSH];
    end
  end

  wire r64_nan = (cell_r_out[62:52] == 11'h7FF) && (cell_r_out[51:0] != 52'd0);
  wire r64_denorm = (cell_r_out[62:52] == 11'd0) && (cell_r_out[51:0] != 52'd0);
  wire r32_nan = (cell_r_out[30:23] == 8'hFF) && (cell_r_out[22:0] != 23'd0);
  wire r32_denorm = (cell_r_out[30:23] == 8'd0) && (cell_r_out[22:0] != 23'd0);
  wire r_nan = fp32_q ? r32_nan : r64_nan;
  wire r_denorm = fp32_q ? r32_denorm : r64_denorm;

  // Shift-and-add product of the significands, kept apart from the Booth array
  function automatic [105:0] sva_product(input [52:0] x, input [52:0] y);
    sva_product = 106'd0;
    for (int index = 0; index < 53; index++) begin
      if (x[index]) sva_product = sva_product + ({53'd0, y} << index);
    end
  endfunction

  logic [105:0] prod_m1;
  logic [105:0] prod_m2;
  logic [105:0] prod_p0;

  always @(posedge clk) begin
    if (valid_m0) prod_m1 <= sva_product(cell_a_sig_m0, cell_b_sig_m0);
    if (valid_m1) prod_m2 <= prod_m1;
    if (valid_m2) prod_p0 <= prod_m2;
  end

  wire [106:0] pair_sum = {1'b0, cell_mul_s_p0} + {1'b0, cell_mul_c_p0};

  // Multiplier
  a_product :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm >= 3 && valid_p0 |-> pair_sum[105:0] == prod_p0 && pair_sum[106] == cell_mul_wrap_p0);

  // Check vectors
  a_chk_idle_m0 :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_m0 |-> cell_chk_m0 == 16'd0);
  a_chk_idle_p0 :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_p0 |-> cell_chk_p0 == 16'd0);
  a_chk_idle_later :
  assert property (@(posedge clk) disable iff (!rst_n)
      !valid_m1 && !valid_m2 && !cell_ctl_p1[ERM_CTL_VALID] && !cell_ctl_p2[ERM_CTL_VALID]
      && !valid_p3 |-> (cell_chk_m1 | cell_chk_m2 | cell_chk_p1 | cell_chk_p2 | cell_chk_p3)
      == 16'd0);
  a_chk_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((cell_chk_m0 | cell_chk_m1 | cell_chk_m2 | cell_chk_p0 | cell_chk_p1 | cell_chk_p2
        | cell_chk_p3) & ~CELL_MASK) == 16'd0);

  // Residue codes
  a_res_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!valid_p0 || cell_mul_res_p0 != 2'd3) && (!valid_p1 || cell_aln_res_p1 != 2'd3)
      && (!valid_p2 || cell_add_res_p2 != 2'd3) && (!valid_p3 || cell_nrm_res_p3 != 2'd3));

  // Normalized significand
  a_zero_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 && cell_zero_p3 |-> cell_sig_p3 == 165'd0 && !cell_lost_p3);

  // Result register
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_p3 |=> (warm >= 1 |-> $stable(
      cell_r_out
  ) && $stable(
      cell_rpar_out
  ) && $stable(
      cell_flags_out
  )));
  a_rpar :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 |=> (warm >= 1 |-> cell_rpar_out == rpar_calc));
  a_fp32_high_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 && fp32_p3 |=> (warm >= 1 |-> cell_r_out[63:32] == 32'd0));
  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 |=> (warm >= 1 |->
          !r_nan || cell_r_out == (fp32_q ? {32'd0, ERM_FP32_QNAN} : ERM_FP64_QNAN)));
  a_nv_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 |=> (warm >= 1 |-> !cell_flags_out[ERM_FLAG_NV] || r_nan));
  a_of_nx :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 |=> (warm >= 1 |-> !cell_flags_out[ERM_FLAG_OF] || cell_flags_out[ERM_FLAG_NX]));
  a_uf_nx :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 |=> (warm >= 1 |-> !cell_flags_out[ERM_FLAG_UF] || cell_flags_out[ERM_FLAG_NX]));
  a_flush_no_denorm :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 && cell_ctl_p3[ERM_CTL_OUTFLUSH] |=> (warm >= 1 |-> !r_denorm));

  // Coverage
  c_fp64 :
  cover property (@(posedge clk) valid_p3 && fp64_p3);
  c_fp32 :
  cover property (@(posedge clk) valid_p3 && fp32_p3);
  c_back_to_back :
  cover property (@(posedge clk) valid_p3 ##1 valid_p3 ##1 valid_p3 && warm >= 2);
  c_bubble :
  cover property (@(posedge clk) valid_p3 ##1 !valid_p3 ##1 valid_p3 && warm >= 2);
  c_wrap :
  cover property (@(posedge clk) valid_p0 && cell_mul_wrap_p0);
  c_below_grid :
  cover property (@(posedge clk) valid_p3 && cell_lost_p3);
  c_nan :
  cover property (@(posedge clk) valid_p3 ##1 r_nan && warm >= 1);
  c_of :
  cover property (@(posedge clk) valid_p3 ##1 cell_flags_out[ERM_FLAG_OF] && warm >= 1);
  c_uf :
  cover property (@(posedge clk) valid_p3 ##1 cell_flags_out[ERM_FLAG_UF] && warm >= 1);
  c_denorm :
  cover property (@(posedge clk) valid_p3 ##1 r_denorm && warm >= 1);
  c_flushed :
  cover property (@(posedge clk) valid_p3 ##1 flush_q && cell_flags_out[ERM_FLAG_UF]
      && cell_r_out[62:0] == 63'd0 && warm >= 1);
  c_neg_zero :
  cover property (@(posedge clk) valid_p3 ##1 fp64_q && cell_r_out == 64'h8000_0000_0000_0000
      && warm >= 1);
  c_apar :
  cover property (@(posedge clk) cell_chk_m0[ERM_CHK_APAR]);
  c_bpar :
  cover property (@(posedge clk) cell_chk_m0[ERM_CHK_BPAR]);
  c_ppar :
  cover property (@(posedge clk) cell_chk_p0[ERM_CHK_PPAR]);
  c_mulres :
  cover property (@(posedge clk) cell_chk_m1[ERM_CHK_MULRES] || cell_chk_p0[ERM_CHK_MULRES]);
  c_alnres :
  cover property (@(posedge clk) cell_chk_m1[ERM_CHK_ALNRES] || cell_chk_m2[ERM_CHK_ALNRES]
      || cell_chk_p0[ERM_CHK_ALNRES] || cell_chk_p1[ERM_CHK_ALNRES]);
  c_addres :
  cover property (@(posedge clk) cell_chk_p2[ERM_CHK_ADDRES]);
  c_rndres :
  cover property (@(posedge clk) cell_chk_p3[ERM_CHK_RNDRES]);

endmodule

bind erm_cell_dp erm_cell_dp_sva u_erm_cell_dp_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .cell_ctl_m0     (cell_ctl_m0),
    .cell_ctl_m1     (cell_ctl_m1),
    .cell_ctl_m2     (cell_ctl_m2),
    .cell_ctl_p0     (cell_ctl_p0),
    .cell_ctl_p1     (cell_ctl_p1),
    .cell_ctl_p2     (cell_ctl_p2),
    .cell_ctl_p3     (cell_ctl_p3),
    .cell_mul_s_p0   (cell_mul_s_p0),
    .cell_mul_c_p0   (cell_mul_c_p0),
    .cell_mul_wrap_p0(cell_mul_wrap_p0),
    .cell_a_sig_m0   (cell_a_sig_m0),
    .cell_b_sig_m0   (cell_b_sig_m0),
    .cell_sig_p3     (cell_sig_p3),
    .cell_lost_p3    (cell_lost_p3),
    .cell_zero_p3    (cell_zero_p3),
    .cell_mul_res_p0 (cell_mul_res_p0),
    .cell_aln_res_p1 (cell_aln_res_p1),
    .cell_add_res_p2 (cell_add_res_p2),
    .cell_nrm_res_p3 (cell_nrm_res_p3),
    .cell_nan_p2     (cell_nan_p2),
    .cell_nv_p2      (cell_nv_p2),
    .cell_r_out      (cell_r_out),
    .cell_rpar_out   (cell_rpar_out),
    .cell_flags_out  (cell_flags_out),
    .cell_chk_m0     (cell_chk_m0),
    .cell_chk_m1     (cell_chk_m1),
    .cell_chk_m2     (cell_chk_m2),
    .cell_chk_p0     (cell_chk_p0),
    .cell_chk_p1     (cell_chk_p1),
    .cell_chk_p2     (cell_chk_p2),
    .cell_chk_p3     (cell_chk_p3)
);
