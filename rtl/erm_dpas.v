module erm_dpas #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer STAGES = 8,
    // Derived port widths, not to be overridden
    parameter integer A_W = (VARIANT == 1) ? 512 : 256,
    parameter integer C_W = (VARIANT == 1) ? 256 : 512
) (
    input wire clk,
    input wire rst_n,

    // Command
    input  wire        s_cmd_valid,
    output wire        s_cmd_ready,
    input  wire [63:0] s_cmd_data,

    // A operand
    input  wire           s_a_tvalid,
    output wire           s_a_tready,
    input  wire [A_W-1:0] s_a_tdata,
    input  wire           s_a_tlast,
    input  wire [7:0]     s_a_tid,

    // B operand
    input  wire         s_b_tvalid,
    output wire         s_b_tready,
    input  wire [511:0] s_b_tdata,
    input  wire         s_b_tlast,
    input  wire [7:0]   s_b_tid,

    // C operand
    input  wire           s_c_tvalid,
    output wire           s_c_tready,
    input  wire [C_W-1:0] s_c_tdata,
    input  wire           s_c_tlast,
    input  wire [7:0]     s_c_tid,

    // Result
    output wire         m_r_tvalid,
    input  wire         m_r_tready,
    output wire [511:0] m_r_tdata,
    output wire [15:0]  m_r_tuser,
    output wire         m_r_tlast,

    // APB4
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [3:0]  pstrb,
    input  wire [2:0]  pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire irq
);

endmodule
