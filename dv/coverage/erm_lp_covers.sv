// Cover points of stochastic rounding and INT4, bound into the unit builds

// The covers sample rst_n for disable iff and reset their own history
// asynchronously with it.
// verilator lint_off SYNCASYNCNET

// Stochastic rounding at the rounding step. D is taken from the magnitude
// port by our own leading-one search, so only rows whose result stays normal
// (exponent field 2 to 253) are counted, because a tiny row rounds on the
// denormal grid instead. The output register is compared one cycle later.
// The cell's registers take no reset, so the cover is bound to the cell for
// its reset input, which clears the one-cycle history. A row from before a
// reset is then never paired with an output after it.
module erm_round_lp_cover (
    input wire clk,
    input wire rst_n,

    input wire [ 9:0] rnd_ctl_p3,
    input wire [50:0] rnd_mag_p3,
    input wire        rnd_zero_p3,
    input wire        rnd_nan_p3,
    input wire        rnd_inf_p3,
    input wire        rnd_sr_p3,
    input wire [15:0] rnd_rand_p3,
    input wire [31:0] rnd_r_out,
    input wire [ 3:0] rnd_flags_out,

    // Inside the rounding step
    input wire        rnd_normal_p3,
    input wire        rnd_below_p3,
    input wire [15:0] rnd_tail_p3,
    input wire [16:0] rnd_sr_sum_p3,
    input wire        rnd_carry_p3
);

  `include "erm_dpas_defs.vh"

  localparam integer MAG_W = 51;
  localparam integer PAD = 40;
  localparam integer FRAC_W = 23;

  wire [3:0] cov_fmt_p3 = rnd_ctl_p3[ERM_CTL_FMT_LSB+:4];
  wire cov_float_p3 = cov_fmt_p3 < ERM_FMT_INT8;
  wire cov_sr_row_p3 = rnd_ctl_p3[ERM_CTL_VALID] && cov_float_p3 && rnd_sr_p3 &&
      !rnd_zero_p3 && !rnd_nan_p3 && !rnd_inf_p3;

  function automatic integer cov_lead;
    input [MAG_W-1:0] value;
    integer bit_index;
    begin
      cov_lead = 0;
      for (bit_index = 0; bit_index < MAG_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) cov_lead = bit_index;
      end
    end
  endfunction

  // Kept bits and D below them, zero where the window has no bits
  wire [MAG_W+PAD-1:0] cov_ext_p3 = {rnd_mag_p3, {PAD{1'b0}}};
  wire [7:0] cov_top_p3 = 8'(cov_lead(rnd_mag_p3) + PAD);
  wire [23:0] cov_kept_p3 = cov_ext_p3[cov_top_p3-:24];
  wire [15:0] cov_below_p3 = cov_ext_p3[cov_top_p3-24-:16];

  reg cov_sr_row_out;
  reg [15:0] cov_below_out;
  reg [15:0] cov_rand_out;
  reg [FRAC_W-1:0] cov_frac_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_sr_row_out <= 1'b0;
    end else begin
      cov_sr_row_out <= cov_sr_row_p3;
    end
  end

  always @(posedge clk) begin
    cov_below_out <= cov_below_p3;
    cov_rand_out  <= rnd_rand_p3;
    cov_frac_out  <= cov_kept_p3[FRAC_W-1:0];
  end

  wire [7:0] cov_exp_out = rnd_r_out[30:23];
  wire cov_normal_out = cov_exp_out >= 8'd2 && cov_exp_out <= 8'd253;
  wire cov_keep_out = cov_normal_out && rnd_r_out[FRAC_W-1:0] == cov_frac_out;
  wire cov_up_out = cov_normal_out && rnd_r_out[FRAC_W-1:0] == cov_frac_out + 23'd1;

  // The four corners of D and r
  c_sr_d0_r0_keep :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_sr_row_out && cov_below_out == 16'h0000 && cov_rand_out == 16'h0000 && cov_keep_out);
  c_sr_d0_rmax_keep :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_sr_row_out && cov_below_out == 16'h0000 && cov_rand_out == 16'hFFFF && cov_keep_out);
  c_sr_dmax_r0_keep :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_sr_row_out && cov_below_out == 16'hFFFF && cov_rand_out == 16'h0000 && cov_keep_out);
  c_sr_dmax_rmax_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_sr_row_out && cov_below_out == 16'hFFFF && cov_rand_out == 16'hFFFF && cov_up_out);

  // Round-up out of an all-ones fraction, and a denormal result
  c_sr_up_exponent :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_sr_row_out && &cov_frac_out && cov_up_out);
  c_sr_denormal :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_sr_row_out && cov_exp_out == 8'd0 && rnd_r_out[FRAC_W-1:0] != 23'd0 &&
      rnd_flags_out[ERM_FLAG_NX]);

  // D + r exactly at 2^16 and one below it, at the rounding step
  c_sr_sum_at_carry :
  cover property (@(posedge clk) disable iff (!rst_n) cov_sr_row_p3 && rnd_sr_sum_p3 == 17'h10000);
  c_sr_sum_below_carry :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_sr_row_p3 && rnd_sr_sum_p3 == 17'h0FFFF && rnd_tail_p3 != 16'd0);

  // A tiny sum rounded up into 2^-126, and tiny sums on the right-shift path
  // rounded both ways
  c_sr_denormal_carry :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_sr_row_p3 && !rnd_normal_p3 && rnd_carry_p3);
  c_sr_right_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_sr_row_p3 && rnd_below_p3 && rnd_sr_sum_p3[16]);
  c_sr_right_keep :
  cover property (@(posedge clk) disable iff (!rst_n)
      cov_sr_row_p3 && rnd_below_p3 && !rnd_sr_sum_p3[16] && rnd_tail_p3 != 16'd0);

endmodule

// INT4 dot unit at its ports, with the pair two cycles after the operands.
// The unit's registers take no reset, so the cover is bound to the multiplier
// for its reset input. A sequence counts only when its first edge came after
// the reset.
module erm_dot4_lp_cover (
    input wire clk,
    input wire rst_n,

    input wire        dot_en_m0,
    input wire        dot_en_m1,
    input wire        dot_a_signed_m0,
    input wire        dot_b_signed_m0,
    input wire [23:0] dot_s_p0,
    input wire [23:0] dot_c_p0
);

  wire [23:0] cov_pair_p0 = dot_s_p0 + dot_c_p0;
  wire [ 1:0] cov_mode_m0 = {dot_a_signed_m0, dot_b_signed_m0};

  // Edges since reset, saturating at 2
  reg  [ 1:0] cov_edges;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_edges <= 2'd0;
    end else if (cov_edges != 2'd2) begin
      cov_edges <= cov_edges + 2'd1;
    end
  end

  wire cov_settled = cov_edges == 2'd2;

  // Signedness modes
  c_dot_unsigned :
  cover property (@(posedge clk) disable iff (!rst_n) dot_en_m0 && cov_mode_m0 == 2'b00);
  c_dot_a_signed :
  cover property (@(posedge clk) disable iff (!rst_n) dot_en_m0 && cov_mode_m0 == 2'b10);
  c_dot_b_signed :
  cover property (@(posedge clk) disable iff (!rst_n) dot_en_m0 && cov_mode_m0 == 2'b01);
  c_dot_signed :
  cover property (@(posedge clk) disable iff (!rst_n) dot_en_m0 && cov_mode_m0 == 2'b11);

  // Ends of the sum, 1,800 and -960
  c_dot_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      dot_en_m0 ##1 dot_en_m1 ##1 cov_settled && cov_pair_p0 == 24'd1800);
  c_dot_min :
  cover property (@(posedge clk) disable iff (!rst_n)
      dot_en_m0 ##1 dot_en_m1 ##1 cov_settled && cov_pair_p0 == 24'hFFFC40);

  // Pair held behind a bubble
  c_dot_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      dot_en_m0 ##1 dot_en_m1 && !dot_en_m0 ##1 cov_settled && !dot_en_m1);

endmodule

// INT4 rows and stochastic rounding at the cell ports
module erm_cell_lp_cover (
    input wire clk,

    input wire [9:0] cell_ctl_m0,
    input wire [9:0] cell_ctl_p1,
    input wire       cell_sr_p1
);

  `include "erm_dpas_defs.vh"

  wire cov_int4_m0 = cell_ctl_m0[ERM_CTL_VALID] && cell_ctl_m0[ERM_CTL_FMT_LSB+:4] == ERM_FMT_INT4;
  wire [1:0] cov_mode_m0 = {cell_ctl_m0[ERM_CTL_ASIGNED], cell_ctl_m0[ERM_CTL_BSIGNED]};
  wire [3:0] cov_fmt_p1 = cell_ctl_p1[ERM_CTL_FMT_LSB+:4];
  wire cov_sr_p1 = cell_ctl_p1[ERM_CTL_VALID] && cell_sr_p1;

  // INT4 decode in each signedness mode
  c_int4_unsigned :
  cover property (@(posedge clk) cov_int4_m0 && cov_mode_m0 == 2'b00);
  c_int4_a_signed :
  cover property (@(posedge clk) cov_int4_m0 && cov_mode_m0 == 2'b10);
  c_int4_b_signed :
  cover property (@(posedge clk) cov_int4_m0 && cov_mode_m0 == 2'b01);
  c_int4_signed :
  cover property (@(posedge clk) cov_int4_m0 && cov_mode_m0 == 2'b11);

  // Stochastic rounding in each floating format, and ignored by the integers
  c_sr_bf16 :
  cover property (@(posedge clk) cov_sr_p1 && cov_fmt_p1 == ERM_FMT_BF16);
  c_sr_fp16 :
  cover property (@(posedge clk) cov_sr_p1 && cov_fmt_p1 == ERM_FMT_FP16);
  c_sr_e4m3 :
  cover property (@(posedge clk) cov_sr_p1 && cov_fmt_p1 == ERM_FMT_E4M3);
  c_sr_e5m2 :
  cover property (@(posedge clk) cov_sr_p1 && cov_fmt_p1 == ERM_FMT_E5M2);
  c_sr_int8 :
  cover property (@(posedge clk) cov_sr_p1 && cov_fmt_p1 == ERM_FMT_INT8);
  c_sr_int4 :
  cover property (@(posedge clk) cov_sr_p1 && cov_fmt_p1 == ERM_FMT_INT4);

  // Block scaling in each format that takes it
  wire cov_mx_m0 = cell_ctl_m0[ERM_CTL_VALID] && cell_ctl_m0[ERM_CTL_MX];
  wire [3:0] cov_fmt_m0 = cell_ctl_m0[ERM_CTL_FMT_LSB+:4];

  c_mx_e4m3 :
  cover property (@(posedge clk) cov_mx_m0 && cov_fmt_m0 == ERM_FMT_E4M3);
  c_mx_e5m2 :
  cover property (@(posedge clk) cov_mx_m0 && cov_fmt_m0 == ERM_FMT_E5M2);
  c_mx_int8 :
  cover property (@(posedge clk) cov_mx_m0 && cov_fmt_m0 == ERM_FMT_INT8);
  c_mx_e2m1 :
  cover property (@(posedge clk) cov_mx_m0 && cov_fmt_m0 == ERM_FMT_E2M1);
  c_mx_e2m3 :
  cover property (@(posedge clk) cov_mx_m0 && cov_fmt_m0 == ERM_FMT_E2M3);
  c_mx_e3m2 :
  cover property (@(posedge clk) cov_mx_m0 && cov_fmt_m0 == ERM_FMT_E3M2);

  // The element formats without scales
  c_plain_e2m1 :
  cover property (@(posedge clk) cell_ctl_m0[ERM_CTL_VALID] && !cell_ctl_m0[ERM_CTL_MX] &&
      cov_fmt_m0 == ERM_FMT_E2M1);
  c_plain_e3m2 :
  cover property (@(posedge clk) cell_ctl_m0[ERM_CTL_VALID] && !cell_ctl_m0[ERM_CTL_MX] &&
      cov_fmt_m0 == ERM_FMT_E3M2);

endmodule

// Issued LP rows carrying INT4 and the stochastic rounding fields
module erm_seq_cover #(
    parameter integer VARIANT = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [51:0] seq_sb
);

  `include "erm_dpas_defs.vh"

  wire cov_row = seq_sb[ERM_SB_VALID];

  generate
    if (VARIANT == ERM_VARIANT_LP) begin : g_lp
      c_seq_int4 :
      cover property (@(posedge clk) disable iff (!rst_n)
          cov_row && seq_sb[ERM_SB_FMT_LSB+:4] == ERM_FMT_INT4);
      c_seq_sr_seed :
      cover property (@(posedge clk) disable iff (!rst_n)
          cov_row && seq_sb[ERM_SB_SR] && seq_sb[ERM_SB_SEED_LSB+:ERM_SR_W] != 16'd0);
      c_seq_mx :
      cover property (@(posedge clk) disable iff (!rst_n) cov_row && seq_sb[ERM_SB_MX]);
    end
  endgenerate

endmodule

bind erm_cell_lp erm_round_lp_cover u_round_lp_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .rnd_ctl_p3   (u_round.rnd_ctl_p3),
    .rnd_mag_p3   (u_round.rnd_mag_p3),
    .rnd_zero_p3  (u_round.rnd_zero_p3),
    .rnd_nan_p3   (u_round.rnd_nan_p3),
    .rnd_inf_p3   (u_round.rnd_inf_p3),
    .rnd_sr_p3    (u_round.rnd_sr_p3),
    .rnd_rand_p3  (u_round.rnd_rand_p3),
    .rnd_r_out    (u_round.rnd_r_out),
    .rnd_flags_out(u_round.rnd_flags_out),
    .rnd_normal_p3(u_round.rnd_normal_p3),
    .rnd_below_p3 (u_round.rnd_below_p3),
    .rnd_tail_p3  (u_round.rnd_tail_p3),
    .rnd_sr_sum_p3(u_round.rnd_sr_sum_p3),
    .rnd_carry_p3 (u_round.rnd_carry_p3)
);

bind erm_mul_lp erm_dot4_lp_cover u_dot4_lp_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .dot_en_m0      (mul_dot_en_m0),
    .dot_en_m1      (mul_dot_en_m1),
    .dot_a_signed_m0(mul_a_signed_m0),
    .dot_b_signed_m0(mul_b_signed_m0),
    .dot_s_p0       (mul_dot_s_p0),
    .dot_c_p0       (mul_dot_c_p0)
);

bind erm_cell_lp erm_cell_lp_cover u_cell_lp_cover (
    .clk        (clk),
    .cell_ctl_m0(cell_ctl_m0),
    .cell_ctl_p1(cell_ctl_p1),
    .cell_sr_p1 (cell_sr_p1)
);

bind erm_seq erm_seq_cover #(
    .VARIANT(VARIANT)
) u_seq_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .seq_sb(seq_sb)
);
