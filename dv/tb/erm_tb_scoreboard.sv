// In-order result checker against the expected R beats

module erm_tb_scoreboard
  import erm_tb_pkg::*;
#(
    parameter int LANES = 16,
    parameter int LANE_W = 32,
    parameter int REPORT_LIMIT = 8
) (
    input logic           clk,
    input logic           rst_n,
    input longint         cycle,
    input logic           valid,
    input logic           ready,
    input logic   [511:0] data,
    input logic   [ 15:0] user,
    input logic           last
);

  tb_result_t expected         [           $];
  int         expected_instr   [           $];
  int         expected_row     [           $];
  int         next;

  int         checked;
  int         mismatches;
  int         extra;
  longint     last_beat_cycle;
  longint     beat_cycle       [         int];

  // Control flip tests set allow_poison, because the rows a flip poisons
  // are not known in advance. A poisoned beat then stands for its expected
  // beat, and the beats after it in the instruction may lose flags.
  bit         allow_poison;
  int         poison_tolerated;
  int         flags_tolerated;
  bit         poisoned_from    [int];

  // Output register TLAST flip tests set allow_tlast_flip. A beat that is
  // exact but for an inverted TLAST is then counted instead of failing, and
  // the test checks that the receiver's parity caught every one of them.
  bit         allow_tlast_flip;
  int         tlast_flips_seen;

  // Cover counts
  int         tlast_beats;
  int         poisoned_beats;
  int         flag_beats       [  ERM_FLAG_W];
  int         row_beats        [ERM_ROWS_MAX];

  function automatic logic [511:0] unused_lanes();
    logic [511:0] mask;
    mask = '0;
    for (int lane = LANES; lane < 512 / LANE_W; lane++) mask[LANE_W*lane+:LANE_W] = '1;
    return mask;
  endfunction

  initial begin
    next = 0;
    checked = 0;
    mismatches = 0;
    extra = 0;
    allow_poison = 1'b0;
    allow_tlast_flip = 1'b0;
    tlast_flips_seen = 0;
    poison_tolerated = 0;
    flags_tolerated = 0;
    last_beat_cycle = -1;
    tlast_beats = 0;
    poisoned_beats = 0;
    foreach (flag_beats[i]) flag_beats[i] = 0;
    foreach (row_beats[i]) row_beats[i] = 0;
  end

  function automatic void expect_beat(tb_result_t beat, int instr_index, int row);
    expected.push_back(beat);
    expected_instr.push_back(instr_index);
    expected_row.push_back(row);
  endfunction

  function automatic void rewind(int beat_index);
    next = beat_index;
  endfunction

  function automatic bit done();
    return next >= expected.size();
  endfunction

  // Instruction of the next expected beat, -1 once every beat is in
  function automatic int next_instr();
    return done() ? -1 : expected_instr[next];
  endfunction

  // Poisoned stand-in or a beat with fewer flags after one, same tag,
  // row and TLAST, or a beat with only TLAST inverted
  function automatic bit tolerated(int index);
    logic [ERM_FLAG_W-1:0] flags_seen;
    logic [ERM_FLAG_W-1:0] flags_expected;
    int                    first;
    first = index - expected_row[index];
    flags_seen = user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W];
    flags_expected = expected[index].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W];
    if (allow_tlast_flip && data === expected[index].data && user === expected[index].user &&
        last === !expected[index].last) begin
      tlast_flips_seen++;
      return 1'b1;
    end
    if (!allow_poison || last !== expected[index].last ||
        user[ERM_RU_ROW_LSB+:ERM_ROW_W] !== expected[index].user[ERM_RU_ROW_LSB+:ERM_ROW_W] ||
        user[ERM_RU_TAG_LSB+:ERM_TAG_W] !== expected[index].user[ERM_RU_TAG_LSB+:ERM_TAG_W] ||
        (flags_seen & ~flags_expected) != '0)
      return 1'b0;
    if (user[ERM_RU_POISON_BIT] === 1'b1 && data === 512'd0) begin
      poisoned_from[first] = 1'b1;
      poison_tolerated++;
      return 1'b1;
    end
    if (user[ERM_RU_POISON_BIT] === 1'b0 && data === expected[index].data && poisoned_from.exists(
            first
        )) begin
      flags_tolerated++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void report(tb_result_t exp_beat, int instr_index, int row);
    int shown;
    $display("MISMATCH: cycle %0d, instruction %0d, row %0d", cycle, instr_index, row);
    if (user !== exp_beat.user || last !== exp_beat.last)
      $display(
          "  tuser/tlast expected %h/%0d seen %h/%0d", exp_beat.user, exp_beat.last, user, last
      );
    shown = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (data[LANE_W*lane+:LANE_W] !== exp_beat.data[LANE_W*lane+:LANE_W] && shown < 4) begin
        $display("  lane %0d expected %h seen %h", lane, exp_beat.data[LANE_W*lane+:LANE_W],
                 data[LANE_W*lane+:LANE_W]);
        shown++;
      end
    end
    if ((data & unused_lanes()) != 512'd0)
      $display("  unused lanes expected zero, seen %h", data & unused_lanes());
  endfunction

  always begin
    @(posedge clk);
    if (rst_n && valid && ready) begin
      last_beat_cycle = cycle;
      if (last) tlast_beats++;
      if (user[ERM_RU_POISON_BIT]) poisoned_beats++;
      for (int f = 0; f < ERM_FLAG_W; f++) if (user[ERM_RU_FLAGS_LSB+f]) flag_beats[f]++;
      row_beats[user[ERM_RU_ROW_LSB+:ERM_ROW_W]]++;

      if (next >= expected.size()) begin
        if (extra < REPORT_LIMIT)
          $display("MISMATCH: cycle %0d, unexpected result beat, tuser %h", cycle, user);
        extra++;
      end else begin
        if ((data !== expected[next].data || user !== expected[next].user ||
             last !== expected[next].last) && !tolerated(
                next
            )) begin
          if (mismatches < REPORT_LIMIT)
            report(expected[next], expected_instr[next], expected_row[next]);
          mismatches++;
        end
        beat_cycle[next] = cycle;
        checked++;
        next++;
      end
    end
  end

endmodule
