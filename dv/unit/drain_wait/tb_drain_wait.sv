// Unit testbench for the drain's bounded wait, with the sequencer, checker,
// drain and registers together and the stage array as a delay line

// The binary64 build is run with -GVARIANT=1
module tb_drain_wait #(
    parameter int VARIANT = 0
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam bit DP = VARIANT == ERM_VARIANT_DP;
  localparam int LANES = DP ? ERM_LANES_DP : ERM_LANES_LP;
  localparam int LANE_W = DP ? 64 : 32;
  localparam int STAGES = 8;
  localparam int M_LAT = DP ? ERM_M_LAT_DP : ERM_M_LAT_LP;
  localparam int STEPS = M_LAT + ERM_L;
  localparam int DATA_W = LANES * LANE_W;
  localparam int PAR_W = DATA_W / 8;

  // History taps, counted in cycles from issue
  localparam int TAP_ARR = ERM_RD_LAT + ERM_L * (STAGES - 1) + M_LAT + ERM_L;
  localparam int TAP_SB = TAP_ARR - M_LAT;
  localparam int TAP_ACC = TAP_ARR + 2;
  localparam int RING = 256;

  // Stage 3 step P0 record, and the history tap where a row copy is lost
  localparam int REC_STAGE = 3;
  localparam int REC_STEP = M_LAT;
  localparam int REC_TAP = ERM_REC_BASE + ERM_L * REC_STAGE + REC_STEP;
  localparam int LOSE_TAP = 10;

  // History entry fields of erm_chk
  localparam int HE_LIVE = 1 + ERM_SLOT_W + ERM_ROW_W + ERM_ISN_W;
  localparam int HE_PAR = HE_LIVE + 2;

  // Register offsets
  localparam logic [11:0] REG_INT_STATUS = 12'h018;
  localparam logic [11:0] REG_INT_ENABLE = 12'h01C;
  localparam logic [11:0] REG_ERRLOG0 = 12'h030;
  localparam logic [11:0] REG_ERRLOG1 = 12'h034;
  localparam logic [11:0] REG_CNT_CORR = 12'h040;
  localparam logic [11:0] REG_CNT_UNCORR = 12'h044;

  // Faults planned on one copy of a row
  localparam int F_NONE = 0;
  localparam int F_RECORD = 1;
  localparam int F_ORPHAN = 2;
  localparam int F_LOSE = 3;
  localparam int F_LATE_RECORD = 4;
  localparam int F_HIST_FLIP = 5;

  // Stage 7 step P3 record, the last one before the drain
  localparam int LATE_STEP = STEPS - 1;
  localparam int LATE_TAP = ERM_REC_BASE + ERM_L * (STAGES - 1) + LATE_STEP;

  // Retire fields at the top of the drain's control word
  localparam int RET_W = 2 * ERM_SLOT_W + ERM_ROW_W + 1;

  localparam int MAX_CMD = 64;
  localparam int MAX_COPY = 4;
  localparam int HANG_CYCLES = 20000;
  localparam int STALL_CYCLES = 400;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // Sequencer
  logic        cmd_valid;
  logic        cmd_ready;
  logic [63:0] cmd_data;
  logic        reg_enable;
  logic afill_valid, bfill_valid, cfill_valid;
  logic [3:0] afill_slot, bfill_slot, cfill_slot;
  logic [7:0] afill_tag, bfill_tag, cfill_tag;
  logic [3:0] afill_beats, bfill_beats, cfill_beats;
  logic adone, bdone, cdone;
  logic                      alloc_valid;
  logic [               3:0] alloc_slot;
  logic [               3:0] alloc_rows;
  logic [               7:0] alloc_tag;
  logic [              79:0] slot_tags;
  logic [               6:0] cred_avail;
  logic                      cred_take;
  logic [               3:0] cred_num;
  logic                      iss_valid;
  logic [               3:0] iss_slot;
  logic [               2:0] iss_row;
  logic [               7:0] iss_isn;
  logic                      iss_poison;
  logic                      iss_czero;
  logic [              51:0] seq_sb;
  logic                      rs_valid;
  logic [               3:0] rs_slot;
  logic [               2:0] rs_row;
  logic                      rs_poison;
  logic                      next_valid;
  logic [               3:0] next_slot;
  logic [               2:0] next_row;
  logic                      seq_idle;
  logic [               3:0] slots_used;
  logic                      illegal_evt;
  logic                      seq_state_err;
  logic                      seq_vote_fix;

  // Checker
  logic [  STAGES*STEPS-1:0] rec_det;
  logic [STAGES*STEPS*4-1:0] rec_lane;
  logic [STAGES*STEPS*4-1:0] rec_type;
  logic harr_valid, harr_live, harr_ok, harr_poison;
  logic [3:0] harr_slot;
  logic [2:0] harr_row;
  logic [7:0] harr_isn;
  logic hacc_valid, hacc_live, hacc_poison, hacc_ok;
  logic [       3:0] hacc_slot;
  logic [       2:0] hacc_row;
  logic [       9:0] replayed;
  logic              log_valid;
  logic [       7:0] log_tag;
  logic [       3:0] log_slot;
  logic [       2:0] log_row;
  logic [       3:0] log_stage;
  logic [       3:0] log_lane;
  logic [       4:0] log_type;
  logic              log_multi;
  logic              uncorr_evt;
  logic              chk_fix;

  // Drain
  logic [      51:0] drn_sb;
  logic [DATA_W-1:0] drn_p;
  logic [ PAR_W-1:0] drn_ppar;
  logic [       3:0] drn_flags;
  logic              drn_failed;
  logic              drn_fpar;
  logic              drn_det;
  logic [       3:0] drn_type;
  logic [       3:0] exp_slot;
  logic [       2:0] exp_row;
  logic              r_valid;
  logic              r_ready;
  logic [     511:0] r_data;
  logic [      80:0] r_user;
  logic              r_last;
  logic              retire_valid;
  logic [       3:0] retire_slot;
  logic              retire_poison;
  logic [       3:0] retire_flags;
  logic              fifo_err;
  logic [       3:0] fifo_err_slot;
  logic [       2:0] fifo_err_row;
  logic              drn_state_err;
  logic              hol_err;
  logic [       3:0] hol_slot;
  logic [       2:0] hol_row;
  logic              drn_fix;
  logic              drn_empty;

  // Registers
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [      11:0] paddr;
  logic [      31:0] pwdata;
  logic [      31:0] prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;

  erm_seq #(
      .VARIANT(VARIANT)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_cmd_valid     (cmd_valid),
      .seq_cmd_ready     (cmd_ready),
      .seq_cmd_data      (cmd_data),
      .reg_enable        (reg_enable),
      .seq_afill_valid   (afill_valid),
      .seq_afill_slot    (afill_slot),
      .seq_afill_tag     (afill_tag),
      .seq_afill_beats   (afill_beats),
      .sbuf_adone        (adone),
      .sbuf_abad         (1'b0),
      .seq_bfill_valid   (bfill_valid),
      .seq_bfill_slot    (bfill_slot),
      .seq_bfill_tag     (bfill_tag),
      .seq_bfill_beats   (bfill_beats),
      .sbuf_bdone        (bdone),
      .sbuf_bbad         (1'b0),
      .seq_cfill_valid   (cfill_valid),
      .seq_cfill_slot    (cfill_slot),
      .seq_cfill_tag     (cfill_tag),
      .seq_cfill_beats   (cfill_beats),
      .sbuf_cdone        (cdone),
      .sbuf_cbad         (1'b0),
      .seq_alloc_valid   (alloc_valid),
      .seq_alloc_slot    (alloc_slot),
      .seq_alloc_rows    (alloc_rows),
      .seq_alloc_tag     (alloc_tag),
      .seq_slot_tags     (slot_tags),
      .drn_cred_avail    (cred_avail),
      .seq_cred_take     (cred_take),
      .seq_cred_num      (cred_num),
      .seq_iss_valid     (iss_valid),
      .seq_iss_slot      (iss_slot),
      .seq_iss_row       (iss_row),
      .seq_iss_isn       (iss_isn),
      .seq_iss_poison    (iss_poison),
      .seq_iss_czero     (iss_czero),
      .seq_sb            (seq_sb),
      .chk_restart_valid (rs_valid),
      .chk_restart_slot  (rs_slot),
      .chk_restart_row   (rs_row),
      .chk_restart_poison(rs_poison),
      .seq_next_valid    (next_valid),
      .seq_next_slot     (next_slot),
      .seq_next_row      (next_row),
      .drn_retire_valid  (retire_valid),
      .drn_retire_slot   (retire_slot),
      .seq_idle          (seq_idle),
      .seq_slots_used    (slots_used),
      .seq_illegal_evt   (illegal_evt),
      .seq_state_err     (seq_state_err),
      .seq_vote_fix      (seq_vote_fix)
  );

  erm_chk #(
      .VARIANT(VARIANT),
      .STAGES (STAGES),
      .STEPS  (STEPS)
  ) u_chk (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_iss_valid     (iss_valid),
      .seq_iss_slot      (iss_slot),
      .seq_iss_row       (iss_row),
      .seq_iss_isn       (iss_isn),
      .seq_iss_poison    (iss_poison),
      .seq_alloc_valid   (alloc_valid),
      .seq_alloc_slot    (alloc_slot),
      .seq_slot_tags     (slot_tags),
      .stg_rec_det       (rec_det),
      .stg_rec_lane      (rec_lane),
      .stg_rec_type      (rec_type),
      .drn_rec_det       (drn_det),
      .drn_rec_type      (drn_type),
      .drn_exp_slot      (exp_slot),
      .drn_exp_row       (exp_row),
      .drn_fifo_err      (fifo_err),
      .drn_fifo_err_slot (fifo_err_slot),
      .drn_fifo_err_row  (fifo_err_row),
      .drn_hol_err       (hol_err),
      .drn_hol_slot      (hol_slot),
      .drn_hol_row       (hol_row),
      .ctl_state_err     (seq_state_err | drn_state_err),
      .seq_next_valid    (next_valid),
      .seq_next_slot     (next_slot),
      .seq_next_row      (next_row),
      .chk_restart_valid (rs_valid),
      .chk_restart_slot  (rs_slot),
      .chk_restart_row   (rs_row),
      .chk_restart_poison(rs_poison),
      .chk_harr_valid    (harr_valid),
      .chk_harr_live     (harr_live),
      .chk_harr_slot     (harr_slot),
      .chk_harr_row      (harr_row),
      .chk_harr_isn      (harr_isn),
      .chk_harr_ok       (harr_ok),
      .chk_harr_poison   (harr_poison),
      .chk_hacc_valid    (hacc_valid),
      .chk_hacc_live     (hacc_live),
      .chk_hacc_poison   (hacc_poison),
      .chk_hacc_slot     (hacc_slot),
      .chk_hacc_row      (hacc_row),
      .chk_hacc_ok       (hacc_ok),
      .chk_replayed      (replayed),
      .chk_log_valid     (log_valid),
      .chk_log_tag       (log_tag),
      .chk_log_slot      (log_slot),
      .chk_log_row       (log_row),
      .chk_log_stage     (log_stage),
      .chk_log_lane      (log_lane),
      .chk_log_type      (log_type),
      .chk_log_multi     (log_multi),
      .chk_uncorr_evt    (uncorr_evt),
      .chk_state_fix     (chk_fix)
  );

  erm_drain #(
      .VARIANT(VARIANT),
      .LANES  (LANES),
      .LANE_W (LANE_W)
  ) u_drain (
      .clk              (clk),
      .rst_n            (rst_n),
      .drn_sb_in        (drn_sb),
      .drn_p_in         (drn_p),
      .drn_ppar_in      (drn_ppar),
      .drn_flags_in     (drn_flags),
      .drn_failed_in    (drn_failed),
      .drn_fpar_in      (drn_fpar),
      .chk_harr_valid   (harr_valid),
      .chk_harr_live    (harr_live),
      .chk_harr_slot    (harr_slot),
      .chk_harr_row     (harr_row),
      .chk_harr_isn     (harr_isn),
      .chk_harr_ok      (harr_ok),
      .chk_harr_poison  (harr_poison),
      .chk_hacc_valid   (hacc_valid),
      .chk_hacc_live    (hacc_live),
      .chk_hacc_poison  (hacc_poison),
      .chk_hacc_slot    (hacc_slot),
      .chk_hacc_row     (hacc_row),
      .chk_hacc_ok      (hacc_ok),
      .seq_alloc_valid  (alloc_valid),
      .seq_alloc_slot   (alloc_slot),
      .seq_alloc_rows   (alloc_rows),
      .seq_alloc_tag    (alloc_tag),
      .drn_cred_avail   (cred_avail),
      .seq_cred_take    (cred_take),
      .seq_cred_num     (cred_num),
      .seq_next_slot    (next_slot),
      .seq_next_row     (next_row),
      .drn_rec_det      (drn_det),
      .drn_rec_type     (drn_type),
      .drn_exp_slot     (exp_slot),
      .drn_exp_row      (exp_row),
      .m_r_tvalid       (r_valid),
      .m_r_tready       (r_ready),
      .m_r_tdata        (r_data),
      .m_r_tuser        (r_user),
      .m_r_tlast        (r_last),
      .drn_retire_valid (retire_valid),
      .drn_retire_slot  (retire_slot),
      .drn_retire_poison(retire_poison),
      .drn_retire_flags (retire_flags),
      .drn_fifo_err     (fifo_err),
      .drn_fifo_err_slot(fifo_err_slot),
      .drn_fifo_err_row (fifo_err_row),
      .drn_state_err    (drn_state_err),
      .drn_hol_err      (hol_err),
      .drn_hol_slot     (hol_slot),
      .drn_hol_row      (hol_row),
      .drn_vote_fix     (drn_fix),
      .drn_empty        (drn_empty)
  );

  erm_apb_regs #(
      .VARIANT(VARIANT),
      .LANES  (LANES),
      .STAGES (STAGES)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (4'hF),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .reg_enable       (reg_enable),
      .seq_idle         (seq_idle),
      .seq_slots_used   (slots_used),
      .drn_empty        (drn_empty),
      .pe_evt           ({9'd0, illegal_evt}),
      .drn_retire_valid (retire_valid),
      .drn_retire_slot  (retire_slot),
      .drn_retire_poison(retire_poison),
      .drn_retire_flags (retire_flags),
      .chk_replayed     (replayed),
      .chk_log_valid    (log_valid),
      .chk_log_tag      (log_tag),
      .chk_log_slot     (log_slot),
      .chk_log_row      (log_row),
      .chk_log_stage    (log_stage),
      .chk_log_lane     (log_lane),
      .chk_log_type     (log_type),
      .chk_log_multi    (log_multi),
      .chk_uncorr_evt   (uncorr_evt),
      .ctl_vote_fix     (seq_vote_fix | drn_fix | chk_fix),
      .irq              (irq)
  );

  int errors = 0;
  int cyc;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // Commands of the current phase and their expected beats
  int n_cmd;
  int cmd_rows[MAX_CMD];
  logic [7:0] cmd_tag[MAX_CMD];
  bit want_poison[MAX_CMD][8];
  int plan_fault[MAX_CMD][8][MAX_COPY];
  int copies[MAX_CMD][8];
  int out_cmd;
  int out_row;
  int n_beats;
  int n_poison;
  int lose_cyc;
  int timeout_beat_cyc;
  int ready_pct;
  int ready_pct_list[2] = '{100, 60};
  int single_fault[5] = '{F_LATE_RECORD, F_LATE_RECORD, F_HIST_FLIP, F_HIST_FLIP, F_ORPHAN};
  int single_cmd[5] = '{0, 3, 0, 2, 4};
  int single_row[5] = '{0, 1, 0, 6, 3};

  function automatic logic [DATA_W-1:0] row_data(logic [7:0] tag, int row);
    logic [DATA_W-1:0] data;
    for (int lane = 0; lane < LANES; lane++) begin
      data[LANE_W*lane+:LANE_W] = LANE_W'({2{tag, 8'(row), 8'(lane), tag ^ 8'hA5}});
    end
    return data;
  endfunction

  function automatic logic [PAR_W-1:0] byte_par(logic [DATA_W-1:0] data);
    logic [PAR_W-1:0] par;
    for (int k = 0; k < PAR_W; k++) par[k] = ^data[8*k+:8];
    return par;
  endfunction

  function automatic int cmd_of_tag(logic [7:0] tag);
    for (int k = 0; k < n_cmd; k++) begin
      if (cmd_tag[k] == tag) return k;
    end
    return -1;
  endfunction

  // Operand staging: every fill pointer is answered at once with good data
  logic a_pulse, b_pulse, c_pulse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_pulse <= 1'b0;
      b_pulse <= 1'b0;
      c_pulse <= 1'b0;
    end else begin
      a_pulse <= afill_valid && !a_pulse;
      b_pulse <= bfill_valid && !b_pulse;
      c_pulse <= cfill_valid && !c_pulse;
    end
  end

  assign adone = a_pulse;
  assign bdone = b_pulse;
  assign cdone = c_pulse;

  // Stage array as a delay line of issued row copies
  typedef struct {
    bit valid;
    logic [3:0] slot;
    logic [2:0] row;
    logic [7:0] isn;
    logic [7:0] tag;
    int fault;
  } copy_t;

  copy_t ring[RING];

  task automatic drive_array();
    copy_t e;
    logic [ERM_SB_W-1:0] sb;
    logic [DATA_W-1:0] data;
    bit failed;

    e  = ring[(cyc-TAP_SB+RING)%RING];
    sb = '0;
    if (e.valid) begin
      sb[ERM_SB_VALID] = 1'b1;
      sb[ERM_SB_SLOT_LSB+:4] = e.slot;
      sb[ERM_SB_ROW_LSB+:3] = e.row;
      sb[ERM_SB_ISN_LSB+:8] = e.isn;
    end
    sb[ERM_SB_PAR] = ^sb[ERM_SB_PAR-1:0];
    drn_sb = sb;

    e = ring[(cyc-TAP_ARR+RING)%RING];
    data = e.valid ? row_data(e.tag, int'(e.row)) : '0;
    failed = e.valid && (e.fault == F_RECORD || e.fault == F_ORPHAN || e.fault == F_LATE_RECORD);
    drn_p = data;
    drn_ppar = byte_par(data);
    drn_flags = 4'd0;
    drn_failed = failed;
    drn_fpar = failed;

    rec_det = '0;
    rec_lane = '0;
    rec_type = '0;
    e = ring[(cyc-REC_TAP+RING)%RING];
    if (e.valid && e.fault == F_RECORD) begin
      rec_det[REC_STAGE*STEPS+REC_STEP] = 1'b1;
      rec_lane[(REC_STAGE*STEPS+REC_STEP)*4+:4] = 4'd5;
      rec_type[(REC_STAGE*STEPS+REC_STEP)*4+:4] = 4'(ERM_CHK_ADDRES);
    end

    e = ring[(cyc-LATE_TAP+RING)%RING];
    if (e.valid && e.fault == F_LATE_RECORD) begin
      rec_det[(STAGES-1)*STEPS+LATE_STEP] = 1'b1;
      rec_type[((STAGES-1)*STEPS+LATE_STEP)*4+:4] = 4'(ERM_CHK_RNDRES);
    end

    // One flip in the history entry of a copy at the acceptance tap
    e = ring[(cyc-TAP_ACC+RING)%RING];
    if (e.valid && e.fault == F_HIST_FLIP) begin
      u_chk.chk_hist_q[TAP_ACC][HE_LIVE-1] = ~u_chk.chk_hist_q[TAP_ACC][HE_LIVE-1];
    end

    // A lost copy: its history entry loses the live bit and the parity bit
    // together, so no check can see it
    e = ring[(cyc-LOSE_TAP+RING)%RING];
    if (e.valid && e.fault == F_LOSE) begin
      u_chk.chk_hist_q[LOSE_TAP][HE_LIVE] = ~u_chk.chk_hist_q[LOSE_TAP][HE_LIVE];
      u_chk.chk_hist_q[LOSE_TAP][HE_PAR] = ~u_chk.chk_hist_q[LOSE_TAP][HE_PAR];
      lose_cyc = cyc;
    end
  endtask

  task automatic record_issue();
    copy_t e;
    int cmd;
    e.valid = iss_valid;
    e.slot  = iss_slot;
    e.row   = iss_row;
    e.isn   = iss_isn;
    e.tag   = slot_tags[8*iss_slot+:8];
    e.fault = F_NONE;
    if (iss_valid) begin
      cmd = cmd_of_tag(e.tag);
      if (cmd < 0) begin
        fail($sformatf("issued slot %0d with unknown tag %02x", iss_slot, e.tag));
      end else begin
        if (copies[cmd][iss_row] < MAX_COPY)
          e.fault = plan_fault[cmd][iss_row][copies[cmd][iss_row]];
        copies[cmd][iss_row]++;
      end
    end
    ring[cyc%RING] = e;
  endtask

  // Result port against the commands in order
  task automatic check_beat();
    logic [15:0] want_user;
    logic [DATA_W-1:0] want_data;
    bit poison;
    if (!(r_valid && r_ready)) return;
    if (out_cmd >= n_cmd) begin
      fail("result beat with none expected");
      return;
    end
    if (r_user[ERM_RU_UPAR_BIT] !== ^{r_user[ERM_RU_META_W-1:0], r_last})
      fail($sformatf("upar mismatch, TUSER %h TLAST %0d", r_user, r_last));
    for (int k = 0; k < ERM_R_W / 8; k++) begin
      if (r_user[ERM_RU_DPAR_LSB+k] !== ^r_data[8*k+:8]) begin
        fail($sformatf("data byte %0d parity mismatch", k));
        break;
      end
    end
    poison = want_poison[out_cmd][out_row];
    want_data = poison ? '0 : row_data(cmd_tag[out_cmd], out_row);
    want_user = {cmd_tag[out_cmd], 3'(out_row), 4'd0, poison};
    if (r_user[ERM_RU_META_W-1:0] !== want_user || r_data[DATA_W-1:0] !== want_data ||
        r_last !== (out_row == cmd_rows[out_cmd] - 1))
      fail($sformatf(
           "beat of command %0d row %0d: user %04x last %0d, expected %04x%s",
           out_cmd,
           out_row,
           r_user,
           r_last,
           want_user,
           poison ? " (poisoned)" : ""
           ));
    if (poison) begin
      n_poison++;
      if (timeout_beat_cyc < 0) timeout_beat_cyc = cyc;
    end
    n_beats++;
    if (out_row == cmd_rows[out_cmd] - 1) begin
      out_cmd++;
      out_row = 0;
    end else begin
      out_row++;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      record_issue();
      drive_array();
    end
  end

  bit trace;

  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n && (iss_valid || rs_valid || drn_det || hol_err || rec_det != 0 ||
        (r_valid && r_ready) || log_valid))
      $display(
          "%0d: iss %0d %0d/%0d isn %0d rs %0d %0d/%0d p%0d drn_det %0d t%0d hol %0d rec %0d out %0d %04x exp %0d/%0d cnt %0d next %0d %0d/%0d log %0d t%0d",
          cyc,
          iss_valid,
          iss_slot,
          iss_row,
          iss_isn,
          rs_valid,
          rs_slot,
          rs_row,
          rs_poison,
          drn_det,
          drn_type,
          hol_err,
          rec_det != 0,
          r_valid && r_ready,
          r_user,
          exp_slot,
          exp_row,
          u_drain.drn_wait_cnt,
          next_valid,
          next_slot,
          next_row,
          log_valid,
          log_type
      );
  end

  int max_wait;
  int wrap_wait;
  int wrap_wait_max;
  bit wrap_lost;

  // Cycles in a row that the drain waits on the wrapped issue pointer, and
  // whether the lost row was outstanding when the pointer wrapped
  always @(posedge clk) begin
    if (rst_n && u_seq.seq_is_age_q == 4'(ERM_SLOTS) && exp_slot == next_slot &&
        exp_row == next_row) begin
      wrap_wait++;
      if (wrap_wait > wrap_wait_max) wrap_wait_max = wrap_wait;
      if (lose_cyc >= 0 && timeout_beat_cyc < 0) wrap_lost = 1'b1;
    end else begin
      wrap_wait = 0;
    end
  end

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_drain.drn_wait_cnt) > max_wait) max_wait = int'(u_drain.drn_wait_cnt);
      check_beat();
      cyc <= cyc + 1;
    end else begin
      cyc <= 0;
    end
    r_ready <= !rst_n || $urandom_range(0, 99) < ready_pct;
  end
  // verilator lint_on BLKSEQ

  // APB
  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    #1 data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] value;
    apb_read(addr, value);
    if (value !== want) fail($sformatf("%s: read %08x, expected %08x", what, value, want));
  endtask

  // One phase: a stream of commands with faults on planned row copies
  task automatic new_phase();
    n_cmd = 0;
    out_cmd = 0;
    out_row = 0;
    n_beats = 0;
    n_poison = 0;
    lose_cyc = -1;
    timeout_beat_cyc = -1;
    max_wait = 0;
    wrap_wait = 0;
    wrap_wait_max = 0;
    wrap_lost = 1'b0;
    for (int k = 0; k < MAX_CMD; k++) begin
      for (int r = 0; r < 8; r++) begin
        want_poison[k][r] = 1'b0;
        copies[k][r] = 0;
        for (int c = 0; c < MAX_COPY; c++) plan_fault[k][r][c] = F_NONE;
      end
    end
  endtask

  function automatic int add_cmd(int rows);
    cmd_rows[n_cmd] = rows;
    cmd_tag[n_cmd]  = 8'(8'h10 + n_cmd * 3);
    n_cmd++;
    return n_cmd - 1;
  endfunction

  task automatic run_phase(string name);
    int waited;
    fork
      begin
        for (int k = 0; k < n_cmd; k++) begin
          @(negedge clk);
          cmd_valid = 1'b1;
          cmd_data = {
            40'd0, cmd_tag[k], 8'd0, 1'b0, 3'(cmd_rows[k] - 1), DP ? ERM_FMT_FP64 : ERM_FMT_BF16
          };
          do @(posedge clk); while (!cmd_ready);
          @(negedge clk);
          cmd_valid = 1'b0;
        end
      end
    join_none
    waited = 0;
    while (out_cmd < n_cmd && waited < HANG_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    disable fork;
    cmd_valid = 1'b0;
    if (out_cmd < n_cmd)
      fail($sformatf(
           "%s: hang, %0d of %0d commands out, drain waits for slot %0d row %0d",
           name,
           out_cmd,
           n_cmd,
           exp_slot,
           exp_row
           ));
    repeat (50) @(posedge clk);
    if (r_valid) fail($sformatf("%s: beat left over", name));
    $display("%s: %0d beats, %0d poisoned, %0d cycles, longest wait %0d cycles", name, n_beats,
             n_poison, waited, max_wait);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd_data = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    for (int k = 0; k < RING; k++) ring[k].valid = 1'b0;
    drn_sb = '0;
    drn_p = '0;
    drn_ppar = '0;
    drn_flags = '0;
    drn_failed = 1'b0;
    drn_fpar = 1'b0;
    rec_det = '0;
    rec_lane = '0;
    rec_type = '0;
    repeat (3) @(posedge clk);
    if (r_valid || r_user !== '0 || r_last !== 1'b0)
      fail($sformatf("result port in reset: valid %b TUSER %h TLAST %b", r_valid, r_user, r_last));
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (r_valid || r_user !== '0 || r_last !== 1'b0)
      fail($sformatf("result port out of reset: valid %b TUSER %h TLAST %b", r_valid, r_user, r_last
           ));
    apb_write(REG_INT_ENABLE, 32'h1);
  endtask

  // One copy of one retire field bit flipped where a TLAST beat is taken
  // (place 0) or another beat is taken (place 1). The real sequencer takes
  // the retire, so a wrong one shows as a lost, repeated or reordered beat or
  // a hang, and every flip must add exactly one to CNT_CORR.
  bit ret_flip_on;
  int ret_flip_pos;
  int ret_flip_wait;
  int n_ret_flips[2];

  localparam int RET_FLIPS = 3 * RET_W * 2;
  localparam int CTL_W = $bits(u_drain.drn_ctl_a_q);

  // verilator lint_off BLKSEQ
  always @(negedge clk) begin
    if (rst_n && ret_flip_on && ret_flip_pos < RET_FLIPS) begin
      automatic int place = ret_flip_pos % 2;
      automatic int pos = CTL_W - RET_W + (ret_flip_pos / 2) % RET_W;
      automatic int copy = ret_flip_pos / (2 * RET_W);
      automatic
      bit
      at_place = u_drain.drn_out_valid && r_ready && (u_drain.drn_ret_last == (place == 0));
      if (ret_flip_wait > 0) begin
        ret_flip_wait--;
      end else if (at_place) begin
        case (copy)
          0: u_drain.drn_ctl_a_q[pos] = ~u_drain.drn_ctl_a_q[pos];
          1: u_drain.drn_ctl_b_q[pos] = ~u_drain.drn_ctl_b_q[pos];
          default: u_drain.drn_ctl_c_q[pos] = ~u_drain.drn_ctl_c_q[pos];
        endcase
        n_ret_flips[place]++;
        ret_flip_pos++;
        ret_flip_wait = 1;
      end
    end
  end
  // verilator lint_on BLKSEQ

  task automatic clear_log();
    apb_write(REG_ERRLOG0, 32'h1);
    apb_write(REG_INT_STATUS, 32'h7);
    apb_write(REG_CNT_CORR, 32'h0);
    apb_write(REG_CNT_UNCORR, 32'h0);
  endtask

  function automatic logic [31:0] log0(int cmd, int row, int check);
    return {cmd_tag[cmd], 1'b0, 3'(row), 4'(cmd), 3'd0, 5'(check), 6'd0, 1'b0, 1'b1};
  endfunction

  int cmd;
  int wait_limit;
  logic [31:0] value;

  initial begin
    ready_pct = 100;
    apply_reset();

    // A failed row whose record was lost, in a slot not yet replayed. The
    // drain's own record restarts it and every beat is exact.
    new_phase();
    for (int k = 0; k < 8; k++) cmd = add_cmd(4 + k % 5);
    plan_fault[3][2][0] = F_ORPHAN;
    run_phase("orphan");
    if (copies[3][2] != 2) fail($sformatf("orphan row issued %0d times, expected 2", copies[3][2]));
    expect_reg(REG_CNT_UNCORR, 32'd0, "orphan: uncorrected count");
    expect_reg(REG_CNT_CORR, 32'd1, "orphan: corrected count");
    expect_reg(REG_ERRLOG0, 32'd0, "orphan: error log");
    if (irq) fail("orphan: interrupt with nothing uncorrected");
    clear_log();

    // Single faults at the last record tap and at the acceptance tap give the
    // longest waits that must never reach the limit
    foreach (single_fault[i]) begin
      apply_reset();
      new_phase();
      for (int k = 0; k < 6; k++) cmd = add_cmd(1 + (k * 3) % 8);
      plan_fault[single_cmd[i]][single_row[i]][0] = single_fault[i];
      run_phase(
          $sformatf(
          "single fault %0d on command %0d row %0d", single_fault[i], single_cmd[i], single_row[i]
          ));
      expect_reg(REG_CNT_UNCORR, 32'd0, "single fault: uncorrected count");
      expect_reg(REG_CNT_CORR, 32'd1, "single fault: corrected count");
      if (max_wait >= ERM_DRN_WAIT - 1)
        fail($sformatf("single fault: a wait of %0d cycles reached the limit", max_wait));
      if (irq) fail("single fault: interrupt with nothing uncorrected");
      clear_log();
    end

    // The same after a replay of the slot. The row leaves poisoned and is
    // logged as lost at the drain.
    apply_reset();
    new_phase();
    for (int k = 0; k < 8; k++) cmd = add_cmd(6);
    plan_fault[5][1][0] = F_RECORD;
    plan_fault[5][3][1] = F_ORPHAN;
    want_poison[5][3]   = 1'b1;
    run_phase("orphan after replay");
    expect_reg(REG_CNT_UNCORR, 32'd1, "orphan after replay: uncorrected count");
    expect_reg(REG_ERRLOG0, log0(5, 3, ERM_CHK_LOST), "orphan after replay: ERRLOG0");
    expect_reg(REG_ERRLOG1, {28'd0, ERM_LOG_STAGE_DRAIN}, "orphan after replay: ERRLOG1");
    if (!irq) fail("orphan after replay: no interrupt");
    clear_log();

    // A row copy lost with no check to see it, as after two flips in one
    // history entry. The drain gives it up after its wait limit, writes it
    // poisoned in its place, and the rows after it are restarted in order.
    wait_limit = ERM_DRN_WAIT;
    foreach (ready_pct_list[i]) begin
      apply_reset();
      new_phase();
      ready_pct = ready_pct_list[i];
      for (int k = 0; k < 10; k++) cmd = add_cmd(8);
      plan_fault[4][2][0] = F_LOSE;
      want_poison[4][2]   = 1'b1;
      run_phase($sformatf("lost row, port ready %0d%%", ready_pct));
      if (lose_cyc < 0) fail("lost row: no copy was lost");
      expect_reg(REG_CNT_UNCORR, 32'd1, "lost row: uncorrected count");
      expect_reg(REG_ERRLOG0, log0(4, 2, ERM_CHK_TIMEOUT), "lost row: ERRLOG0");
      expect_reg(REG_ERRLOG1, {28'd0, ERM_LOG_STAGE_DRAIN}, "lost row: ERRLOG1");
      expect_reg(REG_INT_STATUS, 32'h1, "lost row: INT_STATUS");
      if (!irq) fail("lost row: no interrupt");
      if (copies[4][3] != 2)
        fail($sformatf("row after the lost one issued %0d times", copies[4][3]));
      clear_log();
    end

    // The last row of an instruction lost, the drain moves on to the next one
    apply_reset();
    new_phase();
    ready_pct = 100;
    for (int k = 0; k < 10; k++) cmd = add_cmd(3 + k % 6);
    plan_fault[6][cmd_rows[6]-1][0] = F_LOSE;
    want_poison[6][cmd_rows[6]-1]   = 1'b1;
    run_phase("lost last row");
    expect_reg(REG_CNT_UNCORR, 32'd1, "lost last row: uncorrected count");
    expect_reg(REG_ERRLOG0, log0(6, cmd_rows[6] - 1, ERM_CHK_TIMEOUT), "lost last row: ERRLOG0");
    if (!irq) fail("lost last row: no interrupt");
    clear_log();

    // The last row of the last instruction lost, with nothing issued behind it
    apply_reset();
    new_phase();
    for (int k = 0; k < 3; k++) cmd = add_cmd(4);
    plan_fault[2][3][0] = F_LOSE;
    want_poison[2][3]   = 1'b1;
    run_phase("lost row at the end");
    expect_reg(REG_CNT_UNCORR, 32'd1, "lost row at the end: uncorrected count");
    expect_reg(REG_ERRLOG0, log0(2, 3, ERM_CHK_TIMEOUT), "lost row at the end: ERRLOG0");
    clear_log();

    // Row 0 of the oldest slot lost while every slot is issued. The issue
    // pointer wraps onto that row, and the drain must still give it up.
    apply_reset();
    new_phase();
    for (int k = 0; k < 12; k++) cmd = add_cmd(4);
    plan_fault[0][0][0] = F_LOSE;
    want_poison[0][0]   = 1'b1;
    run_phase("lost row 0 with every slot issued");
    if (!wrap_lost) fail("lost row 0: the issue pointer never wrapped onto the lost row");
    expect_reg(REG_CNT_UNCORR, 32'd1, "lost row 0: uncorrected count");
    expect_reg(REG_ERRLOG0, log0(0, 0, ERM_CHK_TIMEOUT), "lost row 0: ERRLOG0");
    expect_reg(REG_ERRLOG1, {28'd0, ERM_LOG_STAGE_DRAIN}, "lost row 0: ERRLOG1");
    if (copies[0][1] != 2) fail($sformatf("row after the lost one issued %0d times", copies[0][1]));
    clear_log();

    // Every slot issued and taken whole into the result FIFO, then a port
    // stall of several wait limits. The drain waits on the wrapped pointer
    // for the next command of the oldest slot and must not time out.
    apply_reset();
    new_phase();
    ready_pct = 0;
    for (int k = 0; k < 12; k++) cmd = add_cmd(6);
    fork
      begin
        repeat (STALL_CYCLES) @(posedge clk);
        ready_pct = 100;
      end
    join_none
    run_phase("port stall with every slot taken");
    if (wrap_wait_max < 2 * ERM_DRN_WAIT)
      fail($sformatf("port stall: waited %0d cycles on the wrapped pointer", wrap_wait_max));
    expect_reg(REG_CNT_UNCORR, 32'd0, "port stall: uncorrected count");
    expect_reg(REG_ERRLOG0, 32'd0, "port stall: error log");
    if (irq) fail("port stall: interrupt with nothing uncorrected");
    clear_log();

    // Retire field flips in traffic, port ready 60%
    apply_reset();
    new_phase();
    ready_pct = 60;
    for (int k = 0; k < MAX_CMD; k++) cmd = add_cmd(2 + k % 3);
    ret_flip_pos  = 0;
    ret_flip_wait = 0;
    n_ret_flips   = '{0, 0};
    ret_flip_on   = 1'b1;
    run_phase("retire field flips");
    ret_flip_on = 1'b0;
    if (ret_flip_pos != RET_FLIPS)
      fail($sformatf("retire field flips: %0d placed, expected %0d", ret_flip_pos, RET_FLIPS));
    $display("retire field flips: %0d on a TLAST beat taken, %0d on another beat taken",
             n_ret_flips[0], n_ret_flips[1]);
    expect_reg(REG_CNT_CORR, 32'(ret_flip_pos), "retire field flips: corrected count");
    expect_reg(REG_CNT_UNCORR, 32'd0, "retire field flips: uncorrected count");
    expect_reg(REG_ERRLOG0, 32'd0, "retire field flips: error log");
    clear_log();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
