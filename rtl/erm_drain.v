module erm_drain #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer LANE_W = 32,
    parameter integer STAGES = 8
) (
    input wire clk,
    input wire rst_n,

    // Stage 7 output: sideband at t0 + ARRIVE - M_LAT, partial at t0 + ARRIVE
    input wire [33:0]               drn_sb_in,
    input wire [LANES*LANE_W-1:0]   drn_p_in,
    input wire [LANES*LANE_W/8-1:0] drn_ppar_in,
    input wire [3:0]                drn_flags_in,
    input wire                      drn_failed_in,
    input wire                      drn_fpar_in,

    // Issue history at the arrival tap
    input wire       chk_harr_valid,
    input wire       chk_harr_live,
    input wire [3:0] chk_harr_slot,
    input wire [2:0] chk_harr_row,
    input wire [7:0] chk_harr_isn,
    input wire       chk_harr_ok,

    // Issue history at the acceptance tap
    input wire       chk_hacc_valid,
    input wire       chk_hacc_live,
    input wire       chk_hacc_poison,
    input wire [3:0] chk_hacc_slot,
    input wire [2:0] chk_hacc_row,
    input wire       chk_hacc_ok,

    // Slot allocation notice
    input wire       seq_alloc_valid,
    input wire [3:0] seq_alloc_slot,
    input wire [3:0] seq_alloc_rows,
    input wire [7:0] seq_alloc_tag,

    // Result credits
    output wire [6:0] drn_cred_avail,
    input  wire       seq_cred_take,
    input  wire [3:0] seq_cred_num,

    // Detection record, registered, tap ARRIVE + 1
    output wire       drn_rec_det,
    output wire [3:0] drn_rec_type,

    // Expected row
    output wire [3:0] drn_exp_slot,
    output wire [2:0] drn_exp_row,

    // Result port
    output wire         m_r_tvalid,
    input  wire         m_r_tready,
    output wire [511:0] m_r_tdata,
    output wire [15:0]  m_r_tuser,
    output wire         m_r_tlast,

    // Retire
    output wire       drn_retire_valid,
    output wire [3:0] drn_retire_slot,
    output wire       drn_retire_poison,
    output wire [3:0] drn_retire_flags,

    // Result FIFO parity failure
    output wire       drn_fifo_err,
    output wire [3:0] drn_fifo_err_slot,
    output wire [2:0] drn_fifo_err_row,

    output wire drn_empty
);

endmodule
