// Ermine-DPAS top-level testbench of either build, test chosen by +mode and +vec

module erm_tb_top
  import erm_tb_pkg::*;
#(
    parameter int VARIANT = 0,
    parameter int LANES   = 16
);

  localparam bit DP = VARIANT == ERM_VARIANT_DP;
  localparam int STAGES = 8;
  localparam int A_W = DP ? ERM_A_W_DP : ERM_A_W_LP;
  localparam int C_W = DP ? ERM_C_W_DP : ERM_C_W_LP;
  localparam int LANE_W = DP ? 64 : 32;
  localparam int B_BEATS = DP ? ERM_B_BEATS_DP : ERM_B_BEATS_LP;
  // A BF16 dword holds two products, a DP lane one FMA
  localparam int PEAK_OPS = LANES * STAGES * (DP ? 1 : 2);
  localparam logic [3:0] RATE_FMT = DP ? ERM_FMT_FP64 : ERM_FMT_BF16;
  // Stochastic rounding, INT4 and block scaling exist in the LP build only,
  // the transposed B load in both
  localparam logic [31:0] CONFIG_VALUE = {
    !DP, 1'b1, !DP, !DP, 4'(ERM_SLOTS), 4'd0, 4'(STAGES), 3'd0, 5'(LANES), 6'd0, 2'(VARIANT)
  };
  // Identification values of the interface document, section Registers
  localparam logic [31:0] ID_VALUE = 32'h4450_4153;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam int RESET_CYCLES = 6;
  localparam int DRAIN_CYCLES = 64;
  localparam int RESET_SEARCH = 400;
  // The stimulus goes up one cycle before the block's first cycle out of
  // reset (the cycle after the third edge with rst_n high), so the command
  // must be taken exactly in the second cycle counted from then
  localparam int CMD_AFTER_RESET = 2;
  localparam int RATE_INSTRS = 1000;
  localparam real RATE_MIN = 97.0;

  // Clock and reset
  logic   clk;
  logic   rst_n;
  longint cycle;
  bit     clock_on = 1'b0;

  // With +powerup the clock stays low until the power-up reset has been
  // pulsed
  initial begin
    clk   = 1'b0;
    cycle = 0;
    if ($test$plusargs("powerup=")) wait (clock_on);
    forever begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
      cycle++;
    end
  end

  // Reset falls before the first clock edge, so that the asynchronous
  // resets act at once instead of waiting for a clock edge
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // Block ports
  logic           s_cmd_valid;
  logic           s_cmd_ready;
  logic [   63:0] s_cmd_data;
  logic           s_a_tvalid;
  logic           s_a_tready;
  logic [A_W-1:0] s_a_tdata;
  logic           s_a_tlast;
  logic [    7:0] s_a_tid;
  logic [   15:0] s_a_tuser;
  logic           s_b_tvalid;
  logic           s_b_tready;
  logic [  511:0] s_b_tdata;
  logic           s_b_tlast;
  logic [    7:0] s_b_tid;
  logic [   31:0] s_b_tuser;
  logic           s_c_tvalid;
  logic           s_c_tready;
  logic [C_W-1:0] s_c_tdata;
  logic           s_c_tlast;
  logic [    7:0] s_c_tid;
  logic           m_r_tvalid;
  logic           m_r_tready;
  logic [  511:0] m_r_tdata;
  logic [   80:0] m_r_tuser;
  logic           m_r_tlast;
  logic           psel;
  logic           penable;
  logic           pwrite;
  logic [   11:0] paddr;
  logic [   31:0] pwdata;
  logic [    3:0] pstrb;
  logic [    2:0] pprot;
  logic [   31:0] prdata;
  logic           pready;
  logic           pslverr;
  logic           irq;

  // The command port has no TLAST, TID or TUSER, and C has no TUSER
  logic           cmd_last_unused;
  logic [    7:0] cmd_tid_unused;
  logic           cmd_user_unused;
  logic           c_user_unused;

  erm_dpas #(
      .VARIANT(VARIANT),
      .LANES  (LANES),
      .STAGES (STAGES)
  ) u_dpas (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_cmd_valid(s_cmd_valid),
      .s_cmd_ready(s_cmd_ready),
      .s_cmd_data (s_cmd_data),
      .s_a_tvalid (s_a_tvalid),
      .s_a_tready (s_a_tready),
      .s_a_tdata  (s_a_tdata),
      .s_a_tlast  (s_a_tlast),
      .s_a_tid    (s_a_tid),
      .s_a_tuser  (s_a_tuser),
      .s_b_tvalid (s_b_tvalid),
      .s_b_tready (s_b_tready),
      .s_b_tdata  (s_b_tdata),
      .s_b_tlast  (s_b_tlast),
      .s_b_tid    (s_b_tid),
      .s_b_tuser  (s_b_tuser),
      .s_c_tvalid (s_c_tvalid),
      .s_c_tready (s_c_tready),
      .s_c_tdata  (s_c_tdata),
      .s_c_tlast  (s_c_tlast),
      .s_c_tid    (s_c_tid),
      .m_r_tvalid (m_r_tvalid),
      .m_r_tready (m_r_tready),
      .m_r_tdata  (m_r_tdata),
      .m_r_tuser  (m_r_tuser),
      .m_r_tlast  (m_r_tlast),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq)
  );

  // Stimulus and checking
  erm_tb_feeder #(
      .W      (64),
      .PORT_ID(0)
  ) u_feed_cmd (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .valid(s_cmd_valid),
      .ready(s_cmd_ready),
      .data (s_cmd_data),
      .last (cmd_last_unused),
      .tid  (cmd_tid_unused),
      .user (cmd_user_unused)
  );

  erm_tb_feeder #(
      .W      (A_W),
      .UW     (ERM_A_USER_W),
      .PORT_ID(1)
  ) u_feed_a (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .valid(s_a_tvalid),
      .ready(s_a_tready),
      .data (s_a_tdata),
      .last (s_a_tlast),
      .tid  (s_a_tid),
      .user (s_a_tuser)
  );

  erm_tb_feeder #(
      .W      (512),
      .UW     (ERM_B_USER_W),
      .PORT_ID(2)
  ) u_feed_b (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .valid(s_b_tvalid),
      .ready(s_b_tready),
      .data (s_b_tdata),
      .last (s_b_tlast),
      .tid  (s_b_tid),
      .user (s_b_tuser)
  );

  erm_tb_feeder #(
      .W      (C_W),
      .PORT_ID(3)
  ) u_feed_c (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .valid(s_c_tvalid),
      .ready(s_c_tready),
      .data (s_c_tdata),
      .last (s_c_tlast),
      .tid  (s_c_tid),
      .user (c_user_unused)
  );

  erm_tb_sink u_sink (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .valid(m_r_tvalid),
      .ready(m_r_tready),
      .data (m_r_tdata),
      .user (m_r_tuser),
      .last (m_r_tlast)
  );

  erm_tb_scoreboard #(
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_scoreboard (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .valid(m_r_tvalid),
      .ready(m_r_tready),
      .data (m_r_tdata),
      .user (m_r_tuser[ERM_RU_META_W-1:0]),
      .last (m_r_tlast)
  );

  erm_tb_apb u_apb (
      .clk    (clk),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  erm_tb_fault #(
      .VARIANT(VARIANT),
      .STAGES (STAGES),
      .LANES  (LANES)
  ) u_fault (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  // Options
  tb_vectors   vectors;
  string       mode;
  string       vec_path;
  int unsigned seed;
  int unsigned stall;
  int unsigned rstall;
  longint      max_cycles;
  int          idle_limit;
  int          apb_instrs;
  string       fault_test;
  int          fault_passes;
  int          fault_gap_min;
  int          fault_gap_max;

  int          errors;
  int          idle_cycles;
  bit          finishing;
  int          quiet_violations;

  // Cover counts of the reset test
  int          resets_done;
  int          resets_mid_packet     [3];
  int          resets_mid_result;
  int          resets_all_open;
  int          resets_cmd_waiting;
  int          resets_result_waiting;
  int          resets_every_port;
  int          resets_bt_open;
  int          resets_bt_every_port;

  function automatic void fail(string text);
    $display("ERROR: cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // Summary and the closing line
  task automatic finish_test();
    int total;
    finishing = 1'b1;
    if (!u_scoreboard.done())
      fail($sformatf("%0d result beats missing", u_scoreboard.expected.size() - u_scoreboard.next));

    $display("beats: cmd %0d, A %0d, B %0d, C %0d, results checked %0d", u_feed_cmd.sent,
             u_feed_a.sent, u_feed_b.sent, u_feed_c.sent, u_scoreboard.checked);
    $display("cover: backpressure cmd %0d, A %0d, B %0d, C %0d, result stall %0d",
             u_feed_cmd.backpressure_cycles, u_feed_a.backpressure_cycles,
             u_feed_b.backpressure_cycles, u_feed_c.backpressure_cycles, u_sink.stall_cycles);
    $display("cover: tlast %0d, poisoned %0d, nv %0d, of %0d, uf %0d, nx %0d",
             u_scoreboard.tlast_beats, u_scoreboard.poisoned_beats,
             u_scoreboard.flag_beats[ERM_FLAG_NV], u_scoreboard.flag_beats[ERM_FLAG_OF],
             u_scoreboard.flag_beats[ERM_FLAG_UF], u_scoreboard.flag_beats[ERM_FLAG_NX]);
    $display("cover: rows 0..7: %0d %0d %0d %0d %0d %0d %0d %0d", u_scoreboard.row_beats[0],
             u_scoreboard.row_beats[1], u_scoreboard.row_beats[2], u_scoreboard.row_beats[3],
             u_scoreboard.row_beats[4], u_scoreboard.row_beats[5], u_scoreboard.row_beats[6],
             u_scoreboard.row_beats[7]);

    total = errors + vectors.errors + u_scoreboard.mismatches + u_scoreboard.extra +
        u_sink.errors + u_apb.errors + u_fault.errors;
    $display(
        "errors: testbench %0d, vectors %0d, mismatches %0d, extra beats %0d, sink %0d, apb %0d, fault %0d",
        errors, vectors.errors, u_scoreboard.mismatches, u_scoreboard.extra, u_sink.errors,
        u_apb.errors, u_fault.errors);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish(0);
  endtask

  // Watchdog
  always begin
    @(posedge clk);
    if (!finishing) begin
      if ((m_r_tvalid && m_r_tready) || (u_scoreboard.done() && feeders_done()) || !rst_n)
        idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles > idle_limit) begin
        fail($sformatf("watchdog: no result beat for %0d cycles", idle_limit));
        finish_test();
      end
      if (cycle > max_cycles) begin
        fail($sformatf("watchdog: test ran past %0d cycles", max_cycles));
        finish_test();
      end
    end
  end

  // Every ready, m_r_tvalid and irq are low in reset
  function automatic void check_quiet(string when);
    logic [6:0] outputs;
    outputs = {s_cmd_ready, s_a_tready, s_b_tready, s_c_tready, pready, m_r_tvalid, irq};
    if (outputs !== 7'b0) begin
      if (quiet_violations < 8)
        fail($sformatf("%s: cmd, A, B, C ready, pready, m_r_tvalid, irq are %b", when, outputs));
      else errors++;
      quiet_violations++;
    end
  endfunction

  task automatic hold_all(bit value);
    u_feed_cmd.hold = value;
    u_feed_a.hold = value;
    u_feed_b.hold = value;
    u_feed_c.hold = value;
    u_sink.hold = value;
  endtask

  task automatic assert_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    #1 check_quiet("rst_n just fell");
    repeat (cycles) begin
      @(negedge clk);
      check_quiet("rst_n low");
    end
  endtask

  // rst_n falls in the access phase of an APB write, which must not land
  task automatic assert_reset_in_write(logic [11:0] addr, logic [31:0] data, int cycles);
    @(negedge clk);
    u_apb.psel = 1'b1;
    u_apb.penable = 1'b0;
    u_apb.pwrite = 1'b1;
    u_apb.paddr = addr;
    u_apb.pwdata = data;
    u_apb.pstrb = 4'hF;
    @(negedge clk);
    u_apb.penable = 1'b1;
    #2 rst_n = 1'b0;
    #1 check_quiet("rst_n fell in an APB access phase");
    u_apb.psel = 1'b0;
    u_apb.penable = 1'b0;
    u_apb.pwrite = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check_quiet("rst_n low");
    end
  endtask

  // Returns between the first and second edge after rst_n rises, so that
  // stimulus set up now is presented in the first cycle out of reset
  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check_quiet("one edge after rst_n rose");
  endtask

  // Push instruction blocks into the feeders
  task automatic queue_instrs(int first, int count);
    for (int i = first; i < first + count; i++) begin
      u_feed_cmd.push(make_beat(1'b1, 8'h00, {448'd0, vectors.instr[i].cmd}));
      for (int k = 0; k < vectors.instr[i].a_count; k++) begin
        u_feed_a.push(vectors.a_beats[vectors.instr[i].a_first+k]);
      end
      for (int k = 0; k < vectors.instr[i].b_count; k++) begin
        u_feed_b.push(vectors.b_beats[vectors.instr[i].b_first+k]);
      end
      for (int k = 0; k < vectors.instr[i].c_count; k++) begin
        u_feed_c.push(vectors.c_beats[vectors.instr[i].c_first+k]);
      end
    end
  endtask

  task automatic expect_instrs(int first, int count);
    for (int i = first; i < first + count; i++) begin
      for (int k = 0; k < vectors.instr[i].r_count; k++) begin
        u_scoreboard.expect_beat(vectors.r_beats[vectors.instr[i].r_first+k], i, k);
      end
    end
  endtask

  function automatic bit feeders_done();
    return u_feed_cmd.done() && u_feed_a.done() && u_feed_b.done() && u_feed_c.done();
  endfunction

  task automatic wait_traffic();
    while (!(u_scoreboard.done() && feeders_done())) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
  endtask

  // Register access helpers
  task automatic expect_reg(logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] seen;
    u_apb.read(addr, seen);
    if (seen !== value)
      fail($sformatf("%s: register 0x%03h read %h, expected %h", what, addr, seen, value));
  endtask

  task automatic expect_irq(logic value, string what);
    repeat (2) @(posedge clk);
    if (irq !== value) fail($sformatf("%s: irq %b, expected %b", what, irq, value));
  endtask

  function automatic logic [ERM_FLAG_W-1:0] flags_of(int first, int count);
    logic [ERM_FLAG_W-1:0] flags;
    flags = '0;
    for (int i = first; i < first + count; i++) begin
      for (int k = 0; k < vectors.instr[i].r_count; k++) begin
        tb_result_t beat;
        beat = vectors.r_beats[vectors.instr[i].r_first+k];
        if (beat.last) flags |= beat.user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W];
      end
    end
    return flags;
  endfunction

  // Registers after a run with no fault injected
  task automatic check_end_registers(int retired, logic [ERM_FLAG_W-1:0] flags,
                                     logic [ERM_PE_W-1:0] proto);
    expect_reg(ERM_REG_STATUS, 32'h1, "idle after traffic");
    expect_reg(ERM_REG_CNT_RETIRED, unsigned'(retired), "retired count");
    expect_reg(ERM_REG_FLAGS, {28'd0, flags}, "sticky flags");
    expect_reg(ERM_REG_PROTO_STATUS, {22'd0, proto}, "protocol errors");
    expect_reg(ERM_REG_INT_STATUS, (proto != 0) ? (32'h1 << ERM_INT_PROTO) : 32'h0,
               "interrupt status");
    expect_reg(ERM_REG_ERRLOG0, 32'h0, "error log");
    expect_reg(ERM_REG_CNT_CORR, 32'h0, "corrected count");
    expect_reg(ERM_REG_CNT_UNCORR, 32'h0, "uncorrected count");
  endtask

  // Instruction of a tag, -1 when no instruction has it
  function automatic int instr_of_tag(logic [7:0] tag);
    foreach (vectors.instr[i]) if (cmd_tag(vectors.instr[i].cmd) == tag) return i;
    return -1;
  endfunction

  function automatic int count_bt();
    int count;
    count = 0;
    foreach (vectors.instr[i]) if (cmd_bt(vectors.instr[i].cmd)) count++;
    return count;
  endfunction

  // With +needbt the proto stimulus must have short, long and stray B packets
  // of bt instructions
  function automatic void check_bt_proto();
    int counts[3];
    int wait_index;
    int first;
    int length;
    int b_instrs[$];

    if (!$test$plusargs("needbt")) return;
    counts = '{0, 0, 0};
    foreach (vectors.instr[i]) b_instrs.push_back(i);
    wait_index = 0;
    first = 0;
    while (first < vectors.b_beats.size() && wait_index < b_instrs.size()) begin
      logic [63:0] cmd;
      length = 0;
      while (first + length < vectors.b_beats.size() - 1 && !vectors.b_beats[first+length].last)
        length++;
      length++;
      cmd = vectors.instr[b_instrs[wait_index]].cmd;
      if (vectors.b_beats[first].tid != cmd_tag(cmd)) begin
        if (cmd_bt(cmd)) counts[2]++;
      end else begin
        if (cmd_bt(cmd) && length < B_BEATS) counts[0]++;
        if (cmd_bt(cmd) && length > B_BEATS) counts[1]++;
        wait_index++;
      end
      first += length;
    end
    $display("cover: bt B packets short %0d, long %0d, stray before a bt command %0d", counts[0],
             counts[1], counts[2]);
    if (counts[0] == 0 || counts[1] == 0 || counts[2] == 0)
      fail("stimulus lacks a short, long or stray B packet of a bt instruction");
  endfunction

  // Back-to-back B packets: layout changes where a packet starts in the cycle
  // after the previous TLAST, and every instruction's first result the same
  // number of cycles after its B TLAST
  task automatic check_b_turnaround();
    int     changes      [2];
    int     gapless;
    longint delay;
    longint delay_min    [2];
    longint delay_max    [2];
    logic   [63:0] cmd;
    int     layout;

    changes = '{0, 0};
    gapless = 0;
    delay_min = '{-1, -1};
    delay_max = '{-1, -1};
    if (stall != 0 || rstall != 0) fail("+btearly needs +stall=0 and +rstall=0");
    if (u_feed_b.tlast_cycles.size() != vectors.instr.size() ||
        u_feed_b.first_cycles.size() != vectors.instr.size()) begin
      fail($sformatf("%0d B packets for %0d instructions", u_feed_b.tlast_cycles.size(),
                     vectors.instr.size()));
      return;
    end
    foreach (vectors.instr[i]) begin
      cmd = vectors.instr[i].cmd;
      layout = int'(cmd_bt(cmd));
      if (i > 0 && u_feed_b.first_cycles[i] == u_feed_b.tlast_cycles[i-1] + 1) begin
        gapless++;
        if (cmd_bt(vectors.instr[i-1].cmd) != cmd_bt(cmd)) changes[layout]++;
      end
      if (!u_scoreboard.beat_cycle.exists(vectors.instr[i].r_first)) continue;
      delay = u_scoreboard.beat_cycle[vectors.instr[i].r_first] - u_feed_b.tlast_cycles[i];
      if (delay_min[layout] < 0 || delay < delay_min[layout]) delay_min[layout] = delay;
      if (delay > delay_max[layout]) delay_max[layout] = delay;
    end
    $display("cover: B packets right after the previous TLAST %0d of %0d, %0d of them %s %0d %s",
             gapless, vectors.instr.size() - 1, changes[1], "stage-major to bt and", changes[0],
             "bt to stage-major");
    $display("B TLAST to first result beat: stage-major %0d to %0d cycles, bt %0d to %0d cycles",
             delay_min[0], delay_max[0], delay_min[1], delay_max[1]);
    if (changes[0] == 0 || changes[1] == 0)
      fail("no change of B layout each way between back-to-back packets");
    if (delay_min[0] < 0 || delay_min[1] < 0) fail("no result of one of the layouts");
    else if (delay_min[0] != delay_max[0] || delay_min[1] != delay_max[1] ||
             delay_min[0] != delay_min[1])
      fail("an instruction issued later than the earliest cycle after its B TLAST");
  endtask

  // Vector playback: the stream tests and the proto test
  task automatic run_stream(bit proto_mode);
    logic [ERM_PE_W-1:0] proto;
    logic [ERM_PE_W-1:0] required;

    proto = vectors.proto_expect();
    $display("expected PROTO_STATUS %03h", proto);
    if (proto_mode) begin
      required = '0;
      required[ERM_PE_ILLEGAL] = 1'b1;
      required[ERM_PE_A_SHORT] = 1'b1;
      required[ERM_PE_A_LONG] = 1'b1;
      required[ERM_PE_B_SHORT] = 1'b1;
      required[ERM_PE_B_LONG] = 1'b1;
      required[ERM_PE_C_SHORT] = 1'b1;
      required[ERM_PE_C_LONG] = 1'b1;
      required[ERM_PE_C_STRAY] = 1'b1;
      if ((proto & required) != required)
        fail($sformatf("stimulus misses protocol errors %03h", required & ~proto));
      if (!proto[ERM_PE_A_STRAY] && !proto[ERM_PE_B_STRAY])
        fail("stimulus has no stray packet with a wrong TID on A or B");
    end else if (proto != 0) begin
      fail("stimulus of a clean test has protocol errors");
    end

    queue_instrs(0, vectors.instr.size());
    expect_instrs(0, vectors.instr.size());
    hold_all(1'b0);
    wait_traffic();
    if (proto_mode && u_scoreboard.poisoned_beats == 0) fail("no poisoned beat seen");
    if (proto_mode) check_bt_proto();
    if ($test$plusargs("btearly")) check_b_turnaround();
    check_end_registers(vectors.instr.size(), flags_of(0, vectors.instr.size()), proto);
  endtask

  // Back-to-back repeat-8 at full rate, BF16 or binary64. With +ratemix the
  // vectors may mix every format of the build, and stochastic and INT4
  // instructions must both be among them.
  task automatic run_rate();
    int     bad_instrs;
    int     sr_instrs;
    int     int4_instrs;
    bit     mixed;
    longint span;
    real    rate;

    mixed = $test$plusargs("ratemix");
    if ($test$plusargs("needbt") && (count_bt() == 0 || count_bt() == vectors.instr.size()))
      fail($sformatf("rate vectors have %0d bt instructions of %0d, both layouts needed",
                     count_bt(), vectors.instr.size()));
    bad_instrs = 0;
    sr_instrs = 0;
    int4_instrs = 0;
    foreach (vectors.instr[i]) begin
      logic [63:0] cmd;
      cmd = vectors.instr[i].cmd;
      if (cmd_rows(cmd) != 8 || (mixed ? cmd_illegal(cmd, VARIANT) : cmd_fmt(cmd) != RATE_FMT))
        bad_instrs++;
      if (cmd_sr(cmd) && cmd_fmt(cmd) <= ERM_FMT_E5M2) sr_instrs++;
      if (cmd_fmt(cmd) == ERM_FMT_INT4) int4_instrs++;
    end
    if (vectors.instr.size() < RATE_INSTRS || bad_instrs != 0) begin
      fail($sformatf(
           "rate vectors: %0d instructions, %0d not %s with M = 8",
           vectors.instr.size(),
           bad_instrs,
           mixed ? "legal" : $sformatf("format %0d", RATE_FMT)
           ));
    end
    if (mixed && (sr_instrs == 0 || int4_instrs == 0))
      fail($sformatf("rate mix has %0d stochastic and %0d INT4 instructions", sr_instrs,
                     int4_instrs));

    queue_instrs(0, vectors.instr.size());
    expect_instrs(0, vectors.instr.size());
    hold_all(1'b0);
    wait_traffic();

    span = u_scoreboard.last_beat_cycle - u_feed_cmd.first_handshake + 1;
    rate = 100.0 * real'(u_scoreboard.checked) / real'(span);
    $display("rate: %0d rows in %0d cycles", u_scoreboard.checked, span);
    if (mixed)
      $display("row rate: %0.2f%% of one row per cycle (%0d stochastic, %0d INT4 instructions)",
               rate, sr_instrs, int4_instrs);
    else
      $display("%s rate: %0.2f%% of peak (%0d %ss/cycle, %0d bt instructions)", DP ? "FMA" : "MAC",
               rate, PEAK_OPS, DP ? "FMA" : "MAC", count_bt());
    if (rate < RATE_MIN) fail($sformatf("rate below %0.1f%%", RATE_MIN));
    if (u_feed_a.gap_cycles + u_feed_b.gap_cycles + u_feed_c.gap_cycles + u_sink.stall_cycles != 0)
      fail("stalls seen in the rate test");
    check_end_registers(vectors.instr.size(), flags_of(0, vectors.instr.size()), '0);
  endtask

  // Traffic cut by a reset, then resent from the oldest unfinished instruction
  task automatic reset_during_traffic(int threshold, inout int resend_from);
    int          restart_at;
    int          waited;
    bit          result_open;
    bit          any_open;
    bit          all_open;
    bit          cmd_waiting;
    bit          apb_write_first;
    bit          need_bt;
    bit          bt_open;
    int          b_instr;

    need_bt = $test$plusargs("needbt");

    // Prefer a point where every operand packet and an instruction's results
    // are cut in two, then settle for fewer
    waited = 0;
    forever begin
      @(negedge clk);
      if (u_scoreboard.done()) break;
      if (u_scoreboard.next_instr() >= threshold) waited++;
      result_open = u_scoreboard.next != vectors.instr[u_scoreboard.next_instr()].r_first;
      any_open = u_feed_a.stays_open() || u_feed_b.stays_open() || u_feed_c.stays_open();
      all_open = u_feed_a.stays_open() && u_feed_b.stays_open() && u_feed_c.stays_open();
      cmd_waiting = s_cmd_valid && !s_cmd_ready;
      bt_open = b_packet_bt();
      if (waited > 0 && ((all_open && result_open && cmd_waiting && (bt_open || !need_bt)) ||
                         (waited > RESET_SEARCH / 2 && all_open && result_open && cmd_waiting) ||
                         (waited > RESET_SEARCH && all_open && result_open) ||
                         (waited > 2 * RESET_SEARCH && any_open && result_open) ||
                         (waited > 3 * RESET_SEARCH && any_open)))
        break;
    end
    if (u_scoreboard.done()) begin
      fail($sformatf("reset point at instruction %0d not reached", threshold));
      return;
    end

    hold_all(1'b1);
    repeat (4) @(negedge clk);
    if (u_feed_a.in_packet) resets_mid_packet[0]++;
    if (u_feed_b.in_packet) resets_mid_packet[1]++;
    if (u_feed_c.in_packet) resets_mid_packet[2]++;
    if (!(u_feed_a.in_packet || u_feed_b.in_packet || u_feed_c.in_packet))
      fail("no operand packet open at the reset");
    if (u_feed_a.in_packet && u_feed_b.in_packet && u_feed_c.in_packet) resets_all_open++;
    cmd_waiting = s_cmd_valid && !s_cmd_ready;
    if (cmd_waiting) resets_cmd_waiting++;
    if (m_r_tvalid) resets_result_waiting++;
    if (cmd_waiting && m_r_tvalid && u_feed_a.in_packet && u_feed_b.in_packet && u_feed_c.in_packet)
      resets_every_port++;
    if (b_packet_bt()) begin
      resets_bt_open++;
      if (cmd_waiting && m_r_tvalid && u_feed_a.in_packet && u_feed_c.in_packet)
        resets_bt_every_port++;
    end

    // Every other reset also cuts an APB write of INT_ENABLE in its access phase
    apb_write_first = resets_done % 2 == 1;
    if (apb_write_first) assert_reset(RESET_CYCLES);
    else assert_reset_in_write(ERM_REG_INT_ENABLE, 32'h7, RESET_CYCLES);
    resets_done++;

    // Resend from the start of the oldest instruction without its TLAST beat
    restart_at = u_scoreboard.next_instr();
    if (restart_at < 0) restart_at = vectors.instr.size();
    resend_from = restart_at;
    if (restart_at < vectors.instr.size()) begin
      if (u_scoreboard.next != vectors.instr[restart_at].r_first) resets_mid_result++;
      u_scoreboard.rewind(vectors.instr[restart_at].r_first);
    end
    $display("reset %0d at cycle %0d: resending from instruction %0d of %0d", resets_done, cycle,
             restart_at, vectors.instr.size());
    u_feed_cmd.flush();
    u_feed_a.flush();
    u_feed_b.flush();
    u_feed_c.flush();
    queue_instrs(restart_at, vectors.instr.size() - restart_at);

    release_reset();
    check_first_cycle(apb_write_first, restart_at);
  endtask

  // First cycle out of reset: a command, the first beat on every operand
  // port it needs, and an APB read of ID or a write of INT_ENABLE
  task automatic check_first_cycle(bit apb_write_first, int restart_at);
    logic [31:0] id;
    bit          cmd_taken;
    int          beats_before[3];

    beats_before = '{u_feed_a.sent, u_feed_b.sent, u_feed_c.sent};
    u_feed_cmd.no_gap_next = 1'b1;
    u_feed_a.no_gap_next = 1'b1;
    u_feed_b.no_gap_next = 1'b1;
    u_feed_c.no_gap_next = 1'b1;
    hold_all(1'b0);
    fork
      if (apb_write_first) u_apb.write(ERM_REG_INT_ENABLE, 32'h5);
      else u_apb.read(ERM_REG_ID, id);
      begin
        cmd_taken = 1'b0;
        for (int wait_cycle = 1; wait_cycle <= CMD_AFTER_RESET && !cmd_taken; wait_cycle++) begin
          @(negedge clk);
          cmd_taken = s_cmd_valid && s_cmd_ready;
          if (cmd_taken) $display("command taken in cycle %0d out of reset", wait_cycle);
          if (wait_cycle < CMD_AFTER_RESET &&
              (s_cmd_ready || pready || s_a_tready || s_b_tready || s_c_tready))
            fail("a ready output high before the first cycle out of reset");
        end
        if (!cmd_taken)
          fail($sformatf("command not taken in the first %0d cycles out of reset", CMD_AFTER_RESET
               ));
      end
    join
    if (apb_write_first) begin
      expect_reg(ERM_REG_INT_ENABLE, 32'h5, "INT_ENABLE written in the first cycle out of reset");
      u_apb.write(ERM_REG_INT_ENABLE, 32'h0);
    end else begin
      if (id !== ID_VALUE) fail($sformatf("ID read %h right after reset", id));
      expect_reg(ERM_REG_INT_ENABLE, 32'h0, "INT_ENABLE after reset");
    end
    repeat (16) @(posedge clk);
    if (restart_at < vectors.instr.size()) begin
      if (u_feed_a.sent == beats_before[0]) fail("A beat not accepted within 16 cycles of reset");
      if (u_feed_b.sent == beats_before[1]) fail("B beat not accepted within 16 cycles of reset");
      if (vectors.instr[restart_at].c_count != 0 && u_feed_c.sent == beats_before[2])
        fail("C beat not accepted within 16 cycles of reset");
    end
  endtask

  // The B packet in flight belongs to a bt instruction
  function automatic bit b_packet_bt();
    int index;
    if (!u_feed_b.in_packet) return 1'b0;
    index = instr_of_tag(u_feed_b.last_tid);
    return index >= 0 && cmd_bt(vectors.instr[index].cmd);
  endfunction

  task automatic run_reset();
    int resend_from;
    int first_point;
    int second_point;
    int count;

    count = vectors.instr.size();
    resend_from = 0;
    first_point = count / 3;
    second_point = (2 * count) / 3;
    void'($value$plusargs("reset1=%d", first_point));
    void'($value$plusargs("reset2=%d", second_point));

    queue_instrs(0, count);
    expect_instrs(0, count);
    hold_all(1'b0);
    reset_during_traffic(first_point, resend_from);
    reset_during_traffic(second_point, resend_from);
    wait_traffic();
    $display(
        "cover: resets %0d, open A/B/C packets %0d/%0d/%0d, all three open %0d, open result instructions %0d",
        resets_done, resets_mid_packet[0], resets_mid_packet[1], resets_mid_packet[2],
        resets_all_open, resets_mid_result);
    $display(
        "cover: resets with a command waiting %0d, a result beat waiting %0d, every port stalled %0d",
        resets_cmd_waiting, resets_result_waiting, resets_every_port);
    if (resets_all_open == 0) fail("no reset with the A, B and C packets all open");
    if (resets_every_port == 0)
      fail("no reset with a command, the A, B and C packets and a result beat all stalled");
    if ($test$plusargs("needbt")) begin
      $display("cover: resets with a bt B packet open %0d, and every port stalled %0d",
               resets_bt_open, resets_bt_every_port);
      if (resets_bt_every_port != resets_done)
        fail("a reset without a bt B packet open and every port stalled");
    end
    check_end_registers(count - resend_from, flags_of(resend_from, count - resend_from), '0);
  endtask

  // Register test
  task automatic run_apb();
    logic       [31:0] value;
    logic       [11:0] unmapped    [$];
    logic       [11:0] clear_regs  [$];
    tb_beat_t          beat;
    tb_result_t        poisoned;
    logic       [63:0] illegal_cmd;
    int                count;

    // Reset values
    expect_reg(ERM_REG_ID, ID_VALUE, "reset value");
    expect_reg(ERM_REG_VERSION, VERSION_VALUE, "reset value");
    expect_reg(ERM_REG_CONFIG, CONFIG_VALUE, "reset value");
    u_apb.read(ERM_REG_CONFIG, value);
    if (value[ERM_CONFIG_SR_BIT] !== !DP || value[ERM_CONFIG_INT4_BIT] !== !DP)
      fail($sformatf("CONFIG sr %b and int4 %b in the %s build", value[ERM_CONFIG_SR_BIT],
                     value[ERM_CONFIG_INT4_BIT], DP ? "DP" : "LP"));
    expect_reg(ERM_REG_CTRL, 32'h1, "reset value");
    expect_reg(ERM_REG_STATUS, 32'h1, "reset value");
    expect_reg(ERM_REG_INT_STATUS, 32'h0, "reset value");
    expect_reg(ERM_REG_INT_ENABLE, 32'h0, "reset value");
    expect_reg(ERM_REG_PROTO_STATUS, 32'h0, "reset value");
    expect_reg(ERM_REG_FLAGS, 32'h0, "reset value");
    expect_reg(ERM_REG_ERRLOG0, 32'h0, "reset value");
    expect_reg(ERM_REG_ERRLOG1, 32'h0, "reset value");
    expect_reg(ERM_REG_CNT_CORR, 32'h0, "reset value");
    expect_reg(ERM_REG_CNT_UNCORR, 32'h0, "reset value");
    expect_reg(ERM_REG_CNT_RETIRED, 32'h0, "reset value");
    if (irq !== 1'b0) fail("irq high after reset");

    // Writable fields, reserved bits read as zero
    u_apb.write(ERM_REG_INT_ENABLE, 32'hFFFF_FFFF);
    expect_reg(ERM_REG_INT_ENABLE, 32'h7, "INT_ENABLE all ones");
    u_apb.write(ERM_REG_INT_ENABLE, 32'h0000_0002);
    expect_reg(ERM_REG_INT_ENABLE, 32'h2, "INT_ENABLE proto");
    u_apb.transfer(1'b1, ERM_REG_INT_ENABLE, 32'h0000_0005, 4'h0, 3'b111, 1'b0, value);
    expect_reg(ERM_REG_INT_ENABLE, 32'h5, "INT_ENABLE written with PSTRB 0");
    u_apb.write(ERM_REG_INT_ENABLE, 32'h0);
    expect_reg(ERM_REG_INT_ENABLE, 32'h0, "INT_ENABLE cleared");
    expect_irq(1'b0, "no status, enables toggled");
    u_apb.write(ERM_REG_CTRL, 32'hFFFF_FFFE);
    expect_reg(ERM_REG_CTRL, 32'h0, "CTRL enable cleared");
    u_apb.write(ERM_REG_CTRL, 32'hFFFF_FFFF);
    expect_reg(ERM_REG_CTRL, 32'h1, "CTRL all ones");

    // Read-only and clear-on-write registers hold their value
    u_apb.write(ERM_REG_ID, 32'h0);
    u_apb.write(ERM_REG_VERSION, 32'h0);
    u_apb.write(ERM_REG_CONFIG, 32'h0);
    u_apb.write(ERM_REG_STATUS, 32'h0);
    u_apb.write(ERM_REG_ERRLOG1, 32'hFFFF_FFFF);
    expect_reg(ERM_REG_ID, ID_VALUE, "ID after a write");
    expect_reg(ERM_REG_VERSION, VERSION_VALUE, "VERSION after a write");
    expect_reg(ERM_REG_CONFIG, CONFIG_VALUE, "CONFIG after a write");
    expect_reg(ERM_REG_STATUS, 32'h1, "STATUS after a write");
    expect_reg(ERM_REG_ERRLOG1, 32'h0, "ERRLOG1 after a write");
    clear_regs = '{
        ERM_REG_INT_STATUS,
        ERM_REG_PROTO_STATUS,
        ERM_REG_FLAGS,
        ERM_REG_ERRLOG0,
        ERM_REG_CNT_CORR,
        ERM_REG_CNT_UNCORR,
        ERM_REG_CNT_RETIRED
    };
    foreach (clear_regs[i]) begin
      u_apb.write(clear_regs[i], 32'hFFFF_FFFF);
      expect_reg(clear_regs[i], 32'h0, "clearable register written at zero");
    end

    // Unmapped addresses
    unmapped = '{
        12'h00C,
        12'h028,
        12'h02C,
        12'h038,
        12'h03C,
        12'h04C,
        12'h050,
        12'h100,
        12'h41C,
        12'h81C,
        12'hC1C,
        12'hFFC,
        12'h01E
    };
    u_apb.write(ERM_REG_INT_ENABLE, 32'h5);
    foreach (unmapped[i]) begin
      u_apb.read(unmapped[i], value, 1'b1);
      if (value !== 32'h0) fail($sformatf("unmapped read 0x%03h returned %h", unmapped[i], value));
      u_apb.write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end
    expect_reg(ERM_REG_INT_ENABLE, 32'h5, "INT_ENABLE after unmapped writes");
    expect_reg(ERM_REG_CTRL, 32'h1, "CTRL after unmapped writes");
    u_apb.write(ERM_REG_INT_ENABLE, 32'h0);

    // No command is taken while CTRL.enable is clear
    count = (apb_instrs < vectors.instr.size()) ? apb_instrs : vectors.instr.size();
    u_apb.write(ERM_REG_CTRL, 32'h0);
    queue_instrs(0, count);
    expect_instrs(0, count);
    hold_all(1'b0);
    repeat (32) @(posedge clk);
    if (u_feed_cmd.sent != 0 || u_feed_a.sent != 0 || u_feed_b.sent != 0 || u_feed_c.sent != 0)
      fail("beats accepted while CTRL.enable was clear");
    expect_reg(ERM_REG_STATUS, 32'h1, "idle while disabled");
    u_apb.write(ERM_REG_CTRL, 32'h1);

    // STATUS is busy while results are outstanding
    repeat (4) @(posedge clk);
    if (!u_scoreboard.done()) begin
      u_apb.read(ERM_REG_STATUS, value);
      if (!u_scoreboard.done() && value[0]) fail("STATUS idle with results outstanding");
    end

    // Counters after a short run, cleared by any write
    wait_traffic();
    expect_reg(ERM_REG_CNT_RETIRED, unsigned'(count), "retired count");
    expect_reg(ERM_REG_FLAGS, {28'd0, flags_of(0, count)}, "sticky flags");
    u_apb.write(ERM_REG_FLAGS, 32'hF);
    expect_reg(ERM_REG_FLAGS, 32'h0, "FLAGS after W1C");
    u_apb.write(ERM_REG_CNT_RETIRED, 32'h1234_5678);
    expect_reg(ERM_REG_CNT_RETIRED, 32'h0, "CNT_RETIRED after a write");
    u_apb.write(ERM_REG_CNT_CORR, 32'hFFFF_FFFF);
    expect_reg(ERM_REG_CNT_CORR, 32'h0, "CNT_CORR after a write");
    u_apb.write(ERM_REG_CNT_UNCORR, 32'hFFFF_FFFF);
    expect_reg(ERM_REG_CNT_UNCORR, 32'h0, "CNT_UNCORR after a write");
    expect_reg(ERM_REG_INT_STATUS, 32'h0, "no interrupt after clean traffic");

    // Illegal command (reserved bit 7, two rows, C = 0) sets PROTO_STATUS
    illegal_cmd = 64'h0;
    illegal_cmd[ERM_CMD_REP_LSB+:ERM_CMD_REP_W] = 3'd1;
    illegal_cmd[7] = 1'b1;
    illegal_cmd[ERM_CMD_CZERO_BIT] = 1'b1;
    illegal_cmd[ERM_CMD_TAG_LSB+:ERM_TAG_W] = 8'hA5;
    u_feed_cmd.push(make_beat(1'b1, 8'h00, {448'd0, illegal_cmd}));
    for (int row = 0; row < 2; row++) begin
      beat = make_beat(row == 1, 8'hA5, {16{32'h3F80_0000 + unsigned'(row)}});
      u_feed_a.push(beat);
      poisoned = '0;
      poisoned.last = (row == 1);
      poisoned.user[ERM_RU_POISON_BIT] = 1'b1;
      poisoned.user[ERM_RU_ROW_LSB+:ERM_ROW_W] = 3'(unsigned'(row));
      poisoned.user[ERM_RU_TAG_LSB+:ERM_TAG_W] = 8'hA5;
      u_scoreboard.expect_beat(poisoned, -1, row);
    end
    for (int slice = 0; slice < B_BEATS; slice++)
      u_feed_b.push(make_beat(slice == B_BEATS - 1, 8'hA5, {16{32'h4000_0000}}));
    wait_traffic();

    // Interrupt follows INT_STATUS & INT_ENABLE
    expect_reg(ERM_REG_PROTO_STATUS, 32'h1 << ERM_PE_ILLEGAL, "illegal command");
    expect_reg(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_PROTO, "interrupt status after illegal");
    expect_reg(ERM_REG_CNT_RETIRED, 32'h1, "illegal command retired");
    expect_irq(1'b0, "proto status, enable clear");
    u_apb.write(ERM_REG_INT_ENABLE, 32'h1 << ERM_INT_PROTO);
    expect_irq(1'b1, "proto status and enable");
    u_apb.write(ERM_REG_INT_ENABLE, (32'h1 << ERM_INT_UNCORR) | (32'h1 << ERM_INT_CORR));
    expect_irq(1'b0, "proto status, other enables");
    u_apb.write(ERM_REG_INT_ENABLE, 32'h7);
    expect_irq(1'b1, "proto status, every enable");
    u_apb.write(ERM_REG_PROTO_STATUS, 32'h3FF);
    expect_reg(ERM_REG_PROTO_STATUS, 32'h0, "PROTO_STATUS after W1C");
    u_apb.write(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_PROTO);
    expect_reg(ERM_REG_INT_STATUS, 32'h0, "INT_STATUS after W1C");
    expect_irq(1'b0, "status cleared");
    u_apb.write(ERM_REG_INT_ENABLE, 32'h0);
    expect_reg(ERM_REG_STATUS, 32'h1, "idle at the end");
  endtask

  // Fault injection over repeated passes of the vectors. The expected beats
  // are the fault-free ones, and a second failure edits its own beats.
  task automatic run_fault();
    int                    count;
    int                    faults;
    int                    kind;
    logic [ERM_FLAG_W-1:0] flags;
    logic [          31:0] value;
    bit                    double_mode;
    bit                    hold_mode;
    bit                    cell_mode;

    cell_mode   = fault_test == "cell" || fault_test == "cell_double";
    double_mode = fault_test == "double" || fault_test == "cell_double";
    hold_mode   = fault_test == "hold";
    if (!double_mode && !hold_mode && !cell_mode && fault_test != "transient") begin
      fail({"unknown fault test ", fault_test});
      return;
    end
    if (vectors.proto_expect() != 0) fail("stimulus of a fault test has protocol errors");
    if (rstall != 0) fail("the result port must always be ready in a fault test");

    count = vectors.instr.size();
    for (int pass = 0; pass < fault_passes; pass++) begin
      queue_instrs(0, count);
      expect_instrs(0, count);
    end
    u_apb.write(ERM_REG_INT_ENABLE,
                (double_mode || hold_mode) ? (32'h1 << ERM_INT_UNCORR) : (32'h1 << ERM_INT_CORR));
    hold_all(1'b0);

    // One fault at a time, each target kind in turn
    faults = 0;
    kind   = 0;
    forever begin
      repeat (fault_gap_min + u_fault.pick(0, fault_gap_max - fault_gap_min)) @(posedge clk);
      if (u_scoreboard.expected.size() - u_scoreboard.next < 2 * DRAIN_CYCLES) break;
      if (hold_mode) u_fault.hold_fault(u_fault.hold_kind(kind % 3));
      else if (cell_mode && double_mode)
        u_fault.cell_double(u_fault.live_kind(kind), faults % u_fault.CELL_CLASSES);
      else if (cell_mode) u_fault.cell_transient(faults % u_fault.CELL_CLASSES);
      else if (double_mode)
        u_fault.double_fault(u_fault.live_kind(kind), u_fault.live_kind(
                             (kind + faults / u_fault.LIVE_KINDS + 1) % u_fault.LIVE_KINDS));
      else u_fault.transient(u_fault.live_kind(kind));
      u_fault.checkers_on();
      faults++;
      kind = (kind + 1) % u_fault.LIVE_KINDS;
    end
    wait_traffic();

    u_fault.report();
    if (cell_mode) u_fault.cell_report();
    if ($test$plusargs("needsrint4") &&
        (u_fault.class_corrected[u_fault.ROW_SR] == 0 ||
         u_fault.class_corrected[u_fault.ROW_INT4] == 0))
      fail("no corrected stochastic or no corrected INT4 row");
    if (!double_mode && !hold_mode) begin
      $display("replay latency: worst %0d cycles over %0d faults (limit %0d)",
               u_fault.latency_worst, u_fault.latency_count, u_fault.REPLAY_LIMIT);
      if (u_fault.latency_count == 0) fail("no fault corrected");
    end else begin
      $display("poisoned rows %0d in %0d faults", u_fault.poisoned_rows, faults);
      if (u_fault.poisoned_rows == 0) fail("no row poisoned");
    end

    flags = '0;
    foreach (u_scoreboard.expected[i])
      if (u_scoreboard.expected[i].last)
        flags |= u_scoreboard.expected[i].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W];
    expect_reg(ERM_REG_STATUS, 32'h1, "idle after traffic");
    expect_reg(ERM_REG_CNT_RETIRED, unsigned'(count * fault_passes), "retired count");
    expect_reg(ERM_REG_FLAGS, {28'd0, flags}, "sticky flags");
    expect_reg(ERM_REG_PROTO_STATUS, 32'h0, "protocol errors");
    u_apb.read(ERM_REG_ERRLOG0, value);
    if (value[1:0] !== 2'b00)
      fail($sformatf("error log valid or overflow set at the end: %h", value));
    if (double_mode || hold_mode) begin
      expect_reg(ERM_REG_INT_STATUS, 32'h0, "interrupt status");
      expect_reg(ERM_REG_CNT_CORR, unsigned'(u_fault.double_corrected), "corrected count");
      expect_reg(ERM_REG_CNT_UNCORR, unsigned'(u_fault.uncorr_expected), "uncorrected count");
    end else begin
      expect_reg(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_CORR, "interrupt status");
      expect_reg(ERM_REG_CNT_CORR, unsigned'(u_fault.latency_count), "corrected count");
      expect_reg(ERM_REG_CNT_UNCORR, 32'h0, "uncorrected count");
      expect_irq(1'b1, "corrected status enabled");
    end
  endtask

  `include "erm_tb_review.svh"
  `include "erm_tb_reset_short.svh"
`ifdef ERM_FAULT_CAMPAIGN
  `include "erm_campaign.svh"
`endif

  // Each mode runs in a process of its own, because Verilator copies every
  // task that a process calls into one C++ function, and one function for all
  // modes was the longest file of the build to compile
  localparam int RUN_NONE = 0;
  localparam int RUN_STREAM = 1;
  localparam int RUN_PROTO = 2;
  localparam int RUN_RATE = 3;
  localparam int RUN_RESET = 4;
  localparam int RUN_APB = 5;
  localparam int RUN_FAULT = 6;
  localparam int RUN_REVIEW = 7;
  localparam int RUN_RESET_SHORT = 8;

  int run_code = RUN_NONE;
  bit run_done = 1'b0;

  initial begin
    wait (run_code == RUN_STREAM || run_code == RUN_PROTO);
    run_stream(run_code == RUN_PROTO);
    run_done = 1'b1;
  end

  initial begin
    wait (run_code == RUN_RATE);
    run_rate();
    run_done = 1'b1;
  end

  initial begin
    wait (run_code == RUN_RESET);
    run_reset();
    run_done = 1'b1;
  end

  initial begin
    wait (run_code == RUN_RESET_SHORT);
    run_reset_short();
    run_done = 1'b1;
  end

  initial begin
    wait (run_code == RUN_APB);
    run_apb();
    run_done = 1'b1;
  end

  initial begin
    wait (run_code == RUN_FAULT);
    run_fault();
    run_done = 1'b1;
  end

  initial begin
    wait (run_code == RUN_REVIEW);
    run_review();
    run_done = 1'b1;
  end

  initial begin
    int status;

    mode = "stream";
    vec_path = "";
    seed = 1;
    stall = 0;
    rstall = 0;
    max_cycles = 2_000_000;
    idle_limit = 4000;
    apb_instrs = 6;
    fault_test = "transient";
    fault_passes = 1;
    fault_gap_min = 100;
    fault_gap_max = 300;
    errors = 0;
    idle_cycles = 0;
    finishing = 1'b0;
    quiet_violations = 0;
    resets_done = 0;
    resets_mid_packet = '{0, 0, 0};
    resets_mid_result = 0;
    resets_all_open = 0;
    resets_cmd_waiting = 0;
    resets_result_waiting = 0;
    resets_every_port = 0;
    resets_bt_open = 0;
    resets_bt_every_port = 0;

    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("vec=%s", vec_path));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stall=%d", stall));
    void'($value$plusargs("rstall=%d", rstall));
    void'($value$plusargs("maxcycles=%d", max_cycles));
    void'($value$plusargs("idlecycles=%d", idle_limit));
    void'($value$plusargs("instrs=%d", apb_instrs));
    void'($value$plusargs("fault=%s", fault_test));
    void'($value$plusargs("passes=%d", fault_passes));
    void'($value$plusargs("gapmin=%d", fault_gap_min));
    void'($value$plusargs("gapmax=%d", fault_gap_max));
    power_edges = -1;
    void'($value$plusargs("powerup=%d", power_edges));
    if (mode == "rate") begin
      stall  = 0;
      rstall = 0;
    end
    $display("%s build, mode %s, vectors %s, seed %0d, stall %0d%%, result stall %0d%%",
             DP ? "DP" : "LP", mode, vec_path, seed, stall, rstall);

    vectors = new(VARIANT);
    status  = vectors.load(vec_path);
    if (status == 0)
      $display(
          "vectors %s: %0d instructions, %0d result beats",
          vectors.name,
          vectors.instr.size(),
          vectors.r_beats.size()
      );

    u_feed_cmd.seed(seed);
    u_feed_a.seed(seed);
    u_feed_b.seed(seed);
    u_feed_c.seed(seed);
    u_sink.seed(seed);
    u_fault.seed(seed);
    u_feed_cmd.stall_percent = stall;
    u_feed_a.stall_percent = stall;
    u_feed_b.stall_percent = stall;
    u_feed_c.stall_percent = stall;
    u_sink.stall_percent = rstall;
    hold_all(1'b1);

    // Reset at the start, checked like any other
    if (power_edges >= 0) begin
      power_up(power_edges);
    end else begin
      repeat (3) @(negedge clk);
      assert_reset(RESET_CYCLES);
      release_reset();
      @(negedge clk);
    end

    if (status != 0) begin
      fail("vector file unusable");
    end else begin
      case (mode)
        "stream": run_code = RUN_STREAM;
        "proto": run_code = RUN_PROTO;
        "rate": run_code = RUN_RATE;
        "reset": run_code = RUN_RESET;
        "reset_short": run_code = RUN_RESET_SHORT;
        "apb": run_code = RUN_APB;
        "fault": run_code = RUN_FAULT;
        "review": run_code = RUN_REVIEW;
`ifdef ERM_FAULT_CAMPAIGN
"campaign": begin
          camp_start = 1'b1;
          wait (camp_done);
        end
`endif
        default: fail({"unknown mode ", mode});
      endcase
      if (run_code != RUN_NONE) wait (run_done);
    end
    finish_test();
  end

endmodule
