// Review tests of the top level, included into erm_tb_top and chosen by +review

// Build geometry, read from the port widths so that either build can use it
localparam bit REVIEW_DP = $bits(s_a_tdata) == ERM_A_W_DP;
localparam int REVIEW_M_LAT = REVIEW_DP ? ERM_M_LAT_DP : ERM_M_LAT_LP;
localparam int REVIEW_STEPS = REVIEW_M_LAT + ERM_L;
localparam int REVIEW_STEP_P3 = REVIEW_STEPS - 1;
localparam int REVIEW_REPLAY_LIMIT = 48;
localparam int REVIEW_LOG_DEPTH = 64;
localparam int REVIEW_TOGGLES = 60;
localparam int REVIEW_DRAIN_LIMIT = 3000;
localparam int REVIEW_FIFO_DEPTH = 4;
// A result FIFO word holds only the build's lanes (DP 256 bits), low bits first
localparam int REVIEW_FIFO_DATA_W = LANES * LANE_W;

typedef enum int {
  RV_CTLPAR,
  RV_CTLMODE,
  RV_CTLVALID,
  RV_PRE_SLOT,
  RV_PRE_BANK,
  RV_PRE_LOST,
  RV_PRE_SPURIOUS,
  RV_TAG,
  RV_TAGPAR,
  RV_SIDEBAND
} review_target_t;

// Flip requests served by the per-stage blocks below
event                            review_ev;
review_target_t                  review_target;
int                              review_stage;
int                              review_pos;
int                              review_bit;
int                              review_bank;
int                              review_served;

// Edges of interest, as cycle numbers sampled at the rising edge
longint                          review_handshake_edge;
longint                          review_cmd_edges      [               $];
int                              review_restarts;
logic           [ERM_SLOT_W-1:0] review_restart_slot;
logic           [ ERM_ROW_W-1:0] review_restart_row;
longint                          review_last_record;
logic                            review_poison_log     [REVIEW_LOG_DEPTH];

initial begin
  review_handshake_edge = -1;
  review_restarts = 0;
  review_served = 0;
  foreach (review_poison_log[i]) review_poison_log[i] = 1'b0;
end

always @(posedge clk) begin
  if (rst_n && m_r_tvalid && m_r_tready) review_handshake_edge = cycle;
  if (rst_n && s_cmd_valid && s_cmd_ready) review_cmd_edges.push_back(cycle);
  if (rst_n && u_dpas.u_ctl.chk_restart_valid) begin
    review_restarts++;
    review_restart_slot = u_dpas.u_ctl.chk_restart_slot;
    review_restart_row  = u_dpas.u_ctl.chk_restart_row;
  end
end

// Poison of each issued copy, indexed like the injector's issue log
always @(negedge clk) begin
  int index;
  index = int'(u_fault.tick % longint'(REVIEW_LOG_DEPTH));
  review_poison_log[index] = rst_n && u_dpas.u_ctl.seq_iss_valid && u_dpas.u_ctl.seq_iss_poison;
  if (u_dpas.stg_rec_det != '0 || u_dpas.u_ctl.drn_rec_det) review_last_record = u_fault.tick - 1;
end

for (genvar stage_g = 0; stage_g < STAGES; stage_g++) begin : g_review_stage
  always @(review_ev) begin
    if (review_stage == stage_g) begin
      case (review_target)
        RV_CTLPAR:
        u_dpas.g_stage[stage_g].u_stage.stg_ctlpar_q[review_pos] =
              ~u_dpas.g_stage[stage_g].u_stage.stg_ctlpar_q[review_pos];
        RV_CTLMODE, RV_CTLVALID:
        u_dpas.g_stage[stage_g].u_stage.stg_ctl_q[review_pos][review_bit] =
              ~u_dpas.g_stage[stage_g].u_stage.stg_ctl_q[review_pos][review_bit];
        RV_PRE_SLOT, RV_PRE_BANK, RV_PRE_LOST, RV_PRE_SPURIOUS, RV_SIDEBAND:
        u_dpas.g_stage[stage_g].u_stage.stg_sb_skew_q[review_pos][review_bit] =
              ~u_dpas.g_stage[stage_g].u_stage.stg_sb_skew_q[review_pos][review_bit];
        RV_TAG: begin
          if (review_bank == 0)
            u_dpas.g_stage[stage_g].u_bhold.bh_bank0_tag_q[review_bit] =
                  ~u_dpas.g_stage[stage_g].u_bhold.bh_bank0_tag_q[review_bit];
          else
            u_dpas.g_stage[stage_g].u_bhold.bh_bank1_tag_q[review_bit] =
                  ~u_dpas.g_stage[stage_g].u_bhold.bh_bank1_tag_q[review_bit];
        end
        RV_TAGPAR: begin
          if (review_bank == 0)
            u_dpas.g_stage[stage_g].u_bhold.bh_bank0_tagpar_q =
                  ~u_dpas.g_stage[stage_g].u_bhold.bh_bank0_tagpar_q;
          else
            u_dpas.g_stage[stage_g].u_bhold.bh_bank1_tagpar_q =
                  ~u_dpas.g_stage[stage_g].u_bhold.bh_bank1_tagpar_q;
        end
      endcase
      review_served++;
    end
  end
end

// Bound checkers assert the fault-free transfer of every register, so their
// assertions stay off from a flip until u_fault.checkers_on. Their covers
// stay on.
task automatic review_flip(review_target_t target, int stage, int pos, int bit_index, int bank);
  $assertcontrol(4, 255, 5);
  review_target = target;
  review_stage = stage;
  review_pos = pos;
  review_bit = bit_index;
  review_bank = bank;
  review_served = 0;
  ->review_ev;
  #1;
  if (review_served != 1)
    fail($sformatf("flip of target %0d at stage %0d not served", target, stage));
endtask

function automatic string review_target_name(review_target_t target);
  case (target)
    RV_CTLPAR: return "step control parity";
    RV_CTLMODE: return "step control mode";
    RV_CTLVALID: return "step control valid";
    RV_PRE_SLOT: return "preload slot";
    RV_PRE_BANK: return "preload bank";
    RV_PRE_LOST: return "preload mark lost";
    RV_PRE_SPURIOUS: return "preload mark added";
    RV_TAG: return "bank slot tag";
    RV_TAGPAR: return "bank tag parity";
    default: return "sideband";
  endcase
endfunction

function automatic logic [ERM_TAG_W-1:0] review_slot_tag(int slot);
  return u_dpas.u_ctl.seq_slot_tags[ERM_TAG_W*slot+:ERM_TAG_W];
endfunction

// Expected beat of a row still to leave, -1 when none
function automatic int review_beat(logic [7:0] tag, int row);
  for (int index = u_scoreboard.next; index < u_scoreboard.expected.size(); index++) begin
    if (u_scoreboard.expected[index].user[ERM_RU_TAG_LSB+:ERM_TAG_W] == tag &&
          int'(u_scoreboard.expected[index].user[ERM_RU_ROW_LSB+:ERM_ROW_W]) == row)
      return index;
  end
  return -1;
endfunction

function automatic logic [ERM_FLAG_W-1:0] review_flags(tb_result_t beat);
  return beat.user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W];
endfunction

// One result beat goes, its handshake two rising edges after the call
task automatic review_step_beat();
  @(negedge clk);
  u_sink.hold = 1'b0;
  @(posedge clk);
  @(negedge clk);
  u_sink.hold = 1'b1;
  @(posedge clk);
  #1;
endtask

task automatic review_clear_log();
  u_apb.write(ERM_REG_ERRLOG0, 32'h1);
  u_apb.write(ERM_REG_INT_STATUS, 32'h7);
endtask

// Fault-free registers once the traffic has left
task automatic review_end_registers(int retired, int corrected, int uncorrected,
                                    logic [ERM_PE_W-1:0] proto);
  logic [ERM_FLAG_W-1:0] flags;
  logic [          31:0] value;
  flags = '0;
  foreach (u_scoreboard.expected[i])
    if (u_scoreboard.expected[i].last) flags |= review_flags(u_scoreboard.expected[i]);
  expect_reg(ERM_REG_STATUS, 32'h1, "idle after traffic");
  expect_reg(ERM_REG_CNT_RETIRED, unsigned'(retired), "retired count");
  expect_reg(ERM_REG_FLAGS, {28'd0, flags}, "sticky flags");
  expect_reg(ERM_REG_PROTO_STATUS, {22'd0, proto}, "protocol errors");
  expect_reg(ERM_REG_CNT_CORR, unsigned'(corrected), "corrected count");
  expect_reg(ERM_REG_CNT_UNCORR, unsigned'(uncorrected), "uncorrected count");
  u_apb.read(ERM_REG_ERRLOG0, value);
  if (uncorrected == 0 && value[0] !== 1'b0) fail($sformatf("error log valid: %h", value));
endtask

// CTRL.enable cleared and set again in traffic
task automatic review_enable();
  int            count;
  int            toggles;
  int            same_cycle;
  int            accepted;
  int            last_beat;
  int            operand_limit[3];
  longint        commit;
  logic   [31:0] value;

  count = vectors.instr.size();
  queue_instrs(0, count);
  expect_instrs(0, count);
  hold_all(1'b0);

  toggles = 0;
  same_cycle = 0;
  while (!u_feed_cmd.done() && toggles < REVIEW_TOGGLES) begin
    repeat (5 + u_fault.pick(0, 60)) @(posedge clk);
    if (u_feed_cmd.done()) break;

    u_apb.write(ERM_REG_CTRL, 32'h0);
    commit = cycle;
    #1;
    toggles++;
    if (review_cmd_edges.size() != 0 && review_cmd_edges[$] == commit) same_cycle++;
    accepted = 0;
    foreach (review_cmd_edges[i]) if (review_cmd_edges[i] <= commit) accepted++;

    // Every accepted instruction completes, nothing else enters
    last_beat = (accepted == 0) ? 0 :
          vectors.instr[accepted-1].r_first + vectors.instr[accepted-1].r_count;
    for (int waited = 0; u_scoreboard.next < last_beat; waited++) begin
      if (waited > REVIEW_DRAIN_LIMIT) begin
        fail($sformatf(
             "accepted instructions not complete %0d cycles after CTRL.enable cleared",
             REVIEW_DRAIN_LIMIT
             ));
        break;
      end
      @(posedge clk);
    end
    repeat (32) @(posedge clk);
    if (review_cmd_edges.size() != accepted)
      fail($sformatf(
           "%0d commands accepted after CTRL.enable was cleared in cycle %0d",
           review_cmd_edges.size() - accepted,
           commit
           ));
    operand_limit = '{0, 0, 0};
    for (int i = 0; i < accepted; i++) begin
      operand_limit[0] += vectors.instr[i].a_count;
      operand_limit[1] += vectors.instr[i].b_count;
      operand_limit[2] += vectors.instr[i].c_count;
    end
    if (u_feed_a.sent > operand_limit[0] || u_feed_b.sent > operand_limit[1] ||
          u_feed_c.sent > operand_limit[2])
      fail($sformatf(
           "operand beats taken for commands never accepted: A %0d/%0d B %0d/%0d C %0d/%0d",
           u_feed_a.sent,
           operand_limit[0],
           u_feed_b.sent,
           operand_limit[1],
           u_feed_c.sent,
           operand_limit[2]
           ));
    if (u_scoreboard.next != last_beat)
      fail($sformatf(
           "%0d result beats beyond the accepted instructions", u_scoreboard.next - last_beat));
    expect_reg(ERM_REG_STATUS, 32'h1, "idle with CTRL.enable clear");
    expect_reg(ERM_REG_CNT_RETIRED, unsigned'(accepted), "retired with CTRL.enable clear");
    expect_reg(ERM_REG_CTRL, 32'h0, "CTRL.enable clear");
    u_apb.write(ERM_REG_CTRL, 32'h1);
    if (same_cycle >= 3 && toggles >= 20) break;
  end

  wait_traffic();
  $display("cover: enable cleared %0d times, %0d with a command taken in the same cycle", toggles,
           same_cycle);
  if (toggles == 0) fail("CTRL.enable never cleared in traffic");
  if (same_cycle == 0) fail("no command taken in the cycle CTRL.enable was cleared");
  u_apb.read(ERM_REG_CTRL, value);
  if (value !== 32'h1) fail($sformatf("CTRL %h at the end", value));
  check_end_registers(count, flags_of(0, count), '0);
endtask

// Edge at which a register changes after a single result beat
task automatic review_update_delay(input string what, input bit retire, output int delay);
  logic [31:0] previous;
  longint handshake;
  delay = -1;
  previous = retire ? u_dpas.u_ctl.u_apb_regs.reg_cnt_retired_q : u_dpas.u_ctl.u_apb_regs.reg_cnt_uncorr_q;
  review_step_beat();
  handshake = review_handshake_edge;
  for (int waited = 0; waited < 16; waited++) begin
    if ((retire ? u_dpas.u_ctl.u_apb_regs.reg_cnt_retired_q : u_dpas.u_ctl.u_apb_regs.reg_cnt_uncorr_q) !==
          previous) begin
      delay = int'(cycle - handshake);
      $display("%s updates %0d edges after the handshake", what, delay);
      return;
    end
    @(posedge clk);
    #1;
  end
  fail($sformatf("%s did not change after the handshake", what));
endtask

// Stops the sink with a TLAST beat presented
task automatic review_park_tlast();
  u_sink.hold = 1'b1;
  repeat (2) @(posedge clk);
  for (int beats = 0; beats < 200; beats++) begin
    @(negedge clk);
    if (m_r_tvalid && m_r_tlast) return;
    if (m_r_tvalid) review_step_beat();
  end
  fail("no TLAST beat reached the result port");
endtask

// A register write that ends `offset` edges after the counter update
task automatic review_aligned_write(logic [11:0] addr, logic [31:0] data, int delay, int offset,
                                    output longint commit, output longint handshake);
  int lead;
  lead = delay + offset - 1;
  @(posedge clk);
  fork
    begin
      repeat ((lead > 0) ? lead : 0) @(posedge clk);
      u_apb.write(addr, data);
      commit = cycle;
    end
    begin
      repeat ((lead < 0) ? -lead : 0) @(posedge clk);
      review_step_beat();
      handshake = review_handshake_edge;
    end
  join
endtask

// Result FIFO entry holding the expected beat, -1 when it is not there
function automatic int review_fifo_entry(int beat_index);
  for (int address = 0; address < ERM_FIFO_ROWS; address++)
  if (u_dpas.u_ctl.u_drain.u_fifo_ram.ram_mem[address][REVIEW_FIFO_DATA_W-1:0] ===
          u_scoreboard.expected[beat_index].data[REVIEW_FIFO_DATA_W-1:0])
    return address;
  return -1;
endfunction

// Beat waiting in the FIFO whose poisoning leaves the vector flags known
function automatic int review_fifo_target(int depth);
  int index;
  int row;
  index = u_scoreboard.next + depth;
  if (index >= u_scoreboard.expected.size()) return -1;
  row = int'(u_scoreboard.expected[index].user[ERM_RU_ROW_LSB+:ERM_ROW_W]);
  if (u_scoreboard.expected[index].user[ERM_RU_POISON_BIT]) return -1;
  if (row == 0) return (review_flags(u_scoreboard.expected[index]) == 0) ? index : -1;
  if (review_flags(u_scoreboard.expected[index]) != review_flags(u_scoreboard.expected[index-1]))
    return -1;
  return index;
endfunction

task automatic review_poison_beat(int index);
  logic [ERM_FLAG_W-1:0] flags;
  flags = review_flags(u_scoreboard.expected[index]);
  u_scoreboard.expected[index].data = '0;
  u_scoreboard.expected[index].user[ERM_RU_POISON_BIT] = 1'b1;
  u_scoreboard.expected[index].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W] = flags;
endtask

// Waits, a beat at a time, for a FIFO entry at the depth that can be
// poisoned, and flips one of its data bits
task automatic review_fifo_flip(int depth, output int index);
  int address;
  int bit_index;
  index   = -1;
  address = -1;
  for (int tries = 0; tries < 64 && index < 0; tries++) begin
    index = review_fifo_target(depth);
    if (index >= 0) address = review_fifo_entry(index);
    if (address < 0) index = -1;
    if (index < 0) review_step_beat();
  end
  if (index < 0) begin
    fail($sformatf("no result FIFO entry to flip %0d beats behind the port", depth));
    return;
  end
  bit_index = u_fault.pick(0, REVIEW_FIFO_DATA_W - 1);
  $assertcontrol(4, 255, 5);
  u_dpas.u_ctl.u_drain.u_fifo_ram.ram_mem[address][bit_index] ^= 1'b1;
  review_poison_beat(index);
endtask

// One beat, then the edges at which the error log and CNT_UNCORR change
task automatic review_step_watch(output longint handshake, output longint log_edge,
                                 output longint count_edge);
  logic [ 1:0] log_before;
  logic [31:0] count_before;
  log_before = {u_dpas.u_ctl.u_apb_regs.reg_log_overflow_q, u_dpas.u_ctl.u_apb_regs.reg_log_valid_q};
  count_before = u_dpas.u_ctl.u_apb_regs.reg_cnt_uncorr_q;
  log_edge = -1;
  count_edge = -1;
  review_step_beat();
  handshake = review_handshake_edge;
  for (int waited = 0; waited < 8; waited++) begin
    if (log_edge < 0 && {u_dpas.u_ctl.u_apb_regs.reg_log_overflow_q,
                           u_dpas.u_ctl.u_apb_regs.reg_log_valid_q} !== log_before)
      log_edge = cycle;
    if (count_edge < 0 && u_dpas.u_ctl.u_apb_regs.reg_cnt_uncorr_q !== count_before) count_edge = cycle;
    @(posedge clk);
    #1;
  end
endtask

// Register corner cases: reset in an APB transfer, saturation, same-cycle
// outcomes of a hardware update and a write
task automatic review_regs();
  int            count;
  int            delay;
  int            target;
  int            corrected;
  longint        commit;
  longint        handshake;
  logic   [31:0] value;
  logic   [31:0] log_before;
  logic   [31:0] expected_log;
  int            offsets      [3];
  int            steps;
  int            log_delay;
  int            count_delay;
  longint        log_edge;
  longint        count_edge;

  // A write cut by reset in its access phase has no effect
  u_apb.write(ERM_REG_INT_ENABLE, 32'h2);
  @(negedge clk);
  u_apb.psel = 1'b1;
  u_apb.penable = 1'b0;
  u_apb.pwrite = 1'b1;
  u_apb.paddr = ERM_REG_INT_ENABLE;
  u_apb.pwdata = 32'h5;
  u_apb.pstrb = 4'hF;
  @(negedge clk);
  u_apb.penable = 1'b1;
  #2 rst_n = 1'b0;
  #1 check_quiet("rst_n fell in an APB access phase");
  u_apb.psel = 1'b0;
  u_apb.penable = 1'b0;
  u_apb.pwrite = 1'b0;
  repeat (RESET_CYCLES) begin
    @(negedge clk);
    check_quiet("rst_n low after an APB transfer");
  end
  release_reset();
  u_apb.read(ERM_REG_INT_ENABLE, value);
  if (value !== 32'h0)
    fail($sformatf("INT_ENABLE %h after a write cut by reset, read in the first cycle", value));

  // A read cut in its setup phase, then a write in the first cycle out of reset
  @(negedge clk);
  u_apb.psel = 1'b1;
  u_apb.penable = 1'b0;
  u_apb.pwrite = 1'b0;
  u_apb.paddr = ERM_REG_ID;
  #2 rst_n = 1'b0;
  #1 check_quiet("rst_n fell in an APB setup phase");
  u_apb.psel = 1'b0;
  repeat (RESET_CYCLES) begin
    @(negedge clk);
    check_quiet("rst_n low after an APB transfer");
  end
  release_reset();
  u_apb.write(ERM_REG_INT_ENABLE, 32'h6);
  expect_reg(ERM_REG_INT_ENABLE, 32'h6, "write in the first cycle out of reset");
  expect_reg(ERM_REG_CNT_RETIRED, 32'h0, "counter after reset");
  u_apb.write(ERM_REG_INT_ENABLE, 32'h0);

  // Traffic with the result port held, beats let go one at a time
  count = vectors.instr.size();
  queue_instrs(0, count);
  expect_instrs(0, count);
  hold_all(1'b0);
  u_sink.hold = 1'b1;

  // Counter increment and clear in one cycle, with one edge either side
  review_park_tlast();
  review_update_delay("CNT_RETIRED", 1'b1, delay);
  offsets = '{-1, 0, 1};
  foreach (offsets[i]) begin
    if (delay < 0) break;
    review_park_tlast();
    review_aligned_write(ERM_REG_CNT_RETIRED, 32'h0, delay, offsets[i], commit, handshake);
    if (commit - (handshake + longint'(delay)) != longint'(offsets[i]))
      fail($sformatf(
           "counter clear landed %0d edges from the update, wanted %0d",
           commit - (handshake + longint'(delay)),
           offsets[i]
           ));
    u_apb.read(ERM_REG_CNT_RETIRED, value);
    $display("CNT_RETIRED cleared %0d edges from an increment: reads %0d", offsets[i], value);
    if (value !== ((offsets[i] <= 0) ? 32'h1 : 32'h0))
      fail($sformatf(
           "CNT_RETIRED reads %0d after a clear %0d edges from an increment", value, offsets[i]));
  end

  // Error log capture and clear in one cycle. A first FIFO flip finds how
  // many beats and edges after the flip the event lands, and leaves the
  // log valid, so that a clear that misses the event shows.
  review_clear_log();
  review_fifo_flip(REVIEW_FIFO_DEPTH, target);
  steps = 0;
  log_delay = -1;
  count_delay = -1;
  while (target >= 0 && log_delay < 0 && steps < 2 * REVIEW_FIFO_DEPTH) begin
    review_step_watch(handshake, log_edge, count_edge);
    steps++;
    if (log_edge >= 0) log_delay = int'(log_edge - handshake);
    if (count_edge >= 0) count_delay = int'(count_edge - handshake);
  end
  $display("result FIFO event: error log %0d and CNT_UNCORR %0d edges after beat %0d", log_delay,
           count_delay, steps);
  if (target >= 0 && log_delay < 0) fail("no error log event for a result FIFO flip");
  if (target >= 0) begin
    expected_log = {
      u_scoreboard.expected[target].user[ERM_RU_TAG_LSB+:ERM_TAG_W],
      1'b0,
      u_scoreboard.expected[target].user[ERM_RU_ROW_LSB+:ERM_ROW_W],
      4'd0,
      4'd0,
      4'(ERM_CHK_FIFOPAR),
      8'h01
    };
    u_apb.read(ERM_REG_ERRLOG0, value);
    if ((value & 32'hFF70_FF03) !== expected_log)
      fail($sformatf(
           "ERRLOG0 %h after a result FIFO flip, expected %h with any slot", value, expected_log));
    expect_reg(ERM_REG_ERRLOG1, {28'd0, ERM_LOG_STAGE_DRAIN}, "result FIFO event stage");
  end
  u_fault.checkers_on();

  foreach (offsets[i]) begin
    if (log_delay < 0) break;
    u_apb.read(ERM_REG_ERRLOG0, log_before);
    review_fifo_flip(REVIEW_FIFO_DEPTH, target);
    if (target < 0) break;
    for (int step = 1; step < steps; step++) review_step_beat();
    review_aligned_write(ERM_REG_ERRLOG0, 32'h1, log_delay, offsets[i], commit, handshake);
    if (commit - (handshake + longint'(log_delay)) != longint'(offsets[i]))
      fail($sformatf(
           "log clear landed %0d edges from the event, wanted %0d",
           commit - (handshake + longint'(log_delay)),
           offsets[i]
           ));
    repeat (2) @(posedge clk);
    u_apb.read(ERM_REG_ERRLOG0, value);
    $display("ERRLOG0 cleared %0d edges from a new event: %h (before %h)", offsets[i], value,
             log_before);
    expected_log = log_before & 32'hFFFF_FF00;
    if (offsets[i] <= 0) begin
      expected_log = {
        u_scoreboard.expected[target].user[ERM_RU_TAG_LSB+:ERM_TAG_W],
        1'b0,
        u_scoreboard.expected[target].user[ERM_RU_ROW_LSB+:ERM_ROW_W],
        value[19:16],
        4'd0,
        4'(ERM_CHK_FIFOPAR),
        8'h01
      };
    end
    if (value !== expected_log)
      fail($sformatf(
           "ERRLOG0 %h after a clear %0d edges from a new event, expected %h",
           value,
           offsets[i],
           expected_log
           ));
    u_fault.checkers_on();
  end

  // Counter increment and clear in one cycle on CNT_UNCORR
  if (count_delay >= 0) begin
    review_fifo_flip(REVIEW_FIFO_DEPTH, target);
    for (int step = 1; step < steps && target >= 0; step++) review_step_beat();
    if (target >= 0) begin
      review_aligned_write(ERM_REG_CNT_UNCORR, 32'h0, count_delay, 0, commit, handshake);
      expect_reg(ERM_REG_CNT_UNCORR, 32'h1, "CNT_UNCORR cleared in the cycle it counts");
    end
    u_fault.checkers_on();
  end else begin
    fail("CNT_UNCORR did not count a result FIFO event");
  end

  // Saturation: two more uncorrected events, two corrected ones, and the
  // rest of the instructions retired
  @(negedge clk);
  $assertcontrol(4, 255, 5);
  u_dpas.u_ctl.u_apb_regs.reg_cnt_retired_q = 32'hFFFF_FFFE;
  u_dpas.u_ctl.u_apb_regs.reg_cnt_corr_q = 32'hFFFF_FFFE;
  u_dpas.u_ctl.u_apb_regs.reg_cnt_uncorr_q = 32'hFFFF_FFFE;
  repeat (4) @(posedge clk);
  $assertcontrol(3, 255, 5);
  for (int event_index = 0; event_index < 2; event_index++) begin
    review_fifo_flip(REVIEW_FIFO_DEPTH, target);
    for (int step = 0; step < 2 * REVIEW_FIFO_DEPTH; step++) review_step_beat();
    u_fault.checkers_on();
  end
  expect_reg(ERM_REG_CNT_UNCORR, 32'hFFFF_FFFF, "CNT_UNCORR saturated");
  u_sink.hold = 1'b0;
  corrected   = 0;
  for (int fault = 0; fault < 2; fault++) begin
    if (u_scoreboard.expected.size() - u_scoreboard.next < 128) break;
    repeat (100) @(posedge clk);
    u_fault.transient(u_fault.sideband_data_kind());
    u_fault.checkers_on();
    corrected++;
  end
  wait_traffic();
  expect_reg(ERM_REG_CNT_RETIRED, 32'hFFFF_FFFF, "CNT_RETIRED saturated");
  if (corrected < 2) fail("fewer than two corrected faults for the CNT_CORR saturation");
  expect_reg(ERM_REG_CNT_CORR, 32'hFFFF_FFFF, "CNT_CORR saturated");
  expect_reg(ERM_REG_CNT_UNCORR, 32'hFFFF_FFFF, "CNT_UNCORR saturated");
  expect_reg(ERM_REG_STATUS, 32'h1, "idle at the end");
endtask

// First record after a flip, with its position in the stage records
task automatic review_first_record(output longint fired, output int position, output bit drain);
  fired = -1;
  position = -1;
  drain = 1'b0;
  for (int wait_period = 0; wait_period < 100; wait_period++) begin
    @(negedge clk);
    #1;
    if (u_dpas.stg_rec_det != '0 || u_dpas.u_ctl.drn_rec_det) begin
      fired = u_fault.tick - 1;
      drain = u_dpas.u_ctl.drn_rec_det;
      for (int index = 0; index < $bits(u_dpas.stg_rec_det); index++)
      if (u_dpas.stg_rec_det[index] && position < 0) position = index;
      return;
    end
  end
endtask

// Replayed beat of a restart row: not poisoned, within the replay budget
task automatic review_replayed(logic [ERM_TAG_W-1:0] tag, int row, longint fired,
                               output int latency);
  longint                   taken;
  logic   [ERM_RUSER_W-1:0] user;
  latency = -1;
  u_fault.wait_beat(tag, row, taken, user);
  if (taken < 0) return;
  latency = int'(taken - fired);
  if (latency > REVIEW_REPLAY_LIMIT)
    fail($sformatf("replay latency %0d above %0d", latency, REVIEW_REPLAY_LIMIT));
  if (user[ERM_RU_POISON_BIT]) fail("replayed row left poisoned");
endtask

// Registered restart after a detection, which must name the hit row
task automatic review_restart(int slot, int row, output bit seen);
  seen = 1'b0;
  for (int wait_period = 0; wait_period < 8; wait_period++) begin
    if (u_dpas.u_ctl.chk_restart_valid) begin
      seen = 1'b1;
      if (slot >= 0 && (int'(u_dpas.u_ctl.chk_restart_slot) != slot ||
                          int'(u_dpas.u_ctl.chk_restart_row) != row))
        fail($sformatf(
             "restart at slot %0d row %0d, hit row slot %0d row %0d",
             u_dpas.u_ctl.chk_restart_slot,
             u_dpas.u_ctl.chk_restart_row,
             slot,
             row
             ));
      return;
    end
    @(negedge clk);
    #1;
  end
  fail($sformatf("no restart after the detection of slot %0d row %0d", slot, row));
endtask

// Flips seen by the last check point of the last stage, so the row
// reaches the drain with its failed bit just set
task automatic review_stage7();
  int                             count;
  int                             faults;
  int                             corrected;
  int                             latency_worst;
  int                             age;
  int                             position;
  int                             want;
  int                             latency;
  int                             low;
  bit                             drain;
  longint                         fired;
  longint                         restart_at;
  bit                             restarted;
  int                             hit_slot;
  int                             hit_row;
  logic           [ERM_TAG_W-1:0] hit_tag;
  review_target_t                 target;

  count = vectors.instr.size();
  for (int pass = 0; pass < fault_passes; pass++) begin
    queue_instrs(0, count);
    expect_instrs(0, count);
  end
  hold_all(1'b0);

  faults = 0;
  corrected = 0;
  latency_worst = 0;
  age = ERM_RD_LAT + ERM_L * (STAGES - 1) + REVIEW_STEP_P3;
  want = (STAGES - 1) * REVIEW_STEPS + REVIEW_STEP_P3;
  low = $low(u_dpas.g_stage[STAGES-1].u_stage.stg_ctlpar_q);
  forever begin
    repeat (fault_gap_min + u_fault.pick(0, fault_gap_max - fault_gap_min)) @(posedge clk);
    if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) break;
    target   = review_target_t'(faults % 3);

    // Live row at step P3 of the last stage
    hit_slot = -1;
    for (int wait_period = 0; wait_period < 400 && hit_slot < 0; wait_period++) begin
      int           slot;
      int           row;
      logic   [7:0] tag;
      longint       issued;
      @(negedge clk);
      #1;
      if (u_fault.tick - u_fault.last_restart < 64) continue;
      if (!u_fault.issued_row(age, slot, row, tag, issued)) continue;
      if (u_dpas.g_stage[STAGES-1].u_stage.stg_ctl_q[REVIEW_STEP_P3][ERM_CTL_VALID] !== 1'b1)
        continue;
      hit_slot = slot;
      hit_row  = row;
      hit_tag  = tag;
    end
    if (hit_slot < 0) begin
      fail("no live row at the last check point of the last stage");
      break;
    end
    case (target)
      RV_CTLPAR: review_flip(target, STAGES - 1, REVIEW_STEP_P3 - 1 + low, 0, 0);
      RV_CTLMODE:
      review_flip(target, STAGES - 1, REVIEW_STEP_P3, ERM_CTL_FMT_LSB + u_fault.pick(
                  0, ERM_CTL_BSIGNED - ERM_CTL_FMT_LSB), 0);
      default: review_flip(target, STAGES - 1, REVIEW_STEP_P3, ERM_CTL_VALID, 0);
    endcase
    faults++;

    review_first_record(fired, position, drain);
    if (fired < 0) begin
      fail($sformatf(
           "%s flip never detected: slot %0d row %0d", review_target_name(target), hit_slot, hit_row
           ));
      u_fault.checkers_on();
      continue;
    end
    if (position != want)
      fail($sformatf(
           "%s flip first seen at record %0d%s, not at the last check point %0d",
           review_target_name(
               target
           ),
           position,
           drain ? " and the drain" : "",
           want
           ));
    review_restart(hit_slot, hit_row, restarted);
    review_replayed(hit_tag, hit_row, fired, latency);
    $display("stage %0d %s flip: slot %0d row %0d tag %02h, record %0d, replay latency %0d",
             STAGES - 1, review_target_name(target), hit_slot, hit_row, hit_tag, position, latency);
    if (latency >= 0) begin
      corrected++;
      if (latency > latency_worst) latency_worst = latency;
    end
    u_fault.checkers_on();
  end
  wait_traffic();
  $display("last check point flips: %0d, corrected %0d, worst replay latency %0d", faults,
           corrected, latency_worst);
  if (faults == 0) fail("no flip done");
  review_end_registers(count * fault_passes, corrected, 0, '0);
  expect_reg(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_CORR, "interrupt status");
endtask

// Preload marks and bank slot tags: detected and corrected, or harmless,
// and never a wrong beat
task automatic review_preload();
  int                            count;
  int                            faults;
  int                            detected;
  int                            masked;
  int                            latency;
  int                            latency_worst;
  int                            position;
  int                            restarts_before;
  bit                            drain;
  bit                            found;
  longint                        fired;
  review_target_t                target;
  int                            hit_slot;
  int                            hit_row;
  logic           [ERM_SB_W-1:0] sideband;
  int                            per_target_detected[RV_SIDEBAND+1];

  count = vectors.instr.size();
  for (int pass = 0; pass < fault_passes; pass++) begin
    queue_instrs(0, count);
    expect_instrs(0, count);
  end
  hold_all(1'b0);
  foreach (per_target_detected[i]) per_target_detected[i] = 0;

  faults = 0;
  detected = 0;
  masked = 0;
  latency_worst = 0;
  forever begin
    int stage;
    int pos;
    int bit_index;
    int bank;
    repeat (fault_gap_min + u_fault.pick(0, fault_gap_max - fault_gap_min)) @(posedge clk);
    if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) break;
    target = review_target_t'(int'(RV_PRE_SLOT) + faults % 6);

    // A sideband carrying a preload mark (or none, for an added one), or
    // a stage with a live row on its bank
    found  = 1'b0;
    for (int wait_period = 0; wait_period < 400 && !found; wait_period++) begin
      @(negedge clk);
      #1;
      if (u_fault.tick - u_fault.last_restart < 64) continue;
      stage = u_fault.pick(0, STAGES - 2);
      pos = u_fault.pick(0, ERM_L - 1);
      sideband = u_fault.sb_skew[stage][pos];
      case (target)
        RV_PRE_SLOT: begin
          found = sideband[ERM_SB_PRE_VALID];
          bit_index = ERM_SB_PRE_SLOT_LSB + u_fault.pick(0, ERM_SLOT_W - 1);
        end
        RV_PRE_BANK: begin
          found = sideband[ERM_SB_PRE_VALID];
          bit_index = ERM_SB_PRE_BANK;
        end
        RV_PRE_LOST: begin
          found = sideband[ERM_SB_PRE_VALID];
          bit_index = ERM_SB_PRE_VALID;
        end
        RV_PRE_SPURIOUS: begin
          found = !sideband[ERM_SB_PRE_VALID] && sideband[ERM_SB_VALID];
          bit_index = ERM_SB_PRE_VALID;
        end
        default: begin
          stage = u_fault.pick(0, STAGES - 1);
          sideband = u_fault.sb_in[stage];
          found = sideband[ERM_SB_VALID] && !sideband[ERM_SB_LAST];
          bank = int'(sideband[ERM_SB_BSEL]);
          bit_index = u_fault.pick(0, ERM_SLOT_W - 1);
        end
      endcase
    end
    if (!found) begin
      fail($sformatf("no target found for a %s flip", review_target_name(target)));
      continue;
    end
    restarts_before = review_restarts;
    review_flip(target, stage, pos, bit_index, bank);
    faults++;

    review_first_record(fired, position, drain);
    if (fired < 0) begin
      masked++;
      $display("%s flip at stage %0d: no detection", review_target_name(target), stage);
      u_fault.checkers_on();
      continue;
    end
    // A damaged mark or tag is found only by the first row that uses it
    for (int waited = 0; waited < 48 && review_restarts == restarts_before; waited++)
    @(posedge clk);
    if (review_restarts == restarts_before) begin
      masked++;
      $display("%s flip at stage %0d: record %0d, no restart", review_target_name(target), stage,
               position);
      u_fault.checkers_on();
      continue;
    end
    #1;
    fired = review_last_record;
    hit_slot = int'(review_restart_slot);
    hit_row = int'(review_restart_row);
    review_replayed(review_slot_tag(hit_slot), hit_row, fired, latency);
    $display("%s flip at stage %0d: record %0d%s, restart slot %0d row %0d, latency %0d",
             review_target_name(target), stage, position, drain ? " (drain)" : "", hit_slot,
             hit_row, latency);
    detected++;
    per_target_detected[target]++;
    if (latency > latency_worst) latency_worst = latency;
    u_fault.checkers_on();
  end
  wait_traffic();
  $display("preload and tag flips: %0d, corrected by replay %0d, no row affected %0d, restarts %0d",
           faults, detected, masked, review_restarts);
  $display(
      "cover: corrected per target: slot %0d, bank %0d, lost %0d, added %0d, tag %0d, tag parity %0d",
      per_target_detected[RV_PRE_SLOT], per_target_detected[RV_PRE_BANK],
      per_target_detected[RV_PRE_LOST], per_target_detected[RV_PRE_SPURIOUS],
      per_target_detected[RV_TAG], per_target_detected[RV_TAGPAR]);
  if (per_target_detected[RV_TAG] == 0 || per_target_detected[RV_PRE_SLOT] +
        per_target_detected[RV_PRE_LOST] == 0)
    fail("no bank tag or preload flip led to a replay");
  review_end_registers(count * fault_passes, review_restarts, 0, '0);
endtask

// Every fourth instruction from the second on gets a misframed A packet
// (short, or long when M is 1), and from the third on a reserved bit set.
// Their rows leave poisoned with zero data and no flags.
task automatic review_misframe();
  tb_beat_t a_beats[$];
  int       first;
  tb_beat_t beat;
  for (int i = 0; i < vectors.instr.size(); i++) begin
    first = a_beats.size();
    for (int k = 0; k < vectors.instr[i].a_count; k++)
    a_beats.push_back(vectors.a_beats[vectors.instr[i].a_first+k]);
    if (i % 4 == 1) begin
      if (vectors.instr[i].a_count >= 2) begin
        void'(a_beats.pop_back());
        a_beats[$].last = 1'b1;
      end else begin
        beat = a_beats[$];
        a_beats[$].last = 1'b0;
        a_beats.push_back(beat);
      end
    end
    if (i % 4 == 2) vectors.instr[i].cmd[7] = 1'b1;
    vectors.instr[i].a_first = first;
    vectors.instr[i].a_count = a_beats.size() - first;
    if (i % 4 == 1 || i % 4 == 2) begin
      for (int k = 0; k < vectors.instr[i].r_count; k++) begin
        int index;
        index = vectors.instr[i].r_first + k;
        vectors.r_beats[index].data = '0;
        vectors.r_beats[index].user[ERM_RU_POISON_BIT] = 1'b1;
        vectors.r_beats[index].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W] = '0;
      end
    end
  end
  vectors.a_beats = a_beats;
endtask

// Instruction of an expected beat still to leave, from its tag
function automatic int review_instr_of(logic [ERM_TAG_W-1:0] tag);
  for (int index = u_scoreboard.next; index < u_scoreboard.expected.size(); index++)
  if (u_scoreboard.expected[index].user[ERM_RU_TAG_LSB+:ERM_TAG_W] == tag)
    return u_scoreboard.expected_instr[index];
  return -1;
endfunction

// Transient flips in clean rows while poisoned rows issued after them are
// still in flight, so the replay reissues misframed and illegal rows
task automatic review_slot_poison();
  int                     count;
  int                     faults;
  int                     corrected;
  int                     reissued_illegal;
  int                     reissued_misframed;
  int                     latency;
  int                     position;
  int                     stage;
  int                     age;
  int                     hit_slot;
  int                     hit_row;
  int                     index;
  bit                     drain;
  bit                     restarted;
  bit                     illegal_seen;
  bit                     misframed_seen;
  longint                 fired;
  logic   [ERM_TAG_W-1:0] hit_tag;
  logic   [ ERM_PE_W-1:0] proto;

  review_misframe();
  proto = vectors.proto_expect();
  if (!proto[ERM_PE_ILLEGAL] || !(proto[ERM_PE_A_SHORT] || proto[ERM_PE_A_LONG]))
    fail($sformatf("misframed stimulus has PROTO_STATUS %03h", proto));
  count = vectors.instr.size();
  queue_instrs(0, count);
  expect_instrs(0, count);
  hold_all(1'b0);

  faults = 0;
  corrected = 0;
  reissued_illegal = 0;
  reissued_misframed = 0;
  forever begin
    repeat (fault_gap_min + u_fault.pick(0, fault_gap_max - fault_gap_min)) @(posedge clk);
    if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) break;

    // A live clean row in the sideband skew of a late stage, with a
    // poisoned row issued after it
    hit_slot = -1;
    for (int wait_period = 0; wait_period < 400 && hit_slot < 0; wait_period++) begin
      int           slot;
      int           row;
      logic   [7:0] tag;
      longint       issued;
      bit           younger_poisoned;
      @(negedge clk);
      #1;
      if (u_fault.tick - u_fault.last_restart < 64) continue;
      stage = u_fault.pick(STAGES / 2, STAGES - 1);
      age   = ERM_RD_LAT + ERM_L * stage + 1;
      if (!u_fault.issued_row(age, slot, row, tag, issued)) continue;
      if (u_fault.sb_skew[stage][0][ERM_SB_VALID] !== 1'b1) continue;
      index = review_beat(tag, row);
      if (index < 0 || u_scoreboard.expected[index].user[ERM_RU_POISON_BIT]) continue;
      younger_poisoned = 1'b0;
      for (int younger = 0; younger < age; younger++)
      if (review_poison_log[int'((u_fault.tick-longint'(younger))%longint'(REVIEW_LOG_DEPTH))])
        younger_poisoned = 1'b1;
      if (!younger_poisoned) continue;
      hit_slot = slot;
      hit_row  = row;
      hit_tag  = tag;
    end
    if (hit_slot < 0) continue;

    // A data bit of the row's sideband, which sideband parity catches at
    // the next stage or the drain
    review_flip(RV_SIDEBAND, stage, 0, ERM_SB_ISN_LSB + u_fault.pick(0, ERM_ISN_W - 1), 0);
    faults++;
    review_first_record(fired, position, drain);
    if (fired < 0) begin
      fail($sformatf("sideband flip of slot %0d row %0d never detected", hit_slot, hit_row));
      u_fault.checkers_on();
      continue;
    end
    review_restart(hit_slot, hit_row, restarted);

    // Poisoned rows reissued by the replay, while the hit row comes back
    illegal_seen   = 1'b0;
    misframed_seen = 1'b0;
    fork
      review_replayed(hit_tag, hit_row, fired, latency);
      for (int waited = 0; waited < 2 * ERM_HIST_DEPTH; waited++) begin
        @(negedge clk);
        if (u_dpas.u_ctl.seq_iss_valid && u_dpas.u_ctl.seq_iss_poison) begin
          index = review_instr_of(review_slot_tag(int'(u_dpas.u_ctl.seq_iss_slot)));
          if (index >= 0 && vectors.instr[index].cmd[7]) illegal_seen = 1'b1;
          else if (index >= 0) misframed_seen = 1'b1;
        end
      end
    join
    if (illegal_seen) reissued_illegal++;
    if (misframed_seen) reissued_misframed++;
    $display(
        "sideband flip at stage %0d: slot %0d row %0d, latency %0d, reissued illegal %0b misframed %0b",
        stage, hit_slot, hit_row, latency, illegal_seen, misframed_seen);
    if (latency >= 0) corrected++;
    u_fault.checkers_on();
  end
  wait_traffic();
  $display("cover: %0d flips, %0d corrected, replays reissuing illegal %0d, misframed %0d", faults,
           corrected, reissued_illegal, reissued_misframed);
  if (reissued_illegal == 0 || reissued_misframed == 0)
    fail("no replay reissued both an illegal and a misframed instruction");
  review_end_registers(count, corrected, 0, proto);
endtask

// Result FIFO flip of a row with flags, followed by rows without. In the
// review_fifo vectors every second instruction has flags on row 0 only.
task automatic review_fifo();
  int          count;
  int          events;
  int          target;
  int          address;
  int          first;
  int          bit_index;
  logic [31:0] value;
  logic [31:0] expected_log;

  count = vectors.instr.size();
  queue_instrs(0, count);
  expect_instrs(0, count);
  hold_all(1'b0);
  u_sink.hold = 1'b1;

  events = 0;
  for (int i = 1; i < count; i += 2) begin
    first = u_scoreboard.expected.size();
    for (int index = u_scoreboard.next; index < u_scoreboard.expected.size(); index++)
    if (u_scoreboard.expected_instr[index] == i && first == u_scoreboard.expected.size())
      first = index;
    if (first < u_scoreboard.next + 2 || review_flags(
            u_scoreboard.expected[first]
        ) == 0 || review_flags(
            u_scoreboard.expected[first+3]
        ) != review_flags(
            u_scoreboard.expected[first]
        ))
      continue;

    // Row 0 waits in the FIFO behind at least two beats
    address = -1;
    for (int waited = 0; waited < 2000 && address < 0; waited++) begin
      @(posedge clk);
      address = review_fifo_entry(first);
    end
    if (address < 0) begin
      fail($sformatf("row 0 of instruction %0d never reached the result FIFO", i));
      continue;
    end
    bit_index = u_fault.pick(0, REVIEW_FIFO_DATA_W - 1);
    $assertcontrol(4, 255, 5);
    u_dpas.u_ctl.u_drain.u_fifo_ram.ram_mem[address][bit_index] ^= 1'b1;

    // Its beat leaves poisoned, and rows 1 to 3 raised no flag themselves
    u_scoreboard.expected[first].data = '0;
    u_scoreboard.expected[first].user[ERM_RU_POISON_BIT] = 1'b1;
    for (int row = 0; row < 4; row++)
    u_scoreboard.expected[first+row].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W] = '0;
    events++;

    u_sink.hold = 1'b0;
    while (u_scoreboard.next <= first + 3) @(posedge clk);
    u_sink.hold = 1'b1;
    repeat (4) @(posedge clk);
    expected_log = {
      u_scoreboard.expected[first].user[ERM_RU_TAG_LSB+:ERM_TAG_W],
      1'b0,
      3'd0,
      4'd0,
      4'd0,
      4'(ERM_CHK_FIFOPAR),
      8'h01
    };
    u_apb.read(ERM_REG_ERRLOG0, value);
    if ((value & 32'hFF70_FF03) !== expected_log)
      fail($sformatf(
           "ERRLOG0 %h after a result FIFO flip, expected %h with any slot", value, expected_log));
    expect_reg(ERM_REG_ERRLOG1, {28'd0, ERM_LOG_STAGE_DRAIN}, "result FIFO event stage");
    expect_reg(ERM_REG_CNT_UNCORR, unsigned'(events), "uncorrected count");
    expect_reg(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_UNCORR, "uncorrected interrupt");
    review_clear_log();
    u_fault.checkers_on();
  end
  u_sink.hold = 1'b0;
  wait_traffic();
  $display("result FIFO flips of flagged rows: %0d", events);
  if (events == 0) fail("no result FIFO flip done");
  review_end_registers(count, 0, events, '0);
endtask

// Voted control registers of the sequencer and the drain: every bit of
// one copy is flipped in turn, and each flip must be outvoted, change no
// beat and be logged as a control state event
`ifdef ERM_TB_VOTED_CTL
task automatic review_ctl_flip(int unit, int copy, int bit_index);
  $assertcontrol(4, 255, 5);
  case ({
    unit[0], copy[1:0]
  })
    3'b000:  u_dpas.u_ctl.u_seq.seq_ctl_a_q[bit_index] ^= 1'b1;
    3'b001:  u_dpas.u_ctl.u_seq.seq_ctl_b_q[bit_index] ^= 1'b1;
    3'b010:  u_dpas.u_ctl.u_seq.seq_ctl_c_q[bit_index] ^= 1'b1;
    3'b100:  u_dpas.u_ctl.u_drain.drn_ctl_a_q[bit_index] ^= 1'b1;
    3'b101:  u_dpas.u_ctl.u_drain.drn_ctl_b_q[bit_index] ^= 1'b1;
    default: u_dpas.u_ctl.u_drain.drn_ctl_c_q[bit_index] ^= 1'b1;
  endcase
endtask

task automatic review_ctl_state();
  int          count;
  int          flips;
  int          width [2];
  logic [31:0] value;

  count = vectors.instr.size();
  for (int pass = 0; pass < fault_passes; pass++) begin
    queue_instrs(0, count);
    expect_instrs(0, count);
  end
  hold_all(1'b0);
  width = '{$bits(u_dpas.u_ctl.u_seq.seq_ctl_a_q), $bits(u_dpas.u_ctl.u_drain.drn_ctl_a_q)};
  $display("voted control state: sequencer %0d bits, drain %0d bits", width[0], width[1]);

  flips = 0;
  for (int unit = 0; unit < 2; unit++) begin
    for (int bit_index = 0; bit_index < width[unit]; bit_index++) begin
      repeat (10 + u_fault.pick(0, 30)) @(posedge clk);
      if (u_scoreboard.done()) begin
        fail($sformatf("traffic ended before bit %0d of unit %0d was flipped", bit_index, unit));
        break;
      end
      @(negedge clk);
      review_ctl_flip(unit, (bit_index + unit) % 3, bit_index);
      flips++;
      repeat (6) @(posedge clk);
      // A repair is counted as corrected and never logged
      expect_reg(ERM_REG_ERRLOG0, 32'd0, $sformatf(
                 "no log after control state flip of unit %0d bit %0d", unit, bit_index));
      expect_reg(ERM_REG_CNT_CORR, unsigned'(flips), "repairs counted");
      expect_reg(ERM_REG_CNT_UNCORR, 32'd0, "no uncorrected event");
      expect_reg(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_CORR, "corrected interrupt");
      review_clear_log();
      u_fault.checkers_on();
    end
  end
  wait_traffic();
  $display("voted control state flips: %0d", flips);
  review_end_registers(count * fault_passes, flips, 0, '0);
endtask
`else
task automatic review_ctl_state();
  fail("the voted control registers (ctl_a_q, drn_ctl_a_q) are not in this build");
endtask
`endif

// Protected control registers of one class, named by the flop list of the
// build. Each flip must be repaired, or poison the rows it harms and log
// the event, and it must never stop the traffic or change a beat silently.
`ifdef ERM_TB_CTL_TARGETS
`include "erm_tb_ctl_targets.svh"
`else
localparam int CTL_CLASSES = 0;
localparam int CTL_TARGETS = 1;
localparam int CTL_CLASS[CTL_TARGETS] = '{-1};
localparam int CTL_WIDTH[CTL_TARGETS] = '{1};
localparam int CTL_SLOT[CTL_TARGETS] = '{-1};
localparam int CTL_PORT[CTL_TARGETS] = '{-1};
localparam int CTL_STAGE[CTL_TARGETS] = '{-1};
localparam int CTL_STEP[CTL_TARGETS] = '{-1};

function automatic string ctl_class_name(int index);
  return "?";
endfunction

function automatic string ctl_target_name(int index);
  return "none";
endfunction

task automatic ctl_flip_target(int index, int bit_index, output logic old_value,
                               output logic new_value);
  old_value = 1'bx;
  new_value = 1'bx;
endtask

function automatic logic [127:0] ctl_read_target(int index);
  return 'x;
endfunction
`endif

typedef enum int {
  CTL_MASKED,
  CTL_REPAIRED,
  CTL_LOGGED,
  CTL_PROTO
} ctl_outcome_t;

// Slot whose record the flip should hit: the one issuing, or one or two
// after it, which are waiting for operands or issue
function automatic int review_ctl_slot(int turn);
  return (int'(u_dpas.u_ctl.seq_iss_slot) + turn % 3) % ERM_SLOTS;
endfunction

// Waits for a cycle in which the class holds live state, and picks the bit
task automatic review_ctl_aim(int class_index, int target, int turn, output bit found,
                              output int bit_index);
  string class_name;
  int    slot;
  int    field;
  class_name = ctl_class_name(class_index);
  bit_index = u_fault.pick(0, CTL_WIDTH[target] - 1);
  found = 1'b0;
  for (int waited = 0; waited < 400 && !found; waited++) begin
    @(negedge clk);
    #1;
    case (class_name)
      // Per-slot vectors are assumed packed slot by slot
      "slot_records": begin
        if (u_dpas.u_ctl.seq_iss_valid && u_dpas.u_ctl.seq_iss_row == 0) begin
          found = 1'b1;
          slot  = review_ctl_slot(turn);
          if (CTL_WIDTH[target] % ERM_SLOTS == 0) begin
            field = CTL_WIDTH[target] / ERM_SLOTS;
            bit_index = slot * field + u_fault.pick(0, field - 1);
          end
        end
      end
      "drain_table": found = u_dpas.u_ctl.seq_iss_valid && CTL_SLOT[target] == int'(u_dpas.u_ctl.seq_iss_slot);
      "b_route":     found = (s_b_tvalid && s_b_tready) == turn[0];
      "framing": begin
        case (CTL_PORT[target])
          0: found = u_feed_a.in_packet;
          1: found = u_feed_b.in_packet;
          default: found = u_feed_c.in_packet;
        endcase
      end
      "checker":     found = u_dpas.u_ctl.seq_iss_valid;
      // A live row at the flipped step, or at the record tap of bit j
      "stage_failed", "stage_records": begin
        int           live_slot;
        int           live_row;
        logic   [7:0] live_tag;
        longint       live_issued;
        int           age;
        age = ERM_RD_LAT + ERM_L * CTL_STAGE[target] +
            ((class_name == "stage_failed") ? CTL_STEP[target] : bit_index + 1);
        found = u_fault.tick - u_fault.last_restart >= 64 &&
            u_fault.issued_row(age, live_slot, live_row, live_tag, live_issued);
      end
      default:       found = 1'b1;
    endcase
  end
endtask

task automatic review_ctl_class(string class_name);
  int                            class_index;
  int                            count;
  int                            total;
  int                            targets       [          $];
  int                            instr_end     [          $];
  int                            outcomes      [CTL_PROTO+1];
  int                            flips;
  int                            turn;
  int                            target;
  int                            bit_index;
  int                            accepted;
  int                            last_beat;
  int                            poison_before;
  int                            poisoned;
  bit                            found;
  bit                            stopped;
  logic                          old_value;
  logic                          new_value;
  logic         [          31:0] log0;
  logic         [          31:0] log1;
  logic         [          31:0] corrected;
  logic         [          31:0] uncorrected;
  logic         [          31:0] proto;
  logic         [ERM_FLAG_W-1:0] flags;
  ctl_outcome_t                  outcome;
  string                         where;
  string                         outcome_name;

  class_index = -1;
  for (int index = 0; index < CTL_CLASSES; index++)
    if (ctl_class_name(index) == class_name) class_index = index;
  for (int index = 0; index < CTL_TARGETS; index++)
    if (class_index >= 0 && CTL_CLASS[index] == class_index) targets.push_back(index);
  if (targets.size() == 0) begin
    fail($sformatf("no register of class %s in the flop list of this build", class_name));
    return;
  end
  $display("class %s: %0d registers", class_name, targets.size());

  count = vectors.instr.size();
  total = 0;
  for (int pass = 0; pass < fault_passes; pass++) begin
    queue_instrs(0, count);
    expect_instrs(0, count);
    for (int i = 0; i < count; i++) begin
      total += vectors.instr[i].r_count;
      instr_end.push_back(total);
    end
  end
  u_scoreboard.allow_poison = 1'b1;
  hold_all(1'b0);

  flips = 0;
  turn = 0;
  stopped = 1'b0;
  foreach (outcomes[i]) outcomes[i] = 0;
  forever begin
    repeat (fault_gap_min + u_fault.pick(0, fault_gap_max - fault_gap_min)) @(posedge clk);
    if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) break;

    target = targets[turn%targets.size()];
    review_ctl_aim(class_index, target, turn, found, bit_index);
    turn++;
    if (!found) continue;

    // Flip in the middle of the cycle
    accepted = u_feed_cmd.sent;
    poison_before = u_scoreboard.poison_tolerated;
    $assertcontrol(4, 255, 5);
    ctl_flip_target(target, bit_index, old_value, new_value);
    where = $sformatf("%s bit %0d at cycle %0d", ctl_target_name(target), bit_index, cycle);
    if (new_value !== ~old_value) begin
      fail($sformatf("flip of %s not stored (%b then %b)", where, old_value, new_value));
      continue;
    end
    flips++;

    // Every instruction accepted by then must leave
    last_beat = (accepted == 0) ? 0 : instr_end[accepted-1];
    for (int waited = 0; u_scoreboard.next < last_beat; waited++) begin
      if (waited > REVIEW_DRAIN_LIMIT) begin
        fail($sformatf(
             "traffic stopped after the flip of %s: %0d of %0d beats",
             where,
             u_scoreboard.next,
             last_beat
             ));
        stopped = 1'b1;
        break;
      end
      @(posedge clk);
    end
    if (stopped) break;
    repeat (16) @(posedge clk);

    u_apb.read(ERM_REG_ERRLOG0, log0);
    u_apb.read(ERM_REG_ERRLOG1, log1);
    u_apb.read(ERM_REG_CNT_CORR, corrected);
    u_apb.read(ERM_REG_CNT_UNCORR, uncorrected);
    u_apb.read(ERM_REG_PROTO_STATUS, proto);
    poisoned = u_scoreboard.poison_tolerated - poison_before;

    if (log0[0]) outcome = CTL_LOGGED;
    else if (proto != 0) outcome = CTL_PROTO;
    else if (corrected != 0) outcome = CTL_REPAIRED;
    else outcome = CTL_MASKED;
    outcomes[outcome]++;
    case (outcome)
      CTL_LOGGED: outcome_name = "logged";
      CTL_PROTO: outcome_name = "protocol error";
      CTL_REPAIRED: outcome_name = "repaired";
      default: outcome_name = "no effect";
    endcase
    $display("%s flip of %s: %s, %0d rows poisoned, ERRLOG0 %h ERRLOG1 %h", class_name, where,
             outcome_name, poisoned, log0, log1);
    $display("  CNT_CORR %0d, CNT_UNCORR %0d, PROTO_STATUS %03h", corrected, uncorrected, proto);

    // Poisoned rows need a logged event, and a logged event its count
    if (poisoned != 0 && outcome != CTL_LOGGED)
      fail($sformatf("%0d rows poisoned after the flip of %s, with no error logged", poisoned, where
           ));
    if (outcome == CTL_LOGGED && uncorrected == 0)
      fail($sformatf("error logged after the flip of %s, CNT_UNCORR 0", where));
    if (outcome == CTL_PROTO)
      fail($sformatf("flip of %s reported as a protocol error %03h", where, proto));
    if (class_name == "rst_sync" && outcome != CTL_MASKED && outcome != CTL_REPAIRED)
      fail($sformatf("flip of %s had an effect beyond a repair", where));
    if ((class_name == "stage_failed" || class_name == "stage_records") && outcome != CTL_REPAIRED)
      fail($sformatf("flip of %s in a live row not corrected by a replay", where));
    if (outcome == CTL_LOGGED && (class_name == "slot_records" || class_name == "drain_table")) begin
      if ((log0 & 32'hFFFF_0F00) !== (32'(ERM_CHK_STATEPAR) << 8))
        fail($sformatf(
             "ERRLOG0 %h after the flip of %s, expected type 15 with slot, row and tag zero",
             log0,
             where
             ));
      if (log1 !== {28'd0, ERM_LOG_STAGE_CTRL})
        fail($sformatf("ERRLOG1 %h after the flip of %s, expected stage 9", log1, where));
    end

    u_apb.write(ERM_REG_ERRLOG0, 32'h1);
    u_apb.write(ERM_REG_INT_STATUS, 32'h7);
    u_apb.write(ERM_REG_PROTO_STATUS, 32'h3FF);
    u_apb.write(ERM_REG_CNT_CORR, 32'h0);
    u_apb.write(ERM_REG_CNT_UNCORR, 32'h0);
    u_fault.checkers_on();
  end
  if (!stopped) wait_traffic();

  $display(
      "cover: %s flips %0d, no effect %0d, repaired %0d, logged %0d, protocol error %0d, rows poisoned %0d, beats with fewer flags %0d",
      class_name, flips, outcomes[CTL_MASKED], outcomes[CTL_REPAIRED], outcomes[CTL_LOGGED],
      outcomes[CTL_PROTO], u_scoreboard.poison_tolerated, u_scoreboard.flags_tolerated);
  if (flips == 0) fail($sformatf("no %s flip done", class_name));
  if (stopped) return;

  // Poisoned rows may drop flags, so FLAGS need only lie within the vectors'
  flags = '0;
  foreach (u_scoreboard.expected[i])
    if (u_scoreboard.expected[i].last) flags |= review_flags(u_scoreboard.expected[i]);
  u_apb.read(ERM_REG_FLAGS, log0);
  if ((log0[ERM_FLAG_W-1:0] & ~flags) != '0 || log0[31:ERM_FLAG_W] != '0)
    fail($sformatf("FLAGS %h beyond the vectors' %h", log0, flags));
  expect_reg(ERM_REG_STATUS, 32'h1, "idle after traffic");
  expect_reg(ERM_REG_CNT_RETIRED, unsigned'(count * fault_passes), "retired count");
  expect_reg(ERM_REG_PROTO_STATUS, 32'h0, "protocol errors");
endtask

// Output register and retire flips, aimed at a beat parked on the port

// Stops the sink with a beat presented whose TLAST is want_last
task automatic review_park(bit want_last, output bit found);
  u_sink.hold = 1'b1;
  found = 1'b0;
  repeat (2) @(posedge clk);
  for (int beats = 0; beats < 200; beats++) begin
    @(negedge clk);
    if (m_r_tvalid && m_r_tlast == want_last) begin
      found = 1'b1;
      return;
    end
    if (m_r_tvalid) review_step_beat();
    else if (u_scoreboard.done()) return;
  end
endtask

// Slots in use by the interface rules: a command holds a slot from its
// allocation until its TLAST beat is taken, with four commands queued ahead
function automatic int review_slots_expected();
  int open;
  open = review_cmd_edges.size() - u_scoreboard.tlast_beats;
  return (open > ERM_SLOTS) ? ERM_SLOTS : open;
endfunction

// Feeders and the sink held long enough for every taken command to own its slot
task automatic review_check_slots(string when);
  logic [31:0] value;
  repeat (24) @(posedge clk);
  u_apb.read(ERM_REG_STATUS, value);
  if (int'(value[11:8]) != review_slots_expected())
    fail($sformatf("STATUS.slots %0d %s, %0d commands taken and %0d retired", value[11:8], when,
                   review_cmd_edges.size(), u_scoreboard.tlast_beats));
endtask

function automatic int review_class_targets(string class_name, ref int targets[$]);
  int class_index;
  class_index = -1;
  for (int index = 0; index < CTL_CLASSES; index++)
    if (ctl_class_name(index) == class_name) class_index = index;
  for (int index = 0; index < CTL_TARGETS; index++)
    if (class_index >= 0 && CTL_CLASS[index] == class_index) targets.push_back(index);
  return targets.size();
endfunction

task automatic review_expect_traffic(int passes);
  int count;
  count = vectors.instr.size();
  for (int pass = 0; pass < passes; pass++) begin
    queue_instrs(0, count);
    expect_instrs(0, count);
  end
endtask

// Bit of the output register that drives m_r_tlast, found by comparing the
// register with the port while a beat waits: TLAST alone, or above or below
// the 16 TUSER bits. -1 when the register matches none of these.
function automatic int review_last_bit(int target);
  logic [127:0] value;
  int           width;
  width = CTL_WIDTH[target];
  value = ctl_read_target(target);
  if (width == 1) return (value[0] === m_r_tlast) ? 0 : -1;
  if (width != ERM_RU_META_W + 1) return -1;
  if (value[ERM_RU_META_W:0] === {m_r_tlast, m_r_tuser[ERM_RU_META_W-1:0]}) return ERM_RU_META_W;
  if (value[ERM_RU_META_W:0] === {m_r_tuser[ERM_RU_META_W-1:0], m_r_tlast}) return 0;
  return -1;
endfunction

// TLAST of the output register flipped while its beat waits on the port.
// The block cannot see it, so the receiver's parity must, and the slot
// must still retire on the real last beat.
task automatic review_out_last();
  int          targets       [$];
  int          flips;
  int          flips_on_last;
  int          target;
  int          last_bit;
  int          found_bit;
  int          parity_before;
  int          changed_before;
  bit          found;
  logic        old_value;
  logic        new_value;
  logic        port_last;

  if (review_class_targets("output_last", targets) != 1) begin
    fail($sformatf("%0d registers for the output register TLAST in the flop list, expected 1",
                   targets.size()));
    return;
  end
  target = targets[0];
  last_bit = -1;
  $display("output register TLAST in %s, %0d bits", ctl_target_name(target), CTL_WIDTH[target]);
  review_expect_traffic(fault_passes);
  u_sink.parity_fatal = 1'b0;
  u_scoreboard.allow_tlast_flip = 1'b1;
  hold_all(1'b0);

  flips = 0;
  flips_on_last = 0;
  while (flips < 40) begin
    repeat (fault_gap_min + u_fault.pick(0, fault_gap_max - fault_gap_min)) @(posedge clk);
    if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) break;
    review_park(flips[0], found);
    if (!found) break;

    // One stalled edge first, so that the sink holds the beat before the flip
    @(posedge clk);
    @(negedge clk);
    found_bit = review_last_bit(target);
    if (found_bit < 0 || (last_bit >= 0 && found_bit != last_bit)) begin
      fail($sformatf("%s %h does not hold TUSER %h and TLAST %b in a known layout",
                     ctl_target_name(target), ctl_read_target(target),
                     m_r_tuser[ERM_RU_META_W-1:0], m_r_tlast));
      break;
    end
    last_bit = found_bit;

    parity_before = u_sink.parity_errors;
    changed_before = u_sink.changed_beats;
    port_last = m_r_tlast;
    $assertcontrol(4, 255, 5);
    ctl_flip_target(target, last_bit, old_value, new_value);
    #1;
    if (new_value !== ~old_value || m_r_tlast !== ~port_last) begin
      fail($sformatf("flip of %s bit %0d at cycle %0d not seen on m_r_tlast (%b to %b, port %b)",
                     ctl_target_name(target), last_bit, cycle, old_value, new_value, m_r_tlast));
      break;
    end
    flips++;
    if (port_last) flips_on_last++;
    repeat (2) @(posedge clk);

    // The sink's random stall can still hold TREADY low in the step, so the
    // step is repeated until the flipped beat is taken
    review_step_beat();
    for (int tries = 0; u_scoreboard.tlast_flips_seen < flips && tries < 16; tries++)
      review_step_beat();
    if (u_sink.parity_errors - parity_before != 1 || u_sink.changed_beats - changed_before != 1)
      fail($sformatf("TLAST flip at cycle %0d: %0d parity errors and %0d changed beats at the sink",
                     cycle, u_sink.parity_errors - parity_before,
                     u_sink.changed_beats - changed_before));
    if (u_scoreboard.tlast_flips_seen != flips)
      fail($sformatf("TLAST flip at cycle %0d: %0d flipped beats taken after %0d flips", cycle,
                     u_scoreboard.tlast_flips_seen, flips));
    u_sink.hold = 1'b0;

    // Seen by the receiver only, never by the block
    expect_reg(ERM_REG_ERRLOG0, 32'd0, "no log after a TLAST flip");
    expect_reg(ERM_REG_CNT_CORR, 32'd0, "nothing corrected after a TLAST flip");
    expect_reg(ERM_REG_CNT_UNCORR, 32'd0, "nothing uncorrected after a TLAST flip");
    u_fault.checkers_on();
  end
  hold_all(1'b0);
  wait_traffic();

  $display("cover: output TLAST flips %0d (bit %0d), %0d of them on a TLAST beat, parity errors %0d",
           flips, last_bit, flips_on_last, u_sink.parity_errors);
  if (flips < 40) fail($sformatf("only %0d of 40 TLAST flips done", flips));
  if (flips_on_last == 0 || flips_on_last == flips)
    fail("TLAST flips did not cover both a last and a middle beat");
  if (u_sink.parity_errors != flips || u_sink.changed_beats != flips ||
      u_scoreboard.tlast_flips_seen != flips)
    fail($sformatf("%0d flips, %0d parity errors, %0d changed beats, %0d flipped beats taken",
                   flips, u_sink.parity_errors, u_sink.changed_beats,
                   u_scoreboard.tlast_flips_seen));
  if (u_sink.reset_value_errors != 0)
    fail($sformatf("%0d cycles with TUSER or TLAST nonzero before the first beat",
                   u_sink.reset_value_errors));
  u_sink.parity_fatal = 1'b1;
  u_scoreboard.allow_tlast_flip = 1'b0;
  review_end_registers(vectors.instr.size() * fault_passes, 0, 0, '0);
endtask

// Every bit of every voted copy that holds the retire valid, retire slot and
// last-beat bit, flipped once. Bit b of copy c is flipped with a TLAST beat
// parked when (b + c) % 3 is 0, with a middle beat parked when it is 1, and
// in free traffic when it is 2, so each bit meets every situation once over
// its three copies. Every flip must be outvoted: the port does not change,
// one repair is counted, and STATUS.slots follows the taken TLAST beats.
task automatic review_retire();
  int          targets  [$];
  int          flips    [3];
  int          total;
  int          copy;
  int          target;
  int          bit_index;
  int          situation;
  bit          found;
  logic        old_value;
  logic        new_value;
  logic        port_valid;
  logic [511:0] port_data;
  logic [ERM_RUSER_W-1:0] port_user;
  logic        port_last;
  string       where;

  if (review_class_targets("retire_voted", targets) == 0 || targets.size() % 3 != 0) begin
    fail($sformatf("%0d voted retire registers in the flop list, expected three copies",
                   targets.size()));
    return;
  end
  total = 0;
  foreach (targets[i]) total += CTL_WIDTH[targets[i]];
  $display("voted retire state: %0d registers, %0d bits, first %s", targets.size(), total,
           ctl_target_name(targets[0]));

  review_expect_traffic(fault_passes);
  hold_all(1'b0);
  flips = '{0, 0, 0};
  for (int index = 0; index < targets.size(); index++) begin
    target = targets[index];
    copy = index % 3;
    bit_index = 0;
    while (bit_index < CTL_WIDTH[target]) begin
      repeat (10 + u_fault.pick(0, 20)) @(posedge clk);
      if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) begin
        fail($sformatf("traffic ended before the flip of %s bit %0d", ctl_target_name(target),
                       bit_index));
        break;
      end
      situation = (bit_index + copy) % 3;
      where = $sformatf("%s bit %0d", ctl_target_name(target), bit_index);

      if (situation != 2) begin
        review_park(situation == 0, found);
        if (!found) continue;
        u_feed_cmd.hold = 1'b1;
        u_feed_a.hold = 1'b1;
        u_feed_b.hold = 1'b1;
        u_feed_c.hold = 1'b1;
        review_check_slots({"before the flip of ", where});
      end
      @(negedge clk);

      port_valid = m_r_tvalid;
      port_data = m_r_tdata;
      port_user = m_r_tuser;
      port_last = m_r_tlast;
      $assertcontrol(4, 255, 5);
      ctl_flip_target(target, bit_index, old_value, new_value);
      if (new_value !== ~old_value) begin
        fail({"flip of ", where, " not stored"});
        break;
      end
      flips[situation]++;
      bit_index++;

      if (situation != 2) begin
        // Parked beat unchanged, then taken, and the slot freed only by a TLAST beat
        for (int wait_cycles = 0; wait_cycles < 4; wait_cycles++) begin
          @(negedge clk);
          if (m_r_tvalid !== port_valid || m_r_tdata !== port_data || m_r_tuser !== port_user ||
              m_r_tlast !== port_last)
            fail({"port changed after the flip of ", where});
        end
        review_check_slots({"after the flip of ", where});
        review_step_beat();
        review_check_slots({"after the beat under the flip of ", where});
        hold_all(1'b0);
      end else begin
        repeat (6) @(posedge clk);
      end

      expect_reg(ERM_REG_ERRLOG0, 32'd0, {"no log after the flip of ", where});
      expect_reg(ERM_REG_CNT_CORR, 32'd1, {"one repair counted for the flip of ", where});
      expect_reg(ERM_REG_CNT_UNCORR, 32'd0, {"no uncorrected event after the flip of ", where});
      u_apb.write(ERM_REG_CNT_CORR, 32'h0);
      u_apb.write(ERM_REG_INT_STATUS, 32'h7);
      u_fault.checkers_on();
    end
  end
  hold_all(1'b0);
  wait_traffic();

  $display("cover: retire flips %0d with a TLAST beat parked, %0d with another beat, %0d free",
           flips[0], flips[1], flips[2]);
  if (flips[0] + flips[1] + flips[2] != total)
    fail($sformatf("%0d of %0d retire flips done", flips[0] + flips[1] + flips[2], total));
  review_end_registers(vectors.instr.size() * fault_passes, 0, 0, '0);
endtask

`include "erm_tb_review_live.svh"

// Block-scaled formats and the bt vote
`include "erm_tb_review_mx.svh"

task automatic run_review();
  string test;
  test = "";
  void'($value$plusargs("review=%s", test));
  case (test)
    "enable": review_enable();
    "regs": review_regs();
    "stage7": review_stage7();
    "preload": review_preload();
    "slot_poison": review_slot_poison();
    "fifo": review_fifo();
    "ctl_state": review_ctl_state();
    "out_last": review_out_last();
    "retire": review_retire();
    "fifo_live": review_fifo_live();
    "out_retire": review_out_retire();
    "out_poison": review_out_poison();
    "slot_records", "drain_table", "b_route", "framing", "rst_sync", "checker", "stage_failed",
        "stage_records":
    review_ctl_class(test);
    "mx_rate": review_mx_rate();
    "mx_scale": review_mx_scale();
    "bt_vote": review_bt_vote();
    default: fail({"unknown review test ", test});
  endcase
endtask
