// Unit testbench for erm_seq and erm_chk together
// verilator lint_off BLKSEQ
module tb_seq;

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int STAGES = 8;
  localparam int M_LAT = ERM_M_LAT_LP;
  localparam int STEPS = M_LAT + 4;
  localparam int NREC = STAGES * STEPS;
  localparam int TAP_REC = ERM_RD_LAT + 1;
  localparam int TAP_ARR = ERM_RD_LAT + ERM_L * (STAGES - 1) + M_LAT + ERM_L;
  localparam int TAP_DRN = TAP_ARR + 1;
  localparam int TAP_ACC = TAP_ARR + 2;

  localparam int MAXCMD = 1024;
  localparam int REPLAY_LIMIT = 48;
  localparam int RING = 256;
  localparam int RECQ = 4;
  localparam int MAXTRIG = 8;
  localparam int PHASE_CYCLES = 20000;
  localparam int WATCHDOG = 400000;
  localparam int NONE = -1000;

  // Reserved command bits and formats from the command word table, LP and DP
  localparam logic [63:0] SPEC_RSVD_LP = 64'hFFFF_FF00_0000_0080;
  localparam logic [63:0] SPEC_RSVD_DP = 64'hFFFF_FFFF_FF00_A080;
  localparam int SPEC_FMTS_LP[9] = '{0, 1, 2, 3, 4, 5, 6, 7, 10};

  // Slot record bits: modes 8, sr 1, seed 16, mx 1, rep 3, C = 0 1, tag 8,
  // poison 1, operand done 3, credit 1, bt 1
  localparam int SPEC_REC_BITS = 44;

  function automatic bit spec_fmt_lp(input int fmt);
    return fmt inside {[0 : 7], 10};
  endfunction

  // mx is legal with E4M3, E5M2, INT8, E2M1, E2M3 and E3M2
  function automatic bit spec_mx_ok(input int fmt);
    return fmt inside {2, 3, 4, 6, 7, 10};
  endfunction

  function automatic bit spec_illegal_lp(input logic [63:0] c);
    return !spec_fmt_lp(int'(c[3:0])) || ((c & SPEC_RSVD_LP) != 0) ||
        (c[15] && int'(c[3:0]) inside {0, 1, 5});
  endfunction

  function automatic bit spec_illegal_dp(input logic [63:0] c);
    return !(c[3:0] == 4'd8 || c[3:0] == 4'd9) || ((c & SPEC_RSVD_DP) != 0);
  endfunction

  // ---------------------------------------------------------------------
  // Clock, reset, cycle count

  logic clk;
  logic rst_n = 1'b0;
  int   cyc;
  int   errors = 0;

  initial begin
    clk = 1'b0;
    cyc = 0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("ERROR watchdog at cycle %0d", cyc);
      $display("TEST FAILED");
      $finish;
    end
  end

  task automatic fail(input string msg);
    errors++;
    if (errors < 40) $display("ERROR [%0d] %s", cyc, msg);
  endtask

  // ---------------------------------------------------------------------
  // Design under test

  logic cmd_valid;
  logic cmd_ready;
  logic [63:0] cmd_data;
  logic reg_enable;

  logic afill_valid, bfill_valid, cfill_valid;
  logic [3:0] afill_slot, bfill_slot, cfill_slot;
  logic [7:0] afill_tag, bfill_tag, cfill_tag;
  logic [3:0] afill_beats, bfill_beats, cfill_beats;
  logic bfill_bt;
  logic adone, abad, bdone, bbad, cdone, cbad;

  logic alloc_valid;
  logic [3:0] alloc_slot;
  logic [3:0] alloc_rows;
  logic [7:0] alloc_tag;
  logic [79:0] slot_tags;

  logic [6:0] cred_avail;
  logic cred_take;
  logic [3:0] cred_num;

  logic iss_valid;
  logic [3:0] iss_slot;
  logic [2:0] iss_row;
  logic [7:0] iss_isn;
  logic iss_poison;
  logic iss_czero;
  logic [51:0] sb;

  logic rs_valid;
  logic [3:0] rs_slot;
  logic [2:0] rs_row;
  logic rs_poison;

  logic next_valid;
  logic [3:0] next_slot;
  logic [2:0] next_row;
  logic state_fix;

  logic retire_valid;
  logic [3:0] retire_slot;

  logic seq_idle;
  logic [3:0] slots_used;
  logic illegal_evt;
  logic state_err;
  logic vote_fix;

  logic [NREC-1:0] rec_det;
  logic [NREC*4-1:0] rec_lane;
  logic [NREC*4-1:0] rec_type;
  logic drn_det;
  logic [3:0] drn_type;
  logic [3:0] exp_slot;
  logic [2:0] exp_row;
  logic fifo_err;
  logic [3:0] fifo_err_slot;
  logic [2:0] fifo_err_row;

  logic harr_valid, harr_live, harr_ok;
  logic [3:0] harr_slot;
  logic [2:0] harr_row;
  logic [7:0] harr_isn;
  logic hacc_valid, hacc_live, hacc_poison, hacc_ok;
  logic [3:0] hacc_slot;
  logic [2:0] hacc_row;
  logic [9:0] replayed;
  logic log_valid;
  logic [7:0] log_tag;
  logic [3:0] log_slot;
  logic [2:0] log_row;
  logic [3:0] log_stage;
  logic [3:0] log_lane;
  logic [4:0] log_type;
  logic uncorr_evt;

  erm_seq #(
      .VARIANT(ERM_VARIANT_LP)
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
      .sbuf_abad         (abad),
      .seq_bfill_valid   (bfill_valid),
      .seq_bfill_slot    (bfill_slot),
      .seq_bfill_tag     (bfill_tag),
      .seq_bfill_beats   (bfill_beats),
      .seq_bfill_bt      (bfill_bt),
      .sbuf_bdone        (bdone),
      .sbuf_bbad         (bbad),
      .seq_cfill_valid   (cfill_valid),
      .seq_cfill_slot    (cfill_slot),
      .seq_cfill_tag     (cfill_tag),
      .seq_cfill_beats   (cfill_beats),
      .sbuf_cdone        (cdone),
      .sbuf_cbad         (cbad),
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
      .seq_sb            (sb),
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
      .seq_state_err     (state_err),
      .seq_vote_fix      (vote_fix)
  );

  erm_chk #(
      .VARIANT(ERM_VARIANT_LP),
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
      .drn_hol_err       (1'b0),
      .drn_hol_slot      (4'd0),
      .drn_hol_row       (3'd0),
      .ctl_state_err     (state_err),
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
      .chk_harr_poison   (),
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
      .chk_log_multi     (),
      .chk_log_type      (log_type),
      .chk_uncorr_evt    (uncorr_evt),
      .chk_state_fix     (state_fix)
  );

  // ---------------------------------------------------------------------
  // Phase setup

  // Commands
  int n_cmds;
  logic [63:0] cmds[MAXCMD];
  int cmd_m[MAXCMD];
  bit cmd_czero[MAXCMD];
  bit cmd_illegal[MAXCMD];
  bit cmd_abad[MAXCMD];
  bit cmd_cbad[MAXCMD];
  bit cmd_parflip[MAXCMD];
  bit exp_poison[MAXCMD][8];

  // Knobs
  int port_stall_pct;
  int cmd_gap_pct;
  int cred_delay;
  bit a_hold;
  bit check_rate;
  int rate_from_cmd;
  int rate_to_cmd;

  // Record triggers on a live copy of (cmd, row) whose instruction is or is
  // not yet replayed. A companion record may be placed on the copy issued
  // comp_off cycles later (or earlier) so that both land together.
  typedef struct {
    int cmd;
    int row;
    bit want_rp;
    int stage;
    int step;
    bit drain;
    int comp_off;
    int comp_stage;
    int comp_step;
    int hflip_delay;
    bit used;
  } trig_t;

  trig_t trig[MAXTRIG];
  int n_trig;

  // Counters of one phase
  int n_illegal_evt;
  int n_state_err;
  int n_vote_fix;
  int flip_cyc;
  int n_state_fix;
  int fix_due;
  int n_hist_idle;
  int n_pend_idle;
  bit hist_pend;
  int hist_from;
  int lat_from;
  int lat_cmd;
  int lat_row;
  int lat_worst;
  int n_lat;
  int n_restart;
  int n_fifo;
  int n_rs_unissued;
  int n_rs_wrap;
  int n_realloc;
  int n_log;
  int n_beats;
  int n_done_cmds;
  int rate_first;
  int rate_last;
  int rate_rows;

  // ---------------------------------------------------------------------
  // Command driver, valid is held until the transfer

  int cmd_sent;
  logic cmd_go;
  int sent_cyc[MAXCMD];
  int retire_cyc[MAXCMD];

  assign cmd_valid = rst_n && cmd_go && (cmd_sent < n_cmds);
  assign cmd_data  = cmds[cmd_sent];

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_sent <= 0;
      cmd_go   <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        sent_cyc[cmd_sent] <= cyc;
        cmd_sent <= cmd_sent + 1;
      end
      if (!cmd_valid || cmd_ready) begin
        cmd_go <= ($urandom_range(99) >= cmd_gap_pct);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Allocation order, slots are handed out 0, 1, ... 9, 0, ...

  int n_alloc;
  int alloc_cyc[MAXCMD];
  int slot_cmd[16];

  function automatic int cmd_slot(input int k);
    return k % ERM_SLOTS;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      n_alloc <= 0;
      for (int i = 0; i < 16; i++) slot_cmd[i] <= -1;
    end else if (alloc_valid) begin
      if (n_alloc >= n_cmds) fail("allocation without a command");
      else begin
        if (alloc_slot != 4'(cmd_slot(n_alloc)))
          fail($sformatf("cmd %0d allocated slot %0d", n_alloc, alloc_slot));
        if (alloc_rows != 4'(cmd_m[n_alloc]))
          fail($sformatf("cmd %0d allocated %0d rows", n_alloc, alloc_rows));
        if (alloc_tag != cmds[n_alloc][23:16]) fail($sformatf("cmd %0d allocation tag", n_alloc));
        alloc_cyc[n_alloc]   <= cyc;
        slot_cmd[alloc_slot] <= n_alloc;

        // A command queued before the retire that frees its slot takes the
        // slot in the next cycle, and the notice is registered
        if (n_alloc >= ERM_SLOTS && sent_cyc[n_alloc] <= retire_cyc[n_alloc-ERM_SLOTS]) begin
          n_realloc <= n_realloc + 1;
          if (cyc > retire_cyc[n_alloc-ERM_SLOTS] + 2)
            fail($sformatf(
                 "cmd %0d allocated %0d cycles after its slot was retired",
                 n_alloc,
                 cyc - retire_cyc[n_alloc-ERM_SLOTS]
                 ));
        end
      end
      n_alloc <= n_alloc + 1;
      if (illegal_evt !== 1'b0 && illegal_evt !== 1'b1) fail("illegal_evt unknown");
    end
  end

  // ---------------------------------------------------------------------
  // Staging model: one beat per cycle while the pointer is valid and the
  // port is not stalled, done with the last beat

  int a_cnt, b_cnt, c_cnt;
  logic a_en, b_en, c_en;
  int a_next, b_next, c_next;  // oldest command still owed the operand
  bit got_a[MAXCMD];
  bit got_b[MAXCMD];
  bit got_c[MAXCMD];

  assign adone = afill_valid && a_en && (a_cnt == int'(afill_beats) - 1);
  assign bdone = bfill_valid && b_en && (b_cnt == int'(bfill_beats) - 1);
  assign cdone = cfill_valid && c_en && (c_cnt == int'(cfill_beats) - 1);
  assign abad  = adone && cmd_abad[slot_cmd[afill_slot]];
  assign bbad  = 1'b0;
  assign cbad  = cdone && cmd_cbad[slot_cmd[cfill_slot]];

  // Commands whose operand waits were released by a record parity error
  bit skip_a[MAXCMD];
  int a_hold_cmd;
  int a_hold_until;

  function automatic int next_a(input int k);
    int j = k;
    while (j < n_cmds && skip_a[j]) j++;
    return j;
  endfunction

  function automatic int next_c(input int k);
    int j = k;
    while (j < n_cmds && (cmd_czero[j] || skip_a[j])) j++;
    return j;
  endfunction

  // Pointer check: the slot of the oldest command owed the operand, valid
  // from the cycle after its allocation notice
  task automatic check_fill(input string port, input logic valid, input logic [3:0] slot,
                            input logic [7:0] tag, input logic [3:0] beats, input int nxt,
                            input int want_beats);
    if (nxt < n_alloc && alloc_cyc[nxt] < cyc) begin
      if (!valid) fail($sformatf("%s pointer idle while cmd %0d waits", port, nxt));
      else begin
        if (slot != 4'(cmd_slot(nxt)))
          fail($sformatf("%s pointer slot %0d, cmd %0d", port, slot, nxt));
        if (tag != cmds[nxt][23:16]) fail($sformatf("%s pointer tag", port));
        if (beats != 4'(want_beats)) fail($sformatf("%s pointer beats %0d", port, beats));
      end
    end else if (valid && nxt >= n_alloc) begin
      fail($sformatf("%s pointer valid with nothing allocated", port));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      a_cnt  <= 0;
      b_cnt  <= 0;
      c_cnt  <= 0;
      a_en   <= 1'b0;
      b_en   <= 1'b0;
      c_en   <= 1'b0;
      a_next <= 0;
      b_next <= 0;
      c_next <= next_c(0);
    end else begin
      check_fill("A", afill_valid, afill_slot, afill_tag, afill_beats, a_next,
                 (a_next < n_cmds) ? cmd_m[a_next] : 0);
      check_fill("B", bfill_valid, bfill_slot, bfill_tag, bfill_beats, b_next, ERM_B_BEATS_LP);
      if (bfill_valid && b_next < n_alloc && alloc_cyc[b_next] < cyc) begin
        if (bfill_bt !== cmds[b_next][14])
          fail($sformatf("cmd %0d B pointer bt %0b, expected %0b", b_next, bfill_bt,
                         cmds[b_next][14]));
        if (bdone) begin
          if (cmds[b_next][14]) n_bt_packets++;
          else n_bs_packets++;
        end
      end
      check_fill("C", cfill_valid, cfill_slot, cfill_tag, cfill_beats, c_next,
                 (c_next < n_cmds) ? cmd_m[c_next] : 0);
      if (afill_valid && a_en) a_cnt <= adone ? 0 : a_cnt + 1;
      if (bfill_valid && b_en) b_cnt <= bdone ? 0 : b_cnt + 1;
      if (cfill_valid && c_en) c_cnt <= cdone ? 0 : c_cnt + 1;
      // A released command's packet is abandoned, as the staging unit
      // would drop the rest of it as a stray
      if (adone) begin
        got_a[a_next] <= 1'b1;
        a_next <= next_a(a_next + 1);
      end else if (skip_a[a_next]) begin
        a_next <= next_a(a_next);
        a_cnt  <= 0;
      end
      if (bdone) begin
        got_b[b_next] <= 1'b1;
        b_next <= next_a(b_next + 1);
      end else if (skip_a[b_next]) begin
        b_next <= next_a(b_next);
        b_cnt  <= 0;
      end
      if (cdone) begin
        got_c[c_next] <= 1'b1;
        c_next <= next_c(c_next + 1);
      end else if (skip_a[c_next]) begin
        c_next <= next_c(c_next);
        c_cnt  <= 0;
      end
      a_en <= !a_hold && !(a_next == a_hold_cmd && cyc < a_hold_until) && ($urandom_range(
          99
      ) >= port_stall_pct);
      b_en <= ($urandom_range(99) >= port_stall_pct);
      c_en <= ($urandom_range(99) >= port_stall_pct);
    end
  end

  // ---------------------------------------------------------------------
  // Reference of the issue history and the checker, kept per row copy by
  // its issue cycle

  typedef struct {
    bit valid;
    int cmd;
    int row;
    int isn;
    bit live;
    bit poison;
    bit failed;
  } copy_t;

  copy_t cp[RING];
  bit rp_ref[MAXCMD];
  bit slot_poison_ref[MAXCMD];
  bit cred_taken[MAXCMD];
  bit kill_next;

  // Records scheduled by landing cycle
  typedef struct {
    int t0;
    int idx;    // stage record index, or -1 for the drain record
    int rtype;
    int lane;
  } rec_t;

  rec_t recq[RING][RECQ];
  int recn[RING];

  // Expected outputs of the checker for the next cycle
  bit exp_rs;
  int exp_rs_cmd;
  int exp_rs_row;
  bit exp_rs_poison;
  bit exp_log;
  int exp_log_cmd;
  int exp_log_row;
  int exp_log_stage;
  int exp_log_type;
  int exp_log_lane;
  int hflip_at;
  bit exp_log_ctl;

  task automatic schedule(input int t0, input int idx, input int land);
    int r = land % RING;
    if (recn[r] >= RECQ) begin
      fail("record queue full");
      return;
    end
    recq[r][recn[r]].t0 = t0;
    recq[r][recn[r]].idx = idx;
    recq[r][recn[r]].rtype = (idx < 0) ? ERM_CHK_LOST : ERM_CHK_MULRES + (idx % 4);
    recq[r][recn[r]].lane = (idx < 0) ? 0 : (idx % 16);
    recn[r]++;
    cp[t0%RING].failed = 1'b1;
  endtask

  task automatic schedule_stage(input int t0, input int s, input int j);
    schedule(t0, s * STEPS + j, t0 + TAP_REC + ERM_L * s + j);
  endtask

  // Drain model state
  int exp_cmd;
  int exp_r;
  int cred;
  int cred_ret[RING];
  int retire_q[$];
  int comp_at;
  int comp_stage;
  int comp_step;

  // FIFO error injection
  int fifo_at;
  int fifo_rel;
  int fifo_cmd;
  int fifo_row;

  // Issue order reference
  int ptr_cmd;
  int ptr_row;
  bit must_issue;
  bit rs_prev;

  // Segment reference
  int seg_bank;
  int seg_start;
  int seg_rows;
  int last_use[2];
  bit prev_valid;
  int prev_cmd;
  int prev_row;
  bit prev_last;
  int iss_cmd_at[RING];
  int iss_row_at[RING];
  int iss_bank_at[RING];
  bit iss_valid_at[RING];
  int iss_isn_at[RING];
  int isn_ref;

  function automatic int ri(input int t);
    return ((t % RING) + RING) % RING;
  endfunction

  function automatic logic [7:0] mode_bits(input int k);
    logic [63:0] c = cmds[k];
    return {c[11], c[10], c[9], c[8], c[3:0]};
  endfunction

  // Rows whose sideband carried sr set, INT4, or sr and seed on a replayed
  // instruction, mx, mx on a replayed instruction, and B packets with and
  // without bt, over the whole run
  int n_sb_sr_rows = 0;
  int n_sb_int4_rows = 0;
  int n_sb_replay_rows = 0;
  int n_sb_mx_rows = 0;
  int n_sb_mx_replay_rows = 0;
  int n_bt_packets = 0;
  int n_bs_packets = 0;
  bit iss_rp_at[RING];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < RING; i++) begin
        cp[i] = '{default: 0};
        recn[i] = 0;
        cred_ret[i] = 0;
        iss_valid_at[i] = 1'b0;
      end
      kill_next = 1'b0;
      exp_rs = 1'b0;
      exp_log = 1'b0;
      exp_log_ctl = 1'b0;
      exp_cmd = 0;
      exp_r = 0;
      exp_slot <= 4'd0;
      exp_row  <= 3'd0;
      rs_prev = 1'b0;
      cred = 64;
      retire_q.delete();
      retire_valid <= 1'b0;
      retire_slot  <= 4'd0;
      cred_avail   <= 7'd64;
      ptr_cmd = 0;
      ptr_row = 0;
      must_issue = 1'b0;
      seg_bank = -1;
      seg_start = -100;
      seg_rows = 0;
      last_use[0] = -100;
      last_use[1] = -100;
      prev_valid = 1'b0;
      prev_last = 1'b0;
      isn_ref = 0;
      rec_det  <= '0;
      rec_lane <= '0;
      rec_type <= '0;
      drn_det  <= 1'b0;
      drn_type <= 4'd0;
      fifo_err <= 1'b0;
      comp_at  = -1;
      hflip_at = -1;
      fifo_at  = -1;
    end else begin
      automatic int c = cyc;
      automatic int r = c % RING;
      automatic bit seg_new;
      automatic int k;
      automatic int seen_exp_cmd = exp_cmd;
      automatic int seen_exp_r = exp_r;

      // Checker outputs against the reference decision of the last cycle
      if (rs_valid !== exp_rs) fail($sformatf("restart %0b, expected %0b", rs_valid, exp_rs));
      else if (exp_rs) begin
        n_restart++;
        if (rs_slot != 4'(cmd_slot(exp_rs_cmd)) || rs_row != 3'(exp_rs_row))
          fail($sformatf(
               "restart at %0d/%0d, expected cmd %0d row %0d",
               rs_slot,
               rs_row,
               exp_rs_cmd,
               exp_rs_row
               ));
        if (rs_poison != exp_rs_poison) fail("restart poison");
      end
      if (log_valid !== exp_log) fail($sformatf("log %0b, expected %0b", log_valid, exp_log));
      else if (exp_log && exp_log_ctl) begin
        n_log++;
        if (log_stage != ERM_LOG_STAGE_CTRL || log_type != 5'(ERM_CHK_STATEPAR))
          fail($sformatf("control state log stage %0d type %0d", log_stage, log_type));
      end else if (exp_log) begin
        n_log++;
        if (log_slot != 4'(cmd_slot(exp_log_cmd)) || log_row != 3'(exp_log_row))
          fail($sformatf(
               "log names %0d/%0d, expected cmd %0d row %0d",
               log_slot,
               log_row,
               exp_log_cmd,
               exp_log_row
               ));
        if (log_tag != cmds[exp_log_cmd][23:16]) fail("log tag");
        if (log_stage != 4'(exp_log_stage) || log_type != 5'(exp_log_type) ||
            log_lane != 4'(exp_log_lane))
          fail($sformatf("log stage %0d type %0d lane %0d", log_stage, log_type, log_lane));
      end
      if (uncorr_evt !== exp_log) fail("uncorrected event");
      if (must_issue && !(iss_valid && iss_slot == 4'(cmd_slot(ptr_cmd)) && iss_row == 3'(ptr_row)))
        fail("restart row not presented in the cycle after the restart");
      if (illegal_evt) n_illegal_evt++;
      for (int sl = 0; sl < ERM_SLOTS; sl++) begin
        if (slot_cmd[sl] >= 0 && replayed[sl] != rp_ref[slot_cmd[sl]])
          fail($sformatf("replayed bit of slot %0d is %0b", sl, replayed[sl]));
      end
      if (state_err) n_state_err++;
      if (vote_fix) begin
        n_vote_fix++;
        if (cyc != flip_cyc + 1)
          fail($sformatf("vote fix in cycle %0d, the last flip was in cycle %0d", cyc, flip_cyc));
      end
      if (state_fix) begin
        n_state_fix++;
        if (cyc != fix_due && cyc != flip_cyc + 1)
          fail($sformatf(
               "checker repair in cycle %0d, expected in %0d or %0d", cyc, fix_due, flip_cyc + 1));
      end

      // Row presented in this cycle
      iss_valid_at[r] = iss_valid;
      seg_new = 1'b0;
      if (iss_valid) begin
        k = slot_cmd[iss_slot];
        if (iss_slot != 4'(cmd_slot(ptr_cmd)) || iss_row != 3'(ptr_row))
          fail($sformatf(
               "issued %0d/%0d, expected cmd %0d row %0d", iss_slot, iss_row, ptr_cmd, ptr_row));
        k = ptr_cmd;
        if (!(got_a[k] && got_b[k] && (got_c[k] || cmd_czero[k])))
          fail($sformatf("cmd %0d issued before its operands", k));
        if (iss_isn != 8'(isn_ref)) fail("ISN");
        isn_ref++;
        if (iss_poison != slot_poison_ref[k])
          fail($sformatf("cmd %0d row %0d issue poison %0b", k, iss_row, iss_poison));
        if (iss_czero != cmd_czero[k]) fail("issue czero");
        seg_new = !(prev_valid && !prev_last && prev_cmd == k && prev_row + 1 == ptr_row) ||
            rs_prev;
        if (seg_new) begin
          automatic int bank = (seg_bank < 0) ? int'(sb[ERM_SB_PRE_BANK]) : 1 - seg_bank;
          if (!rs_prev && (c - seg_start) < ((seg_rows > 2) ? seg_rows : 2))
            fail($sformatf("segment of cmd %0d starts %0d cycles after the last", k, c - seg_start
                 ));
          if (c < last_use[bank] + 2) fail("preload into a bank still in use");
          seg_bank  = bank;
          seg_start = c;
          seg_rows  = cmd_m[k] - ptr_row;
        end
        last_use[seg_bank] = c;
        iss_cmd_at[r] = k;
        iss_row_at[r] = ptr_row;
        iss_bank_at[r] = seg_bank;
        iss_isn_at[r] = int'(iss_isn);
        iss_rp_at[r] = rp_ref[k];
        cp[r] = '{
            valid: 1,
            cmd: k,
            row: ptr_row,
            isn: int'(iss_isn),
            live: !kill_next,
            poison: slot_poison_ref[k],
            failed: 0
        };
        if (cred_take) begin
          if (ptr_row != 0 || cred_taken[k] || cred_num != 4'(cmd_m[k]))
            fail($sformatf("credit take for cmd %0d row %0d", k, ptr_row));
          cred_taken[k] = 1'b1;
          cred -= cmd_m[k];
          if (cred < 0) fail("credits overdrawn");
        end else if (!cred_taken[k]) begin
          fail($sformatf("cmd %0d issued without credits", k));
        end
        if (check_rate && k >= rate_from_cmd && k <= rate_to_cmd) begin
          if (rate_first < 0) rate_first = c;
          rate_last = c;
          rate_rows++;
        end
        prev_cmd  = k;
        prev_row  = ptr_row;
        prev_last = (ptr_row == cmd_m[k] - 1);
        if (ptr_row == cmd_m[k] - 1) begin
          ptr_cmd++;
          ptr_row = 0;
        end else begin
          ptr_row++;
        end

        // Triggers on live copies
        for (int t = 0; t < n_trig; t++) begin
          if (!trig[t].used && trig[t].cmd == k && trig[t].row == cp[r].row && cp[r].live &&
              rp_ref[k] == trig[t].want_rp) begin
            trig[t].used = 1'b1;
            if (trig[t].hflip_delay != NONE) begin
              hflip_at = c + trig[t].hflip_delay;
            end else if (trig[t].drain) begin
              schedule(c, -1, c + TAP_DRN);
            end else begin
              schedule_stage(c, trig[t].stage, trig[t].step);
            end
            if (trig[t].comp_off != NONE) begin
              if (trig[t].comp_off < 0) begin
                automatic int t1 = c + trig[t].comp_off;
                if (!cp[t1%RING].valid) fail("companion copy missing");
                schedule_stage(t1, trig[t].comp_stage, trig[t].comp_step);
              end else begin
                comp_at = c + trig[t].comp_off;
                comp_stage = trig[t].comp_stage;
                comp_step = trig[t].comp_step;
              end
            end
          end
        end
        if (comp_at == c) begin
          schedule_stage(c, comp_stage, comp_step);
          comp_at = -1;
        end
      end else begin
        cp[r] = '{default: 0};
        if (prev_valid && !prev_last && !rs_prev) fail("bubble inside a segment");
      end
      if (comp_at == c && !iss_valid) fail("companion slot empty");
      prev_valid = iss_valid;
      kill_next = 1'b0;
      must_issue = 1'b0;

      // Restart registered in this cycle: the row above was dropped, the
      // restart row follows in the next cycle
      rs_prev = exp_rs;
      if (exp_rs) begin
        if (exp_rs_cmd == ptr_cmd && exp_rs_row == ptr_row) n_rs_unissued++;
        if (exp_rs_cmd + ERM_SLOTS == ptr_cmd && exp_rs_row == 0 && ptr_row == 0) n_rs_wrap++;
        ptr_cmd = exp_rs_cmd;
        ptr_row = exp_rs_row;
        if (exp_rs_poison) slot_poison_ref[exp_rs_cmd] = 1'b1;
        must_issue = got_a[exp_rs_cmd] && got_b[exp_rs_cmd] &&
            (got_c[exp_rs_cmd] || cmd_czero[exp_rs_cmd]) && cred_taken[exp_rs_cmd];
      end

      // Sideband at this cycle: row fields of the row issued two cycles ago
      if (^sb !== 1'b0) fail("sideband parity");
      begin
        automatic int r2 = ri(c - 2);
        if (sb[ERM_SB_VALID] != iss_valid_at[r2]) fail("sideband valid");
        else if (iss_valid_at[r2]) begin
          automatic int k2 = iss_cmd_at[r2];
          if (sb[ERM_SB_SLOT_LSB+:4] != 4'(cmd_slot(
                  k2
              )) || sb[ERM_SB_ROW_LSB+:3] != 3'(iss_row_at[r2]) ||
                  sb[ERM_SB_ISN_LSB+:8] != 8'(iss_isn_at[r2]))
            fail("sideband row identity");
          if (sb[ERM_SB_FMT_LSB+:8] != mode_bits(k2)) fail("sideband modes");
          if (sb[ERM_SB_SR] != cmds[k2][13] || sb[ERM_SB_SEED_LSB+:16] != cmds[k2][39:24])
            fail($sformatf(
                 "cmd %0d row %0d sideband sr %0b seed %04h, expected %0b %04h",
                 k2,
                 iss_row_at[r2],
                 sb[ERM_SB_SR],
                 sb[ERM_SB_SEED_LSB+:16],
                 cmds[k2][13],
                 cmds[k2][39:24]
                 ));
          if (sb[ERM_SB_MX] != cmds[k2][15])
            fail($sformatf(
                 "cmd %0d row %0d sideband mx %0b, expected %0b",
                 k2,
                 iss_row_at[r2],
                 sb[ERM_SB_MX],
                 cmds[k2][15]
                 ));
          if (cmds[k2][15]) n_sb_mx_rows++;
          if (cmds[k2][15] && iss_rp_at[r2]) n_sb_mx_replay_rows++;
          if (cmds[k2][13]) n_sb_sr_rows++;
          if (cmds[k2][3:0] == 4'd5) n_sb_int4_rows++;
          if (iss_rp_at[r2] && cmds[k2][13] && cmds[k2][39:24] != 16'd0) n_sb_replay_rows++;
          if (sb[ERM_SB_BSEL] != iss_bank_at[r2][0]) fail("sideband bank select");
          if (sb[ERM_SB_FIRST] != (iss_row_at[r2] == 0) ||
              sb[ERM_SB_LAST] != (iss_row_at[r2] == cmd_m[k2] - 1))
            fail("sideband first or last");
        end else if (sb[ERM_SB_PRE_VALID-1:0] != '0 || sb[ERM_SB_PAR-1:ERM_SB_SR] != '0) begin
          fail("sideband fields without a row");
        end
        if (sb[ERM_SB_PRE_VALID] != seg_new) fail("preload mark");
        else if (seg_new) begin
          if (sb[ERM_SB_PRE_SLOT_LSB+:4] != iss_slot) fail("preload slot");
          if (sb[ERM_SB_PRE_BANK] != seg_bank[0]) fail("preload bank");
        end else if (sb[ERM_SB_PRE_BANK:ERM_SB_PRE_VALID] != '0) begin
          fail("preload fields without a mark");
        end
      end

      // Drain taps against the reference
      begin
        automatic int ra = ri(c - TAP_ARR);
        automatic int rc = ri(c - TAP_ACC);
        // A history flip in this cycle at a drain tap shows there as a bad entry
        automatic bit arr_flip = (hflip_at == c) && (hflip_tap == TAP_ARR);
        automatic bit acc_flip = (hflip_at == c) && (hflip_tap == TAP_ACC);
        if (arr_flip) begin
          if (harr_ok) fail("arrival tap flip not seen");
        end else if (c >= TAP_ARR) begin
          if (harr_valid != cp[ra].valid || !harr_ok) fail("arrival tap");
          else if (cp[ra].valid && (harr_slot != 4'(cmd_slot(
                  cp[ra].cmd
              )) || harr_row != 3'(cp[ra].row) || harr_isn != 8'(cp[ra].isn) ||
                  harr_live != cp[ra].live))
            fail("arrival tap entry");
        end
        if (acc_flip) begin
          if (hacc_ok) fail("acceptance tap flip not seen");
        end else if (c >= TAP_ACC) begin
          if (hacc_valid != cp[rc].valid || !hacc_ok) fail("acceptance tap");
          else if (cp[rc].valid) begin
            if (hacc_slot != 4'(cmd_slot(cp[rc].cmd)) || hacc_row != 3'(cp[rc].row))
              fail("acceptance tap entry");
            if (hacc_live != cp[rc].live)
              fail($sformatf(
                   "cmd %0d row %0d live %0b at acceptance", cp[rc].cmd, cp[rc].row, hacc_live));
            if (hacc_live && hacc_poison != cp[rc].poison)
              fail($sformatf(
                   "cmd %0d row %0d poison %0b at acceptance", cp[rc].cmd, cp[rc].row, hacc_poison
                   ));
          end
        end

        // Acceptance in command order
        if (c >= TAP_ACC && !acc_flip && cp[rc].valid && cp[rc].live && cp[rc].cmd == exp_cmd &&
            cp[rc].row == exp_r && (!cp[rc].failed || cp[rc].poison)) begin
          n_beats++;
          if (cp[rc].poison != exp_poison[exp_cmd][exp_r])
            fail($sformatf("cmd %0d row %0d leaves with poison %0b", exp_cmd, exp_r, cp[rc].poison
                 ));
          cred_ret[(c+cred_delay)%RING]++;

          // The beat leaves from the output register one cycle after acceptance
          if (lat_from >= 0 && exp_cmd == lat_cmd && exp_r == lat_row) begin
            automatic int lat = c + 1 - lat_from;
            n_lat++;
            if (lat > lat_worst) lat_worst = lat;
            if (lat > REPLAY_LIMIT)
              fail($sformatf("cmd %0d row %0d replayed in %0d cycles", lat_cmd, lat_row, lat));
            lat_from = -1;
          end
          if (exp_r == cmd_m[exp_cmd] - 1) begin
            retire_q.push_back(exp_cmd);
            exp_cmd++;
            exp_r = 0;
          end else begin
            exp_r++;
          end
        end
      end

      // Reference decision over the records seen in this cycle
      exp_rs  = 1'b0;
      exp_log = 1'b0;
      if (hist_pend && !iss_valid && !rs_prev && ptr_cmd == seen_exp_cmd &&
          ptr_row == seen_exp_r) begin
        // The drain accepted its last issued row in the cycle of the error and
        // now waits for the row the sequencer issues next, so nothing is
        // restarted
        hist_pend = 1'b0;
        n_hist_idle++;
        n_pend_idle++;
        fix_due = c + 1;
      end else if (hist_pend) begin
        // Restart one cycle after a history error at the row the drain
        // expects now, after any acceptance in the cycle of the error
        hist_pend = 1'b0;
        if (hflip_at == c) begin
          hflip_at = -1;
          for (int d = 0; d < TAP_ACC; d++) cp[ri(c-d)].valid = 1'b0;
        end
        if (!rp_ref[seen_exp_cmd]) begin
          lat_from = hist_from;
          lat_cmd  = seen_exp_cmd;
          lat_row  = seen_exp_r;
        end
        exp_rs = 1'b1;
        exp_rs_cmd = seen_exp_cmd;
        exp_rs_row = seen_exp_r;
        exp_rs_poison = rp_ref[seen_exp_cmd];
        if (rp_ref[seen_exp_cmd]) begin
          exp_log = 1'b1;
          exp_log_cmd = seen_exp_cmd;
          exp_log_row = seen_exp_r;
          exp_log_stage = int'(ERM_LOG_STAGE_CTRL);
          exp_log_type = ERM_CHK_HISTPAR;
          exp_log_lane = 0;
          for (int rr = seen_exp_r; rr < cmd_m[seen_exp_cmd]; rr++)
          exp_poison[seen_exp_cmd][rr] = 1'b1;
        end
        rp_ref[seen_exp_cmd] = 1'b1;
        kill_next = 1'b1;
      end else if (hflip_at == c && !iss_valid && !rs_prev && ptr_cmd == seen_exp_cmd &&
                   ptr_row == seen_exp_r) begin
        // A history bit was flipped while the drain waits for the row the
        // sequencer issues next: nothing live is in flight, the history is
        // cleared and no row is replayed
        hflip_at = -1;
        n_hist_idle++;
        fix_due = c + 1;
        for (int d = 0; d < TAP_ACC; d++) cp[ri(c-d)].valid = 1'b0;
      end else if (hflip_at == c) begin
        // A history bit was flipped in this cycle: everything in flight is
        // cleared, and the row presented in the next cycle enters dead
        hflip_at  = -1;
        hist_pend = 1'b1;
        hist_from = c;
        for (int d = 0; d < TAP_ACC; d++) cp[ri(c-d)].valid = 1'b0;
        kill_next = 1'b1;
      end else begin
        automatic int cand = -1;
        automatic int cand_t0 = 0;
        automatic int oldest_p = -1;
        for (int q = 0; q < recn[r]; q++) begin
          automatic int t0 = recq[r][q].t0;
          automatic copy_t e = cp[t0%RING];
          if (e.valid && e.live && !e.poison && !rp_ref[e.cmd] && (cand < 0 || t0 < cand_t0)) begin
            cand = q;
            cand_t0 = t0;
          end
        end
        for (int q = 0; q < recn[r]; q++) begin
          automatic int t0 = recq[r][q].t0;
          automatic copy_t e = cp[t0%RING];
          if (e.valid && e.live && !e.poison && (cand < 0 || t0 < cand_t0)) begin
            cp[t0%RING].poison = 1'b1;
            if (oldest_p < 0 || t0 < recq[r][oldest_p].t0 ||
                (t0 == recq[r][oldest_p].t0 && recq[r][q].idx < recq[r][oldest_p].idx))
              oldest_p = q;
          end
        end
        if (oldest_p >= 0) begin
          automatic int t0 = recq[r][oldest_p].t0;
          exp_log = 1'b1;
          exp_log_cmd = cp[t0%RING].cmd;
          exp_log_row = cp[t0%RING].row;
          exp_log_type = recq[r][oldest_p].rtype;
          exp_log_lane = recq[r][oldest_p].lane;
          exp_log_stage = (recq[r][oldest_p].idx < 0) ? int'(ERM_LOG_STAGE_DRAIN) :
              recq[r][oldest_p].idx / STEPS;
        end
        if (cand >= 0) begin
          exp_rs = 1'b1;
          exp_rs_cmd = cp[cand_t0%RING].cmd;
          exp_rs_row = cp[cand_t0%RING].row;
          exp_rs_poison = 1'b0;
          rp_ref[exp_rs_cmd] = 1'b1;
          for (int t0 = cand_t0; t0 <= c; t0++) cp[ri(t0)].live = 1'b0;
          kill_next = 1'b1;
        end
      end
      recn[r] = 0;

      // FIFO errors are logged ahead of any row in flight
      if (fifo_err) begin
        n_fifo++;
        exp_log = 1'b1;
        exp_log_cmd = fifo_cmd;
        exp_log_row = fifo_row;
        exp_log_stage = int'(ERM_LOG_STAGE_DRAIN);
        exp_log_type = ERM_CHK_FIFOPAR;
        exp_log_lane = 0;
      end
      // Control state errors are logged after FIFO errors and ahead of rows
      exp_log_ctl = 1'b0;
      if (state_err && !fifo_err) begin
        exp_log = 1'b1;
        exp_log_ctl = 1'b1;
      end
      fifo_err <= (fifo_at == c + 1);
      fifo_err_slot <= 4'(cmd_slot(fifo_cmd));
      fifo_err_row <= 3'(fifo_row);

      // Records for the next cycle
      begin
        automatic int rn = (c + 1) % RING;
        automatic logic [NREC-1:0] det = '0;
        automatic logic [NREC*4-1:0] lane = '0;
        automatic logic [NREC*4-1:0] typ = '0;
        automatic logic dd = 1'b0;
        automatic logic [3:0] dt = 4'd0;
        for (int q = 0; q < recn[rn]; q++) begin
          if (recq[rn][q].idx < 0) begin
            dd = 1'b1;
            dt = 4'(recq[rn][q].rtype);
          end else begin
            det[recq[rn][q].idx] = 1'b1;
            lane[recq[rn][q].idx*4+:4] = 4'(recq[rn][q].lane);
            typ[recq[rn][q].idx*4+:4] = 4'(recq[rn][q].rtype);
          end
        end
        rec_det  <= det;
        rec_lane <= lane;
        rec_type <= typ;
        drn_det  <= dd;
        drn_type <= dt;
      end

      // Slot poison from bad packets, seen by rows issued afterwards
      if (abad) slot_poison_ref[slot_cmd[afill_slot]] = 1'b1;
      if (cbad) slot_poison_ref[slot_cmd[cfill_slot]] = 1'b1;

      // Credits, expected row and retire
      exp_slot <= 4'(cmd_slot(exp_cmd));
      exp_row  <= 3'(exp_r);
      cred += cred_ret[r];
      cred_ret[r] = 0;
      cred_avail <= 7'(cred);
      if (retire_q.size() > 0) begin
        automatic int kr = retire_q.pop_front();
        retire_valid <= 1'b1;
        retire_slot  <= 4'(cmd_slot(kr));
        n_done_cmds++;
      end else begin
        retire_valid <= 1'b0;
      end
    end
  end

  // History flip in the middle of the cycle, so that the checker sees it
  // before the next edge
  always @(negedge clk) begin
    if (rst_n && hflip_at == cyc) begin
      u_chk.chk_hist_q[hflip_tap] = u_chk.chk_hist_q[hflip_tap] ^ hflip_mask;
    end
  end

  always @(posedge clk) begin
    if (rst_n && retire_valid && slot_cmd[retire_slot] >= 0)
      retire_cyc[slot_cmd[retire_slot]] <= cyc;
  end

  // Rows poisoned at issue
  always @(posedge clk) begin
    if (rst_n && alloc_valid && n_alloc < n_cmds) begin
      if (cmd_illegal[n_alloc] || cmd_parflip[n_alloc]) slot_poison_ref[n_alloc] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // DP build beside the LP one. Its packets complete as soon as a pointer
  // names them and slots never retire, so a batch of at most ten commands
  // runs between resets. Every command must allocate with the illegal event
  // the reserved mask of its build calls for, and every row must issue with
  // that poison and with sr and seed zero in the sideband.

  localparam int DP_MAXCMD = 64;
  localparam int DP_RING = 8;

  logic dp_cmd_valid;
  logic dp_cmd_ready;
  logic [63:0] dp_cmd_data;
  logic dp_afill_valid, dp_bfill_valid, dp_cfill_valid;
  logic [3:0] dp_bfill_slot;
  logic dp_bfill_bt;
  logic dp_alloc_valid;
  logic [3:0] dp_alloc_slot;
  logic dp_iss_valid;
  logic [3:0] dp_iss_slot;
  logic [2:0] dp_iss_row;
  logic dp_iss_poison;
  logic [51:0] dp_sb;
  logic dp_illegal_evt;

  erm_seq #(
      .VARIANT(ERM_VARIANT_DP)
  ) u_seq_dp (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_cmd_valid     (dp_cmd_valid),
      .seq_cmd_ready     (dp_cmd_ready),
      .seq_cmd_data      (dp_cmd_data),
      .reg_enable        (1'b1),
      .seq_afill_valid   (dp_afill_valid),
      .seq_afill_slot    (),
      .seq_afill_tag     (),
      .seq_afill_beats   (),
      .sbuf_adone        (dp_afill_valid),
      .sbuf_abad         (1'b0),
      .seq_bfill_valid   (dp_bfill_valid),
      .seq_bfill_slot    (dp_bfill_slot),
      .seq_bfill_tag     (),
      .seq_bfill_beats   (),
      .seq_bfill_bt      (dp_bfill_bt),
      .sbuf_bdone        (dp_bfill_valid),
      .sbuf_bbad         (1'b0),
      .seq_cfill_valid   (dp_cfill_valid),
      .seq_cfill_slot    (),
      .seq_cfill_tag     (),
      .seq_cfill_beats   (),
      .sbuf_cdone        (dp_cfill_valid),
      .sbuf_cbad         (1'b0),
      .seq_alloc_valid   (dp_alloc_valid),
      .seq_alloc_slot    (dp_alloc_slot),
      .seq_alloc_rows    (),
      .seq_alloc_tag     (),
      .seq_slot_tags     (),
      .drn_cred_avail    (7'd64),
      .seq_cred_take     (),
      .seq_cred_num      (),
      .seq_iss_valid     (dp_iss_valid),
      .seq_iss_slot      (dp_iss_slot),
      .seq_iss_row       (dp_iss_row),
      .seq_iss_isn       (),
      .seq_iss_poison    (dp_iss_poison),
      .seq_iss_czero     (),
      .seq_sb            (dp_sb),
      .chk_restart_valid (1'b0),
      .chk_restart_slot  (4'd0),
      .chk_restart_row   (3'd0),
      .chk_restart_poison(1'b0),
      .seq_next_valid    (),
      .seq_next_slot     (),
      .seq_next_row      (),
      .drn_retire_valid  (1'b0),
      .drn_retire_slot   (4'd0),
      .seq_idle          (),
      .seq_slots_used    (),
      .seq_illegal_evt   (dp_illegal_evt),
      .seq_state_err     (),
      .seq_vote_fix      ()
  );

  logic [63:0] dp_cmds[DP_MAXCMD];
  int dp_cmd_m[DP_MAXCMD];
  bit dp_cmd_illegal[DP_MAXCMD];
  int dp_n_cmds = 0;
  int dp_first = 0;
  int dp_last = 0;
  int dp_sent;
  int dp_n_alloc;
  int dp_slot_cmd[16];
  int dp_rows_issued[DP_MAXCMD];
  int dp_n_rows = 0;
  int dp_n_poison_rows = 0;
  int dp_n_illegal_evt = 0;
  int dp_n_bt_packets = 0;
  bit dp_row_at[DP_RING];
  int dp_cmd_at[DP_RING];

  assign dp_cmd_valid = rst_n && (dp_sent < dp_last);
  assign dp_cmd_data  = dp_cmds[dp_sent];

  always @(posedge clk) begin
    if (!rst_n) begin
      dp_sent <= dp_first;
      dp_n_alloc = dp_first;
      for (int i = 0; i < DP_RING; i++) dp_row_at[i] = 1'b0;
    end else begin
      automatic int r = cyc % DP_RING;
      automatic int r2 = (cyc + DP_RING - 2) % DP_RING;
      if (dp_cmd_valid && dp_cmd_ready) dp_sent <= dp_sent + 1;

      if (dp_alloc_valid) begin
        if (dp_n_alloc >= dp_last) begin
          fail("DP: allocation without a command");
        end else begin
          if (dp_illegal_evt != dp_cmd_illegal[dp_n_alloc])
            fail($sformatf(
                 "DP: cmd %016h illegal event %0b, expected %0b",
                 dp_cmds[dp_n_alloc],
                 dp_illegal_evt,
                 dp_cmd_illegal[dp_n_alloc]
                 ));
          dp_slot_cmd[dp_alloc_slot] = dp_n_alloc;
          dp_n_alloc++;
        end
      end else if (dp_illegal_evt) begin
        fail("DP: illegal event without an allocation");
      end
      if (dp_illegal_evt) dp_n_illegal_evt++;

      if (dp_bfill_valid) begin
        automatic int kb = dp_slot_cmd[dp_bfill_slot];
        if (dp_bfill_bt !== dp_cmds[kb][14])
          fail($sformatf("DP: cmd %016h B pointer bt %0b", dp_cmds[kb], dp_bfill_bt));
        if (dp_cmds[kb][14]) dp_n_bt_packets++;
      end

      dp_row_at[r] = dp_iss_valid;
      if (dp_iss_valid) begin
        automatic int k = dp_slot_cmd[dp_iss_slot];
        dp_cmd_at[r] = k;
        if (int'(dp_iss_row) != dp_rows_issued[k])
          fail($sformatf("DP: cmd %0d issued row %0d out of order", k, dp_iss_row));
        dp_rows_issued[k]++;
        if (dp_iss_poison != dp_cmd_illegal[k])
          fail($sformatf("DP: cmd %016h row poison %0b", dp_cmds[k], dp_iss_poison));
        dp_n_rows++;
        if (dp_iss_poison) dp_n_poison_rows++;
      end

      if (^dp_sb !== 1'b0) fail("DP: sideband parity");
      if (dp_sb[ERM_SB_VALID] != dp_row_at[r2]) fail("DP: sideband valid");
      if (dp_sb[ERM_SB_SR] !== 1'b0 || dp_sb[ERM_SB_SEED_LSB+:16] !== 16'd0 ||
          dp_sb[ERM_SB_MX] !== 1'b0)
        fail($sformatf(
             "DP: sideband sr %0b seed %04h mx %0b, expected zero",
             dp_sb[ERM_SB_SR],
             dp_sb[ERM_SB_SEED_LSB+:16],
             dp_sb[ERM_SB_MX]
             ));
      if (dp_row_at[r2] && dp_sb[ERM_SB_FMT_LSB+:4] != dp_cmds[dp_cmd_at[r2]][3:0])
        fail("DP: sideband format");
    end
  end

  function automatic void dp_add(input int fmt, input int m, input logic [63:0] bits);
    logic [63:0] c = bits;
    c[3:0] = 4'(fmt);
    c[6:4] = 3'(m - 1);
    c[23:16] = 8'(dp_n_cmds * 5 + 1);
    dp_cmds[dp_n_cmds] = c;
    dp_cmd_m[dp_n_cmds] = m;
    dp_cmd_illegal[dp_n_cmds] = spec_illegal_dp(c);
    dp_rows_issued[dp_n_cmds] = 0;
    dp_n_cmds++;
  endfunction

  // One batch from dp_first, all of it allocated and issued before the end
  task automatic run_dp_batch(input int first, input int count);
    int start;
    rst_n = 1'b0;
    dp_first = first;
    dp_last = first + count;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    start = cyc;
    while (cyc - start < 400) @(posedge clk);
    for (int k = first; k < first + count; k++) begin
      if (dp_rows_issued[k] != dp_cmd_m[k])
        fail($sformatf("DP: cmd %0d issued %0d of %0d rows", k, dp_rows_issued[k], dp_cmd_m[k]));
    end
    if (dp_n_alloc != first + count)
      fail($sformatf("DP: %0d of %0d commands allocated", dp_n_alloc - first, count));
    dp_first = dp_last;
  endtask

  // ---------------------------------------------------------------------
  // Phases

  // ---------------------------------------------------------------------
  // Register flips by name, on registers listed from the RTL. Flips through
  // VPI are not seen by the combinational logic until the next edge in this
  // build, so every listed register is mapped to a hierarchical name here and
  // a listed register without one fails the test.

  localparam int MAX_REGS = 64;

  string root_dir;
  string flip_scope;
  string flip_path[MAX_REGS];
  int flip_width[MAX_REGS];
  int n_flip_regs;
  int n_flip_bits;
  int n_reg_flips;
  bit flips_on;

  // Registers that are not flipped, with the reason
  function automatic string flip_skip(input string name);
    if (name.len() > 11 && name.substr(0, 10) == "chk_hist_q[")
      return "issue history, flipped by the history phases";
    if (name == "sh_t") return "loop variable, no flop";
    if (name == "chk_state_fix_q") return "event register, a flip adds or loses one repair count";
    return "";
  endfunction

  // The list is written to the folder the run was started in, not to +build,
  // because runs side by side that shared one list removed and rewrote it
  // while another run was reading it
  task automatic list_flops(input string file_list, input string top, input string scope);
    string list_path = {top, ".flops"};
    string cmd;
    string line;
    string name;
    string kind;
    string reason;
    int width;
    int fd;
    n_flip_regs = 0;
    n_flip_bits = 0;
    flip_scope = scope;
    cmd = $sformatf(
        "out=\"$PWD/%s\" && rm -f \"$out\" && cd \"%s\" && \"${PY:-python3}\" dv/fault/erm_flops.py --files %s --top %s --out \"$out\"",
        list_path,
        root_dir,
        file_list,
        top
    );
    if ($system(cmd) != 0) begin
      fail($sformatf("flop listing of %s failed", top));
      return;
    end
    fd = $fopen(list_path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", list_path));
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%s %d %s", name, width, kind) != 3 || kind != "flop") begin
        fail($sformatf("unparsed flop list line: %s", line));
        continue;
      end
      reason = flip_skip(name);
      if (reason != "") begin
        $display("  not flipped: %s (%s)", name, reason);
        continue;
      end
      if (n_flip_regs >= MAX_REGS) begin
        fail("too many registers in the flop list");
        break;
      end
      if (flip_reg_width(name) != width)
        fail($sformatf(
             "%s is %0d bits in the model, %0d in the list", name, flip_reg_width(name), width));
      flip_path[n_flip_regs]  = name;
      flip_width[n_flip_regs] = width;
      n_flip_regs++;
      n_flip_bits += width;
    end
    $fclose(fd);
    $display("  %s: %0d registers, %0d bits to flip", top, n_flip_regs, n_flip_bits);
    if (n_flip_regs == 0) fail($sformatf("no register of %s to flip", top));
  endtask

  // Width of a listed register in the model, or -1 when it has no name here
  function automatic int flip_reg_width(input string name);
    if (flip_scope == "slots") begin
      case (name)
        "slt_rec_a_q": return $bits(u_seq.u_slots.slt_rec_a_q);
        "slt_rec_b_q": return $bits(u_seq.u_slots.slt_rec_b_q);
        "slt_rec_c_q": return $bits(u_seq.u_slots.slt_rec_c_q);
        default: return -1;
      endcase
    end
    case (name)
      "chk_ctl_a_q": return $bits(u_chk.chk_ctl_a_q);
      "chk_ctl_b_q": return $bits(u_chk.chk_ctl_b_q);
      "chk_ctl_c_q": return $bits(u_chk.chk_ctl_c_q);
      default: return -1;
    endcase
  endfunction

  task automatic flip_reg(input string name, input int b);
    if (flip_scope == "slots") begin
      case (name)
        "slt_rec_a_q": u_seq.u_slots.slt_rec_a_q[b] = !u_seq.u_slots.slt_rec_a_q[b];
        "slt_rec_b_q": u_seq.u_slots.slt_rec_b_q[b] = !u_seq.u_slots.slt_rec_b_q[b];
        "slt_rec_c_q": u_seq.u_slots.slt_rec_c_q[b] = !u_seq.u_slots.slt_rec_c_q[b];
        default: fail($sformatf("no flip for %s", name));
      endcase
    end else begin
      case (name)
        "chk_ctl_a_q": u_chk.chk_ctl_a_q[b] = !u_chk.chk_ctl_a_q[b];
        "chk_ctl_b_q": u_chk.chk_ctl_b_q[b] = !u_chk.chk_ctl_b_q[b];
        "chk_ctl_c_q": u_chk.chk_ctl_c_q[b] = !u_chk.chk_ctl_c_q[b];
        default: fail($sformatf("no flip for %s", name));
      endcase
    end
  endtask

  // Every listed bit once, two to four cycles apart, in the middle of a cycle
  task automatic flip_all();
    n_reg_flips = 0;
    wait (rst_n);
    repeat (20) @(posedge clk);
    for (int r = 0; r < n_flip_regs && flips_on; r++) begin
      for (int b = 0; b < flip_width[r] && flips_on; b++) begin
        repeat ($urandom_range(2, 4)) @(posedge clk);
        @(negedge clk);
        if (!flips_on) break;
        flip_reg(flip_path[r], b);
        n_reg_flips++;
        flip_cyc = cyc;
      end
    end
  endtask

  int seed;
  int want_state;
  int want_vote;
  int want_fix;
  int hflip_tap;
  int n_sweep_flips;
  logic [18:0] hflip_mask;
  int ctl_w;
  int n_ctl_flips = 0;
  int flip_bit;
  int flip_copy;
  int n_cq_flips;
  int n_cq_key_flips;
  int cq_flip_cmd;

  // Command queue layout: the key (rep, C = 0, tag) of each entry sits at the
  // top of the voted control state, entry 0 lowest, and the other command
  // bits fill the entry in bit order
  localparam int CQ_KEY_W = ERM_CMD_REP_W + 1 + ERM_TAG_W;

  function automatic bit cmd_key_bit(input int b);
    return (b >= ERM_CMD_REP_LSB && b < ERM_CMD_REP_LSB + ERM_CMD_REP_W) ||
        b == ERM_CMD_CZERO_BIT || (b >= ERM_CMD_TAG_LSB && b < ERM_CMD_TAG_LSB + ERM_TAG_W);
  endfunction

  function automatic int cmd_key_pos(input int b);
    if (b == ERM_CMD_CZERO_BIT) return ERM_CMD_REP_W;
    if (b >= ERM_CMD_TAG_LSB) return ERM_CMD_REP_W + 1 + b - ERM_CMD_TAG_LSB;
    return b - ERM_CMD_REP_LSB;
  endfunction

  function automatic int cmd_rest_pos(input int b);
    int n = 0;
    for (int i = 0; i < b; i++) if (!cmd_key_bit(i)) n++;
    return n;
  endfunction

  // One bit of a queued command: bit ERM_CMD_W is the entry's parity, a key
  // bit is flipped in one of the three control state copies
  task automatic flip_cq_bit(input int entry, input int k, input int b);
    if (b == ERM_CMD_W) begin
      u_seq.seq_cq_par_q[entry] = !u_seq.seq_cq_par_q[entry];
    end else if (cmd_key_bit(b)) begin
      automatic int pos = ctl_w - ERM_CMDQ_DEPTH * CQ_KEY_W + entry * CQ_KEY_W + cmd_key_pos(b);
      if (u_seq.seq_ctl_q[pos] != cmds[k][b])
        fail($sformatf("cmd %0d bit %0d is not at control state bit %0d", k, b, pos));
      flip_copy = $urandom_range(2);
      if (flip_copy == 0) u_seq.seq_ctl_a_q[pos] = !u_seq.seq_ctl_a_q[pos];
      else if (flip_copy == 1) u_seq.seq_ctl_b_q[pos] = !u_seq.seq_ctl_b_q[pos];
      else u_seq.seq_ctl_c_q[pos] = !u_seq.seq_ctl_c_q[pos];
    end else begin
      automatic int pos = cmd_rest_pos(b);
      if (u_seq.seq_cq_data_q[entry][pos] != cmds[k][b])
        fail($sformatf("cmd %0d bit %0d is not at queue bit %0d", k, b, pos));
      u_seq.seq_cq_data_q[entry][pos] = !u_seq.seq_cq_data_q[entry][pos];
    end
  endtask

  function automatic logic [63:0] make_cmd(input int k, input int m, input bit czero,
                                           input int fmt);
    logic [63:0] c = '0;
    c[3:0] = 4'(fmt);
    c[6:4] = 3'(m - 1);
    c[8] = 1'($urandom_range(1));
    c[9] = 1'($urandom_range(1));
    c[10] = 1'($urandom_range(1));
    c[11] = 1'($urandom_range(1));
    c[12] = czero;
    c[13] = 1'($urandom_range(1));
    c[14] = 1'($urandom_range(1));
    c[15] = spec_mx_ok(fmt) ? 1'($urandom_range(1)) : 1'b0;
    c[23:16] = 8'(k * 7 + 3);
    c[39:24] = 16'($urandom);
    return c;
  endfunction

  task automatic clear_phase();
    n_cmds = 0;
    n_trig = 0;
    port_stall_pct = 0;
    cmd_gap_pct = 0;
    cred_delay = 1;
    a_hold = 1'b0;
    check_rate = 1'b0;
    rate_first = -1;
    rate_last = -1;
    rate_rows = 0;
    n_illegal_evt = 0;
    n_state_err = 0;
    want_state = 0;
    n_vote_fix = 0;
    want_vote = 0;
    n_state_fix = 0;
    want_fix = 0;
    fix_due = -10;
    n_hist_idle = 0;
    n_pend_idle = 0;
    hist_pend = 1'b0;
    lat_from = -1;
    lat_worst = 0;
    n_lat = 0;
    hflip_tap = 20;
    hflip_mask = 19'h4;
    flip_cyc = -10;
    n_restart = 0;
    n_log = 0;
    n_beats = 0;
    n_done_cmds = 0;
    n_fifo = 0;
    n_rs_unissued = 0;
    n_rs_wrap = 0;
    n_realloc = 0;
    fifo_rel = -1;
    a_hold_cmd = -1;
    a_hold_until = 0;
    for (int k = 0; k < MAXCMD; k++) begin
      cmd_m[k] = 1;
      cmd_czero[k] = 0;
      cmd_illegal[k] = 0;
      cmd_abad[k] = 0;
      cmd_cbad[k] = 0;
      cmd_parflip[k] = 0;
      skip_a[k] = 0;
      got_a[k] = 0;
      got_b[k] = 0;
      got_c[k] = 0;
      rp_ref[k] = 0;
      slot_poison_ref[k] = 0;
      cred_taken[k] = 0;
      sent_cyc[k] = 0;
      retire_cyc[k] = -1;
      for (int rr = 0; rr < 8; rr++) exp_poison[k][rr] = 0;
    end
  endtask

  task automatic add_cmd(input int m, input bit czero, input int fmt, input logic [63:0] rsvd);
    int k = n_cmds;
    cmds[k] = make_cmd(k, m, czero, fmt) | rsvd;
    cmd_m[k] = m;
    cmd_czero[k] = czero;
    cmd_illegal[k] = spec_illegal_lp(cmds[k]);
    if (cmd_illegal[k]) for (int rr = 0; rr < 8; rr++) exp_poison[k][rr] = 1'b1;
    n_cmds++;
  endtask

  // A command with bt and mx as given, and the decode the bench expects of it
  task automatic add_btmx(input int m, input int fmt, input bit bt, input bit mx,
                          input logic [63:0] rsvd, input bit want_illegal);
    add_cmd(m, 1'b0, fmt, rsvd);
    cmds[n_cmds-1][14] = bt;
    cmds[n_cmds-1][15] = mx;
    cmd_illegal[n_cmds-1] = spec_illegal_lp(cmds[n_cmds-1]);
    for (int rr = 0; rr < 8; rr++) exp_poison[n_cmds-1][rr] = cmd_illegal[n_cmds-1];
    if (cmd_illegal[n_cmds-1] != want_illegal)
      fail($sformatf("bench decode of %016h is %0b", cmds[n_cmds-1], cmd_illegal[n_cmds-1]));
  endtask

  task automatic add_random(input int n);
    for (int i = 0; i < n; i++)
      add_cmd($urandom_range(1, 8), 1'($urandom_range(3) == 0), SPEC_FMTS_LP[$urandom_range(8)],
              64'd0);
  endtask

  task automatic add_trig(input int cmd, input int row, input bit want_rp, input int stage,
                          input int step);
    trig[n_trig] = '{
        cmd: cmd,
        row: row,
        want_rp: want_rp,
        stage: stage,
        step: step,
        drain: 0,
        comp_off: NONE,
        comp_stage: 0,
        comp_step: 0,
        hflip_delay: NONE,
        used: 0
    };
    n_trig++;
  endtask

  task automatic run_phase(input string name, input int exp_restarts, input int exp_logs);
    int start = cyc;
    int fails_before = errors;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    // Ready stays low in the cycle the reset is released
    #1;
    if (cmd_ready) fail("command ready in the first cycle out of reset");
    if (fifo_rel >= 0) fifo_at = cyc + fifo_rel;
    while (n_done_cmds < n_cmds && cyc - start < PHASE_CYCLES) @(posedge clk);
    repeat (TAP_ACC + 4) @(posedge clk);
    if (n_done_cmds != n_cmds)
      fail($sformatf("%s: %0d of %0d commands retired", name, n_done_cmds, n_cmds));
    if (!seq_idle || slots_used != 0) fail($sformatf("%s: not idle at the end", name));
    for (int k = 0; k < n_cmds; k++) begin
      if (!cred_taken[k]) fail($sformatf("%s: cmd %0d never took credits", name, k));
    end
    for (int t = 0; t < n_trig; t++) begin
      if (!trig[t].used) fail($sformatf("%s: trigger %0d never fired", name, t));
    end
    if (n_state_err != want_state)
      fail($sformatf("%s: %0d state errors, expected %0d", name, n_state_err, want_state));
    if (want_vote >= 0 && n_vote_fix != want_vote)
      fail($sformatf("%s: %0d vote fixes, expected %0d", name, n_vote_fix, want_vote));
    if (want_fix >= 0 && n_state_fix != want_fix)
      fail($sformatf("%s: %0d checker repairs, expected %0d", name, n_state_fix, want_fix));
    if (lat_from >= 0) fail($sformatf("%s: replayed row never accepted", name));
    if (exp_restarts >= 0 && n_restart != exp_restarts)
      fail($sformatf("%s: %0d restarts, expected %0d", name, n_restart, exp_restarts));
    if (exp_logs >= 0 && n_log != exp_logs)
      fail($sformatf("%s: %0d log events, expected %0d", name, n_log, exp_logs));
    $display(
        "phase %-12s cycles %6d beats %4d restarts %0d logs %0d illegal %0d state %0d vote %0d fix %0d %s",
        name, cyc - start, n_beats, n_restart, n_log, n_illegal_evt, n_state_err, n_vote_fix,
        n_state_fix, (errors == fails_before) ? "ok" : "FAILED");
    if (n_lat > 0)
      $display(
          "  replay after a history error: worst %0d cycles over %0d, limit %0d",
          lat_worst,
          n_lat,
          REPLAY_LIMIT
      );
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 12345;
    if (!$value$plusargs("root=%s", root_dir)) root_dir = ".";
    void'($urandom(seed));
    reg_enable = 1'b1;
    clear_phase();
    fifo_err_slot = 4'd0;
    fifo_err_row  = 3'd0;

    // Random traffic with stalls, slots wrap many times
    clear_phase();
    add_random(60);
    port_stall_pct = 30;
    cmd_gap_pct = 20;
    cred_delay = 5;
    run_phase("random", 0, 0);

    // Full rate: eight-row instructions back to back
    clear_phase();
    for (int i = 0; i < 40; i++) add_cmd(8, 1'b0, 0, 64'd0);
    check_rate = 1'b1;
    rate_from_cmd = 4;
    rate_to_cmd = 35;
    run_phase("rate", 0, 0);
    if (rate_rows * 100 < (rate_last - rate_first + 1) * 97)
      fail($sformatf("issue rate %0d rows in %0d cycles", rate_rows, rate_last - rate_first + 1));
    $display("  rate %0d rows in %0d cycles", rate_rows, rate_last - rate_first + 1);

    // Credits returned slowly hold issue back
    clear_phase();
    add_random(30);
    cred_delay = 150;
    run_phase("credits", 0, 0);

    // Illegal commands and bad packets
    clear_phase();
    add_random(4);
    add_cmd(3, 1'b0, 11, 64'd0);
    add_cmd(2, 1'b1, 0, 64'h0000_0100_0000_0000);
    add_random(3);
    add_cmd(5, 1'b0, 2, 64'h80);
    add_random(3);

    // LP decode: E2M1, E2M3 and E3M2 run with and without mx and bt, mx runs
    // with E4M3, E5M2 and INT8 and is illegal with BF16, FP16 and INT4, bt
    // runs with any format, and the DP formats, formats 11 to 15 and bit 63
    // are illegal
    foreach (SPEC_FMTS_LP[i]) begin
      automatic int f = SPEC_FMTS_LP[i];
      add_btmx(1 + i % 8, f, 1'b0, 1'b0, 64'd0, 1'b0);
      add_btmx(2 + i % 7, f, 1'b1, 1'b0, 64'd0, 1'b0);
      add_btmx(1 + (i + 3) % 8, f, 1'b0, 1'b1, 64'd0, !spec_mx_ok(f));
      add_btmx(1 + (i + 5) % 8, f, 1'b1, 1'b1, 64'd0, !spec_mx_ok(f));
    end
    for (int f = 8; f < 16; f++) begin
      if (f != 10) add_btmx(2, f, f[0], f[1], 64'd0, 1'b1);
    end
    add_btmx(2, int'(ERM_FMT_E2M1), 1'b1, 1'b1, 64'h0000_0000_0000_0080, 1'b1);
    add_btmx(1, int'(ERM_FMT_E3M2), 1'b0, 1'b1, 64'h0000_0100_0000_0000, 1'b1);
    add_cmd(2, 1'b0, 1, 64'h8000_0000_0000_0000);
    add_cmd(4, 1'b0, 5, 64'h0000_00FF_FF00_2000);
    add_cmd(3, 1'b1, 3, 64'h0000_00FF_FF00_2000);
    add_cmd(2, 1'b0, 5, 64'h0000_00A5_5A00_0000);
    if (cmd_illegal[n_cmds-3] || cmd_illegal[n_cmds-2] || cmd_illegal[n_cmds-1])
      fail("legal LP command taken as illegal by the bench");
    cmd_abad[2]  = 1'b1;
    cmd_czero[7] = 1'b0;
    cmds[7][12]  = 1'b0;
    cmd_cbad[7]  = 1'b1;
    for (int rr = 0; rr < 8; rr++) begin
      exp_poison[2][rr] = 1'b1;
      exp_poison[7][rr] = 1'b1;
    end
    port_stall_pct = 10;
    run_phase("illegal", 0, 0);

    // fmt 11, bit 40, bit 7, mx with BF16, FP16 and INT4 twice each, seven
    // DP or unknown formats, two with reserved bits, and bit 63
    if (n_illegal_evt != 19) fail($sformatf("%0d illegal events, expected 19", n_illegal_evt));

    // Command parity: a stored bit flips while the command waits in the queue
    clear_phase();
    add_random(16);
    a_hold = 1'b1;
    fork
      begin
        wait (rst_n && u_seq.seq_cq_cnt_q == 3'd4);
        @(negedge clk);
        u_seq.seq_cq_par_q[(u_seq.seq_cq_rd_q+2'd2)] = !u_seq.seq_cq_par_q[(u_seq.seq_cq_rd_q+2'd2)];
        cmd_parflip[12] = 1'b1;
        for (int rr = 0; rr < 8; rr++) exp_poison[12][rr] = 1'b1;
        repeat (5) @(posedge clk);
        a_hold = 1'b0;
      end
    join_none
    want_state = 1;
    run_phase("cmdparity", 0, 1);
    if (n_state_err != 1) fail($sformatf("%0d state errors, expected 1", n_state_err));

    // Every bit of every slot record copy flipped once in random traffic with
    // restarts. Each flip is voted out with one vote-fix pulse in the next
    // cycle, and no row changes.
    clear_phase();
    list_flops("dv/unit/seq/slots.f", "erm_seq_slots", "slots");
    add_random(600);
    port_stall_pct = 20;
    cmd_gap_pct = 10;
    cred_delay = 3;
    for (int t = 0; t < 6; t++) begin
      add_trig(10 + t * 50, $urandom_range(0, 7), 1'b0, $urandom_range(0, 7), $urandom_range(0, 5));
      if (trig[t].row >= cmd_m[trig[t].cmd]) trig[t].row = 0;
    end
    want_vote = n_flip_bits;
    flips_on  = 1'b1;
    fork
      flip_all();
    join_none
    run_phase("recflip", -1, 0);
    flips_on = 1'b0;
    if (n_reg_flips != n_flip_bits)
      fail($sformatf("recflip: %0d of %0d record bits flipped", n_reg_flips, n_flip_bits));
    if (n_flip_bits != 3 * ERM_SLOTS * SPEC_REC_BITS)
      fail($sformatf(
           "recflip: %0d record bits, expected %0d with bt and mx",
           n_flip_bits,
           3 * ERM_SLOTS * SPEC_REC_BITS
           ));
    $display("  %0d slot record bits, %0d flips", n_flip_bits, n_reg_flips);

    // Enable low: no command is taken
    clear_phase();
    add_random(20);
    fork
      begin
        repeat (60) @(posedge clk);
        @(negedge clk);
        reg_enable = 1'b0;
        repeat (40) begin
          @(negedge clk);
          if (cmd_ready) fail("command ready while disabled");
        end
        reg_enable = 1'b1;
      end
    join_none
    run_phase("disable", 0, 0);

    // History error while the drain waits for a row not issued yet
    clear_phase();
    for (int i = 0; i < 8; i++) add_cmd(4, 1'b0, 0, 64'd0);
    a_hold_cmd = 4;
    trig[0] = '{
        cmd: 3,
        row: 3,
        want_rp: 0,
        stage: 0,
        step: 0,
        drain: 0,
        comp_off: NONE,
        comp_stage: 0,
        comp_step: 0,
        hflip_delay: 60,
        used: 0
    };
    n_trig = 1;
    fork
      begin
        wait (rst_n);
        a_hold_until = cyc + 400;
      end
    join_none
    want_fix = 1;
    run_phase("histidle", 0, 0);
    if (n_hist_idle != 1) fail("history error not taken as one with nothing in flight");

    // History error in the cycle in which the drain accepts the last issued
    // row, while the next command waits for its A operand. The checker finds
    // nothing in flight only when it tests again in the cycle of the pending
    // restart.
    clear_phase();
    for (int i = 0; i < 8; i++) add_cmd(4, 1'b0, 0, 64'd0);
    a_hold_cmd = 4;
    trig[0] = '{
        cmd: 3,
        row: 3,
        want_rp: 0,
        stage: 0,
        step: 0,
        drain: 0,
        comp_off: NONE,
        comp_stage: 0,
        comp_step: 0,
        hflip_delay: TAP_ACC,
        used: 0
    };
    n_trig = 1;
    fork
      begin
        wait (rst_n);
        a_hold_until = cyc + 400;
      end
    join_none
    want_fix = 1;
    run_phase("pendidle", 0, 0);
    if (n_hist_idle != 1 || n_pend_idle != 1)
      fail($sformatf(
           "pendidle: %0d idle history errors, %0d of them at the pending restart",
           n_hist_idle,
           n_pend_idle
           ));

    // Single restart, younger instructions issue again
    clear_phase();
    for (int i = 0; i < 12; i++) add_cmd(8, 1'b0, 0, 64'd0);
    add_trig(4, 3, 1'b0, 2, 1);
    // A younger row fails in the cycle after the restart and must be ignored
    trig[0].comp_off   = 5;
    trig[0].comp_stage = 1;
    trig[0].comp_step  = 1;
    run_phase("restart", 1, 0);

    // A failure in a replayed instruction poisons the row
    clear_phase();
    for (int i = 0; i < 12; i++) add_cmd(6, 1'b0, 1, 64'd0);
    add_trig(3, 1, 1'b0, 4, 2);
    add_trig(3, 4, 1'b1, 6, 3);
    exp_poison[3][4] = 1'b1;
    run_phase("replayfail", 1, 1);

    // Two restartable rows fail together, the older one restarts
    clear_phase();
    for (int i = 0; i < 12; i++) add_cmd(8, 1'b0, 0, 64'd0);
    add_trig(5, 6, 1'b0, 1, 0);
    trig[0].comp_off   = -9;
    trig[0].comp_stage = 3;
    trig[0].comp_step  = 1;
    run_phase("oldest", 1, 0);

    // Replayed row fails at stage 7 while a new row fails at stage 0
    clear_phase();
    for (int i = 0; i < 14; i++) add_cmd(8, 1'b0, 0, 64'd0);
    add_trig(2, 0, 1'b0, 0, 0);
    add_trig(2, 5, 1'b1, 7, 0);
    trig[1].comp_off   = 28;
    trig[1].comp_stage = 0;
    trig[1].comp_step  = 0;
    exp_poison[2][5]   = 1'b1;
    run_phase("pair", 2, 1);

    // Two replayed rows fail together, both are poisoned
    clear_phase();
    for (int i = 0; i < 10; i++) add_cmd(8, 1'b1, 3, 64'd0);
    add_trig(1, 2, 1'b0, 3, 3);
    add_trig(1, 7, 1'b1, 2, 0);
    trig[1].comp_off   = -4;
    trig[1].comp_stage = 3;
    trig[1].comp_step  = 0;
    exp_poison[1][7]   = 1'b1;
    exp_poison[1][3]   = 1'b1;
    run_phase("allpoison", 1, 1);

    // Back-to-back restarts, the second at an older row
    clear_phase();
    for (int i = 0; i < 12; i++) add_cmd(8, 1'b0, 4, 64'd0);
    add_trig(5, 5, 1'b0, 0, 0);
    trig[0].comp_off   = -11;
    trig[0].comp_stage = 3;
    trig[0].comp_step  = 0;
    run_phase("backtoback", 2, 0);

    // bt and mx of the block-scaled formats through a restart. The replayed
    // rows take mx from the slot record again.
    begin
      automatic int mx_replay_before = n_sb_mx_replay_rows;
      automatic int mx_formats[6] = '{2, 3, 4, 6, 7, 10};
      clear_phase();
      for (int i = 0; i < 12; i++) add_btmx(8, mx_formats[i%6], i % 2 == 1, i % 3 != 2, 64'd0, 1'b0);
      add_trig(4, 3, 1'b0, 2, 1);
      add_trig(6, 1, 1'b0, 5, 0);
      run_phase("btmx", 2, 0);
      if (n_sb_mx_replay_rows == mx_replay_before) fail("btmx: no replayed row with mx");
    end

    // Row lost before the drain
    clear_phase();
    for (int i = 0; i < 10; i++) add_cmd(4, 1'b0, 0, 64'd0);
    trig[0] = '{
        cmd: 3,
        row: 2,
        want_rp: 0,
        stage: 0,
        step: 0,
        drain: 1,
        comp_off: NONE,
        comp_stage: 0,
        comp_step: 0,
        hflip_delay: NONE,
        used: 0
    };
    n_trig = 1;
    fifo_rel = 100;
    fifo_cmd = 1;
    fifo_row = 2;
    run_phase("lost", 1, 1);
    if (n_fifo != 1) fail("FIFO error not seen");

    // History parity error restarts at the drain's expected row
    clear_phase();
    for (int i = 0; i < 12; i++) add_cmd(8, 1'b0, 0, 64'd0);
    trig[0] = '{
        cmd: 6,
        row: 0,
        want_rp: 0,
        stage: 0,
        step: 0,
        drain: 0,
        comp_off: NONE,
        comp_stage: 0,
        comp_step: 0,
        hflip_delay: 2,
        used: 0
    };
    n_trig = 1;
    run_phase("histpar", 1, 0);

    // History parity error in an instruction that was already replayed
    clear_phase();
    for (int i = 0; i < 12; i++) add_cmd(8, 1'b0, 0, 64'd0);
    add_trig(4, 1, 1'b0, 1, 1);
    trig[1] = '{
        cmd: 4,
        row: 6,
        want_rp: 1,
        stage: 0,
        step: 0,
        drain: 0,
        comp_off: NONE,
        comp_stage: 0,
        comp_step: 0,
        hflip_delay: 33,
        used: 0
    };
    n_trig = 2;
    run_phase("histpoison", 2, 1);

    // Every control state bit flipped twice in one of its three copies, in
    // random traffic with restarts. Each flip is voted out and gives one
    // vote-fix pulse in the next cycle, with no state error and no log.
    clear_phase();
    add_random(160);
    port_stall_pct = 20;
    cmd_gap_pct = 10;
    cred_delay = 3;
    for (int t = 0; t < 5; t++) begin
      add_trig(8 + t * 30, $urandom_range(0, 7), 1'b0, $urandom_range(0, 7), $urandom_range(0, 5));
      if (trig[t].row >= cmd_m[trig[t].cmd]) trig[t].row = 0;
    end
    ctl_w = $bits(u_seq.seq_ctl_a_q);
    want_vote = 2 * ctl_w;
    fork
      begin
        wait (rst_n);
        while (n_ctl_flips < 2 * ctl_w) begin
          repeat ($urandom_range(2, 4)) @(posedge clk);
          @(negedge clk);
          flip_bit  = n_ctl_flips % ctl_w;
          flip_copy = $urandom_range(2);
          if (flip_copy == 0) u_seq.seq_ctl_a_q[flip_bit] = !u_seq.seq_ctl_a_q[flip_bit];
          else if (flip_copy == 1) u_seq.seq_ctl_b_q[flip_bit] = !u_seq.seq_ctl_b_q[flip_bit];
          else u_seq.seq_ctl_c_q[flip_bit] = !u_seq.seq_ctl_c_q[flip_bit];
          n_ctl_flips++;
          flip_cyc = cyc;
        end
      end
    join_none
    run_phase("ctlflip", -1, 0);
    if (n_ctl_flips != 2 * ctl_w) fail($sformatf("%0d control flips placed", n_ctl_flips));
    $display("  %0d control state bits, %0d flips", ctl_w, n_ctl_flips);

    // Every bit of the checker's voted state flipped once in random traffic
    // with restarts and poisoned rows. Each flip gives one repair pulse in the
    // next cycle, and no restart, log or row changes.
    clear_phase();
    list_flops("dv/unit/seq/chk.f", "erm_chk", "chk");
    add_random(120);
    port_stall_pct = 20;
    cmd_gap_pct = 10;
    cred_delay = 3;
    for (int t = 0; t < 5; t++) begin
      add_trig(6 + t * 22, $urandom_range(0, 7), 1'b0, $urandom_range(0, 7), $urandom_range(0, 5));
      if (trig[t].row >= cmd_m[trig[t].cmd]) trig[t].row = 0;
    end
    add_trig(trig[1].cmd, trig[1].row, 1'b1, 5, 1);
    exp_poison[trig[1].cmd][trig[1].row] = 1'b1;
    want_fix = n_flip_bits;
    flips_on = 1'b1;
    fork
      flip_all();
    join_none
    run_phase("chkflip", -1, -1);
    flips_on = 1'b0;
    if (n_reg_flips != n_flip_bits)
      fail($sformatf("chkflip: %0d of %0d checker bits flipped", n_reg_flips, n_flip_bits));
    $display("  %0d checker state bits, %0d flips", n_flip_bits, n_reg_flips);

    // History flips at random taps and bits in traffic with gaps. A flip with
    // a row in flight restarts at the drain's expected row, whose beat must
    // leave within the replay limit of the flip. A flip while the drain waits
    // for the next row to issue only clears the history.
    clear_phase();
    add_random(150);
    port_stall_pct = 30;
    cmd_gap_pct = 97;
    cred_delay = 2;
    flips_on = 1'b1;
    n_sweep_flips = 0;
    fork
      begin
        wait (rst_n);
        while (flips_on) begin
          repeat ($urandom_range(45, 110)) @(posedge clk);
          #1;

          // Every second flip waits for a gap in which the drain expects the
          // row the sequencer issues next
          if (n_sweep_flips % 2 == 1) begin
            for (int w = 0; w < 100 && !(ptr_cmd == exp_cmd && ptr_row == exp_r && !iss_valid); w++)
            @(posedge clk);
            #1;
          end
          if (!flips_on) break;
          n_sweep_flips++;
          hflip_tap  = $urandom_range(1, TAP_ACC);
          hflip_mask = 19'(1) << $urandom_range(18);
          hflip_at   = cyc;
        end
      end
    join_none
    want_fix = -1;
    run_phase("histsweep", -1, -1);
    flips_on = 1'b0;
    $display("  %0d history flips with nothing in flight, %0d replays measured", n_hist_idle,
             n_lat);
    $display("  %0d idle history flips found at the pending restart", n_pend_idle);
    if (n_hist_idle < 5)
      fail($sformatf("histsweep: only %0d history flips with nothing in flight", n_hist_idle));
    if (n_state_fix != n_hist_idle)
      fail($sformatf("histsweep: %0d repairs for %0d idle history flips", n_state_fix, n_hist_idle
           ));
    if (n_lat < 10) fail($sformatf("histsweep: only %0d replays measured", n_lat));

    // Random traffic with random single faults
    clear_phase();
    add_random(80);
    port_stall_pct = 15;
    cmd_gap_pct = 10;
    for (int t = 0; t < 6; t++) begin
      add_trig(5 + t * 12, $urandom_range(0, 7), 1'b0, $urandom_range(0, 7), $urandom_range(0, 5));
      if (trig[t].row >= cmd_m[trig[t].cmd]) trig[t].row = 0;
    end
    run_phase("randfault", -1, 0);

    // Every bit of a queued command flipped once, each in another command
    // while it waits behind the queue head. A key flip is voted out with one
    // vote-fix pulse and the command runs exact. Any other bit, or the
    // parity, poisons every row of the command and logs one state error.
    clear_phase();
    add_random(180);
    port_stall_pct = 30;
    cred_delay = 40;
    ctl_w = $bits(u_seq.seq_ctl_a_q);
    n_cq_flips = 0;
    n_cq_key_flips = 0;
    for (int b = 0; b < ERM_CMD_W; b++) if (cmd_key_bit(b)) n_cq_key_flips++;
    want_vote  = n_cq_key_flips;
    want_state = ERM_CMD_W + 1 - n_cq_key_flips;
    flips_on   = 1'b1;
    fork
      begin
        wait (rst_n);
        for (int b = 0; b <= ERM_CMD_W && flips_on; b++) begin
          automatic int entry;
          do
          @(negedge clk);
          while (flips_on && !(u_seq.seq_cq_cnt_q >= 3'd2 && cmd_sent < n_cmds - 2));
          if (!flips_on) break;
          entry = (int'(u_seq.seq_cq_rd_q) + 1) % ERM_CMDQ_DEPTH;
          cq_flip_cmd = cmd_sent - int'(u_seq.seq_cq_cnt_q) + 1;
          flip_cq_bit(entry, cq_flip_cmd, b);
          if (b == ERM_CMD_W || !cmd_key_bit(b)) begin
            // The sideband carries the modes as stored, so the reference
            // takes the flipped word
            if (b < ERM_CMD_W) cmds[cq_flip_cmd][b] = !cmds[cq_flip_cmd][b];
            cmd_parflip[cq_flip_cmd] = 1'b1;
            for (int rr = 0; rr < 8; rr++) exp_poison[cq_flip_cmd][rr] = 1'b1;
          end
          n_cq_flips++;
          flip_cyc = cyc;
          wait (n_alloc > cq_flip_cmd);
        end
      end
    join_none
    run_phase("cmdflip", 0, ERM_CMD_W + 1 - n_cq_key_flips);
    flips_on = 1'b0;
    if (n_cq_flips != ERM_CMD_W + 1)
      fail($sformatf("cmdflip: %0d of %0d queue bits flipped", n_cq_flips, ERM_CMD_W + 1));
    $display("  %0d queue bits flipped, %0d of them voted key bits", n_cq_flips, n_cq_key_flips);

    // Ten one-row instructions issue with their operands in place, so every
    // slot is issued and the pointer wraps onto row 0 of the oldest slot. That
    // row then fails at the last step of stage 7, and the restart names the
    // very row the pointer is on.
    clear_phase();
    for (int i = 0; i < 24; i++) add_cmd(1, 1'b0, 0, 64'd0);
    add_trig(0, 0, 1'b0, STAGES - 1, STEPS - 1);
    a_hold = 1'b1;
    fork
      begin
        wait (rst_n);
        wait (got_b[ERM_SLOTS-1] && got_c[ERM_SLOTS-1]);
        @(negedge clk);
        a_hold = 1'b0;
      end
    join_none
    run_phase("wraprestart", 1, 0);
    if (n_rs_wrap != 1)
      fail($sformatf("wraprestart: %0d restarts onto the wrapped pointer, expected 1", n_rs_wrap));

    // Commands back to back keep all ten slots in use with the queue full, so
    // every retire frees the only slot, which the next command takes at once
    clear_phase();
    for (int i = 0; i < 40; i++) add_cmd(1, 1'b0, 0, 64'd0);
    run_phase("realloc", 0, 0);
    $display("  %0d allocations into a slot freed by a retire", n_realloc);
    if (n_realloc < 20) fail($sformatf("realloc: only %0d allocations at a retire", n_realloc));

    // DP build: bit 13 and each of bits 24 to 39 make a command illegal, as do
    // the LP formats, while the DP formats with every mode bit run
    begin
      automatic int n_dp_illegal = 0;
      automatic int m = 1;
      clear_phase();
      dp_add(8, 2, 64'h1F00);
      dp_add(9, 3, 64'd0);
      dp_add(8, 1, 64'h1 << 13);
      for (int b = 24; b < 40; b++) begin
        dp_add((b % 2 == 0) ? 8 : 9, m, 64'h1 << b);
        m = (m % 4) + 1;
        if (b % 6 == 0) dp_add(9, 2, 64'h0F00);
      end
      dp_add(ERM_FMT_INT4, 1, 64'd0);
      dp_add(ERM_FMT_INT8, 2, 64'd0);
      dp_add(ERM_FMT_BF16, 1, 64'd0);
      dp_add(8, 1, 64'h80);
      dp_add(9, 4, 64'h1F00);

      // bt runs, while mx and the LP-only formats are illegal
      dp_add(8, 2, 64'h1 << 14);
      dp_add(9, 3, (64'h1 << 14) | 64'h1F00);
      dp_add(8, 1, 64'h1 << 15);
      dp_add(9, 2, 64'hC000);
      dp_add(int'(ERM_FMT_E2M1), 1, 64'd0);
      dp_add(int'(ERM_FMT_E2M3), 2, 64'h1 << 14);
      dp_add(int'(ERM_FMT_E3M2), 1, 64'h1 << 15);
      dp_add(int'(ERM_FMT_E4M3), 1, 64'h1 << 15);
      dp_add(9, 1, 64'h1 << 14);
      if (dp_cmd_illegal[dp_n_cmds-9] || dp_cmd_illegal[dp_n_cmds-8] || dp_cmd_illegal[dp_n_cmds-1])
        fail("legal DP command with bt taken as illegal by the bench");
      for (int k = dp_n_cmds - 7; k < dp_n_cmds - 1; k++)
        if (!dp_cmd_illegal[k]) fail("illegal DP command taken as legal by the bench");
      for (int k = 0; k < dp_n_cmds; k++) if (dp_cmd_illegal[k]) n_dp_illegal++;
      for (int k = 0; k < dp_n_cmds; k += 10) begin
        run_dp_batch(k, (dp_n_cmds - k < 10) ? dp_n_cmds - k : 10);
      end
      if (dp_n_illegal_evt != n_dp_illegal)
        fail($sformatf("DP: %0d illegal events, expected %0d", dp_n_illegal_evt, n_dp_illegal));
      $display("phase %-12s commands %0d illegal %0d rows %0d poisoned %0d bt cycles %0d %s",
               "dpdecode", dp_n_cmds, dp_n_illegal_evt, dp_n_rows, dp_n_poison_rows,
               dp_n_bt_packets, (dp_n_illegal_evt == n_dp_illegal) ? "ok" : "FAILED");
      if (dp_n_bt_packets == 0) fail("DP: no B pointer with bt");
    end

    // sr, seed and mx seen in the sideband and bt at the B pointer over the
    // whole run
    $display("  sideband rows with sr %0d, INT4 %0d, sr and seed on a replayed instruction %0d",
             n_sb_sr_rows, n_sb_int4_rows, n_sb_replay_rows);
    $display("  sideband rows with mx %0d, mx on a replayed instruction %0d", n_sb_mx_rows,
             n_sb_mx_replay_rows);
    $display("  B packets with bt %0d, without %0d", n_bt_packets, n_bs_packets);
    if (n_sb_sr_rows == 0 || n_sb_int4_rows == 0 || n_sb_replay_rows == 0)
      fail("sr, INT4 or a replayed sr row never reached the sideband");
    if (n_sb_mx_rows == 0 || n_sb_mx_replay_rows == 0)
      fail("mx or a replayed mx row never reached the sideband");
    if (n_bt_packets == 0 || n_bs_packets == 0) fail("B packets with and without bt not both seen");

    $display("%0d errors", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
