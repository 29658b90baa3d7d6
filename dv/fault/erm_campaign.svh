// Fault campaign, included in the body of erm_tb_top

`include "erm_flip_targets.svh"

  localparam int CAMP_IDLE_LIMIT = 400;
  localparam int CAMP_TAIL = 48;
  localparam int CAMP_POISON_BIT = ERM_RU_POISON_BIT;

  typedef struct {
    string path;
    int    flip_index;
    int    width;
    string population;
    string class_name;
    bit    live;
    int    live_first;
    int    live_last;
  } camp_target_t;

  camp_target_t        camp_targets       [$];
  int                  camp_pool          [2]      [$];
  longint              camp_pool_end      [2]      [$];
  longint              camp_pool_bits     [2];
  logic         [31:0] camp_rng;
  int                  camp_target_class  [$];
  int                  camp_class_id      [string];
  int                  camp_pool_classes  [2]      [$];
  int                  camp_target_by_path[string];

  // Directed groups from erm_directed.py. Trial n takes group (n - 1) mod the
  // group count, then a register line, a bit and a row copy of the group's
  // row kind at random. A line on a hold RAM names the RAM with [row], and
  // the flip goes to the word of the aimed copy, slot * 8 + row.
  localparam int CAMP_ROWS_ANY = 0;
  localparam int CAMP_ROWS_SR = 1;
  localparam int CAMP_ROWS_INT4 = 2;
  localparam int CAMP_ROWS_FLAGS = 3;

  typedef struct {
    int    target_index;
    string row_word;
    int    low;
    int    high;
    int    flip_at;
  } camp_directed_t;

  camp_directed_t      camp_directed      [$];
  string               camp_group_name    [$];
  int                  camp_group_rows    [$];
  int                  camp_group_first   [$];
  int                  camp_group_count   [$];
  int                  camp_kind_copies   [4]      [$];
  int                  camp_copy_row      [$];
  logic         [ 7:0] camp_copy_tag      [$];
  int                  camp_copy_slot     [$];
  int                  camp_issue_rows_golden[$];

  // Expected beats of the workload and what the port delivered
  tb_result_t          camp_expected      [$];
  logic [ERM_FLAG_W-1:0] camp_expected_flags[$];
  int                  camp_expected_instr[$];
  bit                  camp_active;
  int                  camp_next;
  int                  camp_wrong;
  int                  camp_poisoned;
  int                  camp_received_bad;
  int                  camp_extra;
  int                  camp_idle;
  string               camp_first_wrong;
  int                  camp_first_row;

  // Detection and replay probe
  longint              camp_tick;
  bit                  camp_armed;
  longint              camp_detect_tick;
  longint              camp_restart_tick;
  longint              camp_replay_tick;
  int                  camp_restart_row;
  logic         [ 7:0] camp_restart_tag;

  // Issue cycles, slots and rows of the running trial, for flips aimed at a
  // live row
  longint              camp_issue_ticks   [$];
  int                  camp_issue_slots   [$];
  int                  camp_issue_rows    [$];
  int                  camp_golden_issues;

  // Flags of the unpoisoned rows of the instruction so far, from the row
  // flags of the vector file
  logic [ERM_FLAG_W-1:0] camp_flags_seen;

  // Trials with random result backpressure, so that rows wait in the result
  // FIFO and on the port while the flip lands
  int                  camp_stall_every;
  int                  camp_stall_percent;

  function automatic int unsigned camp_random();
    camp_rng ^= camp_rng << 13;
    camp_rng ^= camp_rng >> 17;
    camp_rng ^= camp_rng << 5;
    return camp_rng;
  endfunction

  bit                  camp_start;
  bit                  camp_done;

  initial begin
    camp_tick   = 0;
    camp_active = 1'b0;
    camp_armed  = 1'b0;
  end

  // The campaign runs in a process of its own, because Verilator copies every
  // task that the main initial block calls into one C++ function, which is
  // already the longest file of the build to compile
  initial begin
    camp_start = 1'b0;
    camp_done  = 1'b0;
    wait (camp_start);
    run_campaign();
    camp_done = 1'b1;
  end

  always begin
    @(posedge clk);
    camp_tick++;
  end

  // Result port against the fault-free beats
  always begin
    @(posedge clk);
    if (camp_active && rst_n && m_r_tvalid && m_r_tready) begin
      camp_idle = 0;
      if (camp_next >= camp_expected.size()) begin
        if (camp_extra == 0 && camp_first_wrong == "")
          camp_first_wrong = $sformatf("extra beat, tuser %h", m_r_tuser);
        camp_extra++;
      end else begin
        tb_result_t beat;
        bit         poisoned;
        beat = camp_expected[camp_next];
        camp_flags_beat(beat, poisoned);
        if (!u_sink.parity_ok(m_r_tdata, m_r_tuser, m_r_tlast)) begin
          camp_received_bad++;
        end else if (m_r_tdata !== beat.data || m_r_tuser[ERM_RU_META_W-1:0] !== beat.user ||
                     m_r_tlast !== beat.last) begin
          if (camp_wrong == 0) begin
            camp_first_row   = int'(beat.user[ERM_RU_ROW_LSB+:ERM_ROW_W]);
            camp_first_wrong = camp_describe(beat, camp_expected_instr[camp_next]);
          end
          camp_wrong++;
        end else if (poisoned) begin
          camp_poisoned++;
        end
        camp_next++;
      end
    end else if (camp_active) begin
      camp_idle++;
    end
  end

  // The issue outputs are registered, so they are stable at the falling edge
  always begin
    @(negedge clk);
    if (camp_active && rst_n && u_dpas.u_ctl.seq_iss_valid) begin
      camp_issue_ticks.push_back(camp_tick);
      camp_issue_slots.push_back(int'(u_dpas.u_ctl.seq_iss_slot));
      camp_issue_rows.push_back(int'(u_dpas.u_ctl.seq_iss_row));
    end
  end

  // Same cycle numbering as the fault tests: the check fired one cycle
  // before its record is seen, the replay ends when the restarted row is taken
  always begin
    @(negedge clk);
    #1;
    if (camp_armed) begin
      if (camp_detect_tick < 0 && (u_dpas.stg_rec_det != '0 || u_dpas.u_ctl.drn_rec_det))
        camp_detect_tick = camp_tick - 1;
      if (camp_restart_tick < 0 && u_dpas.u_ctl.chk_restart_valid) begin
        camp_restart_tick = camp_tick;
        camp_restart_row  = int'(u_dpas.u_ctl.chk_restart_row);
        camp_restart_tag  = u_dpas.u_ctl.seq_slot_tags[8*u_dpas.u_ctl.chk_restart_slot+:8];
      end
      if (camp_restart_tick >= 0 && camp_replay_tick < 0 && m_r_tvalid && m_r_tready &&
          m_r_tuser[ERM_RU_TAG_LSB+:ERM_TAG_W] == camp_restart_tag &&
          int'(m_r_tuser[ERM_RU_ROW_LSB+:ERM_ROW_W]) == camp_restart_row)
        camp_replay_tick = camp_tick;
    end
  end

  // The model's beat as the interface gives it after the poisoned rows seen
  // so far: a poisoned beat has zero data and the flags of the unpoisoned
  // rows before it, and every later beat leaves the poisoned rows' flags out
  function automatic void camp_flags_beat(inout tb_result_t beat, output bit poisoned);
    if (beat.user[ERM_RU_ROW_LSB+:ERM_ROW_W] == '0) camp_flags_seen = '0;
    poisoned = m_r_tuser[CAMP_POISON_BIT] === 1'b1 && !beat.user[ERM_RU_POISON_BIT];
    if (poisoned) begin
      beat.data = '0;
      beat.user[ERM_RU_POISON_BIT] = 1'b1;
    end else if (!beat.user[ERM_RU_POISON_BIT]) begin
      camp_flags_seen |= camp_expected_flags[camp_next];
    end
    beat.user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W] = camp_flags_seen;
  endfunction

  function automatic string camp_describe(tb_result_t beat, int instr_index);
    string text;
    text = $sformatf(
        "instruction %0d tag %02h row %0d:",
        instr_index,
        beat.user[ERM_RU_TAG_LSB+:ERM_TAG_W],
        beat.user[ERM_RU_ROW_LSB+:ERM_ROW_W]
    );
    if (m_r_tuser[ERM_RU_META_W-1:0] !== beat.user || m_r_tlast !== beat.last)
      text = {
        text,
        $sformatf(
            " tuser/tlast expected %h/%0d seen %h/%0d", beat.user, beat.last, m_r_tuser, m_r_tlast
        )
      };
    for (int word = 0; word < 16; word++) begin
      if (m_r_tdata[32*word+:32] !== beat.data[32*word+:32]) begin
        text = {
          text,
          $sformatf(
              " dword %0d expected %h seen %h", word, beat.data[32*word+:32], m_r_tdata[32*word+:32]
          )
        };
        break;
      end
    end
    return text;
  endfunction

  // Target list written by erm_targets.py
  function automatic int camp_load(string path);
    int    fd;
    int    problems;
    string line;
    string kind;
    string state;
    string window;
    int    pool;
    int    flip_index;
    camp_target_t target;

    problems = 0;
    flip_index = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open the target list ", path});
      return 1;
    end
    camp_pool_bits = '{0, 0};
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      if ($sscanf(
              line,
              "%s %d %s %s %s %s %s",
              target.path,
              target.width,
              kind,
              target.population,
              target.class_name,
              state,
              window
          ) != 7) begin
        fail({"unparsed target line: ", line});
        problems++;
        continue;
      end
      if (target.population == "none") continue;

      // Line order of the list must be the flip task's own
      target.flip_index = flip_index++;
      if (fault_name(target.flip_index) != target.path) begin
        fail($sformatf("target %s: flip task has %s at index %0d", target.path,
                       fault_name(target.flip_index), target.flip_index));
        problems++;
        continue;
      end
      if (fault_width(target.flip_index) != target.width) begin
        fail($sformatf("target %s: design width %0d, listed %0d", target.path,
                       fault_width(target.flip_index), target.width));
        problems++;
        continue;
      end

      target.live = 1'b0;
      if (window != "any") begin
        if ($sscanf(
                window, "%d:%d", target.live_first, target.live_last
            ) != 2 || target.live_first < 0 || target.live_last < target.live_first) begin
          fail({"unparsed window in ", line});
          problems++;
          continue;
        end
        target.live = 1'b1;
      end
      if (target.population != "datapath" && target.population != "control") begin
        fail({"unknown population in ", line});
        problems++;
        continue;
      end
      camp_targets.push_back(target);
      camp_target_by_path[target.path] = camp_targets.size() - 1;
      pool = (target.population == "datapath") ? 0 : 1;
      if (!camp_class_id.exists(target.class_name)) begin
        camp_class_id[target.class_name] = camp_class_id.num();
        camp_pool_classes[pool].push_back(camp_class_id[target.class_name]);
      end
      camp_target_class.push_back(camp_class_id[target.class_name]);
      camp_pool_bits[pool] += target.width;
      camp_pool[pool].push_back(camp_targets.size() - 1);
      camp_pool_end[pool].push_back(camp_pool_bits[pool]);
    end
    $fclose(fd);
    if (flip_index != FAULT_TARGETS) begin
      fail($sformatf("target list has %0d flip targets, the flip task %0d", flip_index,
                     FAULT_TARGETS));
      problems++;
    end
    if (camp_pool_bits[0] == 0 || camp_pool_bits[1] == 0) begin
      fail("target list lacks the datapath or the control population");
      problems++;
    end
    $display("CAMPAIGN targets %0d, datapath %0d bits, control %0d bits", camp_targets.size(),
             camp_pool_bits[0], camp_pool_bits[1]);
    return problems;
  endfunction

  // Uniform over the bits of one population
  function automatic void camp_choose(int pool, output int target_index, output int bit_index);
    longint pick;
    int     low;
    int     high;
    pick = (longint'(camp_random()) * 64'd4294967296 + longint'(camp_random())) %
        camp_pool_bits[pool];
    low = 0;
    high = camp_pool[pool].size() - 1;
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (camp_pool_end[pool][middle] > pick) high = middle;
      else low = middle + 1;
    end
    target_index = camp_pool[pool][low];
    bit_index = int'(pick - (camp_pool_end[pool][low] - camp_targets[target_index].width));
  endfunction

  // A class of the population first, then a bit of that class. Drawing over
  // the population until the class comes up keeps every bit of the class
  // equally likely.
  function automatic int camp_choose_class(int pool, output int target_index, output int bit_index);
    int class_index;
    class_index = camp_pool_classes[pool][camp_random()%camp_pool_classes[pool].size()];
    for (int draw = 0; draw < 50_000_000; draw++) begin
      camp_choose(pool, target_index, bit_index);
      if (camp_target_class[target_index] == class_index) return 0;
    end
    return 1;
  endfunction

  function automatic int camp_load_directed(string path);
    int             fd;
    int             problems;
    int             rows_code;
    int             last;
    string          line;
    string          group;
    string          rows;
    string          target_path;
    camp_directed_t entry;

    problems = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open the directed list ", path});
      return 1;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      if ($sscanf(
              line, "%s %s %s %d %d %d", group, rows, target_path, entry.low, entry.high, entry.flip_at
          ) != 6) begin
        fail({"unparsed directed line: ", line});
        problems++;
        continue;
      end
      case (rows)
        "any": rows_code = CAMP_ROWS_ANY;
        "sr": rows_code = CAMP_ROWS_SR;
        "int4": rows_code = CAMP_ROWS_INT4;
        "flags": rows_code = CAMP_ROWS_FLAGS;
        default: begin
          fail({"unknown row kind in directed line: ", line});
          problems++;
          continue;
        end
      endcase
      entry.row_word = "";
      if (target_path.len() > 5 && target_path.substr(target_path.len() - 5, target_path.len() - 1) ==
          "[row]") begin
        entry.row_word = target_path.substr(0, target_path.len() - 6);
        target_path = {entry.row_word, "[0]"};
      end
      if (!camp_target_by_path.exists(target_path)) begin
        fail({"directed line names no flip target: ", line});
        problems++;
        continue;
      end
      entry.target_index = camp_target_by_path[target_path];
      if (entry.low < 0 || entry.high < entry.low ||
          entry.high >= camp_targets[entry.target_index].width || entry.flip_at < 0) begin
        fail({"directed line outside its register or before the issue: ", line});
        problems++;
        continue;
      end

      // Lines of one group are consecutive and share the row kind
      last = camp_group_name.size() - 1;
      if (last < 0 || camp_group_name[last] != group) begin
        foreach (camp_group_name[index]) begin
          if (camp_group_name[index] == group) begin
            fail({"directed group split by another: ", group});
            problems++;
          end
        end
        camp_group_name.push_back(group);
        camp_group_rows.push_back(rows_code);
        camp_group_first.push_back(camp_directed.size());
        camp_group_count.push_back(0);
        last++;
      end else if (camp_group_rows[last] != rows_code) begin
        fail({"directed group with two row kinds: ", group});
        problems++;
      end
      camp_directed.push_back(entry);
      camp_group_count[last]++;
    end
    $fclose(fd);
    if (camp_group_name.size() == 0) begin
      fail({"directed list without a group: ", path});
      problems++;
    end
    $display("CAMPAIGN directed %0d groups, %0d registers", camp_group_name.size(),
             camp_directed.size());
    return problems;
  endfunction

  // Row copies of the fault-free trial by the kind of their instruction. They
  // issue in command order because nothing is replayed. Poisoned rows count
  // only as any.
  function automatic int camp_sort_copies(int instrs);
    logic       [63:0] cmd;
    logic       [ 3:0] fmt;
    tb_result_t        beat;
    int                copy;
    int                rows;
    bit                clean;
    bit                mixed;

    copy = 0;
    for (int i = 0; i < instrs; i++) begin
      cmd  = vectors.instr[i].cmd;
      fmt  = cmd_fmt(cmd);
      rows = cmd_rows(cmd);

      // Flags rows belong to clean instructions whose last beat has flags
      // that row 0 did not raise
      mixed = 1'b0;
      if (rows > 1 && vectors.instr[i].r_count == rows) begin
        mixed = 1'b1;
        for (int row = 0; row < rows; row++)
          if (vectors.r_beats[vectors.instr[i].r_first+row].user[ERM_RU_POISON_BIT]) mixed = 1'b0;
        if (vectors.r_beats[vectors.instr[i].r_first].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W] ==
            vectors.r_beats[vectors.instr[i].r_first+rows-1].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W])
          mixed = 1'b0;
      end

      for (int row = 0; row < rows; row++) begin
        clean = vectors.instr[i].r_count == rows;
        if (clean) begin
          beat  = vectors.r_beats[vectors.instr[i].r_first+row];
          clean = beat.user[ERM_RU_POISON_BIT] == 1'b0;
        end
        camp_kind_copies[CAMP_ROWS_ANY].push_back(copy);
        if (clean && cmd[ERM_CMD_SR_BIT] && fmt <= ERM_FMT_E5M2)
          camp_kind_copies[CAMP_ROWS_SR].push_back(copy);
        if (clean && fmt == ERM_FMT_INT4) camp_kind_copies[CAMP_ROWS_INT4].push_back(copy);
        if (mixed) camp_kind_copies[CAMP_ROWS_FLAGS].push_back(copy);
        camp_copy_row.push_back(row);
        camp_copy_tag.push_back(cmd_tag(cmd));
        copy++;
      end
    end
    $display("CAMPAIGN row copies %0d, stochastic %0d, INT4 %0d, mixed flags %0d", copy,
             camp_kind_copies[CAMP_ROWS_SR].size(), camp_kind_copies[CAMP_ROWS_INT4].size(),
             camp_kind_copies[CAMP_ROWS_FLAGS].size());
    return copy;
  endfunction

  // Row flags of the vector file against its beats: the flags of beat r are
  // the OR of the own flags of the unpoisoned rows 0 to r
  function automatic int camp_check_row_flags(int instrs);
    logic [ERM_FLAG_W-1:0] flags;
    tb_result_t            beat;
    int                    index;
    for (int i = 0; i < instrs; i++) begin
      flags = '0;
      for (int k = 0; k < vectors.instr[i].r_count; k++) begin
        index = vectors.instr[i].r_first + k;
        beat  = vectors.r_beats[index];
        if (!beat.user[ERM_RU_POISON_BIT]) flags |= vectors.r_flags[index];
        if (beat.user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W] != flags) begin
          fail($sformatf("instruction %0d row %0d: beat flags %h, row flags give %h", i, k,
                         beat.user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W], flags));
          return 1;
        end
      end
    end
    return 0;
  endfunction

  task automatic camp_reset();
    hold_all(1'b1);
    u_feed_cmd.flush();
    u_feed_a.flush();
    u_feed_b.flush();
    u_feed_c.flush();
    camp_active = 1'b0;
    camp_armed  = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // One workload run with at most one flip, target_index < 0 runs fault-free.
  // A storage flip lands flip_at cycles after the stimulus starts. A flip
  // aimed at a live row lands flip_at cycles after the issue of row copy
  // issue_index.
  task automatic camp_trial(int trial, string sampling, bit stalled, int instrs, int target_index,
                            int bit_index, int issue_index, int flip_at, string aim,
                            output longint span);
    longint        start;
    longint        flip_tick;
    int            status;
    int            sink_errors;
    int            changed_beats;
    int            parity_errors;
    int            apb_errors;
    int            latency;
    bit            hang;
    logic   [31:0] corrected;
    logic   [31:0] uncorrected;
    string         outcome;
    string         detail;
    string         path;

    camp_reset();
    camp_expected.delete();
    camp_expected_flags.delete();
    camp_expected_instr.delete();
    for (int i = 0; i < instrs; i++) begin
      for (int k = 0; k < vectors.instr[i].r_count; k++) begin
        camp_expected.push_back(vectors.r_beats[vectors.instr[i].r_first+k]);
        camp_expected_flags.push_back(vectors.r_flags[vectors.instr[i].r_first+k]);
        camp_expected_instr.push_back(i);
      end
    end
    camp_next = 0;
    camp_wrong = 0;
    camp_poisoned = 0;
    camp_received_bad = 0;
    camp_extra = 0;
    camp_idle = 0;
    camp_first_wrong = "";
    camp_first_row = -1;
    camp_detect_tick = -1;
    camp_restart_tick = -1;
    camp_replay_tick = -1;
    camp_issue_ticks.delete();
    camp_issue_slots.delete();
    camp_issue_rows.delete();
    camp_flags_seen = '0;
    sink_errors = u_sink.errors;
    changed_beats = u_sink.changed_beats;
    parity_errors = u_sink.parity_errors;
    apb_errors = u_apb.errors;
    u_sink.stall_percent = stalled ? camp_stall_percent : 0;

    queue_instrs(0, instrs);
    hold_all(1'b0);
    camp_active = 1'b1;
    start = camp_tick;

    // Flip in the middle of a cycle, so the next edge loads from it
    status = 0;
    flip_tick = -1;
    path = "-";
    if (target_index >= 0) begin
      path = camp_targets[target_index].path;
      if (issue_index >= 0) begin
        do begin
          @(negedge clk);
          #1;
        end while (camp_issue_ticks.size() <= issue_index && camp_idle <= CAMP_IDLE_LIMIT);
        if (camp_issue_ticks.size() > issue_index)
          while (camp_tick < camp_issue_ticks[issue_index] + flip_at) begin
            @(negedge clk);
            #1;
          end
        else status = 3;
      end else begin
        repeat (flip_at) @(posedge clk);
        @(negedge clk);
        #1;
      end
      if (status == 0) begin
        camp_armed = 1'b1;
        fault_flip(camp_targets[target_index].flip_index, bit_index, status);
      end
      flip_tick = camp_tick;
    end

    hang = 1'b0;
    while (!(camp_next >= camp_expected.size() && feeders_done())) begin
      @(posedge clk);
      if (camp_idle > CAMP_IDLE_LIMIT) begin
        hang = 1'b1;
        break;
      end
    end
    span = camp_tick - start;
    repeat (CAMP_TAIL) @(posedge clk);
    camp_active = 1'b0;
    camp_armed  = 1'b0;
    u_apb.read(ERM_REG_CNT_CORR, corrected);
    u_apb.read(ERM_REG_CNT_UNCORR, uncorrected);
    sink_errors = u_sink.errors - sink_errors;
    changed_beats = u_sink.changed_beats - changed_beats;
    parity_errors = u_sink.parity_errors - parity_errors;
    u_sink.stall_percent = 0;
    u_apb.errors = apb_errors;

    // Outcome
    latency = -1;
    detail = camp_first_wrong;
    if (status != 0) begin
      outcome = "error";
      detail = $sformatf("flip refused with status %0d", status);
      if (status == 3)
        fail($sformatf("trial %0d: row copy %0d was never issued", trial, issue_index));
      else fail($sformatf("trial %0d: flip of %s bit %0d refused", trial, path, bit_index));
    end else if (parity_errors != camp_received_bad) begin
      outcome = "error";
      detail = $sformatf("sink counted %0d parity errors, the campaign %0d", parity_errors,
                         camp_received_bad);
      fail($sformatf("trial %0d: %s", trial, detail));
    end else if (hang || camp_next < camp_expected.size() || camp_extra != 0 ||
                 camp_wrong != 0 || sink_errors != 0) begin
      outcome = "silent";
      if (hang)
        detail = $sformatf(
            "hang, %0d of %0d beats taken. %s", camp_next, camp_expected.size(), detail
        );
      else if (camp_next < camp_expected.size())
        detail = $sformatf("%0d beats missing. %s", camp_expected.size() - camp_next, detail);
      else if (camp_extra != 0) detail = $sformatf("%0d extra beats. %s", camp_extra, detail);
      else if (sink_errors != 0) detail = $sformatf("%0d port protocol errors", sink_errors);
      else detail = $sformatf("%0d wrong beats, first %s", camp_wrong, detail);
    end else if (camp_received_bad != 0) begin
      outcome = "received";
      detail  = $sformatf("%0d beats failed the receiver's parity check", camp_received_bad);
      if (changed_beats != 0)
        detail = $sformatf("%s, %0d changed while stalled", detail, changed_beats);
    end else if (camp_poisoned != 0) begin
      outcome = "poisoned";
      detail  = $sformatf("%0d beats poisoned, CNT_UNCORR %0d", camp_poisoned, uncorrected);
    end else if (camp_restart_tick >= 0) begin
      outcome = "corrected";
      // An issue history parity error makes no record, the checker itself
      // detects it in the cycle before its restart is registered
      if (camp_detect_tick < 0 || camp_detect_tick > camp_restart_tick)
        camp_detect_tick = camp_restart_tick - 1;
      if (camp_restart_tick >= 0 && camp_replay_tick >= 0)
        latency = int'(camp_replay_tick - camp_detect_tick);
      detail = $sformatf("CNT_CORR %0d, restart at row %0d tag %02h", corrected, camp_restart_row,
                         camp_restart_tag);
    end else begin
      outcome = "none";
      if (corrected != 0 || uncorrected != 0)
        detail = $sformatf("no restart, CNT_CORR %0d, CNT_UNCORR %0d", corrected, uncorrected);
      else if (camp_detect_tick >= 0) detail = "record raised, nothing replayed";
      else detail = "";
    end

    if (aim != "") detail = {detail, (detail == "") ? "" : ", ", aim};
    if (target_index >= 0)
      $display(
          "TRIAL %0d %s %s %s %0d %0d %s %0d %0d %s",
          trial,
          sampling,
          stalled ? "stall" : "ready",
          path,
          bit_index,
          int'(flip_tick - start),
          outcome,
          latency,
          (outcome == "corrected") ? camp_restart_row : camp_first_row,
          detail
      );
    else if (outcome != "none" || corrected != 0 || uncorrected != 0 || changed_beats != 0 ||
             camp_received_bad != 0)
      fail($sformatf("fault-free workload%s: %s %s", stalled ? " with backpressure" : "", outcome,
                     detail));
  endtask

  task automatic run_campaign();
    string  target_path;
    int     trials;
    int     instrs;
    int     control_percent;
    int     class_every;
    int     issue_index;
    int     flip_at;
    longint span;
    longint golden_span;
    longint stalled_span;
    bit     stalled;
    int     target_index;
    int     bit_index;
    int     pool;
    string  sampling;
    string  directed_path;
    string  word_path;
    string  aim;
    int     group;
    int     line_index;
    int     copy_index;
    camp_directed_t entry;

    target_path = "";
    directed_path = "";
    trials = 100;
    instrs = 6;
    control_percent = 20;
    class_every = 2;
    camp_stall_every = 0;
    camp_stall_percent = 50;
    void'($value$plusargs("targets=%s", target_path));
    void'($value$plusargs("classevery=%d", class_every));
    void'($value$plusargs("trials=%d", trials));
    void'($value$plusargs("workload=%d", instrs));
    void'($value$plusargs("controlpct=%d", control_percent));
    void'($value$plusargs("stallevery=%d", camp_stall_every));
    void'($value$plusargs("stallpct=%d", camp_stall_percent));
    void'($value$plusargs("directed=%s", directed_path));
    camp_rng = seed ^ 32'hC0FF_EE01;
    if (camp_rng == 0) camp_rng = 32'h1;
    if (instrs > vectors.instr.size()) instrs = vectors.instr.size();
    if (vectors.proto_expect() != 0) fail("stimulus of the campaign has protocol errors");
    if (rstall != 0) fail("+rstall must be 0 in the campaign, +stallevery picks the stalled trials");
    if (camp_stall_every < 0 || camp_stall_percent < 1 || camp_stall_percent > 90)
      fail("+stallevery below 0 or +stallpct outside 1 to 90");
    if (camp_load(target_path) != 0) return;
    if (directed_path != "" && camp_load_directed(directed_path) != 0) return;

    // A set without row flags fails, because the beats after a poisoned row
    // cannot be worked out without them
    if (vectors.r_flag_lines == 0) begin
      fail("the vector set has no row flags on its R lines");
      return;
    end
    if (camp_check_row_flags(instrs) != 0) return;

    // Checkers assert the fault-free behaviour of every register. Their
    // assertions stay off for the campaign, their covers stay on.
    $assertcontrol(4, 255, 5);
    u_scoreboard.extra = 1_000_000;
    u_sink.parity_fatal = 1'b0;

    camp_trial(0, "-", 1'b0, instrs, -1, 0, -1, 0, "", golden_span);
    camp_golden_issues = camp_issue_ticks.size();
    camp_copy_slot = camp_issue_slots;
    camp_issue_rows_golden = camp_issue_rows;
    $display("CAMPAIGN workload %0d instructions, %0d beats, %0d row copies, %0d cycles", instrs,
             camp_expected.size(), camp_golden_issues, golden_span);
    stalled_span = golden_span;
    if (camp_stall_every > 0) begin
      camp_trial(0, "-", 1'b1, instrs, -1, 0, -1, 0, "", stalled_span);
      $display("CAMPAIGN backpressure in every %0d trials, TREADY low %0d%%, %0d cycles",
               camp_stall_every, camp_stall_percent, stalled_span);
    end
    if (errors != 0) return;
    if (camp_golden_issues == 0 || class_every < 1) begin
      fail("no row issued in the fault-free trial, or +classevery below 1");
      return;
    end

    // Every directed group needs a row of its kind in the workload
    if (camp_group_name.size() != 0) begin
      if (camp_sort_copies(instrs) != camp_golden_issues) begin
        fail($sformatf("the workload has %0d rows, the fault-free trial issued %0d",
                       camp_kind_copies[CAMP_ROWS_ANY].size(), camp_golden_issues));
        return;
      end
      foreach (camp_copy_row[copy]) begin
        if (camp_issue_rows_golden[copy] != camp_copy_row[copy]) begin
          fail($sformatf("row copy %0d issued as row %0d, the workload has row %0d", copy,
                         camp_issue_rows_golden[copy], camp_copy_row[copy]));
          return;
        end
      end
      foreach (camp_group_name[index]) begin
        if (camp_kind_copies[camp_group_rows[index]].size() == 0) begin
          fail({"no row of its kind in the workload for directed group ", camp_group_name[index]});
          return;
        end
      end
    end

    for (int trial = 1; trial <= trials; trial++) begin
      aim = "";
      // Stalled trials are the ones between the class draws, so that the
      // draws of the ready trials stay those of a campaign without them
      stalled = camp_stall_every > 0 && trial % camp_stall_every == camp_stall_every / 2;

      // Directed groups in turn, each flip on a live row of the group's kind
      if (camp_group_name.size() != 0) begin
        // Each draw goes through a variable first, because a function call
        // in an array index stops Verilator 5.052 with an internal error
        group = (trial - 1) % camp_group_name.size();
        line_index = int'(camp_random() % unsigned'(camp_group_count[group]));
        entry = camp_directed[camp_group_first[group]+line_index];
        target_index = entry.target_index;
        bit_index = entry.low + int'(camp_random() % unsigned'(entry.high - entry.low + 1));
        copy_index = int'(camp_random() % unsigned'(camp_kind_copies[camp_group_rows[group]].size()));
        issue_index = camp_kind_copies[camp_group_rows[group]][copy_index];
        if (entry.row_word != "") begin
          word_path = $sformatf("%s[%0d]", entry.row_word,
                                camp_copy_slot[issue_index] * ERM_ROWS_MAX + camp_copy_row[issue_index]);
          if (!camp_target_by_path.exists(word_path)) begin
            fail({"no hold RAM word ", word_path});
            return;
          end
          target_index = camp_target_by_path[word_path];
        end
        flip_at = entry.flip_at;
        sampling = {"directed:", camp_group_name[group]};
        aim = $sformatf("aimed at row %0d tag %02h", camp_copy_row[issue_index],
                        camp_copy_tag[issue_index]);
        camp_trial(trial, sampling, stalled, instrs, target_index, bit_index, issue_index, flip_at,
                   aim, span);
        continue;
      end

      // Every class_every-th trial draws a class first, the others draw over
      // the bits of a population
      pool = (int'(camp_random() % 100) < control_percent) ? 1 : 0;
      if (trial % class_every != 0) begin
        camp_choose(pool, target_index, bit_index);
        sampling = "bit";
      end else begin
        if (camp_choose_class(pool, target_index, bit_index) != 0) begin
          fail("no bit of the drawn class found");
          return;
        end
        sampling = "class";
      end
      if (camp_targets[target_index].live) begin
        issue_index = int'(camp_random() % unsigned'(camp_golden_issues));
        flip_at = camp_targets[target_index].live_first + int'(camp_random() % unsigned'(
            camp_targets[target_index].live_last - camp_targets[target_index].live_first + 1));
      end else begin
        issue_index = -1;
        flip_at = 1 + int'(camp_random() % unsigned'(stalled ? stalled_span : golden_span));
      end
      camp_trial(trial, sampling, stalled, instrs, target_index, bit_index, issue_index, flip_at,
                 aim, span);
    end
    $display("CAMPAIGN DONE %0d trials", trials);

    // The campaign classifies beats itself, the shared counters saw the faults
    camp_reset();
    u_scoreboard.extra = 0;
    u_scoreboard.mismatches = 0;
    u_sink.errors = 0;
    u_sink.parity_fatal = 1'b1;
  endtask
