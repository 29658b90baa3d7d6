module erm_cell_lp (
    input wire clk,
    input wire rst_n,

    // Step controls from the stage wrapper
    input wire [8:0] cell_ctl_m0,
    input wire [8:0] cell_ctl_m1,
    input wire [8:0] cell_ctl_p0,
    input wire [8:0] cell_ctl_p1,
    input wire [8:0] cell_ctl_p2,
    input wire [8:0] cell_ctl_p3,

    // Operands
    input wire [31:0] cell_a_m0,
    input wire [3:0]  cell_apar_m0,
    input wire [31:0] cell_b_m0,
    input wire [3:0]  cell_bpar_m0,
    input wire [31:0] cell_c_p0,
    input wire [3:0]  cell_cpar_p0,

    // Result, registered at the end of P3
    output wire [31:0] cell_r_out,
    output wire [3:0]  cell_rpar_out,
    output wire [3:0]  cell_flags_out,

    // Check vectors, combinational in their step
    output wire [15:0] cell_chk_m0,
    output wire [15:0] cell_chk_m1,
    output wire [15:0] cell_chk_p0,
    output wire [15:0] cell_chk_p1,
    output wire [15:0] cell_chk_p2,
    output wire [15:0] cell_chk_p3
);

endmodule
