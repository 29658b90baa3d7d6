// Control and staging of the array: reset synchronizer, sequencer, operand
// staging, checker, drain and registers. The stage array sits outside and is
// joined at its chain ends, so the control part can be synthesized and laid
// out on its own from the same RTL as the top.
module erm_ctl #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer STAGES = 8,
    // Derived port widths, not to be overridden
    parameter integer A_W = (VARIANT == 1) ? 512 : 256,
    parameter integer C_W = (VARIANT == 1) ? 256 : 512,
    parameter integer LANE_W = (VARIANT == 1) ? 64 : 32,
    parameter integer STEPS = (VARIANT == 1) ? 7 : 6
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
    input  wire [    7:0] s_a_tid,
    input  wire [   15:0] s_a_tuser,

    // B operand
    input  wire         s_b_tvalid,
    output wire         s_b_tready,
    input  wire [511:0] s_b_tdata,
    input  wire         s_b_tlast,
    input  wire [  7:0] s_b_tid,
    input  wire [ 31:0] s_b_tuser,

    // C operand
    input  wire           s_c_tvalid,
    output wire           s_c_tready,
    input  wire [C_W-1:0] s_c_tdata,
    input  wire           s_c_tlast,
    input  wire [    7:0] s_c_tid,

    // Result
    output wire         m_r_tvalid,
    input  wire         m_r_tready,
    output wire [511:0] m_r_tdata,
    output wire [ 80:0] m_r_tuser,
    output wire         m_r_tlast,

    // APB4
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire irq,

    // Stage array reset
    output wire rst_n_sync,

    // Held B write
    output wire         sbuf_bwr_valid,
    output wire [  3:0] sbuf_bwr_slot,
    output wire [  2:0] sbuf_bwr_beat,
    output wire         sbuf_bwr_bt,
    output wire [511:0] sbuf_bwr_data,
    output wire [ 63:0] sbuf_bwr_par,
    output wire [ 31:0] sbuf_bwr_scale,
    output wire [  3:0] sbuf_bwr_spar,

    // Stage 0 inputs
    output wire [              51:0] seq_sb,
    output wire [           A_W-1:0] sbuf_a_row,
    output wire [         A_W/8-1:0] sbuf_apar_row,
    output wire [              15:0] sbuf_ascale_row,
    output wire [               1:0] sbuf_aspar_row,
    output wire [  LANES*LANE_W-1:0] sbuf_c_row,
    output wire [LANES*LANE_W/8-1:0] sbuf_cpar_row,

    // Last stage outputs
    input wire [              51:0] drn_sb_in,
    input wire [  LANES*LANE_W-1:0] drn_p_in,
    input wire [LANES*LANE_W/8-1:0] drn_ppar_in,
    input wire [               3:0] drn_flags_in,
    input wire                      drn_failed_in,
    input wire                      drn_fpar_in,

    // Detection records of every stage
    input wire [  STAGES*STEPS-1:0] stg_rec_det,
    input wire [STAGES*STEPS*4-1:0] stg_rec_lane,
    input wire [STAGES*STEPS*4-1:0] stg_rec_type
);

  `include "erm_dpas_defs.vh"

  wire        rst_n_int;

  // Sequencer outputs
  wire        seq_afill_valid;
  wire [ 3:0] seq_afill_slot;
  wire [ 7:0] seq_afill_tag;
  wire [ 3:0] seq_afill_beats;
  wire        seq_bfill_valid;
  wire [ 3:0] seq_bfill_slot;
  wire [ 7:0] seq_bfill_tag;
  wire [ 3:0] seq_bfill_beats;
  wire        seq_bfill_bt;
  wire        seq_cfill_valid;
  wire [ 3:0] seq_cfill_slot;
  wire [ 7:0] seq_cfill_tag;
  wire [ 3:0] seq_cfill_beats;
  wire        seq_alloc_valid;
  wire [ 3:0] seq_alloc_slot;
  wire [ 3:0] seq_alloc_rows;
  wire [ 7:0] seq_alloc_tag;
  wire [79:0] seq_slot_tags;
  wire        seq_cred_take;
  wire [ 3:0] seq_cred_num;
  wire        seq_iss_valid;
  wire [ 3:0] seq_iss_slot;
  wire [ 2:0] seq_iss_row;
  wire [ 7:0] seq_iss_isn;
  wire        seq_iss_poison;
  wire        seq_iss_czero;
  wire        seq_idle;
  wire [ 3:0] seq_slots_used;
  wire        seq_illegal_evt;
  wire        seq_state_err;
  wire        seq_vote_fix;
  wire        seq_next_valid;
  wire [ 3:0] seq_next_slot;
  wire [ 2:0] seq_next_row;

  // Staging outputs
  wire        sbuf_adone;
  wire        sbuf_abad;
  wire        sbuf_bdone;
  wire        sbuf_bbad;
  wire        sbuf_cdone;
  wire        sbuf_cbad;
  wire [ 9:0] sbuf_pe_evt;
  wire        sbuf_vote_fix;

  // Checker outputs
  wire        chk_restart_valid;
  wire [ 3:0] chk_restart_slot;
  wire [ 2:0] chk_restart_row;
  wire        chk_restart_poison;
  wire        chk_harr_valid;
  wire        chk_harr_live;
  wire [ 3:0] chk_harr_slot;
  wire [ 2:0] chk_harr_row;
  wire [ 7:0] chk_harr_isn;
  wire        chk_harr_ok;
  wire        chk_harr_poison;
  wire        chk_hacc_valid;
  wire        chk_hacc_live;
  wire        chk_hacc_poison;
  wire [ 3:0] chk_hacc_slot;
  wire [ 2:0] chk_hacc_row;
  wire        chk_hacc_ok;
  wire [ 9:0] chk_replayed;
  wire        chk_log_valid;
  wire [ 7:0] chk_log_tag;
  wire [ 3:0] chk_log_slot;
  wire [ 2:0] chk_log_row;
  wire [ 3:0] chk_log_stage;
  wire [ 3:0] chk_log_lane;
  wire [ 4:0] chk_log_type;
  wire        chk_log_multi;
  wire        chk_uncorr_evt;
  wire        chk_state_fix;

  // Drain outputs
  wire [ 6:0] drn_cred_avail;
  wire        drn_rec_det;
  wire [ 3:0] drn_rec_type;
  wire [ 3:0] drn_exp_slot;
  wire [ 2:0] drn_exp_row;
  wire        drn_retire_valid;
  wire [ 3:0] drn_retire_slot;
  wire        drn_retire_poison;
  wire [ 3:0] drn_retire_flags;
  wire        drn_fifo_err;
  wire [ 3:0] drn_fifo_err_slot;
  wire [ 2:0] drn_fifo_err_row;
  wire        drn_state_err;
  wire        drn_hol_err;
  wire [ 3:0] drn_hol_slot;
  wire [ 2:0] drn_hol_row;
  wire        drn_vote_fix;
  wire        drn_empty;

  wire        reg_enable;

  // Reset release
  erm_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_int)
  );

  assign rst_n_sync = rst_n_int;

  // Sequencer
  erm_seq #(
      .VARIANT(VARIANT)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n_int),
      .seq_cmd_valid     (s_cmd_valid),
      .seq_cmd_ready     (s_cmd_ready),
      .seq_cmd_data      (s_cmd_data),
      .reg_enable        (reg_enable),
      .seq_afill_valid   (seq_afill_valid),
      .seq_afill_slot    (seq_afill_slot),
      .seq_afill_tag     (seq_afill_tag),
      .seq_afill_beats   (seq_afill_beats),
      .sbuf_adone        (sbuf_adone),
      .sbuf_abad         (sbuf_abad),
      .seq_bfill_valid   (seq_bfill_valid),
      .seq_bfill_slot    (seq_bfill_slot),
      .seq_bfill_tag     (seq_bfill_tag),
      .seq_bfill_beats   (seq_bfill_beats),
      .seq_bfill_bt      (seq_bfill_bt),
      .sbuf_bdone        (sbuf_bdone),
      .sbuf_bbad         (sbuf_bbad),
      .seq_cfill_valid   (seq_cfill_valid),
      .seq_cfill_slot    (seq_cfill_slot),
      .seq_cfill_tag     (seq_cfill_tag),
      .seq_cfill_beats   (seq_cfill_beats),
      .sbuf_cdone        (sbuf_cdone),
      .sbuf_cbad         (sbuf_cbad),
      .seq_alloc_valid   (seq_alloc_valid),
      .seq_alloc_slot    (seq_alloc_slot),
      .seq_alloc_rows    (seq_alloc_rows),
      .seq_alloc_tag     (seq_alloc_tag),
      .seq_slot_tags     (seq_slot_tags),
      .drn_cred_avail    (drn_cred_avail),
      .seq_cred_take     (seq_cred_take),
      .seq_cred_num      (seq_cred_num),
      .seq_iss_valid     (seq_iss_valid),
      .seq_iss_slot      (seq_iss_slot),
      .seq_iss_row       (seq_iss_row),
      .seq_iss_isn       (seq_iss_isn),
      .seq_iss_poison    (seq_iss_poison),
      .seq_iss_czero     (seq_iss_czero),
      .seq_sb            (seq_sb),
      .chk_restart_valid (chk_restart_valid),
      .chk_restart_slot  (chk_restart_slot),
      .chk_restart_row   (chk_restart_row),
      .chk_restart_poison(chk_restart_poison),
      .seq_next_valid    (seq_next_valid),
      .seq_next_slot     (seq_next_slot),
      .seq_next_row      (seq_next_row),
      .drn_retire_valid  (drn_retire_valid),
      .drn_retire_slot   (drn_retire_slot),
      .seq_idle          (seq_idle),
      .seq_slots_used    (seq_slots_used),
      .seq_illegal_evt   (seq_illegal_evt),
      .seq_state_err     (seq_state_err),
      .seq_vote_fix      (seq_vote_fix)
  );

  // Operand staging
  erm_stage_buf #(
      .VARIANT(VARIANT),
      .LANES  (LANES),
      .LANE_W (LANE_W),
      .A_W    (A_W),
      .C_W    (C_W)
  ) u_stage_buf (
      .clk            (clk),
      .rst_n          (rst_n_int),
      .s_a_tvalid     (s_a_tvalid),
      .s_a_tready     (s_a_tready),
      .s_a_tdata      (s_a_tdata),
      .s_a_tlast      (s_a_tlast),
      .s_a_tid        (s_a_tid),
      .s_a_tuser      (s_a_tuser),
      .s_b_tvalid     (s_b_tvalid),
      .s_b_tready     (s_b_tready),
      .s_b_tdata      (s_b_tdata),
      .s_b_tlast      (s_b_tlast),
      .s_b_tid        (s_b_tid),
      .s_b_tuser      (s_b_tuser),
      .s_c_tvalid     (s_c_tvalid),
      .s_c_tready     (s_c_tready),
      .s_c_tdata      (s_c_tdata),
      .s_c_tlast      (s_c_tlast),
      .s_c_tid        (s_c_tid),
      .seq_afill_valid(seq_afill_valid),
      .seq_afill_slot (seq_afill_slot),
      .seq_afill_tag  (seq_afill_tag),
      .seq_afill_beats(seq_afill_beats),
      .sbuf_adone     (sbuf_adone),
      .sbuf_abad      (sbuf_abad),
      .seq_bfill_valid(seq_bfill_valid),
      .seq_bfill_slot (seq_bfill_slot),
      .seq_bfill_tag  (seq_bfill_tag),
      .seq_bfill_beats(seq_bfill_beats),
      .seq_bfill_bt   (seq_bfill_bt),
      .sbuf_bdone     (sbuf_bdone),
      .sbuf_bbad      (sbuf_bbad),
      .seq_cfill_valid(seq_cfill_valid),
      .seq_cfill_slot (seq_cfill_slot),
      .seq_cfill_tag  (seq_cfill_tag),
      .seq_cfill_beats(seq_cfill_beats),
      .sbuf_cdone     (sbuf_cdone),
      .sbuf_cbad      (sbuf_cbad),
      .sbuf_bwr_valid (sbuf_bwr_valid),
      .sbuf_bwr_slot  (sbuf_bwr_slot),
      .sbuf_bwr_beat  (sbuf_bwr_beat),
      .sbuf_bwr_bt    (sbuf_bwr_bt),
      .sbuf_bwr_data  (sbuf_bwr_data),
      .sbuf_bwr_par   (sbuf_bwr_par),
      .sbuf_bwr_scale (sbuf_bwr_scale),
      .sbuf_bwr_spar  (sbuf_bwr_spar),
      .seq_iss_valid  (seq_iss_valid),
      .seq_iss_slot   (seq_iss_slot),
      .seq_iss_row    (seq_iss_row),
      .seq_iss_czero  (seq_iss_czero),
      .sbuf_a_row     (sbuf_a_row),
      .sbuf_apar_row  (sbuf_apar_row),
      .sbuf_ascale_row(sbuf_ascale_row),
      .sbuf_aspar_row (sbuf_aspar_row),
      .sbuf_c_row     (sbuf_c_row),
      .sbuf_cpar_row  (sbuf_cpar_row),
      .sbuf_pe_evt    (sbuf_pe_evt),
      .sbuf_vote_fix  (sbuf_vote_fix)
  );

  // Checker
  erm_chk #(
      .VARIANT(VARIANT),
      .STAGES (STAGES),
      .STEPS  (STEPS)
  ) u_chk (
      .clk               (clk),
      .rst_n             (rst_n_int),
      .seq_iss_valid     (seq_iss_valid),
      .seq_iss_slot      (seq_iss_slot),
      .seq_iss_row       (seq_iss_row),
      .seq_iss_isn       (seq_iss_isn),
      .seq_iss_poison    (seq_iss_poison),
      .seq_alloc_valid   (seq_alloc_valid),
      .seq_alloc_slot    (seq_alloc_slot),
      .seq_slot_tags     (seq_slot_tags),
      .stg_rec_det       (stg_rec_det),
      .stg_rec_lane      (stg_rec_lane),
      .stg_rec_type      (stg_rec_type),
      .drn_rec_det       (drn_rec_det),
      .drn_rec_type      (drn_rec_type),
      .drn_exp_slot      (drn_exp_slot),
      .drn_exp_row       (drn_exp_row),
      .drn_fifo_err      (drn_fifo_err),
      .drn_fifo_err_slot (drn_fifo_err_slot),
      .drn_fifo_err_row  (drn_fifo_err_row),
      .drn_hol_err       (drn_hol_err),
      .drn_hol_slot      (drn_hol_slot),
      .drn_hol_row       (drn_hol_row),
      .ctl_state_err     (seq_state_err | drn_state_err),
      .seq_next_valid    (seq_next_valid),
      .seq_next_slot     (seq_next_slot),
      .seq_next_row      (seq_next_row),
      .chk_restart_valid (chk_restart_valid),
      .chk_restart_slot  (chk_restart_slot),
      .chk_restart_row   (chk_restart_row),
      .chk_restart_poison(chk_restart_poison),
      .chk_harr_valid    (chk_harr_valid),
      .chk_harr_live     (chk_harr_live),
      .chk_harr_slot     (chk_harr_slot),
      .chk_harr_row      (chk_harr_row),
      .chk_harr_isn      (chk_harr_isn),
      .chk_harr_ok       (chk_harr_ok),
      .chk_harr_poison   (chk_harr_poison),
      .chk_hacc_valid    (chk_hacc_valid),
      .chk_hacc_live     (chk_hacc_live),
      .chk_hacc_poison   (chk_hacc_poison),
      .chk_hacc_slot     (chk_hacc_slot),
      .chk_hacc_row      (chk_hacc_row),
      .chk_hacc_ok       (chk_hacc_ok),
      .chk_replayed      (chk_replayed),
      .chk_log_valid     (chk_log_valid),
      .chk_log_tag       (chk_log_tag),
      .chk_log_slot      (chk_log_slot),
      .chk_log_row       (chk_log_row),
      .chk_log_stage     (chk_log_stage),
      .chk_log_lane      (chk_log_lane),
      .chk_log_type      (chk_log_type),
      .chk_log_multi     (chk_log_multi),
      .chk_uncorr_evt    (chk_uncorr_evt),
      .chk_state_fix     (chk_state_fix)
  );

  // Drain
  erm_drain #(
      .VARIANT(VARIANT),
      .LANES  (LANES),
      .LANE_W (LANE_W)
  ) u_drain (
      .clk              (clk),
      .rst_n            (rst_n_int),
      .drn_sb_in        (drn_sb_in),
      .drn_p_in         (drn_p_in),
      .drn_ppar_in      (drn_ppar_in),
      .drn_flags_in     (drn_flags_in),
      .drn_failed_in    (drn_failed_in),
      .drn_fpar_in      (drn_fpar_in),
      .chk_harr_valid   (chk_harr_valid),
      .chk_harr_live    (chk_harr_live),
      .chk_harr_slot    (chk_harr_slot),
      .chk_harr_row     (chk_harr_row),
      .chk_harr_isn     (chk_harr_isn),
      .chk_harr_ok      (chk_harr_ok),
      .chk_harr_poison  (chk_harr_poison),
      .chk_hacc_valid   (chk_hacc_valid),
      .chk_hacc_live    (chk_hacc_live),
      .chk_hacc_poison  (chk_hacc_poison),
      .chk_hacc_slot    (chk_hacc_slot),
      .chk_hacc_row     (chk_hacc_row),
      .chk_hacc_ok      (chk_hacc_ok),
      .seq_alloc_valid  (seq_alloc_valid),
      .seq_alloc_slot   (seq_alloc_slot),
      .seq_alloc_rows   (seq_alloc_rows),
      .seq_alloc_tag    (seq_alloc_tag),
      .drn_cred_avail   (drn_cred_avail),
      .seq_cred_take    (seq_cred_take),
      .seq_cred_num     (seq_cred_num),
      .seq_next_slot    (seq_next_slot),
      .seq_next_row     (seq_next_row),
      .drn_rec_det      (drn_rec_det),
      .drn_rec_type     (drn_rec_type),
      .drn_exp_slot     (drn_exp_slot),
      .drn_exp_row      (drn_exp_row),
      .m_r_tvalid       (m_r_tvalid),
      .m_r_tready       (m_r_tready),
      .m_r_tdata        (m_r_tdata),
      .m_r_tuser        (m_r_tuser),
      .m_r_tlast        (m_r_tlast),
      .drn_retire_valid (drn_retire_valid),
      .drn_retire_slot  (drn_retire_slot),
      .drn_retire_poison(drn_retire_poison),
      .drn_retire_flags (drn_retire_flags),
      .drn_fifo_err     (drn_fifo_err),
      .drn_fifo_err_slot(drn_fifo_err_slot),
      .drn_fifo_err_row (drn_fifo_err_row),
      .drn_state_err    (drn_state_err),
      .drn_hol_err      (drn_hol_err),
      .drn_hol_slot     (drn_hol_slot),
      .drn_hol_row      (drn_hol_row),
      .drn_vote_fix     (drn_vote_fix),
      .drn_empty        (drn_empty)
  );

  // Registers
  erm_apb_regs #(
      .VARIANT(VARIANT),
      .LANES  (LANES),
      .STAGES (STAGES)
  ) u_apb_regs (
      .clk              (clk),
      .rst_n            (rst_n_int),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .reg_enable       (reg_enable),
      .seq_idle         (seq_idle),
      .seq_slots_used   (seq_slots_used),
      .drn_empty        (drn_empty),
      .pe_evt           (sbuf_pe_evt | {9'd0, seq_illegal_evt}),
      .drn_retire_valid (drn_retire_valid),
      .drn_retire_slot  (drn_retire_slot),
      .drn_retire_poison(drn_retire_poison),
      .drn_retire_flags (drn_retire_flags),
      .chk_replayed     (chk_replayed),
      .chk_log_valid    (chk_log_valid),
      .chk_log_tag      (chk_log_tag),
      .chk_log_slot     (chk_log_slot),
      .chk_log_row      (chk_log_row),
      .chk_log_stage    (chk_log_stage),
      .chk_log_lane     (chk_log_lane),
      .chk_log_type     (chk_log_type),
      .chk_log_multi    (chk_log_multi),
      .chk_uncorr_evt   (chk_uncorr_evt),
      .ctl_vote_fix     (seq_vote_fix | drn_vote_fix | chk_state_fix | sbuf_vote_fix),
      .irq              (irq)
  );

endmodule
