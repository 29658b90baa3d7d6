// Four signed 12 x 12 multiplier slices and the INT4 and E2M1 dot unit
module erm_mul_lp (
    input wire clk,
    input wire rst_n,

    // Per-slice register enables. The cell holds slices 2 and 3 for the 16-bit
    // formats, which use only slices 0 and 1, to save power.
    input wire [3:0] mul_en_m0,
    input wire [3:0] mul_en_m1,

    // Slice operands, M0
    input wire [47:0] mul_x_m0,
    input wire [47:0] mul_y_m0,

    // Dot unit, enables of its own and the select of an INT4 or E2M1 row at P0
    input wire        mul_dot_en_m0,
    input wire        mul_dot_en_m1,
    input wire        mul_dot_sel_p0,
    input wire [31:0] mul_a_m0,
    input wire [31:0] mul_b_m0,
    input wire        mul_a_signed_m0,
    input wire        mul_b_signed_m0,
    input wire        mul_e2m1_m0,
    input wire        mul_in_flush_m0,

    // Carry-save products, (s + c) mod 2^24 = x * y, cycle P0. Slice 0 gives
    // the dot sum instead when mul_dot_sel_p0 is set.
    output wire [95:0] mul_s_p0,
    output wire [95:0] mul_c_p0,

    // Slice residues and mismatches, P0
    output wire [7:0] mul_res_p0,
    output wire [3:0] mul_res_err_p0
);

  localparam integer SLICES = 4;
  localparam integer SLICE_W = 12;
  localparam integer PROD_W = 2 * SLICE_W;
  localparam integer CUT_ROWS = 4;
  localparam integer RES_W = 2;

  // Datapath only, no reset
  wire mul_rst_unused;
  assign mul_rst_unused = rst_n;

  wire [SLICES*PROD_W-1:0] mul_slice_s_p0;
  wire [SLICES*PROD_W-1:0] mul_slice_c_p0;
  wire [SLICES*RES_W-1:0] mul_slice_res_p0;
  wire [SLICES-1:0] mul_slice_res_err_p0;

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [PROD_W:0] mul_s_slice_p0;
      wire [PROD_W:0] mul_c_slice_p0;

      erm_mul_slice #(
          .WIDTH   (SLICE_W),
          .CUT_ROWS(CUT_ROWS)
      ) u_slice (
          .clk             (clk),
          .slice_en_m0     (mul_en_m0[slice]),
          .slice_en_m1     (mul_en_m1[slice]),
          .slice_x_m0      (mul_x_m0[slice*SLICE_W+:SLICE_W]),
          .slice_y_m0      (mul_y_m0[slice*SLICE_W+:SLICE_W]),
          .slice_s_p0      (mul_s_slice_p0),
          .slice_c_p0      (mul_c_slice_p0),
          .slice_res_p0    (mul_slice_res_p0[slice*RES_W+:RES_W]),
          .slice_res_err_p0(mul_slice_res_err_p0[slice])
      );

      assign mul_slice_s_p0[slice*PROD_W+:PROD_W] = mul_s_slice_p0[PROD_W-1:0];
      assign mul_slice_c_p0[slice*PROD_W+:PROD_W] = mul_c_slice_p0[PROD_W-1:0];

      // Bit 24 of the pair only enters the slice's own residue check
      wire [1:0] mul_carry_unused;
      assign mul_carry_unused = {mul_s_slice_p0[PROD_W], mul_c_slice_p0[PROD_W]};
    end
  endgenerate

  // Dot unit
  wire [PROD_W-1:0] mul_dot_s_p0;
  wire [PROD_W-1:0] mul_dot_c_p0;
  wire [RES_W-1:0] mul_dot_res_p0;
  wire mul_dot_res_err_p0;

  erm_dot4_lp u_dot (
      .clk            (clk),
      .dot_en_m0      (mul_dot_en_m0),
      .dot_en_m1      (mul_dot_en_m1),
      .dot_a_m0       (mul_a_m0),
      .dot_b_m0       (mul_b_m0),
      .dot_a_signed_m0(mul_a_signed_m0),
      .dot_b_signed_m0(mul_b_signed_m0),
      .dot_e2m1_m0    (mul_e2m1_m0),
      .dot_in_flush_m0(mul_in_flush_m0),
      .dot_s_p0       (mul_dot_s_p0),
      .dot_c_p0       (mul_dot_c_p0),
      .dot_res_p0     (mul_dot_res_p0),
      .dot_res_err_p0 (mul_dot_res_err_p0)
  );

  // Slice 0 outputs or the dot unit
  assign mul_s_p0 = {
    mul_slice_s_p0[SLICES*PROD_W-1:PROD_W],
    mul_dot_sel_p0 ? mul_dot_s_p0 : mul_slice_s_p0[PROD_W-1:0]
  };
  assign mul_c_p0 = {
    mul_slice_c_p0[SLICES*PROD_W-1:PROD_W],
    mul_dot_sel_p0 ? mul_dot_c_p0 : mul_slice_c_p0[PROD_W-1:0]
  };
  assign mul_res_p0 = {
    mul_slice_res_p0[SLICES*RES_W-1:RES_W],
    mul_dot_sel_p0 ? mul_dot_res_p0 : mul_slice_res_p0[RES_W-1:0]
  };
  assign mul_res_err_p0 = {
    mul_slice_res_err_p0[SLICES-1:1], mul_dot_sel_p0 ? mul_dot_res_err_p0 : mul_slice_res_err_p0[0]
  };

endmodule
