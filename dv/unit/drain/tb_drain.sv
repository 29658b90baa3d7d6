// Unit testbench for erm_drain

// The binary64 build is run with -GVARIANT=1
module tb_drain #(
    parameter int VARIANT = 0
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam bit DP = VARIANT == ERM_VARIANT_DP;
  localparam int LANES = DP ? ERM_LANES_DP : ERM_LANES_LP;
  localparam int LANE_W = DP ? 64 : 32;
  localparam int STAGES = 8;
  localparam int DATA_W = LANES * LANE_W;
  localparam int PAR_W = DATA_W / 8;
  localparam int M_LAT = DP ? ERM_M_LAT_DP : ERM_M_LAT_LP;

  // History taps, counted in cycles from issue
  localparam int TAP_ARR = ERM_RD_LAT + 4 * (STAGES - 1) + M_LAT + ERM_L;
  localparam int TAP_SB = TAP_ARR - M_LAT;
  localparam int TAP_REC = TAP_ARR + 1;
  localparam int TAP_ACC = TAP_ARR + 2;
  localparam int TAP_STAGE = 20;
  localparam int TAP_LATE = TAP_ACC + 1;
  localparam int HIST = 48;

  localparam int MAX_INS = 4096;
  localparam int MAX_COPY = 4;
  localparam int WATCHDOG = 200000;

  // Stored FIFO word and slot table entry of the design, used only to place
  // injected flips
  localparam int FIFO_META_W = 21;
  localparam int FIFO_PAR_LSB = DATA_W;
  localparam int FIFO_MPAR = DATA_W + PAR_W + FIFO_META_W;
  localparam int ENT_PAR = 11;
  localparam int ENT_W = 12;
  localparam int TAB_W = 3 * ENT_W;
  localparam int FIFO_AW = 6;
  localparam int REPORT_W = 1 + ERM_SLOT_W + ERM_ROW_W + 1;
  localparam int HOL_W = 2 * ERM_SLOT_W + 1 + ERM_SLOT_W + ERM_ROW_W + ERM_DRN_WAIT_W;
  localparam int RET_W = ERM_SLOT_W + ERM_ROW_W + 1 + ERM_SLOT_W;
  localparam int CTL_W = RET_W + HOL_W + REPORT_W + ERM_SLOT_W + ERM_ROW_W + ERM_FLAG_W + 4 + 1 +
      ERM_CHK_TYPE_W + 2 * FIFO_AW + FIFO_AW + 1 + 3 + ERM_CRED_W;

  // Voted fields named by the fault classes, as bit ranges of the control word
  localparam int CTL_REC_LSB = ERM_CRED_W + 3 + FIFO_AW + 1 + 2 * FIFO_AW;
  localparam int CTL_STATUS_LSB = CTL_REC_LSB + 1 + ERM_CHK_TYPE_W;
  localparam int CTL_FLAG_LSB = CTL_STATUS_LSB + 4;
  localparam int CTL_REPORT_LSB = CTL_FLAG_LSB + ERM_FLAG_W + ERM_ROW_W + ERM_SLOT_W;

  // Retire fields at the top of the control word: output side slot and row,
  // then the TLAST and slot of the beat in the output register
  localparam int CTL_RET_LSB = CTL_W - RET_W;
  localparam int RET_LAST = ERM_SLOT_W;

  // Places of a retire field flip: a TLAST beat taken, a TLAST beat stalled,
  // another beat taken
  localparam int RET_PLACES = 3;

  // Faults planned on one copy of a row
  localparam int F_NONE = 0;
  localparam int F_SB_VALID = 1;
  localparam int F_SB_SLOT = 2;
  localparam int F_SB_ROW = 3;
  localparam int F_SB_ISN = 4;
  localparam int F_SB_PAR = 5;
  localparam int F_SB_PPAR = 6;
  localparam int F_PPAR_DATA = 7;
  localparam int F_PPAR_BIT = 8;
  localparam int F_FPAR_FLAG = 9;
  localparam int F_FPAR_FAILED = 10;
  localparam int F_STAGE = 11;
  localparam int F_STAGE_LATE = 12;
  localparam int F_HIST_ARR = 13;
  localparam int F_HIST_ACC = 14;
  localparam int F_STRAY_DUP = 15;
  localparam int F_STRAY_OTHER = 16;
  localparam int F_COUNT = 17;

  // Injected storage flips
  localparam int FLIP_NONE = 0;
  localparam int FLIP_RAM_DATA = 1;
  localparam int FLIP_RAM_DPAR = 2;
  localparam int FLIP_RAM_MPAR = 3;
  localparam int FLIP_A2_DATA = 4;
  localparam int FLIP_A2_FLAGS = 5;

  typedef struct packed {
    logic valid;
    logic live;
    logic poison;
    logic checked;
    logic stray;
    logic [3:0] slot;
    logic [2:0] row;
    logic [7:0] isn;
    int ins;
    int fault;
  } hent_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [15:0] user;
    logic last;
    logic [3:0] slot;
    int ins;
    logic [31:0] idx;
    logic [31:0] acc_cyc;
    logic fifo_err;
  } beat_t;

  // DUT ports
  logic clk;
  logic rst_n;

  logic [ERM_SB_W-1:0] drn_sb_in;
  logic [DATA_W-1:0] drn_p_in;
  logic [PAR_W-1:0] drn_ppar_in;
  logic [3:0] drn_flags_in;
  logic drn_failed_in;
  logic drn_fpar_in;

  logic chk_harr_valid;
  logic chk_harr_live;
  logic [3:0] chk_harr_slot;
  logic [2:0] chk_harr_row;
  logic [7:0] chk_harr_isn;
  logic chk_harr_ok;
  logic chk_harr_poison;

  logic chk_hacc_valid;
  logic chk_hacc_live;
  logic chk_hacc_poison;
  logic [3:0] chk_hacc_slot;
  logic [2:0] chk_hacc_row;
  logic chk_hacc_ok;

  logic seq_alloc_valid;
  logic [3:0] seq_alloc_slot;
  logic [3:0] seq_alloc_rows;
  logic [7:0] seq_alloc_tag;

  logic [6:0] drn_cred_avail;
  logic seq_cred_take;
  logic [3:0] seq_cred_num;

  logic drn_rec_det;
  logic [3:0] drn_rec_type;
  logic [3:0] drn_exp_slot;
  logic [2:0] drn_exp_row;

  logic m_r_tvalid;
  logic m_r_tready;
  logic [511:0] m_r_tdata;
  logic [80:0] m_r_tuser;
  logic m_r_tlast;

  logic drn_retire_valid;
  logic [3:0] drn_retire_slot;
  logic drn_retire_poison;
  logic [3:0] drn_retire_flags;

  logic drn_fifo_err;
  logic [3:0] drn_fifo_err_slot;
  logic [2:0] drn_fifo_err_row;

  logic drn_empty;
  logic drn_state_err;
  logic drn_vote_fix;

  erm_drain #(
      .VARIANT(VARIANT),
      .LANES  (LANES),
      .LANE_W (LANE_W)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .seq_next_slot    (drn_exp_slot),
      .seq_next_row     (drn_exp_row),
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
      .drn_hol_err      (),
      .drn_hol_slot     (),
      .drn_hol_row      (),
      .drn_vote_fix     (drn_vote_fix),
      .drn_empty        (drn_empty)
  );

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Random numbers, fixed seed unless +seed= is given
  logic [31:0] rng_state;

  function automatic logic [31:0] rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_below(int limit);
    return int'(rnd() % 32'(limit));
  endfunction

  function automatic logic [DATA_W-1:0] rnd_data();
    logic [DATA_W-1:0] value;
    for (int w = 0; w < DATA_W / 32; w++) value[32*w+:32] = rnd();
    return value;
  endfunction

  function automatic logic [PAR_W-1:0] byte_par(logic [DATA_W-1:0] value);
    logic [PAR_W-1:0] par;
    for (int k = 0; k < PAR_W; k++) par[k] = ^value[8*k+:8];
    return par;
  endfunction

  // Instructions
  int ins_slot[MAX_INS];
  int ins_m[MAX_INS];
  logic [7:0] ins_tag[MAX_INS];
  bit ins_poison[MAX_INS];
  bit ins_cred[MAX_INS];
  bit ins_any_poison[MAX_INS];
  bit ins_ent_bad[MAX_INS];
  bit ins_tab_flipped[MAX_INS];
  int ins_alloc_cyc[MAX_INS];
  logic [DATA_W-1:0] ins_data[MAX_INS][8];
  logic [3:0] ins_flags[MAX_INS][8];
  int ins_fault[MAX_INS][8][MAX_COPY];
  int ins_copies[MAX_INS][8];

  int n_created;
  int n_alloc;
  int n_retired;

  // Sequencer and checker model
  hent_t hist[HIST];
  int cyc;
  int iss_ins;
  int iss_row;
  logic [7:0] isn;
  bit replayed[ERM_SLOTS];
  int cred_model;
  bit rs_valid;
  int rs_ins;
  int rs_row;
  bit rs_poison;
  int stray_pend;
  int stray_ins;
  int stray_row;

  // Drain model
  int texp_ins;
  int texp_row;
  logic [3:0] flag_acc;
  bit pred_det;
  logic [3:0] pred_type;
  beat_t exp_q[$];
  int n_acc;
  bit front_err_seen;
  bit front_seen;
  bit prev_stall;
  logic [511:0] prev_data;
  logic [80:0] prev_user;
  logic prev_last;

  // Phase controls
  int issue_pct;
  int ready_pct;
  bit serial;
  int flip_req;
  int flip_now;
  int ent_flip_ins;
  int n_ent_flips;
  bit tab_sweep_on;
  int tab_next_bit[ERM_SLOTS];
  bit tab_double;
  int n_tab_double;
  int tab_flip_wait;
  int n_tab_flips;
  int n_tab_rows;
  int n_tab_spare;
  bit sustain_on;
  int sustain_first;
  int sustain_last;
  int sustain_takes;

  // Results
  int errors;
  int n_beats;
  int n_rec[16];
  int n_fault_seen[F_COUNT];
  int n_fault_dead;

  // Sideband parity faults alternate between the parity bit and a random bit
  // of sr or seed
  int n_sb_par_faults;
  int n_sb_round_flips;
  int n_poison_beats;
  int n_lost_poisoned;
  int n_drop_dead;
  int n_drop_unexpected;
  int n_drop_failed;
  int n_orphan;
  int n_drop_hist;
  int n_bypass;
  int n_full;
  int n_fifo_err;
  int n_flips[6];
  int n_retire;
  int n_retire_poison;
  int n_stall;
  int n_state_err;
  int n_state_exp;

  // Directed TUSER case and control state flips
  int tuser_ins;
  int tuser_row;
  bit tuser_checked;
  int flip_ins;
  int flip_row;
  int lone_ins;
  bit lone_checked;
  bit ctl_flip_on;
  int ctl_flip_pos;
  int ctl_flip_wait;
  int n_ctl_flips;
  int n_vote_fix;
  int ctl_flip_cyc;
  int n_flip_status[2];
  int n_flip_rec[2];
  int n_flip_flag[2];
  int n_flip_report[2];
  int ctl_flip_hold;
  bit fix_flip_req;
  int fix_flip_cyc;
  int n_fix_flips;

  // Retire field sweep and TLAST flips in the output register
  bit ret_flip_on;
  int ret_flip_pos;
  int n_ret_flips[RET_PLACES];
  int n_ret_repaired;
  int tlast_flip_req;
  int tlast_flip_beat;
  int tlast_on_cyc;
  bit tlast_wait_last;
  int n_tlast_flips;
  int n_upar_errors;
  int n_reset_checks;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  function automatic bit arrival_fault(int fault);
    return fault >= F_SB_VALID && fault <= F_FPAR_FAILED;
  endfunction

  function automatic logic [3:0] arrival_type(int fault);
    if (fault >= F_SB_VALID && fault <= F_SB_PPAR) return 4'(ERM_CHK_LOST);
    if (fault == F_PPAR_DATA || fault == F_PPAR_BIT) return 4'(ERM_CHK_PPAR);
    return 4'(ERM_CHK_FLGPAR);
  endfunction

  function automatic int new_ins(int rows, bit poison);
    int idx = n_created;
    if (idx >= MAX_INS) begin
      $display("ERROR cycle %0d: instruction table full", cyc);
      $display("TEST FAILED");
      $finish;
    end
    ins_slot[idx] = idx % ERM_SLOTS;
    ins_m[idx] = rows;
    ins_tag[idx] = 8'(rnd());
    ins_poison[idx] = poison;
    ins_cred[idx] = 1'b0;
    ins_any_poison[idx] = 1'b0;
    ins_ent_bad[idx] = 1'b0;
    ins_tab_flipped[idx] = 1'b0;
    ins_alloc_cyc[idx] = 0;
    for (int r = 0; r < 8; r++) begin
      ins_data[idx][r]   = rnd_data();
      ins_flags[idx][r]  = rnd_below(3) == 0 ? 4'(1 << rnd_below(4)) : 4'd0;
      ins_copies[idx][r] = 0;
      for (int c = 0; c < MAX_COPY; c++) ins_fault[idx][r][c] = F_NONE;
    end
    n_created++;
    return idx;
  endfunction

  task automatic model_reset();
    for (int d = 0; d < HIST; d++) hist[d] = '0;
    for (int s = 0; s < ERM_SLOTS; s++) replayed[s] = 1'b0;
    n_created = 0;
    n_alloc = 0;
    n_retired = 0;
    iss_ins = 0;
    iss_row = 0;
    isn = 8'd0;
    cred_model = ERM_FIFO_ROWS;
    rs_valid = 1'b0;
    rs_ins = 0;
    rs_row = 0;
    rs_poison = 1'b0;
    stray_pend = F_NONE;
    stray_ins = 0;
    stray_row = 0;
    texp_ins = 0;
    texp_row = 0;
    flag_acc = 4'd0;
    pred_det = 1'b0;
    pred_type = 4'd0;
    exp_q.delete();
    n_acc = 0;
    front_err_seen = 1'b0;
    front_seen = 1'b0;
    prev_stall = 1'b0;
    flip_now = FLIP_NONE;
  endtask

  // Stage 7 output and history taps for the next cycle
  task automatic drive_inputs();
    hent_t e;
    logic [ERM_SB_W-1:0] sb;
    logic [DATA_W-1:0] data;
    logic [PAR_W-1:0] par;
    logic [3:0] flags;
    logic failed;
    logic fpar;
    int bit_idx;

    e = hist[TAP_SB];
    sb = ERM_SB_W'({rnd(), rnd()});
    sb[ERM_SB_VALID] = 1'b0;
    if (e.valid) begin
      sb[ERM_SB_VALID] = 1'b1;
      sb[ERM_SB_SLOT_LSB+:4] = e.slot;
      sb[ERM_SB_ROW_LSB+:3] = e.row;
      sb[ERM_SB_ISN_LSB+:8] = e.isn;
      sb[ERM_SB_FMT_LSB+:4] = ERM_FMT_BF16;
      sb[ERM_SB_FIRST] = e.row == 3'd0;
      sb[ERM_SB_LAST] = 32'(e.row) == ins_m[e.ins] - 1;
      case (e.fault)
        F_SB_VALID, F_SB_PPAR: sb[ERM_SB_VALID] = 1'b0;
        F_SB_SLOT: sb[ERM_SB_SLOT_LSB] = ~sb[ERM_SB_SLOT_LSB];
        F_SB_ROW: sb[ERM_SB_ROW_LSB+1] = ~sb[ERM_SB_ROW_LSB+1];
        F_SB_ISN: sb[ERM_SB_ISN_LSB+7] = ~sb[ERM_SB_ISN_LSB+7];
        default: ;
      endcase
    end
    sb[ERM_SB_PAR] = ^sb[ERM_SB_PAR-1:0];
    if (e.valid && e.fault == F_SB_PAR) begin
      if (n_sb_par_faults % 2 == 0) begin
        sb[ERM_SB_PAR] = ~sb[ERM_SB_PAR];
      end else begin
        bit_idx = ERM_SB_SR + rnd_below(ERM_SB_PAR - ERM_SB_SR);
        sb[bit_idx] = ~sb[bit_idx];
        n_sb_round_flips++;
      end
      n_sb_par_faults++;
    end
    if (!e.valid && rnd_below(4) == 0) sb[ERM_SB_PAR] = ~sb[ERM_SB_PAR];
    drn_sb_in <= sb;

    e = hist[TAP_ARR];
    if (e.valid) begin
      data = ins_data[e.ins][e.row];
      flags = ins_flags[e.ins][e.row];
      failed = e.fault == F_STAGE || e.fault == F_STAGE_LATE;
      par = byte_par(data);
      fpar = ^{flags, failed};
      bit_idx = rnd_below(DATA_W);
      case (e.fault)
        F_SB_PPAR, F_PPAR_DATA: data[bit_idx] = ~data[bit_idx];
        F_PPAR_BIT: par[bit_idx%PAR_W] = ~par[bit_idx%PAR_W];
        F_FPAR_FLAG: flags[bit_idx%4] = ~flags[bit_idx%4];
        F_FPAR_FAILED: failed = ~failed;
        default: ;
      endcase
    end else begin
      data = rnd_data();
      par = PAR_W'(rnd_data());
      flags = 4'(rnd());
      failed = rnd_below(2) == 0;
      fpar = rnd_below(2) == 0;
    end
    drn_p_in <= data;
    drn_ppar_in <= par;
    drn_flags_in <= flags;
    drn_failed_in <= failed;
    drn_fpar_in <= fpar;

    chk_harr_valid <= e.valid;
    chk_harr_live <= e.live;
    chk_harr_slot <= e.slot;
    chk_harr_row <= e.row;
    chk_harr_isn <= e.isn;
    chk_harr_ok <= !(e.valid && e.fault == F_HIST_ARR);
    chk_harr_poison <= e.poison;

    e = hist[TAP_ACC];
    chk_hacc_valid <= e.valid;
    chk_hacc_live <= e.live;
    chk_hacc_poison <= e.poison;
    chk_hacc_slot <= e.slot;
    chk_hacc_row <= e.row;
    chk_hacc_ok <= !(e.valid && e.fault == F_HIST_ACC);
  endtask

  // Result port: compare the beat taken with the oldest expected beat
  task automatic check_port();
    beat_t b;
    logic [15:0] want_user;
    logic [511:0] want_data;
    bit taken;

    taken = m_r_tvalid && m_r_tready;

    if (prev_stall) begin
      if (!m_r_tvalid) fail("result valid dropped while stalled");
      else if (m_r_tdata !== prev_data || m_r_tuser !== prev_user || m_r_tlast !== prev_last)
        fail("result beat changed while stalled");
    end
    prev_stall = m_r_tvalid && !m_r_tready;
    prev_data  = m_r_tdata;
    prev_user  = m_r_tuser;
    prev_last  = m_r_tlast;
    if (prev_stall) n_stall++;

    if (m_r_tvalid && exp_q.size() == 0) begin
      fail("result beat with none expected");
      return;
    end

    // Beat parity as the receiver checks it, upar over TUSER 15:0 and TLAST
    if (m_r_tvalid) begin
      bit upar_ok = m_r_tuser[ERM_RU_UPAR_BIT] === ^{m_r_tuser[ERM_RU_META_W-1:0], m_r_tlast};
      bit dpar_ok = 1'b1;
      for (int k = 0; k < ERM_R_W / 8; k++)
      if (m_r_tuser[ERM_RU_DPAR_LSB+k] !== ^m_r_tdata[8*k+:8]) dpar_ok = 1'b0;
      if (!dpar_ok) fail("data byte parity mismatch on the port");
      if (tlast_flip_beat >= 0 && int'(exp_q[0].idx) == tlast_flip_beat) begin
        if (upar_ok) fail("flipped TLAST passes the beat parity");
      end else if (!upar_ok) begin
        fail($sformatf("upar mismatch, TUSER %h TLAST %0d", m_r_tuser, m_r_tlast));
      end
    end

    if (m_r_tvalid && !front_seen) begin
      front_seen = 1'b1;
      if (32'(cyc) == exp_q[0].acc_cyc + 1) n_bypass++;
    end

    if (drn_fifo_err) begin
      n_fifo_err++;
      if (!m_r_tvalid || !exp_q[0].fifo_err || front_err_seen) fail("unexpected FIFO error pulse");
      else if (drn_fifo_err_slot !== exp_q[0].slot ||
               drn_fifo_err_row !== exp_q[0].user[ERM_RU_ROW_LSB+:3])
        fail("FIFO error names the wrong row");
      front_err_seen = 1'b1;
    end

    if (!taken) begin
      if (drn_retire_valid) fail("retire without a last beat taken");
      return;
    end

    b = exp_q.pop_front();
    n_beats++;
    if (sustain_on) begin
      if (sustain_first < 0) sustain_first = cyc;
      sustain_last = cyc;
      sustain_takes++;
    end

    want_user = b.user;
    want_data = 512'(b.data);
    if (b.fifo_err) begin
      want_user[ERM_RU_POISON_BIT] = 1'b1;
      want_user[ERM_RU_FLAGS_LSB+:4] = 4'd0;
      want_data = '0;
      if (!front_err_seen) fail("poisoned FIFO beat left without an error pulse");
    end
    if (b.user[ERM_RU_ROW_LSB+:3] != 3'd0) begin
      want_user[ERM_RU_FLAGS_LSB+:4] = want_user[ERM_RU_FLAGS_LSB+:4] | flag_acc;
    end
    flag_acc = want_user[ERM_RU_FLAGS_LSB+:4];
    if (b.ins == tuser_ins && b.last) begin
      tuser_checked = 1'b1;
      if (m_r_tuser[ERM_RU_FLAGS_LSB+:4] != 4'd0)
        fail($sformatf(
             "flags %h of a beat poisoned in the FIFO reached TLAST", m_r_tuser[ERM_RU_FLAGS_LSB+:4]
             ));
    end
    if (b.ins == lone_ins && b.last) begin
      lone_checked = 1'b1;
      if (!ins_any_poison[b.ins]) fail("row with the lone invalid flag left unpoisoned");
      if (m_r_tuser[ERM_RU_FLAGS_LSB]) fail("invalid flag of a poisoned row reached TLAST");
    end
    if (m_r_tdata !== want_data) fail($sformatf("beat %0d data mismatch", b.idx));
    if (m_r_tuser[ERM_RU_META_W-1:0] !== want_user)
      fail($sformatf("beat %0d TUSER %h, expected %h", b.idx, m_r_tuser, want_user));
    if (tlast_flip_beat >= 0 && int'(b.idx) == tlast_flip_beat) begin
      if (m_r_tlast !== !b.last) fail($sformatf("beat %0d flipped TLAST not on the port", b.idx));
      n_upar_errors++;
      tlast_flip_beat = -1;
      tlast_wait_last = 1'b1;
    end else if (m_r_tlast !== b.last) begin
      fail($sformatf("beat %0d TLAST mismatch", b.idx));
    end else if (b.last && tlast_wait_last) begin
      // The checker's row order follows TLAST on the port, so it is back in
      // step after the next good TLAST
      tlast_wait_last = 1'b0;
      tlast_on_cyc = cyc + 2;
    end
    if (want_user[ERM_RU_POISON_BIT]) begin
      n_poison_beats++;
      ins_any_poison[b.ins] = 1'b1;
    end

    if (b.last) begin
      n_retire++;
      if (!drn_retire_valid) fail("missing retire");
      else begin
        if (drn_retire_slot !== b.slot) fail("retire slot mismatch");
        if (drn_retire_poison !== ins_any_poison[b.ins]) fail("retire poison mismatch");
        if (ins_tab_flipped[b.ins] && !ins_any_poison[b.ins])
          fail("instruction with a slot table flip retired with no poisoned beat");
        if (drn_retire_flags !== want_user[ERM_RU_FLAGS_LSB+:4]) fail("retire flags mismatch");
        if (ins_any_poison[b.ins]) n_retire_poison++;
      end
      if (b.ins != n_retired) fail("retire out of order");
      n_retired++;
    end else if (drn_retire_valid) begin
      fail("retire on a beat without TLAST");
    end

    cred_model++;
    front_err_seen = 1'b0;
    front_seen = 1'b0;
  endtask

  // Data flip in the stored beat of one chosen row
  task automatic inject_target_flip();
    int addr;
    if (tuser_ins < 0 || tuser_checked) return;
    if (m_r_tready || !u_dut.drn_out_valid || !u_dut.drn_rd_valid) return;
    for (int p = 2; p < exp_q.size(); p++) begin
      if (exp_q[p].ins == tuser_ins && 32'(exp_q[p].user[ERM_RU_ROW_LSB+:3]) == 32'(tuser_row) &&
          !exp_q[p].fifo_err) begin
        addr = int'(exp_q[p].idx % 32'(ERM_FIFO_ROWS));
        u_dut.u_fifo_ram.ram_mem[addr][3] = ~u_dut.u_fifo_ram.ram_mem[addr][3];
        exp_q[p].fifo_err = 1'b1;
        n_flips[FLIP_RAM_DATA]++;
        tuser_row = -1;
        return;
      end
    end
  endtask

  // Storage flip in the result FIFO RAM, placed on a beat that waits in it
  task automatic inject_ram_flip();
    int p;
    int addr;
    int bit_idx;
    if (flip_req < FLIP_RAM_DATA || flip_req > FLIP_RAM_MPAR) return;
    if (m_r_tready || !u_dut.drn_out_valid || !u_dut.drn_rd_valid || exp_q.size() < 4) return;
    p = 2 + rnd_below(exp_q.size() - 3);
    if (exp_q[p].fifo_err) return;
    addr = int'(exp_q[p].idx % 32'(ERM_FIFO_ROWS));
    case (flip_req)
      FLIP_RAM_DATA: bit_idx = rnd_below(DATA_W);
      FLIP_RAM_DPAR: bit_idx = FIFO_PAR_LSB + rnd_below(PAR_W);
      default: bit_idx = FIFO_MPAR;
    endcase
    u_dut.u_fifo_ram.ram_mem[addr][bit_idx] = ~u_dut.u_fifo_ram.ram_mem[addr][bit_idx];
    exp_q[p].fifo_err = 1'b1;
    n_flips[flip_req]++;
    flip_req = FLIP_NONE;
  endtask

  // Acceptance of the row at the acceptance tap
  task automatic model_accept();
    hent_t e;
    beat_t b;
    bit failed;
    bit poison;
    logic [3:0] flags;
    int slot;

    e = hist[TAP_ACC];
    if (!e.valid) return;
    if (!e.live) begin
      n_drop_dead++;
      return;
    end
    if (e.fault == F_HIST_ACC) begin
      n_drop_hist++;
      return;
    end
    slot = ins_slot[texp_ins];
    if (texp_ins >= n_created || 32'(e.slot) != 32'(slot) || 32'(e.row) != 32'(texp_row)) begin
      n_drop_unexpected++;
      return;
    end
    failed = !e.checked || arrival_fault(e.fault) || e.fault == F_STAGE || e.fault == F_STAGE_LATE;
    if (failed && !e.poison) begin
      n_drop_failed++;
      return;
    end

    poison = e.poison || ins_ent_bad[texp_ins];
    flags  = poison ? 4'd0 : ins_flags[texp_ins][texp_row];
    if (ins_ent_bad[texp_ins]) n_state_exp++;
    if (ins_tab_flipped[texp_ins]) n_tab_rows++;
    if (poison && arrival_type(e.fault) == 4'(ERM_CHK_LOST) && arrival_fault(e.fault))
      n_lost_poisoned++;

    b.data = poison ? '0 : ins_data[texp_ins][texp_row];
    b.user = {ins_tag[texp_ins], 3'(texp_row), flags, poison};
    b.last = texp_row == ins_m[texp_ins] - 1;
    b.slot = 4'(slot);
    b.ins = texp_ins;
    b.idx = 32'(n_acc);
    b.acc_cyc = 32'(cyc);
    b.fifo_err = 1'b0;
    if (flip_now != FLIP_NONE) begin
      if (poison) fail("arrival register flip placed on a poisoned row");
      b.fifo_err = 1'b1;
      n_flips[flip_now]++;
      flip_now = FLIP_NONE;
    end
    exp_q.push_back(b);
    n_acc++;

    if (b.last) begin
      texp_ins++;
      texp_row = 0;
    end else begin
      texp_row++;
    end
  endtask

  // Checker decisions and the registered restart
  task automatic model_checker(int exp_ins, int exp_row);
    bit failing  [HIST];
    bit hist_err;
    int cand;
    int slot;

    for (int d = 0; d < HIST; d++) failing[d] = 1'b0;
    if (hist[TAP_STAGE].valid && hist[TAP_STAGE].live && hist[TAP_STAGE].fault == F_STAGE)
      failing[TAP_STAGE] = 1'b1;
    if (hist[TAP_LATE].valid && hist[TAP_LATE].live && hist[TAP_LATE].fault == F_STAGE_LATE)
      failing[TAP_LATE] = 1'b1;
    if (drn_rec_det && hist[TAP_REC].valid && hist[TAP_REC].live) failing[TAP_REC] = 1'b1;
    hist_err = (hist[TAP_ARR].valid && hist[TAP_ARR].fault == F_HIST_ARR) ||
        (hist[TAP_ACC].valid && hist[TAP_ACC].fault == F_HIST_ACC);

    // Restart registered in the previous cycle, the row presented now is dropped
    if (rs_valid) begin
      hist[0].live = 1'b0;
      iss_ins = rs_ins;
      iss_row = rs_row;
      if (rs_poison) ins_poison[rs_ins] = 1'b1;
      stray_pend = F_NONE;
      rs_valid   = 1'b0;
    end

    // The drain's expected row is restarted when the history cannot name a row
    if (hist_err) begin
      for (int d = 0; d < HIST; d++) hist[d].live = 1'b0;
      if (exp_ins < n_created) begin
        slot = ins_slot[exp_ins];
        rs_valid = 1'b1;
        rs_ins = exp_ins;
        rs_row = exp_row;
        rs_poison = replayed[slot];
        replayed[slot] = 1'b1;
      end
      return;
    end

    cand = -1;
    for (int d = HIST - 1; d >= 0; d--) begin
      if (failing[d] && !replayed[hist[d].slot]) begin
        cand = d;
        break;
      end
    end
    for (int d = 0; d < HIST; d++) begin
      if (failing[d] && (cand < 0 || d > cand)) hist[d].poison = 1'b1;
    end
    if (cand >= 0) begin
      for (int d = 0; d <= cand; d++) hist[d].live = 1'b0;
      replayed[hist[cand].slot] = 1'b1;
      rs_valid = 1'b1;
      rs_ins = hist[cand].ins;
      rs_row = int'(hist[cand].row);
      rs_poison = 1'b0;
    end
  endtask

  // Issue, allocation and credits for the next cycle
  task automatic model_issue();
    hent_t e;
    int copy;
    bit take;

    e = '0;
    take = 1'b0;
    if (stray_pend != F_NONE) begin
      e.valid = 1'b1;
      e.live  = 1'b1;
      e.stray = 1'b1;
      e.ins   = stray_ins;
      e.row   = 3'(stray_row);
      e.slot  = 4'(ins_slot[stray_ins]);
      if (stray_pend == F_STRAY_OTHER) e.slot = 4'((ins_slot[stray_ins] + 5) % ERM_SLOTS);
      e.isn = isn;
      isn++;
      stray_pend = F_NONE;
    end else if (iss_ins < n_alloc && ins_alloc_cyc[iss_ins] <= cyc && rnd_below(
            100
        ) < issue_pct &&
            !(serial && iss_row == 0 && !ins_cred[iss_ins] && n_retired != iss_ins)) begin
      if (ins_cred[iss_ins] || cred_model >= ins_m[iss_ins]) begin
        if (!ins_cred[iss_ins]) begin
          ins_cred[iss_ins] = 1'b1;
          take = 1'b1;
        end
        copy = ins_copies[iss_ins][iss_row];
        ins_copies[iss_ins][iss_row]++;
        e.valid = 1'b1;
        e.live = 1'b1;
        e.poison = ins_poison[iss_ins];
        e.slot = 4'(ins_slot[iss_ins]);
        e.row = 3'(iss_row);
        e.isn = isn;
        e.ins = iss_ins;
        e.fault = copy < MAX_COPY ? ins_fault[iss_ins][iss_row][copy] : F_NONE;
        isn++;
        if (e.fault == F_STRAY_DUP || e.fault == F_STRAY_OTHER) begin
          stray_pend = e.fault;
          stray_ins = iss_ins;
          stray_row = iss_row;
          e.fault = F_NONE;
        end
        if (iss_row == ins_m[iss_ins] - 1) begin
          iss_ins++;
          iss_row = 0;
        end else begin
          iss_row++;
        end
      end
    end
    hist[0] = e;

    seq_cred_take <= take;
    seq_cred_num <= take ? 4'(ins_m[e.ins]) : 4'(rnd());

    seq_alloc_valid <= 1'b0;
    seq_alloc_slot <= 4'(rnd());
    seq_alloc_rows <= 4'(rnd());
    seq_alloc_tag <= 8'(rnd());
    if (n_alloc < n_created && n_alloc - n_retired < ERM_SLOTS) begin
      seq_alloc_valid <= 1'b1;
      seq_alloc_slot  <= 4'(ins_slot[n_alloc]);
      seq_alloc_rows  <= 4'(ins_m[n_alloc]);
      seq_alloc_tag   <= ins_tag[n_alloc];
      ins_alloc_cyc[n_alloc] = cyc + 1;
      replayed[ins_slot[n_alloc]] = 1'b0;
      n_alloc++;
    end
  endtask

  // One clock edge of the model, end of cycle cyc
  task automatic model_step();
    hent_t e;
    int cred_used;
    int exp_ins;
    int exp_row;

    // Outputs of this cycle
    if (drn_rec_det !== pred_det || (pred_det && drn_rec_type !== pred_type))
      fail($sformatf(
           "record %0d/%0d, expected %0d/%0d", drn_rec_det, drn_rec_type, pred_det, pred_type));
    if (drn_rec_det) n_rec[drn_rec_type]++;
    if (u_dut.drn_ctl_q[CTL_STATUS_LSB+:4] !== {u_dut.drn_valid_a1, u_dut.drn_valid_a2,
                                                u_dut.drn_fail_a1, u_dut.drn_fail_a2} ||
        u_dut.drn_ctl_q[CTL_REC_LSB+:5] !== {u_dut.drn_rec_det_q, u_dut.drn_rec_type_q} ||
        u_dut.drn_ctl_q[CTL_FLAG_LSB+:4] !== u_dut.drn_flag_acc ||
        u_dut.drn_ctl_q[CTL_REPORT_LSB+:REPORT_W] !== {u_dut.drn_fifo_err_q,
        u_dut.drn_fifo_err_slot_q, u_dut.drn_fifo_err_row_q, u_dut.drn_state_err_q})
      fail("named fields are not at their places in the control word");
    if (drn_state_err) n_state_err++;
    if (drn_vote_fix) begin
      n_vote_fix++;
      if (cyc != ctl_flip_cyc + 1 && cyc != fix_flip_cyc)
        fail($sformatf("vote fix in cycle %0d, the last flip was in cycle %0d", cyc, ctl_flip_cyc));
    end
    if (texp_ins < n_created &&
        (32'(drn_exp_slot) != 32'(ins_slot[texp_ins]) || 32'(drn_exp_row) != 32'(texp_row)))
      fail("expected row mismatch");
    if (32'(drn_cred_avail) != 32'(cred_model))
      fail($sformatf("credits %0d, expected %0d", drn_cred_avail, cred_model));
    if ((exp_q.size() != 0 || hist[TAP_REC].valid || hist[TAP_ACC].valid) && drn_empty)
      fail("drain reports empty with rows in it");
    if (exp_q.size() == 0 && !m_r_tvalid && !drn_empty) begin
      bit busy = 1'b0;
      for (int d = TAP_SB; d <= TAP_ACC; d++) busy = busy | hist[d].valid;
      if (!busy) fail("drain reports busy with nothing in it");
    end

    cred_used  = seq_cred_take ? int'(seq_cred_num) : 0;
    cred_model = cred_model - cred_used;

    inject_ram_flip();
    inject_target_flip();
    check_port();
    exp_ins = texp_ins;
    exp_row = texp_row;
    model_accept();
    if (exp_q.size() >= ERM_FIFO_ROWS) n_full++;
    if (flip_now != FLIP_NONE) begin
      fail("arrival register flip on a row the model does not accept");
      flip_now = FLIP_NONE;
    end

    // Arrival record, seen one cycle later
    e = hist[TAP_ARR];
    pred_det = 1'b0;
    pred_type = 4'd0;
    if (e.valid && e.live && e.fault != F_HIST_ARR) begin
      hist[TAP_ARR].checked = 1'b1;
      if (arrival_fault(e.fault)) begin
        pred_det  = 1'b1;
        pred_type = arrival_type(e.fault);
        n_fault_seen[e.fault]++;
      end else if (!e.poison && (e.fault == F_STAGE || e.fault == F_STAGE_LATE)) begin
        pred_det  = 1'b1;
        pred_type = 4'(ERM_CHK_LOST);
        n_orphan++;
      end
    end else if (e.valid && arrival_fault(e.fault)) begin
      n_fault_dead++;
    end
    if (e.valid && e.live && e.fault >= F_STAGE) n_fault_seen[e.fault]++;

    model_checker(exp_ins, exp_row);

    for (int d = HIST - 1; d > 0; d--) hist[d] = hist[d-1];
    model_issue();
    drive_inputs();
    m_r_tready <= rnd_below(100) < ready_pct;
    cyc++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      model_step();
    end else begin
      if (m_r_tvalid) fail("result valid in reset");
      quiet_inputs();
    end
  end

  // Flip of an arrival register in the middle of the acceptance cycle
  // verilator lint_off BLKSEQ
  always @(negedge clk) begin
    // An aimed flip waits for its row and takes the row's own path
    if (rst_n && (flip_req == FLIP_A2_DATA || flip_req == FLIP_A2_FLAGS) &&
        u_dut.drn_acc_a2 && !u_dut.drn_poison_a2 && (flip_ins < 0 ||
        (32'(u_dut.drn_exp_slot_q) == 32'(ins_slot[flip_ins]) &&
         32'(u_dut.drn_exp_row_q) == 32'(flip_row)))) begin
      if (flip_req == FLIP_A2_DATA && u_dut.drn_byp) begin
        u_dut.drn_p_a2[37] = ~u_dut.drn_p_a2[37];
        flip_now = FLIP_A2_DATA;
        flip_req = FLIP_NONE;
      end else if (flip_req == FLIP_A2_FLAGS && (!u_dut.drn_byp || flip_ins >= 0)) begin
        u_dut.drn_flags_a2[2] = ~u_dut.drn_flags_a2[2];
        flip_now = FLIP_A2_FLAGS;
        flip_req = FLIP_NONE;
      end
    end

    // The repair report itself, which is not voted, flipped from 0 to 1. Every
    // assertion is off for two cycles, because the exact-report check fires on
    // it and Verilator's assertion control acts on the whole model. The
    // covers keep counting.
    if (fix_flip_cyc == cyc - 2) $assertcontrol(3, 255, 5);
    if (rst_n && fix_flip_req && !ctl_flip_on && !u_dut.drn_vote_fix_q && !u_dut.drn_ctl_err &&
        u_dut.drn_out_valid) begin
      $assertcontrol(4, 255, 5);
      u_dut.drn_vote_fix_q = 1'b1;
      fix_flip_cyc = cyc;
      fix_flip_req = 1'b0;
      n_fix_flips++;
    end

    // One copy of the triplicated control state, one bit at a time
    if (rst_n && ctl_flip_on && ctl_flip_pos < 2 * CTL_W) begin
      if (ctl_flip_wait > 0) begin
        ctl_flip_wait--;
      end else begin
        automatic int pos = ctl_flip_pos % CTL_W;
        automatic int copy = rnd_below(3);
        automatic bit is_status = pos >= CTL_STATUS_LSB && pos < CTL_STATUS_LSB + 4;
        automatic bit is_rec = pos >= CTL_REC_LSB && pos < CTL_STATUS_LSB;
        automatic bit is_flag = pos >= CTL_FLAG_LSB && pos < CTL_FLAG_LSB + ERM_FLAG_W;
        automatic bit is_report = pos >= CTL_REPORT_LSB && pos < CTL_REPORT_LSB + REPORT_W;
        automatic bit status_busy = u_dut.drn_valid_a1 || u_dut.drn_valid_a2;
        automatic bit flag_busy = u_dut.drn_flag_acc != 4'd0;
        automatic bit rec_busy = u_dut.drn_rec_det_q;
        automatic bit report_busy = u_dut.drn_out_valid;
        automatic bit in_use;
        in_use = (is_status && status_busy) || (is_rec && rec_busy) || (is_flag && flag_busy) ||
            (is_report && report_busy);
        // The named fields wait a while for a cycle in which they are in use
        if ((is_status || is_rec || is_flag || is_report) && !in_use && ctl_flip_hold < 300) begin
          ctl_flip_hold++;
        end else begin
          case (copy)
            0: u_dut.drn_ctl_a_q[pos] = ~u_dut.drn_ctl_a_q[pos];
            1: u_dut.drn_ctl_b_q[pos] = ~u_dut.drn_ctl_b_q[pos];
            default: u_dut.drn_ctl_c_q[pos] = ~u_dut.drn_ctl_c_q[pos];
          endcase
          if (is_status) n_flip_status[in_use]++;
          if (is_rec) n_flip_rec[in_use]++;
          if (is_flag) n_flip_flag[in_use]++;
          if (is_report) n_flip_report[in_use]++;
          ctl_flip_hold = 0;
          ctl_flip_pos++;
          n_ctl_flips++;
          ctl_flip_cyc  = cyc;
          ctl_flip_wait = 2 + rnd_below(5);
        end
      end
    end

    // Retire fields, bit by bit and copy by copy, each at its three places
    if (tlast_on_cyc == cyc) $assertcontrol(3, 255, 5);
    if (rst_n && ret_flip_on && ret_flip_pos < 3 * RET_W * RET_PLACES) begin
      automatic int place = ret_flip_pos % RET_PLACES;
      automatic int pos = CTL_RET_LSB + (ret_flip_pos / RET_PLACES) % RET_W;
      automatic int copy = ret_flip_pos / (RET_PLACES * RET_W);
      automatic bit at_place;
      case (place)
        0: at_place = u_dut.drn_out_valid && u_dut.drn_ret_last && m_r_tready;
        1: at_place = u_dut.drn_out_valid && u_dut.drn_ret_last && !m_r_tready;
        default: at_place = u_dut.drn_out_valid && !u_dut.drn_ret_last && m_r_tready;
      endcase
      if (ctl_flip_wait > 0) begin
        ctl_flip_wait--;
      end else if (at_place) begin
        case (copy)
          0: u_dut.drn_ctl_a_q[pos] = ~u_dut.drn_ctl_a_q[pos];
          1: u_dut.drn_ctl_b_q[pos] = ~u_dut.drn_ctl_b_q[pos];
          default: u_dut.drn_ctl_c_q[pos] = ~u_dut.drn_ctl_c_q[pos];
        endcase
        if (place == 0) n_ret_repaired++;
        n_ret_flips[place]++;
        ret_flip_pos++;
        n_ctl_flips++;
        ctl_flip_cyc  = cyc;
        ctl_flip_wait = 2 + rnd_below(3);
      end
    end

    // TLAST of the output register on a stalled beat. Every assertion is off
    // until the beat has left, because the port checks see the flip.
    if (rst_n && tlast_flip_req != 0 && tlast_flip_beat < 0 && u_dut.drn_out_valid &&
        !m_r_tready && exp_q.size() != 0 && exp_q[0].last == (tlast_flip_req == 1)) begin
      $assertcontrol(4, 255, 5);
      u_dut.drn_out_meta[ERM_RU_META_W] = ~u_dut.drn_out_meta[ERM_RU_META_W];
      prev_last = !prev_last;
      tlast_flip_beat = int'(exp_q[0].idx);
      tlast_flip_req = 0;
      n_tlast_flips++;
    end

    // Every bit of every slot table entry in turn, each flip on an instruction
    // that still has rows to accept and has not been flipped before
    if (rst_n && tab_sweep_on) begin
      if (tab_flip_wait > 0) begin
        tab_flip_wait--;
      end else begin
        automatic int first = rnd_below(ERM_SLOTS);
        for (int k = 0; k < ERM_SLOTS; k++) begin
          automatic int slot = (first + k) % ERM_SLOTS;
          automatic int owner = tab_owner(slot);
          automatic int bit_idx = tab_next_bit[slot];
          if (bit_idx < TAB_W && owner >= texp_ins && owner >= 0 && !ins_tab_flipped[owner]) begin
            u_dut.drn_slot_tab[slot][bit_idx] = ~u_dut.drn_slot_tab[slot][bit_idx];
            // The second flip hits the same bit of the next copy or the next
            // bit of the same copy, in turn
            if (tab_double) begin
              automatic
              int
              partner = bit_idx % 2 == 0 ? (bit_idx + ENT_W) % TAB_W :
                  (bit_idx / ENT_W) * ENT_W + (bit_idx % ENT_W + 1) % ENT_W;
              u_dut.drn_slot_tab[slot][partner] = ~u_dut.drn_slot_tab[slot][partner];
              n_tab_double++;
            end
            ins_ent_bad[owner] = 1'b1;
            ins_tab_flipped[owner] = 1'b1;
            tab_next_bit[slot]++;
            n_tab_flips++;
            if (bit_idx >= ENT_W) n_tab_spare++;
            tab_flip_wait = 1 + rnd_below(4);
            break;
          end
        end
      end
    end

    // Slot table parity, flipped before any row of the instruction is accepted
    if (rst_n && ent_flip_ins >= 0 && ent_flip_ins < n_alloc &&
        ins_alloc_cyc[ent_flip_ins] < cyc && texp_ins < ent_flip_ins) begin
      u_dut.drn_slot_tab[ins_slot[ent_flip_ins]][ENT_PAR] =
          ~u_dut.drn_slot_tab[ins_slot[ent_flip_ins]][ENT_PAR];
      ins_ent_bad[ent_flip_ins] = 1'b1;
      n_ent_flips++;
      ent_flip_ins = -1;
    end
  end
  // verilator lint_on BLKSEQ

  task automatic quiet_inputs();
    drn_sb_in <= '0;
    drn_p_in <= '0;
    drn_ppar_in <= '0;
    drn_flags_in <= '0;
    drn_failed_in <= 1'b0;
    drn_fpar_in <= 1'b0;
    chk_harr_valid <= 1'b0;
    chk_harr_live <= 1'b0;
    chk_harr_slot <= '0;
    chk_harr_row <= '0;
    chk_harr_isn <= '0;
    chk_harr_ok <= 1'b1;
    chk_harr_poison <= 1'b0;
    chk_hacc_valid <= 1'b0;
    chk_hacc_live <= 1'b0;
    chk_hacc_poison <= 1'b0;
    chk_hacc_slot <= '0;
    chk_hacc_row <= '0;
    chk_hacc_ok <= 1'b1;
    seq_alloc_valid <= 1'b0;
    seq_alloc_slot <= '0;
    seq_alloc_rows <= '0;
    seq_alloc_tag <= '0;
    seq_cred_take <= 1'b0;
    seq_cred_num <= '0;
    m_r_tready <= 1'b0;
  endtask

  task automatic check_port_zero(string when);
    n_reset_checks++;
    if (m_r_tuser !== '0 || m_r_tlast !== 1'b0)
      fail($sformatf("TUSER %h TLAST %b %s, expected zero", m_r_tuser, m_r_tlast, when));
  endtask

  // Reset, with the checks of the cycles around its release
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (m_r_tvalid || drn_retire_valid || drn_rec_det || drn_fifo_err)
      fail("outputs active in reset");
    if (32'(drn_cred_avail) != 32'(ERM_FIFO_ROWS) || drn_exp_slot != 0 || drn_exp_row != 0)
      fail("credits or expected row not at reset value");
    check_port_zero("in reset");
    @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    if (m_r_tvalid) fail("result valid in the cycle reset is released");
    check_port_zero("when reset is released");
    @(negedge clk);
    if (m_r_tvalid) fail("result valid in the first cycle out of reset");
    check_port_zero("in the first cycle out of reset");
    if (!drn_empty) fail("drain not empty after reset");
  endtask

  task automatic wait_drained(string name);
    int start = cyc;
    while (n_retired < n_created || exp_q.size() != 0 || m_r_tvalid) begin
      @(posedge clk);
      if (cyc - start > WATCHDOG / 4) begin
        fail($sformatf(
             "%s: watchdog, %0d of %0d retired, expected %0d.%0d",
             name,
             n_retired,
             n_created,
             texp_ins,
             texp_row
             ));
        return;
      end
    end
    repeat (TAP_ACC + 4) @(posedge clk);
    if (!drn_empty) fail($sformatf("%s: drain not empty at the end", name));
    if (32'(drn_cred_avail) != 32'(ERM_FIFO_ROWS))
      fail($sformatf("%s: credits not returned", name));
    $display("%s: done at cycle %0d, %0d beats, %0d errors", name, cyc, n_beats, errors);
  endtask

  // Instruction whose entry the slot table holds, -1 when none is written yet
  function automatic int tab_owner(int slot);
    for (int i = n_alloc - 1; i >= 0 && i >= n_alloc - 2 * ERM_SLOTS; i--) begin
      if (ins_slot[i] == slot && ins_alloc_cyc[i] < cyc) return i;
    end
    return -1;
  endfunction

  function automatic bit tab_sweep_done();
    for (int slot = 0; slot < ERM_SLOTS; slot++) begin
      if (tab_next_bit[slot] < TAB_W) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Random faults leave out the missing stage record, which recovers only in a
  // slot that has not been replayed
  function automatic int random_fault();
    int pick = rnd_below(F_COUNT - 2);
    return pick < F_STAGE ? pick + 1 : pick + 2;
  endfunction

  function automatic void plan(int idx, int row, int copy, int fault);
    ins_fault[idx][row][copy] = fault;
  endfunction

  int idx;
  int stored;
  int start_beats;
  int start_cyc;

  initial begin
    rng_state = 32'h1357_9bdf;
    if ($value$plusargs("seed=%h", rng_state)) $display("seed %h", rng_state);
    if (rng_state == 32'd0) rng_state = 32'h1357_9bdf;
    errors  = 0;
    n_beats = 0;
    for (int k = 0; k < 16; k++) n_rec[k] = 0;
    for (int k = 0; k < F_COUNT; k++) n_fault_seen[k] = 0;
    for (int k = 0; k < 6; k++) n_flips[k] = 0;
    n_fault_dead = 0;
    n_sb_par_faults = 0;
    n_sb_round_flips = 0;
    n_poison_beats = 0;
    n_lost_poisoned = 0;
    n_drop_dead = 0;
    n_drop_unexpected = 0;
    n_drop_failed = 0;
    n_orphan = 0;
    n_drop_hist = 0;
    n_bypass = 0;
    n_full = 0;
    n_fifo_err = 0;
    n_retire = 0;
    n_retire_poison = 0;
    n_stall = 0;
    n_state_err = 0;
    n_state_exp = 0;
    tuser_ins = -1;
    tuser_row = -1;
    tuser_checked = 1'b0;
    flip_ins = -1;
    flip_row = -1;
    lone_ins = -1;
    lone_checked = 1'b0;
    ctl_flip_on = 1'b0;
    ctl_flip_pos = 0;
    ctl_flip_wait = 0;
    n_ctl_flips = 0;
    ctl_flip_hold = 0;
    fix_flip_req = 1'b0;
    fix_flip_cyc = -10;
    n_fix_flips = 0;
    ret_flip_on = 1'b0;
    ret_flip_pos = 0;
    for (int k = 0; k < RET_PLACES; k++) n_ret_flips[k] = 0;
    n_ret_repaired = 0;
    tlast_flip_req = 0;
    tlast_flip_beat = -1;
    tlast_on_cyc = -10;
    tlast_wait_last = 1'b0;
    n_tlast_flips = 0;
    n_upar_errors = 0;
    n_reset_checks = 0;
    for (int k = 0; k < 2; k++) begin
      n_flip_status[k] = 0;
      n_flip_rec[k] = 0;
      n_flip_flag[k] = 0;
      n_flip_report[k] = 0;
    end
    n_vote_fix = 0;
    ctl_flip_cyc = -10;
    cyc = 0;
    issue_pct = 100;
    ready_pct = 100;
    serial = 1'b0;
    flip_req = FLIP_NONE;
    ent_flip_ins = -1;
    n_ent_flips = 0;
    tab_sweep_on = 1'b0;
    for (int slot = 0; slot < ERM_SLOTS; slot++) tab_next_bit[slot] = 0;
    tab_flip_wait = 0;
    n_tab_flips = 0;
    n_tab_rows = 0;
    n_tab_spare = 0;
    tab_double = 1'b0;
    n_tab_double = 0;
    sustain_on = 1'b0;
    sustain_first = -1;
    sustain_last = -1;
    sustain_takes = 0;
    rst_n = 1'b0;
    model_reset();

    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        fail("global watchdog");
        $display("TEST FAILED");
        $finish;
      end
    join_none

    apply_reset();

    // Plain rows with the port always ready
    for (int k = 0; k < 12; k++) idx = new_ins(1 + k % 8, 1'b0);
    ent_flip_ins = 6;
    wait_drained("basic");
    if (ent_flip_ins >= 0) fail("slot table flip could not be placed");
    ent_flip_ins = -1;

    // One detection or drop case per instruction, one instruction at a time
    serial = 1'b1;
    idx = new_ins(4, 1'b0);
    plan(idx, 1, 0, F_SB_VALID);
    idx = new_ins(4, 1'b0);
    plan(idx, 2, 0, F_SB_SLOT);
    idx = new_ins(4, 1'b0);
    plan(idx, 0, 0, F_SB_ROW);
    idx = new_ins(4, 1'b0);
    plan(idx, 3, 0, F_SB_ISN);
    idx = new_ins(4, 1'b0);
    plan(idx, 1, 0, F_SB_PAR);
    idx = new_ins(4, 1'b0);
    plan(idx, 1, 0, F_PPAR_DATA);
    idx = new_ins(4, 1'b0);
    plan(idx, 2, 0, F_PPAR_BIT);
    idx = new_ins(4, 1'b0);
    plan(idx, 0, 0, F_FPAR_FLAG);
    idx = new_ins(4, 1'b0);
    plan(idx, 1, 0, F_FPAR_FAILED);
    idx = new_ins(4, 1'b0);
    plan(idx, 1, 0, F_SB_PPAR);
    idx = new_ins(8, 1'b0);
    plan(idx, 1, 0, F_STAGE);
    plan(idx, 3, 1, F_SB_VALID);
    plan(idx, 5, 1, F_STAGE);
    plan(idx, 6, 1, F_PPAR_DATA);
    idx = new_ins(3, 1'b0);
    plan(idx, 1, 0, F_STAGE);
    plan(idx, 1, 1, F_SB_PAR);
    idx = new_ins(4, 1'b1);
    idx = new_ins(4, 1'b0);
    plan(idx, 2, 0, F_STAGE_LATE);
    idx = new_ins(4, 1'b0);
    plan(idx, 1, 0, F_HIST_ACC);
    idx = new_ins(4, 1'b0);
    plan(idx, 2, 0, F_HIST_ARR);
    idx = new_ins(8, 1'b0);
    plan(idx, 1, 0, F_STAGE);
    plan(idx, 4, 0, F_SB_VALID);
    plan(idx, 5, 0, F_PPAR_DATA);
    idx = new_ins(4, 1'b0);
    plan(idx, 1, 0, F_STRAY_DUP);
    idx = new_ins(4, 1'b0);
    plan(idx, 2, 0, F_STRAY_OTHER);
    idx = new_ins(5, 1'b0);
    plan(idx, 0, 0, F_HIST_ACC);
    plan(idx, 0, 1, F_HIST_ACC);
    wait_drained("directed");
    serial = 1'b0;

    // Port stalled until the FIFO is full, then flips in the stored beats
    ready_pct = 0;
    for (int k = 0; k < 12; k++) idx = new_ins(8, 1'b0);
    repeat (150) @(posedge clk);
    flip_req = FLIP_RAM_DATA;
    repeat (3) @(posedge clk);
    flip_req = FLIP_RAM_DPAR;
    repeat (3) @(posedge clk);
    flip_req = FLIP_RAM_MPAR;
    repeat (3) @(posedge clk);
    if (flip_req != FLIP_NONE) fail("FIFO flip could not be placed");
    flip_req = FLIP_NONE;
    // Once the port is ready, the stored beats leave one per cycle
    if (exp_q.size() != ERM_FIFO_ROWS) fail("FIFO not full before the release");
    stored = exp_q.size();
    start_beats = n_beats;
    start_cyc = cyc;
    ready_pct = 100;
    while (n_beats - start_beats < stored && cyc - start_cyc < 4 * stored) @(posedge clk);
    if (cyc - start_cyc > stored + 2)
      fail($sformatf("full: %0d stored beats took %0d cycles", stored, cyc - start_cyc));
    wait_drained("full");

    // Arrival register flips on the bypass and the FIFO paths
    ready_pct = 100;
    flip_req  = FLIP_A2_DATA;
    for (int k = 0; k < 4; k++) idx = new_ins(8, 1'b0);
    wait_drained("bypass flip");
    if (flip_req != FLIP_NONE) fail("bypass flip could not be placed");
    ready_pct = 30;
    flip_req  = FLIP_A2_FLAGS;
    for (int k = 0; k < 6; k++) idx = new_ins(8, 1'b0);
    wait_drained("fifo flip");
    if (flip_req != FLIP_NONE) fail("arrival flags flip could not be placed");
    flip_req  = FLIP_NONE;

    // A beat with a flag is poisoned in the FIFO, the beats after it have
    // none, so TLAST must carry no flag
    ready_pct = 0;
    for (int k = 0; k < 2; k++) begin
      idx = new_ins(8, 1'b0);
      for (int r = 0; r < 8; r++) ins_flags[idx][r] = 4'd0;
    end
    tuser_ins = idx;
    tuser_row = 1;
    ins_flags[idx][1] = 4'b1001;
    idx = new_ins(4, 1'b0);
    repeat (60) @(posedge clk);
    if (tuser_row >= 0) fail("TUSER flip could not be placed");
    ready_pct = 100;
    wait_drained("tuser");
    if (!tuser_checked) fail("TUSER case never reached TLAST");

    // Lone invalid flag on row 1 of 8, with every other row inexact. Row 1 is
    // poisoned by a flags flip and by a data flip at the bypass, then by a
    // failed replay, and each time the later beats must leave nv out.
    ready_pct = 100;
    for (int lone_case = 0; lone_case < 3; lone_case++) begin
      idx = new_ins(8, 1'b0);
      for (int r = 0; r < 8; r++) ins_flags[idx][r] = 4'b1000;
      ins_flags[idx][1] = 4'b1001;
      lone_ins = idx;
      lone_checked = 1'b0;
      flip_ins = idx;
      flip_row = 1;
      case (lone_case)
        0: flip_req = FLIP_A2_FLAGS;
        1: flip_req = FLIP_A2_DATA;
        default: begin
          plan(idx, 1, 0, F_STAGE);
          plan(idx, 1, 1, F_STAGE);
        end
      endcase
      wait_drained("lone flag");
      if (flip_req != FLIP_NONE) fail("lone flag flip could not be placed");
      if (!lone_checked) fail("lone flag case never reached TLAST");
      flip_req = FLIP_NONE;
      flip_ins = -1;
    end
    lone_ins = -1;

    // One beat per cycle with the port always ready
    ready_pct  = 100;
    issue_pct  = 100;
    sustain_on = 1'b1;
    for (int k = 0; k < 40; k++) idx = new_ins(8, 1'b0);
    wait_drained("sustained");
    sustain_on = 1'b0;
    if (sustain_takes != 320 || sustain_last - sustain_first + 1 != sustain_takes)
      fail($sformatf(
           "sustained: %0d beats over %0d cycles", sustain_takes, sustain_last - sustain_first + 1
           ));

    // Every control state bit flipped twice in one copy, in random traffic
    if ($bits(u_dut.drn_ctl_a_q) != CTL_W) fail("control state width");
    issue_pct   = 80;
    ready_pct   = 60;
    ctl_flip_on = 1'b1;
    start_cyc   = cyc;
    while (ctl_flip_pos < 2 * CTL_W && cyc - start_cyc < WATCHDOG / 4) begin
      if (n_created - n_retired < 2 * ERM_SLOTS) begin
        idx = new_ins(1 + rnd_below(8), rnd_below(40) == 0);
        if (rnd_below(2) == 0) plan(idx, rnd_below(ins_m[idx]), 0, random_fault());
      end
      @(posedge clk);
    end
    wait_drained("control flips");
    ctl_flip_on = 1'b0;
    if (n_ctl_flips != 2 * CTL_W)
      fail($sformatf("control flips: %0d placed, expected %0d", n_ctl_flips, 2 * CTL_W));
    if (n_flip_status[0] + n_flip_status[1] != 8 || n_flip_rec[0] + n_flip_rec[1] != 10 ||
        n_flip_flag[0] + n_flip_flag[1] != 2 * ERM_FLAG_W ||
        n_flip_report[0] + n_flip_report[1] != 2 * REPORT_W)
      fail("a named control field was not flipped twice per bit");
    if (n_flip_status[1] * n_flip_rec[1] * n_flip_flag[1] * n_flip_report[1] == 0)
      fail("a named control field was never flipped while in use");
    $display(
        "control flips in use: status %0d of 8, records %0d of 10, flags %0d of %0d, reports %0d of %0d",
        n_flip_status[1], n_flip_rec[1], n_flip_flag[1], 2 * ERM_FLAG_W, n_flip_report[1],
        2 * REPORT_W);

    // Every retire field bit of each copy flipped where a TLAST beat is
    // taken, where it is stalled and where another beat is taken. The beats,
    // the retires and the repair count must be exactly as without the flips.
    issue_pct   = 80;
    ready_pct   = 60;
    ret_flip_on = 1'b1;
    start_cyc   = cyc;
    while (ret_flip_pos < 3 * RET_W * RET_PLACES && cyc - start_cyc < WATCHDOG / 4) begin
      if (n_created - n_retired < 2 * ERM_SLOTS) idx = new_ins(1 + rnd_below(8), 1'b0);
      @(posedge clk);
    end
    ret_flip_on = 1'b0;
    wait_drained("retire flips");
    for (int k = 0; k < RET_PLACES; k++) begin
      if (n_ret_flips[k] != 3 * RET_W)
        fail($sformatf("retire flips at place %0d: %0d, expected %0d", k, n_ret_flips[k], 3 * RET_W
             ));
    end
    if (n_ret_repaired == 0) fail("no retire made from a repaired copy");

    // TLAST of the output register flipped on a stalled TLAST beat and on a
    // stalled beat without it. The receiver sees a parity error and the
    // retire follows the voted TLAST.
    issue_pct = 80;
    ready_pct = 40;
    for (int k = 0; k < 2; k++) begin
      tlast_flip_req = k + 1;
      start_cyc = cyc;
      while (tlast_flip_req != 0 && cyc - start_cyc < WATCHDOG / 8) begin
        if (n_created - n_retired < ERM_SLOTS) idx = new_ins(1 + rnd_below(8), 1'b0);
        @(posedge clk);
      end
      if (tlast_flip_req != 0) fail("TLAST flip could not be placed");
      tlast_flip_req = 0;
      wait_drained($sformatf("TLAST flip %0d", k));
    end
    if (n_tlast_flips != 2 || n_upar_errors != 2)
      fail($sformatf("%0d TLAST flips, %0d seen by the beat parity", n_tlast_flips, n_upar_errors));

    // Slot table sweep in random traffic with stalls and a few faults
    issue_pct = 80;
    ready_pct = 60;
    tab_sweep_on = 1'b1;
    start_cyc = cyc;
    while (!tab_sweep_done() && cyc - start_cyc < WATCHDOG / 4) begin
      if (n_created - n_retired < 2 * ERM_SLOTS) begin
        idx = new_ins(1 + rnd_below(8), 1'b0);
        if (rnd_below(6) == 0) plan(idx, rnd_below(ins_m[idx]), 0, random_fault());
      end
      @(posedge clk);
    end
    tab_sweep_on = 1'b0;
    wait_drained("slot table flips");
    if (n_tab_flips != ERM_SLOTS * TAB_W)
      fail($sformatf("slot table flips: %0d placed, expected %0d", n_tab_flips, ERM_SLOTS * TAB_W));

    // The same sweep with two flips in the entry each time
    for (int slot = 0; slot < ERM_SLOTS; slot++) tab_next_bit[slot] = 0;
    tab_double = 1'b1;
    tab_sweep_on = 1'b1;
    start_cyc = cyc;
    while (!tab_sweep_done() && cyc - start_cyc < WATCHDOG / 4) begin
      if (n_created - n_retired < 2 * ERM_SLOTS) begin
        idx = new_ins(1 + rnd_below(8), 1'b0);
        if (rnd_below(6) == 0) plan(idx, rnd_below(ins_m[idx]), 0, random_fault());
      end
      @(posedge clk);
    end
    tab_sweep_on = 1'b0;
    tab_double   = 1'b0;
    wait_drained("double slot table flips");
    if (n_tab_double != ERM_SLOTS * TAB_W)
      fail($sformatf(
           "double slot table flips: %0d placed, expected %0d", n_tab_double, ERM_SLOTS * TAB_W));

    // Random traffic, stalls and faults
    for (int round = 0; round < 8; round++) begin
      fix_flip_req = round < 2;
      issue_pct = 60 + 5 * round;
      ready_pct = 30 + 10 * round;
      for (int k = 0; k < 150; k++) begin
        idx = new_ins(1 + rnd_below(8), rnd_below(40) == 0);
        for (int r = 0; r < ins_m[idx]; r++) begin
          for (int c = 0; c < 2; c++) begin
            if (rnd_below(c == 0 ? 12 : 25) == 0) plan(idx, r, c, random_fault());
          end
        end
      end
      wait_drained($sformatf("random %0d", round));
    end

    // Reset with rows in flight, then plain traffic again
    ready_pct = 50;
    for (int k = 0; k < 6; k++) idx = new_ins(8, 1'b0);
    repeat (60) @(posedge clk);
    apply_reset();
    ready_pct = 100;
    for (int k = 0; k < 14; k++) idx = new_ins(1 + rnd_below(8), 1'b0);
    wait_drained("after reset");

    // Every case must have been seen
    for (int f = F_SB_VALID; f <= F_STAGE_LATE; f++) begin
      if (n_fault_seen[f] == 0) fail($sformatf("fault %0d never reached the drain live", f));
    end
    if (n_rec[ERM_CHK_LOST] == 0 || n_rec[ERM_CHK_PPAR] == 0 || n_rec[ERM_CHK_FLGPAR] == 0)
      fail("a record type was never seen");
    if (n_fault_dead == 0) fail("no fault on a dead row");
    if (n_sb_round_flips == 0) fail("no sideband fault on sr or seed");
    if (n_lost_poisoned == 0) fail("no lost row left poisoned");
    if (n_poison_beats == 0) fail("no poisoned beat");
    if (n_drop_dead == 0 || n_drop_unexpected == 0 || n_drop_hist == 0)
      fail("a drop case was never seen");
    if (n_orphan == 0) fail("no failed row arrived without its record");
    if (n_drop_failed != 0)
      fail($sformatf(
           "%0d live failed rows dropped, the drain record should have caught them", n_drop_failed
           ));
    if (n_bypass == 0) fail("no bypass beat");
    if (n_full == 0) fail("FIFO never full");
    if (n_flips[FLIP_RAM_DATA] == 0 || n_flips[FLIP_RAM_DPAR] == 0 ||
        n_flips[FLIP_RAM_MPAR] == 0 || n_flips[FLIP_A2_DATA] == 0 ||
        n_flips[FLIP_A2_FLAGS] == 0)
      fail("a storage flip was never placed");
    if (n_fifo_err != 8) fail($sformatf("%0d FIFO error pulses, expected 8", n_fifo_err));
    if (n_state_err != n_state_exp)
      fail($sformatf(
           "%0d state error pulses, expected %0d from the slot table", n_state_err, n_state_exp));
    if (n_fix_flips != 2)
      fail($sformatf("%0d repair report flips placed, expected 2", n_fix_flips));
    if (n_vote_fix != n_ctl_flips + n_fix_flips)
      fail($sformatf(
           "%0d vote fixes for %0d control flips and %0d report flips",
           n_vote_fix,
           n_ctl_flips,
           n_fix_flips
           ));
    if (n_retire_poison == 0) fail("no poisoned retire");
    if (n_ent_flips != 1) fail("slot table flip not placed");
    if (n_stall == 0) fail("no stall");

    $display("control flips %0d, repair report flips %0d, vote fixes %0d, state error pulses %0d",
             n_ctl_flips, n_fix_flips, n_vote_fix, n_state_err);
    $display(
        "retire field flips: TLAST beat taken %0d, stalled %0d, other beat taken %0d, %0d retires from a repaired copy",
        n_ret_flips[0], n_ret_flips[1], n_ret_flips[2], n_ret_repaired);
    $display("TLAST flips %0d, parity errors at the port %0d, reset value checks %0d",
             n_tlast_flips, n_upar_errors, n_reset_checks);
    $display(
        "slot table flips %0d (%0d in the other copies, %0d of them doubled), %0d rows accepted after them",
        n_tab_flips, n_tab_spare, n_tab_double, n_tab_rows);
    $display("beats %0d, retired %0d, poisoned %0d, bypass %0d, stall cycles %0d", n_beats,
             n_retire, n_poison_beats, n_bypass, n_stall);
    $display("records LOST %0d PPAR %0d FLGPAR %0d, drops dead %0d unexpected %0d failed %0d",
             n_rec[ERM_CHK_LOST], n_rec[ERM_CHK_PPAR], n_rec[ERM_CHK_FLGPAR], n_drop_dead,
             n_drop_unexpected, n_drop_failed);
    $display("failed rows without a record %0d, each given a drain record", n_orphan);
    $display("sideband parity faults %0d, %0d of them on sr or seed", n_sb_par_faults,
             n_sb_round_flips);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
