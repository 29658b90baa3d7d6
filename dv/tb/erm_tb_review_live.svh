// Review tests of live result FIFO words and of the output register's retire bits

// The flop lists give 598 bits per FIFO word in LP and 310 in DP, data first
localparam int REVIEW_FIFO_WORD_W = REVIEW_DP ? 310 : 598;
localparam int REVIEW_LIVE_FLIPS = 24;
localparam int REVIEW_LIVE_WAIT = 2000;
localparam int REVIEW_LIVE_SETTLE = 100;
localparam int REVIEW_RETIRE_TURNS = 30;
localparam int REVIEW_RETIRE_SEARCH = 80;
localparam int REVIEW_POISON_TURNS = 12;

// Result FIFO occupancy model
int fifo_model_address  [$];
int fifo_model_beat     [$];
int fifo_model_accepted;
int fifo_model_taken;
int fifo_model_errors;
int fifo_model_last;
int fifo_model_jumps;
bit fifo_model_on;

// Port view of the beat under a flip
int live_watch;
bit live_seen;
bit live_seen_poison;
bit live_seen_error;

initial begin
  fifo_model_accepted = 0;
  fifo_model_taken = 0;
  fifo_model_errors = 0;
  fifo_model_last = ERM_FIFO_ROWS - 1;
  fifo_model_jumps = 0;
  fifo_model_on = 1'b0;
  live_watch = -1;
end

// Address of the word that holds an expected beat, searched from the word
// after the last one found, -1 when no word holds it
function automatic int review_fifo_find(int beat);
  int address;
  for (int offset = 1; offset <= ERM_FIFO_ROWS; offset++) begin
    address = (fifo_model_last + offset) % ERM_FIFO_ROWS;
    if (u_dpas.u_ctl.u_drain.u_fifo_ram.ram_mem[address][REVIEW_FIFO_DATA_W-1:0] ===
        u_scoreboard.expected[beat].data[REVIEW_FIFO_DATA_W-1:0])
      return address;
  end
  return -1;
endfunction

// The drain's write, read and bypass strobes are followed in the middle of
// each cycle. Every row taken at the drain is the next expected beat, and the
// words written and not yet read must always number drn_ram_cnt. We do not
// assume how the drain addresses the RAM, so a word written at the last edge
// is looked up by its data.
always @(negedge clk) begin
  int address;
  if (!rst_n) begin
    fifo_model_address.delete();
    fifo_model_beat.delete();
    fifo_model_accepted = 0;
    fifo_model_last = ERM_FIFO_ROWS - 1;
  end else if (fifo_model_on) begin
    if (fifo_model_address.size() != int'(u_dpas.u_ctl.u_drain.drn_ram_cnt)) begin
      if (fifo_model_errors < 4)
        $display(
            "ERROR: cycle %0d: FIFO model holds %0d words, drn_ram_cnt is %0d",
            cycle,
            fifo_model_address.size(),
            u_dpas.u_ctl.u_drain.drn_ram_cnt
        );
      fifo_model_errors++;
    end

    // Words written at the last edge
    foreach (fifo_model_address[p]) begin
      if (fifo_model_address[p] >= 0) continue;
      address = review_fifo_find(fifo_model_beat[p]);
      if (address < 0) begin
        if (fifo_model_errors < 4)
          $display(
              "ERROR: cycle %0d: no result FIFO word holds beat %0d", cycle, fifo_model_beat[p]
          );
        fifo_model_errors++;
        continue;
      end
      if (address != (fifo_model_last + 1) % ERM_FIFO_ROWS) fifo_model_jumps++;
      fifo_model_address[p] = address;
      fifo_model_last = address;
    end

    // Read and write at the next edge
    if (u_dpas.u_ctl.u_drain.drn_ram_re && fifo_model_address.size() != 0) begin
      void'(fifo_model_address.pop_front());
      void'(fifo_model_beat.pop_front());
    end
    if (u_dpas.u_ctl.u_drain.drn_ram_we && !u_dpas.u_ctl.u_drain.drn_byp) begin
      fifo_model_address.push_back(-1);
      fifo_model_beat.push_back(fifo_model_accepted);
    end
    if (u_dpas.u_ctl.u_drain.drn_ram_we || u_dpas.u_ctl.u_drain.drn_byp) fifo_model_accepted++;
  end
end

// Beats taken on the port since reset, and what the watched beat looked like
always @(posedge clk) begin
  if (!rst_n) begin
    fifo_model_taken = 0;
  end else begin
    if (m_r_tvalid && fifo_model_taken == live_watch) begin
      if (u_dpas.u_ctl.u_drain.drn_fifo_err) live_seen_error = 1'b1;
      if (m_r_tready) begin
        live_seen = 1'b1;
        live_seen_poison = m_r_tuser[ERM_RU_POISON_BIT];
      end
    end
    if (m_r_tvalid && m_r_tready) fifo_model_taken++;
  end
end

function automatic int review_last_beat_of(int beat);
  return beat - u_scoreboard.expected_row[beat] +
      vectors.instr[u_scoreboard.expected_instr[beat]].r_count - 1;
endfunction

// A beat whose poisoning leaves the flags of the beats after it known, in an
// instruction that starts after the last window
function automatic bit review_live_fits(int beat, int window_end);
  int row;
  row = u_scoreboard.expected_row[beat];
  if (beat - row <= window_end) return 1'b0;
  if (u_scoreboard.expected[beat].user[ERM_RU_POISON_BIT]) return 1'b0;
  if (beat == review_last_beat_of(beat)) return 1'b1;
  if (row == 0) return review_flags(u_scoreboard.expected[beat]) == '0;
  return review_flags(u_scoreboard.expected[beat]) == review_flags(u_scoreboard.expected[beat-1]);
endfunction

// Single bits of result FIFO words that are written and not yet read, one
// flip per instruction. The port is stalled until the FIFO holds a number of
// words, a live word is picked from the occupancy model, and the port is let
// go. The beat must leave poisoned, be logged as a result FIFO event and be
// counted as uncorrected, with no replay.
task automatic review_fifo_live();
  int                     landed;
  int                     data_flips;
  int                     upper_flips;
  int                     deepest;
  int                     most_words;
  int                     want;
  int                     window_end;
  int                     candidates   [$];
  int                     position;
  int                     address;
  int                     beat;
  int                     row;
  int                     last_beat;
  int                     bit_index;
  int                     words;
  int                     settled;
  logic                   old_bit;
  logic                   new_bit;
  logic  [ERM_FLAG_W-1:0] flags;
  logic  [          31:0] value;
  logic  [          31:0] expected_log;
  logic  [          31:0] count;
  string                  where;

  // Outcomes
  int                     poisoned;
  int                     detected;
  int                     logged;
  int                     counted;
  int                     lanes_seen   [int];

  review_expect_traffic(fault_passes);
  fifo_model_on = 1'b1;
  hold_all(1'b0);
  u_sink.hold = 1'b1;

  landed = 0;
  data_flips = 0;
  upper_flips = 0;
  deepest = 0;
  most_words = 0;
  poisoned = 0;
  detected = 0;
  logged = 0;
  counted = 0;
  window_end = -1;
  while (landed < REVIEW_LIVE_FLIPS) begin
    if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) begin
      fail($sformatf("traffic ended after %0d result FIFO flips", landed));
      break;
    end

    // Port stalled until enough words wait. Ten slots of short instructions
    // can hold fewer words than we want, so a FIFO that has stopped growing
    // for REVIEW_LIVE_SETTLE cycles is taken as it is.
    want = 6 + u_fault.pick(0, 26);
    position = -1;
    words = 0;
    settled = 0;
    u_sink.hold = 1'b1;
    for (int waited = 0; waited < REVIEW_LIVE_WAIT && position < 0; waited++) begin
      @(negedge clk);
      #1;
      if (fifo_model_address.size() > most_words) most_words = fifo_model_address.size();
      if (fifo_model_address.size() == words) settled++;
      else settled = 0;
      words = fifo_model_address.size();
      if (words < want && !(settled >= REVIEW_LIVE_SETTLE && words >= 2)) continue;
      candidates.delete();
      foreach (fifo_model_address[p])
      if (fifo_model_address[p] >= 0 && review_live_fits(fifo_model_beat[p], window_end))
        candidates.push_back(p);
      if (candidates.size() == 0) begin
        review_step_beat();
        continue;
      end
      position = candidates[u_fault.pick(0, candidates.size()-1)];
    end
    if (position < 0) begin
      fail($sformatf("no live result FIFO word to flip with %0d words wanted", want));
      break;
    end

    // The word must still hold its beat when we flip it
    address = fifo_model_address[position];
    beat = fifo_model_beat[position];
    words = fifo_model_address.size();
    if (u_dpas.u_ctl.u_drain.u_fifo_ram.ram_mem[address][REVIEW_FIFO_DATA_W-1:0] !==
        u_scoreboard.expected[beat].data[REVIEW_FIFO_DATA_W-1:0]) begin
      fail($sformatf("FIFO model: word %0d does not hold beat %0d", address, beat));
      break;
    end
    if (landed % 2 == 0) bit_index = u_fault.pick(0, REVIEW_FIFO_DATA_W - 1);
    else bit_index = u_fault.pick(REVIEW_FIFO_DATA_W, REVIEW_FIFO_WORD_W - 1);
    $assertcontrol(4, 255, 5);
    old_bit = u_dpas.u_ctl.u_drain.u_fifo_ram.ram_mem[address][bit_index];
    u_dpas.u_ctl.u_drain.u_fifo_ram.ram_mem[address][bit_index] ^= 1'b1;
    new_bit = u_dpas.u_ctl.u_drain.u_fifo_ram.ram_mem[address][bit_index];
    if ($isunknown(old_bit) || new_bit !== ~old_bit) begin
      fail($sformatf("flip of FIFO word %0d bit %0d not stored", address, bit_index));
      break;
    end
    live_watch = beat;
    live_seen = 1'b0;
    live_seen_poison = 1'b0;
    live_seen_error = 1'b0;

    // Poisoned at the read, so it adds no flags
    row = u_scoreboard.expected_row[beat];
    last_beat = review_last_beat_of(beat);
    flags = (row == 0) ? '0 : review_flags(u_scoreboard.expected[beat-1]);
    u_scoreboard.expected[beat].data = '0;
    u_scoreboard.expected[beat].user[ERM_RU_POISON_BIT] = 1'b1;
    u_scoreboard.expected[beat].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W] = flags;
    landed++;
    if (bit_index < REVIEW_FIFO_DATA_W) data_flips++;
    else upper_flips++;
    if (position > deepest) deepest = position;
    where = $sformatf(
        "FIFO flip %0d (word %0d bit %0d, beat %0d, tag %02h row %0d)",
        landed,
        address,
        bit_index,
        beat,
        u_scoreboard.expected[beat].user[ERM_RU_TAG_LSB+:ERM_TAG_W],
        row
    );
    $display("%s: %0d words live, %0d ahead of it", where, words, position);

    u_sink.hold = 1'b0;
    for (int waited = 0; u_scoreboard.next <= last_beat; waited++) begin
      if (waited > REVIEW_DRAIN_LIMIT) begin
        fail({"instruction not complete after ", where});
        break;
      end
      @(posedge clk);
    end
    u_sink.hold = 1'b1;
    repeat (4) @(posedge clk);

    // Port: the beat leaves poisoned, the drain reports its read error
    if (live_seen && live_seen_poison) poisoned++;
    else fail({"beat not poisoned at the port after ", where});
    if (live_seen_error) detected++;
    else fail({"no result FIFO read error while the beat waited, ", where});
    live_watch = -1;

    // Logged at the drain as a result FIFO event, counted, no replay
    expected_log = 32'h1;
    expected_log[12:8] = 5'(ERM_CHK_FIFOPAR);
    expected_log[22:20] = 3'(row);
    expected_log[31:24] = u_scoreboard.expected[beat].user[ERM_RU_TAG_LSB+:ERM_TAG_W];
    u_apb.read(ERM_REG_ERRLOG0, value);
    if ((value & 32'hFFF0_FFFF) === expected_log) begin
      u_apb.read(ERM_REG_ERRLOG1, value);
      if (value[3:0] === ERM_LOG_STAGE_DRAIN && value[31:12] === '0 && value[7:4] === '0) begin
        logged++;
        if (lanes_seen.exists(int'(value[11:8]))) lanes_seen[int'(value[11:8])]++;
        else lanes_seen[int'(value[11:8])] = 1;
      end else begin
        fail($sformatf("ERRLOG1 %h, expected stage 8, %s", value, where));
      end
    end else begin
      fail($sformatf("ERRLOG0 %h, expected %h with any slot, %s", value, expected_log, where));
    end
    u_apb.read(ERM_REG_CNT_UNCORR, count);
    if (count == unsigned'(landed)) counted++;
    else fail($sformatf("CNT_UNCORR %0d, expected %0d, %s", count, landed, where));
    expect_reg(ERM_REG_CNT_CORR, 32'd0, {"no replay for a result FIFO error, ", where});
    expect_reg(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_UNCORR, {"uncorrected interrupt, ", where});
    review_clear_log();
    u_fault.checkers_on();
    window_end = last_beat;
  end
  hold_all(1'b0);
  wait_traffic();
  fifo_model_on = 1'b0;

  $display(
      "cover: result FIFO live flips %0d, in data %0d, in parity and TUSER %0d, most words %0d, deepest %0d",
      landed, data_flips, upper_flips, most_words, deepest);
  $display(
      "result FIFO live flips: landed %0d (minimum %0d), poisoned at the port %0d, read errors %0d, logged %0d, counted %0d",
      landed, REVIEW_LIVE_FLIPS, poisoned, detected, logged, counted);
  foreach (lanes_seen[lane])
    $display("result FIFO events logged with lane %0d: %0d", lane, lanes_seen[lane]);
  $display("FIFO model: %0d words written out of address order", fifo_model_jumps);
  if (fifo_model_errors != 0)
    fail($sformatf("FIFO occupancy model failed %0d times", fifo_model_errors));
  if (landed < REVIEW_LIVE_FLIPS)
    fail($sformatf(
         "only %0d result FIFO flips landed in live words, minimum %0d", landed, REVIEW_LIVE_FLIPS
         ));
  review_end_registers(vectors.instr.size() * fault_passes, 0, landed, '0);
endtask

// Stops the sink with the expected beat of the given index on the port
task automatic review_park_beat(int index, output bit found);
  u_sink.hold = 1'b1;
  found = 1'b0;
  repeat (2) @(posedge clk);
  for (int beats = 0; beats < 400; beats++) begin
    @(negedge clk);
    if (u_scoreboard.next > index) return;
    if (m_r_tvalid && u_scoreboard.next == index) begin
      found = 1'b1;
      return;
    end
    if (m_r_tvalid) review_step_beat();
  end
endtask

// The poison and flag bits of the output register feed the retire without a
// vote. Each is flipped with a TLAST beat parked, on plain instructions and on
// instructions whose replay has just started. The receiver must see the flip,
// no beat or slot may change, and FLAGS and CNT_CORR are read after the retire
// of that one instruction. Turns go poison, nv, of, uf, nx in rounds of five.
// Plain rounds look for a flag at 0 (rounds 0 and 4) or at 1 (round 2), and
// replayed rounds take the flags the instruction has.
task automatic review_out_retire();
  int                     targets           [$];
  int                     target;
  int                     last_bit;
  int                     found_bit;
  int                     meta_low;
  int                     field;
  int                     round;
  int                     kind;
  int                     index;
  int                     slot;
  int                     row;
  int                     flips;
  int                     parity_before;
  int                     changed_before;
  int                     clear_from;
  int                     expected_corr;
  bit                     replayed;
  bit                     want_set;
  bit                     found;
  logic                   old_value;
  logic                   new_value;
  logic  [ ERM_TAG_W-1:0] tag;
  logic  [ERM_FLAG_W-1:0] model_flags;
  logic  [ERM_FLAG_W-1:0] bit_mask;
  logic  [          31:0] value;
  logic  [          31:0] flags_seen;
  logic  [          31:0] corr_seen;
  logic  [          31:0] retired_before;
  logic  [          31:0] retired_seen;
  string                  where;

  // Stimulus, by flag and direction on plain and replayed instructions
  int                     poison_plain;
  int                     poison_replayed;
  int                     flag_up           [2] [ERM_FLAG_W];
  int                     flag_down         [2] [ERM_FLAG_W];
  int                     ups               [2];
  int                     downs             [2];

  // Outcomes left open by the interface document
  int                     down_kept;
  int                     down_lost;

  if (review_class_targets("output_last", targets) != 1) begin
    fail($sformatf(
         "%0d registers for the output register TLAST in the flop list, expected 1", targets.size()
         ));
    return;
  end
  target = targets[0];
  if (CTL_WIDTH[target] != ERM_RU_META_W + 1) begin
    fail($sformatf(
         "%s has %0d bits, expected TUSER 15:0 and TLAST together",
         ctl_target_name(
             target
         ),
         CTL_WIDTH[target]
         ));
    return;
  end
  last_bit = -1;
  review_expect_traffic(fault_passes);
  u_sink.parity_fatal = 1'b0;
  hold_all(1'b0);

  poison_plain = 0;
  poison_replayed = 0;
  flag_up = '{default: 0};
  flag_down = '{default: 0};
  down_kept = 0;
  down_lost = 0;
  flips = 0;
  kind = 0;
  clear_from = 0;
  for (int turn = 0; turn < REVIEW_RETIRE_TURNS; turn++) begin
    field = turn % (ERM_FLAG_W + 1);
    round = turn / (ERM_FLAG_W + 1);
    replayed = (round % 2) == 1;
    want_set = round != 2;
    repeat (fault_gap_min + u_fault.pick(0, fault_gap_max - fault_gap_min)) @(posedge clk);
    if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) begin
      fail($sformatf("traffic ended after %0d of %0d retire bit flips", turn, REVIEW_RETIRE_TURNS));
      break;
    end

    // Park the TLAST beat of a replayed instruction, or a plain TLAST beat
    // whose flag has the value we want to flip away from
    found = 1'b0;
    if (replayed) begin
      u_fault.start_replay(u_fault.live_kind(kind), slot, tag, row);
      kind = (kind + 1) % u_fault.LIVE_KINDS;
      if (slot < 0) begin
        fail("no replay started for a retire bit flip");
        break;
      end
      index = u_fault.beat_index(tag, row);
      if (index < 0) begin
        fail($sformatf("no beat left for tag %02h row %0d after its replay started", tag, row));
        break;
      end
      index = review_last_beat_of(index);
      review_park_beat(index, found);
    end else begin
      for (int tries = 0; tries < REVIEW_RETIRE_SEARCH; tries++) begin
        review_park(1'b1, found);
        if (!found) break;
        index = u_scoreboard.next;
        model_flags = review_flags(u_scoreboard.expected[index]);
        if (field == 0 || model_flags[field-1] == !want_set || tries == REVIEW_RETIRE_SEARCH - 1)
          break;
        review_step_beat();
      end
    end
    if (!found) begin
      fail($sformatf("no TLAST beat parked for retire bit flip %0d", turn));
      break;
    end

    // One stalled edge, so that the sink holds the beat before the flip
    @(posedge clk);
    @(negedge clk);
    if (u_scoreboard.next != index || !m_r_tlast) begin
      fail($sformatf("beat %0d parked, expected the TLAST beat %0d", u_scoreboard.next, index));
      break;
    end
    found_bit = review_last_bit(target);
    if (found_bit < 0 || (last_bit >= 0 && found_bit != last_bit)) begin
      fail($sformatf(
           "%s %h does not hold TUSER %h and TLAST %b in a known layout",
           ctl_target_name(
               target
           ),
           ctl_read_target(
               target
           ),
           m_r_tuser[ERM_RU_META_W-1:0],
           m_r_tlast
           ));
      break;
    end
    last_bit = found_bit;
    meta_low = (last_bit == ERM_RU_META_W) ? 0 : 1;

    // FLAGS and the counters start clean for this instruction
    u_apb.write(ERM_REG_FLAGS, 32'hF);
    u_apb.write(ERM_REG_INT_STATUS, 32'h7);
    expect_reg(ERM_REG_CNT_CORR, 32'd0, "corrected count before the retire");
    expect_reg(ERM_REG_CNT_UNCORR, 32'd0, "uncorrected count before the retire");
    u_apb.read(ERM_REG_CNT_RETIRED, retired_before);
    @(negedge clk);

    model_flags = review_flags(u_scoreboard.expected[index]);
    parity_before = u_sink.parity_errors;
    changed_before = u_sink.changed_beats;
    $assertcontrol(4, 255, 5);
    ctl_flip_target(target, meta_low + field, old_value, new_value);
    #1;
    if (new_value !== ~old_value || m_r_tuser[field] !== new_value) begin
      fail($sformatf(
           "flip of %s bit %0d not seen on TUSER bit %0d",
           ctl_target_name(
               target
           ),
           meta_low + field,
           field
           ));
      break;
    end
    flips++;
    u_scoreboard.expected[index].user[field] = new_value;
    where = $sformatf(
        "TUSER bit %0d flipped to %b on the TLAST beat of tag %02h%s",
        field,
        new_value,
        m_r_tuser[ERM_RU_TAG_LSB+:ERM_TAG_W],
        replayed ? " after a replay" : ""
    );
    if (field == 0 && replayed) poison_replayed++;
    else if (field == 0) poison_plain++;
    else if (new_value) flag_up[replayed][field-1]++;
    else flag_down[replayed][field-1]++;

    repeat (2) @(posedge clk);
    for (int tries = 0; u_scoreboard.next <= index && tries < 16; tries++) review_step_beat();
    if (u_scoreboard.next <= index) begin
      fail({"flipped beat never taken: ", where});
      break;
    end
    repeat (4) @(posedge clk);

    // Seen by the receiver, not logged, one retire
    if (u_sink.parity_errors - parity_before != 1)
      fail($sformatf(
           "%0d parity errors at the receiver, %s", u_sink.parity_errors - parity_before, where));
    if (u_sink.changed_beats - changed_before != 1)
      fail($sformatf(
           "%0d changed beats at the receiver, %s", u_sink.changed_beats - changed_before, where));
    u_apb.read(ERM_REG_CNT_RETIRED, retired_seen);
    if (retired_seen - retired_before != 1)
      fail($sformatf("%0d retires for one TLAST beat, %s", retired_seen - retired_before, where));
    u_apb.read(ERM_REG_ERRLOG0, value);
    if (value[0] !== 1'b0) fail($sformatf("ERRLOG0 %h, %s", value, where));
    expect_reg(ERM_REG_CNT_UNCORR, 32'd0, {"uncorrected count, ", where});

    // CNT_CORR: a poison bit flipped to 1 keeps a replayed instruction out
    expected_corr = (replayed && field != 0) ? 1 : 0;
    u_apb.read(ERM_REG_CNT_CORR, corr_seen);
    if (corr_seen != unsigned'(expected_corr))
      fail($sformatf("CNT_CORR %0d, expected %0d, %s", corr_seen, expected_corr, where));
    expect_reg(ERM_REG_INT_STATUS, (corr_seen != 0) ? (32'h1 << ERM_INT_CORR) : 32'h0, {
               "interrupt status, ", where});

    // FLAGS: a flag flipped to 1 is added and a poison flip changes nothing.
    // For a flag flipped to 0 we count both outcomes.
    u_apb.read(ERM_REG_FLAGS, flags_seen);
    bit_mask = '0;
    if (field != 0) bit_mask[field-1] = 1'b1;
    if (field == 0) begin
      if (flags_seen != {28'd0, model_flags})
        fail($sformatf("FLAGS %h, the instruction raised %h, %s", flags_seen, model_flags, where));
    end else if (new_value) begin
      if (flags_seen != {28'd0, model_flags | bit_mask})
        fail($sformatf(
             "FLAGS %h, the instruction raised %h and the flipped bit is %h, %s",
             flags_seen,
             model_flags,
             bit_mask,
             where
             ));
    end else begin
      if (flags_seen == {28'd0, model_flags}) down_kept++;
      else if (flags_seen == {28'd0, model_flags & ~bit_mask}) begin
        down_lost++;
        $display("%s: FLAGS %h, the instruction raised %h", where, flags_seen, model_flags);
      end else
        fail($sformatf("FLAGS %h, the instruction raised %h, %s", flags_seen, model_flags, where));
    end

    u_apb.write(ERM_REG_FLAGS, 32'hF);
    u_apb.write(ERM_REG_CNT_CORR, 32'h0);
    u_apb.write(ERM_REG_INT_STATUS, 32'h7);
    clear_from = u_scoreboard.next;
    u_fault.checkers_on();
    u_sink.hold = 1'b0;
  end
  hold_all(1'b0);
  wait_traffic();

  ups   = '{0, 0};
  downs = '{0, 0};
  for (int replay_index = 0; replay_index < 2; replay_index++) begin
    for (int flag = 0; flag < ERM_FLAG_W; flag++) begin
      ups[replay_index] += flag_up[replay_index][flag];
      downs[replay_index] += flag_down[replay_index][flag];
    end
    $display(
        "output flag flips%s: to one nv %0d of %0d uf %0d nx %0d, to zero nv %0d of %0d uf %0d nx %0d",
        replay_index ? " after a replay" : "", flag_up[replay_index][0], flag_up[replay_index][1],
        flag_up[replay_index][2], flag_up[replay_index][3], flag_down[replay_index][0],
        flag_down[replay_index][1], flag_down[replay_index][2], flag_down[replay_index][3]);
  end
  $display(
      "cover: output retire bit flips: poison %0d, poison replayed %0d, flag set %0d, flag cleared %0d, flag replayed %0d",
      poison_plain, poison_replayed, ups[0], downs[0], ups[1] + downs[1]);
  $display(
      "retire outcomes: flags flipped to zero kept %0d, lost %0d", down_kept, down_lost);
  if (u_sink.reset_value_errors != 0)
    fail($sformatf(
         "%0d cycles with TUSER or TLAST nonzero before the first beat", u_sink.reset_value_errors
         ));
  if (u_sink.parity_errors != flips || u_sink.changed_beats != flips)
    fail($sformatf(
         "%0d flips, %0d parity errors and %0d changed beats at the receiver",
         flips,
         u_sink.parity_errors,
         u_sink.changed_beats
         ));
  if (poison_plain == 0 || poison_replayed == 0 || ups[1] + downs[1] == 0)
    fail("retire bit flips did not cover poison, plain and replayed, and flags after a replay");
  for (int flag = 0; flag < ERM_FLAG_W; flag++)
    if (flag_up[0][flag] == 0 || flag_down[0][flag] == 0)
      fail($sformatf("flag %0d not flipped both ways on a plain instruction", flag));
  u_sink.parity_fatal = 1'b1;

  // Registers since the last clear
  model_flags = '0;
  for (int i = clear_from; i < u_scoreboard.expected.size(); i++)
    if (u_scoreboard.expected[i].last) model_flags |= review_flags(u_scoreboard.expected[i]);
  expect_reg(ERM_REG_STATUS, 32'h1, "idle after traffic");
  expect_reg(ERM_REG_CNT_RETIRED, unsigned'(vectors.instr.size() * fault_passes), "retired count");
  expect_reg(ERM_REG_FLAGS, {28'd0, model_flags}, "sticky flags since the last clear");
  expect_reg(ERM_REG_PROTO_STATUS, 32'h0, "protocol errors");
  expect_reg(ERM_REG_CNT_CORR, 32'h0, "corrected count since the last clear");
  expect_reg(ERM_REG_CNT_UNCORR, 32'h0, "uncorrected count");
  expect_reg(ERM_REG_ERRLOG0, 32'h0, "error log");
endtask

// Poison bit of the output register flipped from 1 to 0 on a parked TLAST
// beat, whose row is the only poisoned one on even turns and follows an
// earlier poisoned row on odd turns
task automatic review_out_poison();
  int                      targets        [$];
  int                      target;
  int                      last_bit;
  int                      found_bit;
  int                      meta_low;
  int                      kind;
  int                      slot;
  int                      first_row;
  int                      rows;
  int                      index;
  int                      parity_before;
  int                      changed_before;
  int                      flips_done     [2];
  int                      clear_from;
  bit                      earlier;
  bit                      found;
  logic                    old_value;
  logic                    new_value;
  logic  [  ERM_TAG_W-1:0] tag;
  logic  [ ERM_FLAG_W-1:0] model_flags;
  logic  [ERM_RUSER_W-1:0] port_user;
  logic  [          511:0] port_data;
  logic  [           31:0] log0;
  logic  [           31:0] log1;
  logic  [           31:0] value;
  logic  [           31:0] uncorr_before;
  logic  [           31:0] retired_before;
  string                   where;

  if (review_class_targets("output_last", targets) != 1) begin
    fail($sformatf(
         "%0d registers for the output register TLAST in the flop list, expected 1", targets.size()
         ));
    return;
  end
  target = targets[0];
  if (CTL_WIDTH[target] != ERM_RU_META_W + 1) begin
    fail($sformatf(
         "%s has %0d bits, expected TUSER 15:0 and TLAST together",
         ctl_target_name(
             target
         ),
         CTL_WIDTH[target]
         ));
    return;
  end
  last_bit = -1;
  review_expect_traffic(fault_passes);
  u_sink.parity_fatal = 1'b0;
  hold_all(1'b0);

  flips_done = '{0, 0};
  clear_from = 0;
  kind = 0;
  for (int turn = 0; turn < REVIEW_POISON_TURNS; turn++) begin
    earlier = turn % 2 == 1;
    repeat (fault_gap_min + u_fault.pick(0, fault_gap_max - fault_gap_min)) @(posedge clk);
    if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) begin
      fail($sformatf("traffic ended after %0d of %0d poison flips", turn, REVIEW_POISON_TURNS));
      break;
    end

    // Poisoned last row, then its beat parked
    u_apb.write(ERM_REG_CNT_UNCORR, 32'h0);
    u_fault.poison_last(u_fault.live_kind(kind), u_fault.live_kind(
                        (kind + turn / u_fault.LIVE_KINDS + 1) % u_fault.LIVE_KINDS), earlier, slot,
                        tag, first_row, rows, log0, log1);
    kind = (kind + 1) % u_fault.LIVE_KINDS;
    if (slot < 0) begin
      fail($sformatf("no poisoned last row for poison flip %0d", turn));
      break;
    end
    index = u_fault.beat_index(tag, first_row);
    if (index < 0) begin
      fail($sformatf("no beat left for tag %02h row %0d after its poisoning", tag, first_row));
      break;
    end
    index = review_last_beat_of(index);
    review_park_beat(index, found);
    if (!found) begin
      fail($sformatf("TLAST beat of tag %02h not parked for poison flip %0d", tag, turn));
      break;
    end
    u_feed_cmd.hold = 1'b1;
    u_feed_a.hold = 1'b1;
    u_feed_b.hold = 1'b1;
    u_feed_c.hold = 1'b1;
    where = $sformatf(
        "poison flipped to 0 on the TLAST beat of tag %02h, rows %0d to %0d poisoned",
        tag,
        first_row,
        u_scoreboard.expected_row[index]
    );
    review_check_slots({"before the flip, ", where});

    @(negedge clk);
    if (u_scoreboard.next != index || !m_r_tlast || m_r_tuser[ERM_RU_POISON_BIT] !== 1'b1 ||
        m_r_tdata !== '0) begin
      fail($sformatf(
           "beat %0d parked with TLAST %b and TUSER %h, expected the poisoned beat %0d",
           u_scoreboard.next,
           m_r_tlast,
           m_r_tuser[ERM_RU_META_W-1:0],
           index
           ));
      break;
    end
    found_bit = review_last_bit(target);
    if (found_bit < 0 || (last_bit >= 0 && found_bit != last_bit)) begin
      fail($sformatf(
           "%s %h does not hold TUSER %h and TLAST %b in a known layout",
           ctl_target_name(
               target
           ),
           ctl_read_target(
               target
           ),
           m_r_tuser[ERM_RU_META_W-1:0],
           m_r_tlast
           ));
      break;
    end
    last_bit = found_bit;
    meta_low = (last_bit == ERM_RU_META_W) ? 0 : 1;

    // The poisoning itself is logged and counted once per row
    expect_reg(ERM_REG_ERRLOG0, log0, {"error log of the poisoning, ", where});
    expect_reg(ERM_REG_ERRLOG1, log1, {"error log stage and lane of the poisoning, ", where});
    expect_reg(ERM_REG_CNT_UNCORR, unsigned'(rows), {"uncorrected count before the flip, ", where});
    expect_reg(ERM_REG_CNT_CORR, 32'd0, {"corrected count before the flip, ", where});

    // Clean status for this retire
    review_clear_log();
    u_apb.write(ERM_REG_FLAGS, 32'hF);
    u_apb.read(ERM_REG_CNT_UNCORR, uncorr_before);
    u_apb.read(ERM_REG_CNT_RETIRED, retired_before);
    @(negedge clk);

    model_flags = review_flags(u_scoreboard.expected[index]);
    parity_before = u_sink.parity_errors;
    changed_before = u_sink.changed_beats;
    port_user = m_r_tuser;
    port_data = m_r_tdata;
    $assertcontrol(4, 255, 5);
    ctl_flip_target(target, meta_low + ERM_RU_POISON_BIT, old_value, new_value);
    #1;
    if (old_value !== 1'b1 || new_value !== 1'b0 || m_r_tuser[ERM_RU_POISON_BIT] !== 1'b0) begin
      fail($sformatf(
           "flip of %s bit %0d from %b to %b, port poison %b, %s",
           ctl_target_name(
               target
           ),
           meta_low + ERM_RU_POISON_BIT,
           old_value,
           new_value,
           m_r_tuser[ERM_RU_POISON_BIT],
           where
           ));
      break;
    end
    if (m_r_tdata !== port_data || m_r_tlast !== 1'b1 ||
        (m_r_tuser ^ port_user) !== (ERM_RUSER_W'(1) << ERM_RU_POISON_BIT))
      fail($sformatf(
           "beat changed beyond its poison bit, TUSER %h to %h, %s", port_user, m_r_tuser, where));
    u_scoreboard.expected[index].user[ERM_RU_POISON_BIT] = 1'b0;
    flips_done[earlier]++;
    clear_from = index;

    repeat (2) @(posedge clk);
    for (int tries = 0; u_scoreboard.next <= index && tries < 16; tries++) review_step_beat();
    if (u_scoreboard.next <= index) begin
      fail({"flipped beat never taken, ", where});
      break;
    end
    repeat (4) @(posedge clk);

    // Receiver sees it, the slot retires, nothing logged
    if (u_sink.parity_errors - parity_before != 1)
      fail($sformatf(
           "%0d parity errors at the receiver, %s", u_sink.parity_errors - parity_before, where));
    if (u_sink.changed_beats - changed_before != 1)
      fail($sformatf(
           "%0d changed beats at the receiver, %s", u_sink.changed_beats - changed_before, where));
    u_apb.read(ERM_REG_CNT_RETIRED, value);
    if (value - retired_before != 1)
      fail($sformatf("%0d retires for one TLAST beat, %s", value - retired_before, where));
    review_check_slots({"after the flipped beat, ", where});
    u_apb.read(ERM_REG_ERRLOG0, value);
    if (value[1:0] !== 2'b00) fail($sformatf("ERRLOG0 %h after the flip, %s", value, where));
    expect_reg(ERM_REG_CNT_UNCORR, uncorr_before, {"uncorrected count after the flip, ", where});
    expect_reg(ERM_REG_FLAGS, {28'd0, model_flags}, {"FLAGS after the flip, ", where});

    // CNT_CORR and the corrected interrupt
    u_apb.read(ERM_REG_CNT_CORR, value);
    if (value != (earlier ? 32'd0 : 32'd1))
      fail($sformatf("CNT_CORR %0d, expected %0d, %s", value, earlier ? 0 : 1, where));
    $display("%s: CNT_CORR %0d", where, value);
    expect_reg(ERM_REG_INT_STATUS, (value != 0) ? (32'h1 << ERM_INT_CORR) : 32'h0, {
               "interrupt status after the flip, ", where});

    u_apb.write(ERM_REG_CNT_CORR, 32'h0);
    u_apb.write(ERM_REG_CNT_UNCORR, 32'h0);
    u_apb.write(ERM_REG_INT_STATUS, 32'h7);
    u_fault.checkers_on();
    hold_all(1'b0);
  end
  hold_all(1'b0);
  wait_traffic();

  $display("cover: output poison flips from 1 to 0: last row alone %0d, with an earlier row %0d",
           flips_done[0], flips_done[1]);
  if (flips_done[0] + flips_done[1] != REVIEW_POISON_TURNS)
    fail($sformatf(
         "%0d of %0d poison flips done", flips_done[0] + flips_done[1], REVIEW_POISON_TURNS));
  if (u_sink.parity_errors != flips_done[0] + flips_done[1] ||
      u_sink.changed_beats != flips_done[0] + flips_done[1])
    fail($sformatf(
         "%0d flips, %0d parity errors and %0d changed beats at the receiver",
         flips_done[0] + flips_done[1],
         u_sink.parity_errors,
         u_sink.changed_beats
         ));
  if (u_sink.reset_value_errors != 0)
    fail($sformatf(
         "%0d cycles with TUSER or TLAST nonzero before the first beat", u_sink.reset_value_errors
         ));
  u_sink.parity_fatal = 1'b1;

  // Registers since the last clear
  model_flags = '0;
  for (int i = clear_from; i < u_scoreboard.expected.size(); i++)
    if (u_scoreboard.expected[i].last) model_flags |= review_flags(u_scoreboard.expected[i]);
  expect_reg(ERM_REG_STATUS, 32'h1, "idle after traffic");
  expect_reg(ERM_REG_CNT_RETIRED, unsigned'(vectors.instr.size() * fault_passes), "retired count");
  expect_reg(ERM_REG_FLAGS, {28'd0, model_flags}, "sticky flags since the last clear");
  expect_reg(ERM_REG_PROTO_STATUS, 32'h0, "protocol errors");
  expect_reg(ERM_REG_CNT_CORR, 32'h0, "corrected count since the last clear");
  expect_reg(ERM_REG_CNT_UNCORR, 32'h0, "uncorrected count since the last clear");
  u_apb.read(ERM_REG_ERRLOG0, value);
  if (value[1:0] !== 2'b00) fail($sformatf("error log valid or overflow at the end: %h", value));
endtask
