// LP lane cell replaced by a fixed mixing function of its inputs, for the
// symmetry proofs. It keeps the real cell's ports and step timing: operands
// and controls are taken at M0, the partial at P0, and the result leaves
// registered at the end of P3 with its byte parity. The block scales and
// their parity bits are mixed in as well, so a scale that reaches the wrong
// lane or row changes the result. Every lane of both copies computes the same
// function and no check ever fires. With sr set, the seed,
// row, stage and lane are mixed in at P1 as the random value would be, so a
// row or lane exchange changes the result.
module erm_cell_lp (
    input wire clk,
    input wire rst_n,

    input wire [2:0] cell_stage,
    input wire [3:0] cell_lane,

    input wire [9:0] cell_ctl_m0,
    input wire [9:0] cell_ctl_m1,
    input wire [9:0] cell_ctl_p0,
    input wire [9:0] cell_ctl_p1,
    input wire [9:0] cell_ctl_p2,
    input wire [9:0] cell_ctl_p3,

    input wire [31:0] cell_a_m0,
    input wire [ 3:0] cell_apar_m0,
    input wire [31:0] cell_b_m0,
    input wire [ 3:0] cell_bpar_m0,
    input wire [31:0] cell_c_p0,
    input wire [ 3:0] cell_cpar_p0,

    input wire [7:0] cell_ascale_m0,
    input wire       cell_aspar_m0,
    input wire [7:0] cell_bscale_m0,
    input wire       cell_bspar_m0,

    input wire        cell_sr_p1,
    input wire [15:0] cell_seed_p1,
    input wire [ 2:0] cell_row_p1,

    output wire [31:0] cell_r_out,
    output wire [ 3:0] cell_rpar_out,
    output wire [ 3:0] cell_flags_out,

    output wire [15:0] cell_chk_m0,
    output wire [15:0] cell_chk_m1,
    output wire [15:0] cell_chk_p0,
    output wire [15:0] cell_chk_p1,
    output wire [15:0] cell_chk_p2,
    output wire [15:0] cell_chk_p3
);

  localparam integer P_STEPS = 4;

  // Operands to P0
  reg [81:0] cell_ab_m1;
  reg [81:0] cell_ab_p0;

  always @(posedge clk) begin
    cell_ab_m1 <= {
      cell_aspar_m0, cell_bspar_m0, cell_ascale_m0, cell_bscale_m0, cell_a_m0, cell_b_m0
    };
    cell_ab_p0 <= cell_ab_m1;
  end

  // Mixing function at P0. The B halves are swapped before the XOR so that
  // exchanging A and B changes the result, and the controls are added so that
  // a row routed with another row's controls changes it too. The A scale and
  // its parity land above the B scale, so the two cannot stand in for each
  // other.
  wire [31:0] cell_a_p0 = cell_ab_p0[63:32];
  wire [31:0] cell_b_p0 = cell_ab_p0[31:0];
  wire [7:0] cell_bscale_p0 = cell_ab_p0[71:64];
  wire [7:0] cell_ascale_p0 = cell_ab_p0[79:72];
  wire cell_bspar_p0 = cell_ab_p0[80];
  wire cell_aspar_p0 = cell_ab_p0[81];
  wire [31:0] cell_scale_p0 = {
    5'd0, cell_aspar_p0, cell_ascale_p0, 1'b0, cell_bspar_p0, cell_bscale_p0, 8'd0
  };
  wire [31:0] cell_mix_p0 = cell_c_p0 + (cell_a_p0 ^ {cell_b_p0[15:0], cell_b_p0[31:16]}) +
      {22'd0, cell_ctl_p0} + cell_scale_p0;
  wire [3:0] cell_flags_p0 = cell_mix_p0[3:0] & cell_mix_p0[7:4] & {4{cell_ctl_p0[0]}};

  // Position term of stochastic rounding at P1
  wire [15:0] cell_position_p1 = {6'd0, cell_lane, cell_stage, cell_row_p1};
  wire [31:0] cell_sr_term_p1 = cell_sr_p1 ? {16'd0, cell_seed_p1 ^ cell_position_p1} : 32'd0;

  // P1 to the output register
  reg [35:0] cell_pipe_q[1:P_STEPS];

  integer step;
  always @(posedge clk) begin
    cell_pipe_q[1] <= {cell_flags_p0, cell_mix_p0};
    cell_pipe_q[2] <= {cell_pipe_q[1][35:32], cell_pipe_q[1][31:0] ^ cell_sr_term_p1};
    for (step = 3; step <= P_STEPS; step = step + 1) begin
      cell_pipe_q[step] <= cell_pipe_q[step-1];
    end
  end

  assign cell_r_out = cell_pipe_q[P_STEPS][31:0];
  assign cell_flags_out = cell_pipe_q[P_STEPS][35:32];

  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < 4; byte_idx = byte_idx + 1) begin : g_par
      assign cell_rpar_out[byte_idx] = ^cell_r_out[8*byte_idx+:8];
    end
  endgenerate

  assign cell_chk_m0 = 16'd0;
  assign cell_chk_m1 = 16'd0;
  assign cell_chk_p0 = 16'd0;
  assign cell_chk_p1 = 16'd0;
  assign cell_chk_p2 = 16'd0;
  assign cell_chk_p3 = 16'd0;

endmodule
