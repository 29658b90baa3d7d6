// Bound checker for erm_cell_lp
module erm_cell_lp_sva (
    input logic clk,
    input logic rst_n,

    input logic [9:0] cell_ctl_m0,
    input logic [9:0] cell_ctl_p3,

    input logic [3:0] cell_mul_en_m0,
    input logic [3:0] cell_mul_en_m1,
    input logic       cell_normal_p3,
    input logic       cell_below_p3,

    input logic [31:0] cell_r_out,
    input logic [ 3:0] cell_rpar_out,
    input logic [ 3:0] cell_flags_out,

    input logic [15:0] cell_chk_m0,
    input logic [15:0] cell_chk_m1,
    input logic [15:0] cell_chk_p0,
    input logic [15:0] cell_chk_p1,
    input logic [15:0] cell_chk_p2,
    input logic [15:0] cell_chk_p3,

    input logic [9:0] cell_ctl_m1,
    input logic [9:0] cell_ctl_p0,
    input logic [9:0] cell_ctl_p1,
    input logic [9:0] cell_ctl_p2,

    input logic [ 2:0] cell_stage,
    input logic [ 3:0] cell_lane,
    input logic        cell_sr_p1,
    input logic [15:0] cell_seed_p1,
    input logic [ 2:0] cell_row_p1,
    input logic        cell_sr_en_p3,
    input logic [15:0] cell_sr_rand_p3,

    input logic [7:0] cell_ascale_m0,
    input logic [7:0] cell_bscale_m0,
    input logic [9:0] cell_scale_sum_m0,
    input logic       cell_scale_nan_m0
);

  `include "erm_dpas_defs.vh"

  // Check types outside the cell
  localparam logic [15:0] NOT_CELL_MASK = (16'd1 << ERM_CHK_NONE) | (16'd1 << ERM_CHK_BTAG)
      | (16'd1 << ERM_CHK_SBPAR) | (16'd1 << ERM_CHK_CTLPAR) | (16'd1 << ERM_CHK_FLGPAR)
      | (16'd1 << ERM_CHK_LOST) | (16'd1 << ERM_CHK_FIFOPAR) | (16'd1 << ERM_CHK_HISTPAR)
      | (16'd1 << ERM_CHK_STATEPAR);

  wire valid_m0 = cell_ctl_m0[ERM_CTL_VALID];
  wire valid_p3 = cell_ctl_p3[ERM_CTL_VALID];
  wire [3:0] fmt_m0 = cell_ctl_m0[ERM_CTL_FMT_LSB+:4];
  wire [3:0] fmt_p3 = cell_ctl_p3[ERM_CTL_FMT_LSB+:4];
  wire half_m0 = (fmt_m0 == ERM_FMT_BF16) || (fmt_m0 == ERM_FMT_FP16);
  wire mx_p3 = cell_ctl_p3[ERM_CTL_MX];
  wire int_p3 = (fmt_p3 == ERM_FMT_INT8 && !mx_p3) || (fmt_p3 == ERM_FMT_INT4);
  wire float_p3 = !int_p3;

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  wire [3:0] rpar_calc = {
    ^cell_r_out[31:24], ^cell_r_out[23:16], ^cell_r_out[15:8], ^cell_r_out[7:0]
  };
  wire r_nan = (cell_r_out[30:23] == 8'hFF) && (cell_r_out[22:0] != 23'd0);
  wire r_inf = (cell_r_out[30:0] == 31'h7F80_0000);
  wire r_denorm = (cell_r_out[30:23] == 8'd0) && (cell_r_out[22:0] != 23'd0);

  // Check vectors
  a_chk_idle_m0 :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_m0 |-> cell_chk_m0 == 16'd0);
  a_chk_idle_m1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cell_ctl_m1[ERM_CTL_VALID] |-> cell_chk_m1 == 16'd0);
  a_chk_idle_p0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cell_ctl_p0[ERM_CTL_VALID] |-> cell_chk_p0 == 16'd0);
  a_chk_idle_p1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cell_ctl_p1[ERM_CTL_VALID] |-> cell_chk_p1 == 16'd0);
  a_chk_idle_p2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cell_ctl_p2[ERM_CTL_VALID] |-> cell_chk_p2 == 16'd0);
  a_chk_idle_p3 :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_p3 |-> cell_chk_p3 == 16'd0);
  a_chk_types :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((cell_chk_m0 | cell_chk_m1 | cell_chk_p0 | cell_chk_p1 | cell_chk_p2 | cell_chk_p3)
       & NOT_CELL_MASK) == 16'd0);

  // Multiplier slices run only for a valid row, and 16-bit formats hold the upper pair
  a_mul_en_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (cell_mul_en_m0 != 4'd0) |-> valid_m0);
  a_mul_en_m1_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cell_mul_en_m1 != 4'd0) |-> cell_ctl_m1[ERM_CTL_VALID]);
  a_mul_half_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_m0 && half_m0 |-> cell_mul_en_m0[3:2] == 2'b00);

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
  a_int_no_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 && int_p3 |=> (warm >= 1 |-> cell_flags_out == 4'd0));
  a_nan_canonical :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 && float_p3 |=> (warm >= 1 |-> !r_nan || cell_r_out == ERM_FP32_QNAN));
  a_nv_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 && float_p3 |=> (warm >= 1 |-> !cell_flags_out[ERM_FLAG_NV] || r_nan));
  a_of_inf :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 && float_p3 |=> (warm >= 1 |-> !cell_flags_out[ERM_FLAG_OF]
      || (r_inf && cell_flags_out[ERM_FLAG_NX])));
  a_uf_nx :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 && float_p3 |=> (warm >= 1 |->
          !cell_flags_out[ERM_FLAG_UF] || cell_flags_out[ERM_FLAG_NX]));
  a_flush_no_denorm :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 && float_p3 && cell_ctl_p3[ERM_CTL_OUTFLUSH] |=> (warm >= 1 |-> !r_denorm));
  a_below_tiny :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_p3 && cell_below_p3 |-> !cell_normal_p3);

  // Scale sum, zero without mx
  wire mx_m0 = cell_ctl_m0[ERM_CTL_MX];
  wire [9:0] scale_sum_calc = 10'(cell_ascale_m0) + 10'(cell_bscale_m0) - 10'(2 * ERM_SCALE_BIAS);

  a_scale_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_m0 |-> cell_scale_sum_m0 == (mx_m0 ? scale_sum_calc : 10'd0)
      && cell_scale_nan_m0 == (mx_m0 && (cell_ascale_m0 == ERM_SCALE_NAN
      || cell_bscale_m0 == ERM_SCALE_NAN)));

  // Random value of stochastic rounding, from the row's fields in P1
  function automatic logic [15:0] sr_hash(input logic [15:0] seed, input logic [2:0] row,
                                          input logic [2:0] stage, input logic [3:0] lane);
    logic [15:0] keys[4];
    logic [15:0] x, y;
    keys = '{ERM_SR_K0, ERM_SR_K1, ERM_SR_K2, ERM_SR_K3};
    x = seed ^ (16'(lane) * 16'd64 + 16'(stage) * 16'd8 + 16'(row));
    for (int i = 0; i < 4; i++) begin
      y = x + keys[i];
      x = y ^ ((y << 3) | (y >> 13)) ^ ((y << 10) | (y >> 6));
    end
    return x;
  endfunction

  // The hash is registered on a valid P1 row and carried to P3, which is what
  // $past(sr_hash(...), 2) reads on the cycles the property checks. Verilator
  // evaluates the $past argument every cycle in all 128 cells.
  logic [15:0] sr_hash_p2;
  logic [15:0] sr_hash_p3;

  always @(posedge clk) begin
    if (cell_ctl_p1[ERM_CTL_VALID])
      sr_hash_p2 <= sr_hash(cell_seed_p1, cell_row_p1, cell_stage, cell_lane);
    sr_hash_p3 <= sr_hash_p2;
  end

  a_sr_rand :
  assert property (@(posedge clk) disable iff (!rst_n) warm >= 2 && valid_p3 && $past(
      cell_ctl_p1[ERM_CTL_VALID], 2
  ) |-> cell_sr_en_p3 == $past(
      cell_sr_p1, 2
  ) && cell_sr_rand_p3 == sr_hash_p3);

  // Coverage
  c_sr_float :
  cover property (@(posedge clk) valid_p3 && float_p3 && cell_sr_en_p3);
  c_sr_int :
  cover property (@(posedge clk) valid_p3 && int_p3 && cell_sr_en_p3);
  c_bf16 :
  cover property (@(posedge clk) valid_p3 && fmt_p3 == ERM_FMT_BF16);
  c_fp16 :
  cover property (@(posedge clk) valid_p3 && fmt_p3 == ERM_FMT_FP16);
  c_e4m3 :
  cover property (@(posedge clk) valid_p3 && fmt_p3 == ERM_FMT_E4M3);
  c_e5m2 :
  cover property (@(posedge clk) valid_p3 && fmt_p3 == ERM_FMT_E5M2);
  c_int8 :
  cover property (@(posedge clk) valid_p3 && int_p3);
  c_e2m1 :
  cover property (@(posedge clk) valid_p3 && fmt_p3 == ERM_FMT_E2M1);
  c_e2m3 :
  cover property (@(posedge clk) valid_p3 && fmt_p3 == ERM_FMT_E2M3);
  c_e3m2 :
  cover property (@(posedge clk) valid_p3 && fmt_p3 == ERM_FMT_E3M2);
  c_mxint8 :
  cover property (@(posedge clk) valid_p3 && fmt_p3 == ERM_FMT_INT8 && mx_p3);
  c_back_to_back :
  cover property (@(posedge clk) valid_p3 ##1 valid_p3 ##1 valid_p3 && warm >= 2);
  c_bubble :
  cover property (@(posedge clk) valid_p3 ##1 !valid_p3 ##1 valid_p3 && warm >= 2);
  c_nan :
  cover property (@(posedge clk) valid_p3 && float_p3 ##1 r_nan && warm >= 1);
  c_nv :
  cover property (@(posedge clk) valid_p3 && float_p3 ##1 cell_flags_out[ERM_FLAG_NV] && warm >= 1);
  c_of :
  cover property (@(posedge clk) valid_p3 && float_p3 ##1 cell_flags_out[ERM_FLAG_OF] && warm >= 1);
  c_uf :
  cover property (@(posedge clk) valid_p3 && float_p3 ##1 cell_flags_out[ERM_FLAG_UF] && warm >= 1);
  c_denorm :
  cover property (@(posedge clk) valid_p3 && float_p3 ##1 r_denorm && warm >= 1);
  c_neg_zero :
  cover property (@(posedge clk) valid_p3 && float_p3 ##1 cell_r_out == 32'h8000_0000 && warm >= 1);
  c_below_grid :
  cover property (@(posedge clk) valid_p3 && cell_below_p3);
  c_tiny_on_grid :
  cover property (@(posedge clk) valid_p3 && !cell_below_p3 && !cell_normal_p3);
  c_scale_nan :
  cover property (@(posedge clk) valid_m0 && cell_scale_nan_m0);
  c_scale_low :
  cover property (@(posedge clk) valid_m0 && mx_m0 && cell_scale_sum_m0 == 10'(-254));
  c_scale_high :
  cover property (@(posedge clk) valid_m0 && mx_m0 && cell_scale_sum_m0 == 10'd254);
  c_apar :
  cover property (@(posedge clk) cell_chk_m0[ERM_CHK_APAR]);
  c_bpar :
  cover property (@(posedge clk) cell_chk_m0[ERM_CHK_BPAR]);
  c_ppar :
  cover property (@(posedge clk) cell_chk_p0[ERM_CHK_PPAR]);

endmodule

bind erm_cell_lp erm_cell_lp_sva u_erm_cell_lp_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .cell_ctl_m0      (cell_ctl_m0),
    .cell_ctl_p3      (cell_ctl_p3),
    .cell_mul_en_m0   (cell_mul_en_m0),
    .cell_mul_en_m1   (cell_mul_en_m1),
    .cell_normal_p3   (cell_normal_p3),
    .cell_below_p3    (cell_below_p3),
    .cell_r_out       (cell_r_out),
    .cell_rpar_out    (cell_rpar_out),
    .cell_flags_out   (cell_flags_out),
    .cell_chk_m0      (cell_chk_m0),
    .cell_chk_m1      (cell_chk_m1),
    .cell_chk_p0      (cell_chk_p0),
    .cell_chk_p1      (cell_chk_p1),
    .cell_chk_p2      (cell_chk_p2),
    .cell_chk_p3      (cell_chk_p3),
    .cell_ctl_m1      (cell_ctl_m1),
    .cell_ctl_p0      (cell_ctl_p0),
    .cell_ctl_p1      (cell_ctl_p1),
    .cell_ctl_p2      (cell_ctl_p2),
    .cell_stage       (cell_stage),
    .cell_lane        (cell_lane),
    .cell_sr_p1       (cell_sr_p1),
    .cell_seed_p1     (cell_seed_p1),
    .cell_row_p1      (cell_row_p1),
    .cell_sr_en_p3    (cell_sr_en_p3),
    .cell_sr_rand_p3  (cell_sr_rand_p3),
    .cell_ascale_m0   (cell_ascale_m0),
    .cell_bscale_m0   (cell_bscale_m0),
    .cell_scale_sum_m0(cell_scale_sum_m0),
    .cell_scale_nan_m0(cell_scale_nan_m0)
);
