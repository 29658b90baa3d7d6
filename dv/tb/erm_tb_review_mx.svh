// Block-scaled format and bt vote tests, included into the review tests

`ifdef ERM_TB_MX_TARGETS
`include "erm_tb_mx_targets.svh"
`else
localparam int MX_TARGETS = 1;
localparam int MX_KIND[MX_TARGETS] = '{-1};
localparam int MX_WIDTH[MX_TARGETS] = '{1};
localparam int MX_STAGE[MX_TARGETS] = '{-1};

function automatic string mx_target_name(int index);
  return "none";
endfunction

task automatic mx_flip_target(int index, int bit_index, output logic old_value,
                              output logic new_value);
  old_value = 1'bx;
  new_value = 1'bx;
endtask
`endif

// Target kinds, in the order of erm_mx_targets.py
localparam int MX_KIND_BT = 0;
localparam int MX_KIND_ASKEW = 1;
localparam int MX_KIND_BANK = 2;
localparam int MX_KIND_CELL = 3;
localparam int MX_LIVE_KINDS = 3;

localparam int MX_E2M1_PRODUCTS = 8;
localparam int MX_DETECT_WINDOW = 100;
localparam int MX_REPLAYS_WANTED = 2;
localparam int MX_FLIPS_MAX = 30;
localparam int MX_ENTRY_MAX = 1024;
localparam int MX_A_ROW_MAX = 512;
localparam int MX_HOLD_ROWS = ERM_SLOTS * ERM_ROWS_MAX;
localparam int MX_HALF_LANES = LANES / 2;
localparam int MX_MAX_PASSES = 60;

function automatic string mx_kind_name(int kind);
  case (kind)
    MX_KIND_BT: return "bt vote";
    MX_KIND_ASKEW: return "A scale skew";
    MX_KIND_BANK: return "bank scale";
    MX_KIND_CELL: return "cell scale";
    default: return "?";
  endcase
endfunction

function automatic void mx_targets_of(int kind, ref int targets[$]);
  targets.delete();
  for (int index = 0; index < MX_TARGETS; index++) if (MX_KIND[index] == kind) targets.push_back(index);
endfunction

// Layout of the B packet now in the operand slice: the last B handshake, and
// whether its instruction has bt
bit mx_b_slice_full;
bit mx_b_slice_bt;

always @(posedge clk) begin
  int index;
  mx_b_slice_full <= rst_n && s_b_tvalid && s_b_tready;
  if (rst_n && s_b_tvalid && s_b_tready) begin
    index = instr_of_tag(s_b_tid);
    mx_b_slice_bt <= index >= 0 && cmd_bt(vectors.instr[index].cmd);
  end
end

// First check record and restart after a flip. A record shows in the cycle
// after its check, and cycle has counted on by the time we look, so the
// check fired two counts back.
longint mx_fired;
longint mx_restart_at;
int     mx_restart_slot;
int     mx_restart_row;
logic [ERM_TAG_W-1:0] mx_restart_tag;

always begin
  @(negedge clk);
  #1;
  if (rst_n && mx_fired < 0 && (u_dpas.stg_rec_det != '0 || u_dpas.u_ctl.drn_rec_det))
    mx_fired = cycle - 2;
  if (rst_n && mx_restart_at < 0 && u_dpas.u_ctl.chk_restart_valid) begin
    mx_restart_at   = cycle - 1;
    mx_restart_slot = int'(u_dpas.u_ctl.chk_restart_slot);
    mx_restart_row  = int'(u_dpas.u_ctl.chk_restart_row);
    mx_restart_tag  = review_slot_tag(mx_restart_slot);
  end
end

task automatic mx_watch_reset();
  mx_fired = -1;
  mx_restart_at = -1;
endtask

// Clears the error state between flips
task automatic mx_clear_errors();
  u_apb.write(ERM_REG_ERRLOG0, 32'h1);
  u_apb.write(ERM_REG_INT_STATUS, 32'h7);
  u_apb.write(ERM_REG_PROTO_STATUS, 32'h3FF);
  u_apb.write(ERM_REG_CNT_CORR, 32'h0);
  u_apb.write(ERM_REG_CNT_UNCORR, 32'h0);
endtask

// Queues one more pass of the vectors
task automatic mx_queue_pass(inout int passes);
  queue_instrs(0, vectors.instr.size());
  expect_instrs(0, vectors.instr.size());
  passes++;
endtask

// Waits for the TLAST beat of a tag taken after a cycle
task automatic mx_wait_retired(logic [7:0] tag, longint after);
  for (int waited = 0; waited < 4 * DRAIN_CYCLES; waited++) begin
    foreach (u_scoreboard.beat_cycle[beat_index]) begin
      if (u_scoreboard.beat_cycle[beat_index] > after && u_scoreboard.expected[beat_index].last &&
          u_scoreboard.expected[beat_index].user[ERM_RU_TAG_LSB+:ERM_TAG_W] == tag)
        return;
    end
    @(posedge clk);
  end
  fail($sformatf("instruction of tag %02h not retired after its replay", tag));
endtask

// MXFP4 at full rate. One E2M1 row is LANES x STAGES x 8 products, which is
// 1,024 MACs in the LP build, so the row rate is the share of that peak.
task automatic review_mx_rate();
  int          bad_instrs;
  int          bt_instrs;
  longint      span;
  real         rate;
  real         macs;
  logic [63:0] cmd;

  bad_instrs = 0;
  bt_instrs  = 0;
  foreach (vectors.instr[i]) begin
    cmd = vectors.instr[i].cmd;
    if (cmd_rows(cmd) != 8 || cmd_fmt(cmd) != ERM_FMT_E2M1 || !cmd_mx(cmd)) bad_instrs++;
    if (cmd_bt(cmd)) bt_instrs++;
  end
  if (vectors.instr.size() < RATE_INSTRS || bad_instrs != 0)
    fail($sformatf("rate vectors: %0d instructions, %0d not E2M1 with mx and M = 8",
                   vectors.instr.size(), bad_instrs));
  if (bt_instrs == 0 || bt_instrs == vectors.instr.size())
    fail($sformatf("rate vectors have %0d bt instructions of %0d, both layouts needed", bt_instrs,
                   vectors.instr.size()));
  if (stall != 0 || rstall != 0) fail("the rate test needs +stall=0 and +rstall=0");

  queue_instrs(0, vectors.instr.size());
  expect_instrs(0, vectors.instr.size());
  hold_all(1'b0);
  wait_traffic();

  span = u_scoreboard.last_beat_cycle - u_feed_cmd.first_handshake + 1;
  rate = 100.0 * real'(u_scoreboard.checked) / real'(span);
  macs = rate / 100.0 * real'(LANES * STAGES * MX_E2M1_PRODUCTS);
  $display("rate: %0d rows in %0d cycles", u_scoreboard.checked, span);
  $display("MXFP4 rate: %0.1f MACs/cycle, %0.2f%% of peak (%0d MACs/cycle, %0d bt instructions)",
           macs, rate, LANES * STAGES * MX_E2M1_PRODUCTS, bt_instrs);
  if (rate < RATE_MIN) fail($sformatf("rate below %0.1f%%", RATE_MIN));
  if (u_feed_a.gap_cycles + u_feed_b.gap_cycles + u_feed_c.gap_cycles + u_sink.stall_cycles != 0)
    fail("stalls seen in the rate test");
  check_end_registers(vectors.instr.size(), flags_of(0, vectors.instr.size()), '0);
endtask

// Every bit of every copy of the voted B slice address, flipped once while
// the slice holds a beat of each layout. Each flip must be outvoted and
// counted once in CNT_CORR, with every beat exact and nothing logged.
task automatic review_bt_vote();
  int          targets [$];
  int          total;
  int          done;
  int          passes;
  int          target;
  int          bit_index;
  int          layout;
  int          waited;
  int          per_layout[2];
  logic        old_value;
  logic        new_value;
  logic [31:0] corrected;
  logic [31:0] uncorrected;
  logic [31:0] log0;
  logic [31:0] proto;
  string       where;

  mx_targets_of(MX_KIND_BT, targets);
  if (targets.size() == 0) begin
    fail("no voted B slice address in the flop list of this build");
    return;
  end
  total = 0;
  foreach (targets[i]) begin
    $display("bt vote target %s, %0d bits", mx_target_name(targets[i]), MX_WIDTH[targets[i]]);
    total += 2 * MX_WIDTH[targets[i]];
  end
  if (vectors.proto_expect() != 0) fail("stimulus of the bt vote test has protocol errors");

  passes = 0;
  mx_queue_pass(passes);
  hold_all(1'b0);

  done = 0;
  per_layout = '{0, 0};
  foreach (targets[i]) begin
    for (bit_index = 0; bit_index < MX_WIDTH[targets[i]]; bit_index++) begin
      for (layout = 0; layout < 2; layout++) begin
        target = targets[i];
        repeat (fault_gap_min + u_fault.pick(0, fault_gap_max - fault_gap_min)) @(posedge clk);

        // A beat of the wanted layout in the slice, more traffic when short
        waited = 0;
        forever begin
          @(negedge clk);
          #1;
          if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES &&
              passes < MX_MAX_PASSES)
            mx_queue_pass(passes);
          if (mx_b_slice_full && mx_b_slice_bt == layout[0]) break;
          waited++;
          if (waited > 4000) break;
        end
        if (waited > 4000) begin
          fail($sformatf("no B beat of layout %0d in the slice for 4000 cycles", layout));
          continue;
        end

        $assertcontrol(4, 255, 5);
        mx_flip_target(target, bit_index, old_value, new_value);
        where = $sformatf("%s bit %0d, %s beat, cycle %0d", mx_target_name(target), bit_index,
                          (layout != 0) ? "lane-major" : "stage-major", cycle);
        if (new_value !== ~old_value) begin
          fail($sformatf("flip of %s not stored (%b then %b)", where, old_value, new_value));
          continue;
        end
        done++;
        per_layout[layout]++;

        repeat (8) @(posedge clk);
        u_apb.read(ERM_REG_CNT_CORR, corrected);
        u_apb.read(ERM_REG_CNT_UNCORR, uncorrected);
        u_apb.read(ERM_REG_ERRLOG0, log0);
        u_apb.read(ERM_REG_PROTO_STATUS, proto);
        if (corrected !== 32'd1 || uncorrected !== 32'd0 || log0[0] !== 1'b0 || proto !== 32'd0)
          fail($sformatf(
               "flip of %s: CNT_CORR %0d, CNT_UNCORR %0d, ERRLOG0 %h, PROTO_STATUS %03h, expected one repair and nothing else",
               where, corrected, uncorrected, log0, proto));
        mx_clear_errors();
        u_fault.checkers_on();
      end
    end
  end
  wait_traffic();

  $display("cover: bt vote flips %0d of %0d, stage-major beat %0d, lane-major beat %0d, passes %0d",
           done, total, per_layout[0], per_layout[1], passes);
  if (done != total) fail($sformatf("%0d of %0d bt vote flips done", done, total));
  review_end_registers(vectors.instr.size() * passes, 0, 0, '0);
endtask

// Held B entries of every stage, half and slot, read and flipped by request
event                    mx_store_ev;
int                      mx_store_stage;
int                      mx_store_half;
int                      mx_store_slot;
int                      mx_store_bit;
bit                      mx_store_flip;
int                      mx_store_served;
logic [MX_ENTRY_MAX-1:0] mx_store_value;

for (genvar stage_g = 0; stage_g < STAGES; stage_g++) begin : g_mx_store
  for (genvar half_g = 0; half_g < 2; half_g++) begin : g_half
    for (genvar slot_g = 0; slot_g < ERM_SLOTS; slot_g++) begin : g_slot
      always @(mx_store_ev) begin
        if (mx_store_stage == stage_g && mx_store_half == half_g && mx_store_slot == slot_g) begin
          if (mx_store_flip)
            u_dpas.g_stage[stage_g].u_bhold.g_half[half_g].g_slot[slot_g].bh_entry_q[mx_store_bit] =
                ~u_dpas.g_stage[stage_g].u_bhold.g_half[half_g].g_slot[slot_g].bh_entry_q[mx_store_bit];
          mx_store_value = MX_ENTRY_MAX'(
              u_dpas.g_stage[stage_g].u_bhold.g_half[half_g].g_slot[slot_g].bh_entry_q);
          mx_store_served++;
        end
      end
    end
  end
end

task automatic mx_store_access(int stage, int half, int slot, bit flip, int bit_index,
                               output logic [MX_ENTRY_MAX-1:0] value);
  mx_store_stage = stage;
  mx_store_half = half;
  mx_store_slot = slot;
  mx_store_flip = flip;
  mx_store_bit = bit_index;
  mx_store_served = 0;
  ->mx_store_ev;
  #1;
  if (mx_store_served != 1) fail($sformatf("held B entry %0d/%0d/%0d not served", stage, half, slot));
  value = mx_store_value;
endtask

// Only position where a field of width bits holds value, -1 when none or
// more than one, searched from bit start up
function automatic int mx_find(logic [MX_ENTRY_MAX-1:0] bits, int start, int width, int span,
                               logic [63:0] value);
  int found;
  found = -1;
  for (int offset = start; offset + width <= span; offset++) begin
    logic [63:0] field;
    field = 64'(bits[offset+:64]) & ((64'd1 << width) - 1);
    if (field == value) begin
      if (found >= 0) return -1;
      found = offset;
    end
  end
  return found;
endfunction

// Dword of stage and lane in an LP B packet of either layout
function automatic logic [31:0] mx_b_dword(int index, int stage, int lane);
  tb_beat_t beat;
  if (cmd_bt(vectors.instr[index].cmd)) begin
    beat = vectors.b_beats[vectors.instr[index].b_first+lane/2];
    return beat.data[256*(lane%2)+32*stage+:32];
  end
  beat = vectors.b_beats[vectors.instr[index].b_first+stage];
  return beat.data[32*lane+:32];
endfunction

function automatic logic [7:0] mx_b_scale(int index, int stage, int lane);
  tb_beat_t beat;
  beat = vectors.b_beats[vectors.instr[index].b_first+lane/2];
  return beat.user[16*(lane%2)+8*(stage/4)+:8];
endfunction

// One stored scale flip with the instruction held back from issue: the A
// scale of one row in the hold RAM, or one lane's B scale in the held B
// entry of a stage. An mx row must leave poisoned and logged, and a row
// without mx must leave exact with nothing reported. The flipped bit is
// found by searching the stored word for the scales sent, because the
// documents do not place the scales in it. Earlier passes can leave the same
// operands in another slot, so the word that changed with this packet is
// preferred, and an instruction whose place stays unclear is given up (ok
// clear, no flip).
task automatic mx_stored_flip(bit b_side, int index, output bit ok);
  logic [          63:0] cmd;
  logic [MX_ENTRY_MAX-1:0] bits;
  logic [MX_ENTRY_MAX-1:0] earlier       [MX_HOLD_ROWS];
  logic [          63:0] want;
  logic [          31:0] log0;
  logic [          31:0] log1;
  logic [          31:0] uncorrected;
  logic [          31:0] corrected;
  int                    row;
  int                    stage;
  int                    half;
  int                    place;
  int                    places;
  int                    changed;
  int                    offset;
  int                    lane;
  int                    flip_bit;
  int                    sent_before;
  int                    poison_before;
  int                    poisoned;
  bit                    same;
  tb_beat_t              beat;
  string                 where;

  ok = 1'b0;
  cmd = vectors.instr[index].cmd;
  row = u_fault.pick(0, cmd_rows(cmd) - 1);
  stage = u_fault.pick(0, STAGES - 1);
  half = u_fault.pick(0, 1);
  lane = MX_HALF_LANES * half + u_fault.pick(0, MX_HALF_LANES - 1);
  beat = vectors.a_beats[vectors.instr[index].a_first+row];

  // Stored words before the packet
  @(negedge clk);
  if (b_side)
    for (int slot = 0; slot < ERM_SLOTS; slot++) mx_store_access(stage, half, slot, 1'b0, 0, earlier[slot]);
  else
    for (int addr = 0; addr < MX_HOLD_ROWS; addr++)
      earlier[addr] = MX_ENTRY_MAX'(u_dpas.u_ctl.u_stage_buf.u_a_ram.ram_mem[addr]);

  // Everything but the operand that would let the instruction issue
  sent_before = b_side ? u_feed_b.sent : u_feed_a.sent;
  if (b_side) u_feed_a.hold = 1'b1;
  else u_feed_b.hold = 1'b1;
  queue_instrs(index, 1);
  expect_instrs(index, 1);
  while ((b_side ? u_feed_b.sent - sent_before : u_feed_a.sent - sent_before) <
         (b_side ? vectors.instr[index].b_count : vectors.instr[index].a_count))
    @(posedge clk);
  repeat (8) @(posedge clk);
  @(negedge clk);

  // The word of this packet: the only one that holds its data, or the only
  // one of those that changed
  place = -1;
  places = 0;
  changed = 0;
  for (int candidate = 0; candidate < (b_side ? ERM_SLOTS : MX_HOLD_ROWS); candidate++) begin
    if (b_side) begin
      mx_store_access(stage, half, candidate, 1'b0, 0, bits);
      same = 1'b1;
      for (int k = 0; k < MX_HALF_LANES; k++)
        if (bits[32*k+:32] !== mx_b_dword(index, stage, MX_HALF_LANES * half + k)) same = 1'b0;
    end else begin
      bits = MX_ENTRY_MAX'(u_dpas.u_ctl.u_stage_buf.u_a_ram.ram_mem[candidate]);
      same = bits[A_W-1:0] === beat.data[A_W-1:0];
    end
    if (same) begin
      places++;
      if (bits !== earlier[candidate]) begin
        changed++;
        place = candidate;
      end else if (changed == 0) begin
        place = candidate;
      end
    end
  end
  if (places == 0)
    fail($sformatf("%s packet of instruction %0d not found in %s", b_side ? "B" : "A", index,
                   b_side ? "the held B store" : "the A hold RAM"));
  if (places > 1 && changed != 1) place = -1;

  // Scale bytes above the data, found by value
  offset = -1;
  if (place >= 0 && b_side) begin
    mx_store_access(stage, half, place, 1'b0, 0, bits);
    want = '0;
    for (int k = 0; k < MX_HALF_LANES; k++)
      want[8*k+:8] = mx_b_scale(index, stage, MX_HALF_LANES * half + k);
    offset = mx_find(bits, MX_HALF_LANES * 32, 8 * MX_HALF_LANES, MX_ENTRY_MAX, want);
  end else if (place >= 0) begin
    bits = MX_ENTRY_MAX'(u_dpas.u_ctl.u_stage_buf.u_a_ram.ram_mem[place]);
    offset = mx_find(bits, A_W, ERM_A_USER_W, MX_A_ROW_MAX, 64'(beat.user[ERM_A_USER_W-1:0]));
  end

  if (offset >= 0) begin
    $assertcontrol(4, 255, 5);
    if (b_side) begin
      flip_bit = offset + 8 * (lane % MX_HALF_LANES) + u_fault.pick(0, 7);
      mx_store_access(stage, half, place, 1'b1, flip_bit, bits);
      where = $sformatf("B scale of lane %0d in the held B entry of stage %0d, slot %0d, bit %0d",
                        lane, stage, place, flip_bit);
    end else begin
      flip_bit = offset + 8 * (stage / 4) + u_fault.pick(0, 7);
      u_dpas.u_ctl.u_stage_buf.u_a_ram.ram_mem[place][flip_bit] =
          ~u_dpas.u_ctl.u_stage_buf.u_a_ram.ram_mem[place][flip_bit];
      where = $sformatf("A scale of row %0d in the A hold RAM, address %0d, bit %0d", row, place,
                        flip_bit);
    end
    ok = 1'b1;
  end

  poison_before = u_scoreboard.poison_tolerated;
  u_feed_a.hold = 1'b0;
  u_feed_b.hold = 1'b0;
  wait_traffic();
  if (!ok) return;

  poisoned = u_scoreboard.poison_tolerated - poison_before;
  u_apb.read(ERM_REG_ERRLOG0, log0);
  u_apb.read(ERM_REG_ERRLOG1, log1);
  u_apb.read(ERM_REG_CNT_UNCORR, uncorrected);
  u_apb.read(ERM_REG_CNT_CORR, corrected);
  $display("%s flip of the %s: %0d rows poisoned, ERRLOG0 %h ERRLOG1 %h, CNT_UNCORR %0d",
           cmd_mx(cmd) ? "mx" : "plain", where, poisoned, log0, log1, uncorrected);

  if (cmd_mx(cmd)) begin
    if (poisoned == 0) fail($sformatf("no row poisoned after the flip of the %s", where));
    if (!log0[0] || log0[12:8] !== 5'(b_side ? ERM_CHK_BPAR : ERM_CHK_APAR) ||
        log0[31:24] !== cmd_tag(cmd))
      fail($sformatf("ERRLOG0 %h after the flip of the %s, expected type %0d and tag %02h", log0,
                     where, b_side ? ERM_CHK_BPAR : ERM_CHK_APAR, cmd_tag(cmd)));
    if (!b_side && log0[22:20] !== 3'(row))
      fail($sformatf("ERRLOG0 %h after the flip of the %s, expected row %0d", log0, where, row));
    if (b_side && (log1[3:0] !== 4'(stage) || log1[11:8] !== 4'(lane)))
      fail($sformatf("ERRLOG1 %h after the flip of the %s, expected stage %0d lane %0d", log1,
                     where, stage, lane));
    if (uncorrected == 0) fail($sformatf("CNT_UNCORR 0 after the flip of the %s", where));
  end else begin
    if (poisoned != 0 || log0[0] || uncorrected != 0 || corrected != 0)
      fail($sformatf("flip of the %s on a row without mx was reported", where));
  end
  mx_clear_errors();
  u_fault.checkers_on();
endtask

// Scale flips of a mixed mx stream. Live flips in the A scale skew, the bank
// scales and the lane cells must be replayed or have no effect, and stored
// flips in the A hold RAM and the held B store must poison an mx row.
task automatic review_mx_scale();
  int          targets        [MX_LIVE_KINDS][$];
  int          flips          [MX_LIVE_KINDS];
  int          replayed       [MX_LIVE_KINDS];
  int          stored         [2][2];
  int          passes;
  int          kind;
  int          target;
  int          bit_index;
  int          latency;
  int          worst;
  int          index;
  int          tries;
  int          single;
  int          replays_before;
  logic        old_value;
  logic        new_value;
  logic [ 7:0] tag;
  logic [31:0] value;
  bit          ok;
  bit          seen;
  string       where;

  for (int k = 0; k < MX_LIVE_KINDS; k++) begin
    mx_targets_of(MX_KIND_ASKEW + k, targets[k]);
    $display("%s: %0d registers", mx_kind_name(MX_KIND_ASKEW + k), targets[k].size());
    if (targets[k].size() == 0)
      fail($sformatf("no %s register in the flop list of this build", mx_kind_name(MX_KIND_ASKEW + k)));
    flips[k] = 0;
    replayed[k] = 0;
  end
  if (vectors.proto_expect() != 0) fail("stimulus of the scale flip test has protocol errors");
  if (rstall != 0) fail("the result port must always be ready in a fault test");

  // Live flips on busy traffic, each kind in turn until it has its replays
  // or its flips are used up. Traffic is topped up as it runs low.
  passes = 0;
  for (int pass = 0; pass < fault_passes; pass++) mx_queue_pass(passes);
  u_scoreboard.allow_poison = 1'b0;
  hold_all(1'b0);
  worst = 0;
  kind = 0;
  forever begin
    bit more;
    more = 1'b0;
    for (int k = 0; k < MX_LIVE_KINDS; k++)
      if (targets[k].size() != 0 && replayed[k] < MX_REPLAYS_WANTED && flips[k] < MX_FLIPS_MAX)
        more = 1'b1;
    if (!more || passes >= MX_MAX_PASSES) break;
    repeat (fault_gap_min + u_fault.pick(0, fault_gap_max - fault_gap_min)) @(posedge clk);
    if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) mx_queue_pass(passes);
    kind = (kind + 1) % MX_LIVE_KINDS;
    if (targets[kind].size() == 0 || replayed[kind] >= MX_REPLAYS_WANTED || flips[kind] >= MX_FLIPS_MAX)
      continue;
    target = targets[kind][u_fault.pick(0, targets[kind].size() - 1)];
    bit_index = u_fault.pick(0, MX_WIDTH[target] - 1);

    @(negedge clk);
    #1;
    mx_watch_reset();
    $assertcontrol(4, 255, 5);
    mx_flip_target(target, bit_index, old_value, new_value);
    where = $sformatf("%s bit %0d at cycle %0d", mx_target_name(target), bit_index, cycle);
    if (new_value !== ~old_value) begin
      fail($sformatf("flip of %s not stored (%b then %b)", where, old_value, new_value));
      continue;
    end
    flips[kind]++;

    repeat (MX_DETECT_WINDOW) @(posedge clk);
    if (mx_restart_at < 0) begin
      if (mx_fired >= 0) fail($sformatf("flip of %s detected without a restart", where));
      u_fault.checkers_on();
      continue;
    end

    // The replayed row leaves exact (the scoreboard checks it) and in time
    tag = mx_restart_tag;
    seen = 1'b0;
    foreach (u_scoreboard.beat_cycle[beat_index]) begin
      tb_result_t beat;
      beat = u_scoreboard.expected[beat_index];
      if (!seen && u_scoreboard.beat_cycle[beat_index] > mx_fired &&
          beat.user[ERM_RU_TAG_LSB+:ERM_TAG_W] == tag &&
          int'(beat.user[ERM_RU_ROW_LSB+:ERM_ROW_W]) == mx_restart_row) begin
        latency = int'(u_scoreboard.beat_cycle[beat_index] - mx_fired);
        seen = 1'b1;
      end
    end
    if (!seen) begin
      fail($sformatf("replayed row %0d of tag %02h after the flip of %s not seen in %0d cycles",
                     mx_restart_row, tag, where, MX_DETECT_WINDOW));
    end else begin
      $display("%s flip of %s: replayed row %0d of tag %02h, %0d cycles after the check fired",
               mx_kind_name(MX_KIND_ASKEW + kind), where, mx_restart_row, tag, latency);
      if (latency > REVIEW_REPLAY_LIMIT)
        fail($sformatf("replay latency %0d above %0d", latency, REVIEW_REPLAY_LIMIT));
      if (latency > worst) worst = latency;
      replayed[kind]++;
    end

    // The replayed instruction retires before the next flip, so that no
    // flip lands in an instruction already replayed
    if (seen) mx_wait_retired(tag, mx_fired);
    u_fault.checkers_on();
  end
  wait_traffic();

  u_apb.read(ERM_REG_CNT_CORR, value);
  replays_before = replayed[0] + replayed[1] + replayed[2];
  if (value !== unsigned'(replays_before))
    fail($sformatf("CNT_CORR %0d after %0d replays", value, replays_before));
  expect_reg(ERM_REG_CNT_UNCORR, 32'h0, "no uncorrected event after the live flips");
  expect_reg(ERM_REG_ERRLOG0, 32'h0, "no log after the live flips");
  for (int k = 0; k < MX_LIVE_KINDS; k++) begin
    $display("cover: %s flips %0d, replayed %0d", mx_kind_name(MX_KIND_ASKEW + k), flips[k],
             replayed[k]);
    if (replayed[k] == 0)
      fail($sformatf("no %s flip replayed in %0d flips", mx_kind_name(MX_KIND_ASKEW + k), flips[k]));
  end
  $display("replay latency: worst %0d cycles (limit %0d)", worst, REVIEW_REPLAY_LIMIT);
  mx_clear_errors();

  // Stored flips, one instruction at a time on a quiet block, mx rows and
  // rows without mx on both sides
  u_scoreboard.allow_poison = 1'b1;
  stored = '{'{0, 0}, '{0, 0}};
  tries = 0;
  single = 0;
  while ((stored[0][0] < 2 || stored[0][1] < 1 || stored[1][0] < 2 || stored[1][1] < 1) &&
         tries < 100) begin
    bit b_side;
    bit want_mx;
    tries++;
    b_side  = stored[0][0] + stored[0][1] > stored[1][0] + stored[1][1];
    want_mx = stored[b_side][0] < 2;
    index   = u_fault.pick(0, vectors.instr.size() - 1);
    if (cmd_mx(vectors.instr[index].cmd) != want_mx) continue;
    mx_stored_flip(b_side, index, ok);
    single++;
    if (ok) stored[b_side][want_mx ? 0 : 1]++;
  end
  $display("cover: stored flips, A mx %0d, A plain %0d, B mx %0d, B plain %0d, in %0d tries",
           stored[0][0], stored[0][1], stored[1][0], stored[1][1], single);
  if (stored[0][0] < 2 || stored[0][1] < 1 || stored[1][0] < 2 || stored[1][1] < 1)
    fail("too few stored scale flips placed");
  expect_reg(ERM_REG_STATUS, 32'h1, "idle after traffic");
  expect_reg(ERM_REG_CNT_RETIRED, unsigned'(vectors.instr.size() * passes + single),
             "retired count");
  expect_reg(ERM_REG_PROTO_STATUS, 32'h0, "protocol errors");
  u_apb.read(ERM_REG_FLAGS, value);
  if ((value[ERM_FLAG_W-1:0] & ~flags_of(0, vectors.instr.size())) != '0 || value[31:ERM_FLAG_W] != '0)
    fail($sformatf("FLAGS %h beyond the vectors' %h", value, flags_of(0, vectors.instr.size())));
endtask
