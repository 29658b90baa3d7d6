// Unit testbench for erm_apb_regs

module tb_apb_regs;

  `include "erm_dpas_defs.vh"

  localparam integer CLK_HALF = 5;
  localparam integer WATCHDOG_CYCLES = 200000;
  localparam integer RANDOM_CYCLES = 30000;
  localparam integer SEED = 32'h5eed_0a9b;

  // Values from the register table of the interface document
  localparam [31:0] SPEC_ID = 32'h4450_4153;
  localparam [31:0] SPEC_VERSION = 32'h0001_0001;
  localparam [31:0] SPEC_CONFIG_LP = (32'd0 << 0) | (32'd16 << 8) | (32'd8 << 16) | (32'd10 << 24) |
      (32'd1 << 28) | (32'd1 << 29) | (32'd1 << 30) | (32'd1 << 31);
  localparam [31:0] SPEC_CONFIG_DP = (32'd1 << 0) | (32'd4 << 8) | (32'd8 << 16) | (32'd10 << 24) |
      (32'd1 << 30);
  localparam [11:0] OFS_ID = 12'h000;
  localparam [11:0] OFS_VERSION = 12'h004;
  localparam [11:0] OFS_CONFIG = 12'h008;
  localparam [11:0] OFS_CTRL = 12'h010;
  localparam [11:0] OFS_STATUS = 12'h014;
  localparam [11:0] OFS_INT_STATUS = 12'h018;
  localparam [11:0] OFS_INT_ENABLE = 12'h01C;
  localparam [11:0] OFS_PROTO_STATUS = 12'h020;
  localparam [11:0] OFS_FLAGS = 12'h024;
  localparam [11:0] OFS_ERRLOG0 = 12'h030;
  localparam [11:0] OFS_ERRLOG1 = 12'h034;
  localparam [11:0] OFS_CNT_CORR = 12'h040;
  localparam [11:0] OFS_CNT_UNCORR = 12'h044;
  localparam [11:0] OFS_CNT_RETIRED = 12'h048;
  localparam integer NUM_REGS = 14;

  reg         clk;
  // Asynchronous reset of the design, sampled by the bound assertions
  /* verilator lint_off SYNCASYNCNET */
  reg         rst_n;
  /* verilator lint_on SYNCASYNCNET */

  reg         psel = 1'b0;
  reg         penable = 1'b0;
  reg         pwrite = 1'b0;
  reg  [11:0] paddr = 12'd0;
  reg  [31:0] pwdata = 32'd0;
  reg  [ 3:0] pstrb = 4'hF;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        reg_enable;
  wire        irq;

  reg         seq_idle = 1'b1;
  reg  [ 3:0] seq_slots_used = 4'd0;
  reg         drn_empty = 1'b1;
  reg  [ 9:0] pe_evt = 10'd0;
  reg         drn_retire_valid = 1'b0;
  reg  [ 3:0] drn_retire_slot = 4'd0;
  reg         drn_retire_poison = 1'b0;
  reg  [ 3:0] drn_retire_flags = 4'd0;
  reg  [ 9:0] chk_replayed = 10'd0;
  reg         chk_log_valid = 1'b0;
  reg  [ 7:0] chk_log_tag = 8'd0;
  reg  [ 3:0] chk_log_slot = 4'd0;
  reg  [ 2:0] chk_log_row = 3'd0;
  reg  [ 3:0] chk_log_stage = 4'd0;
  reg  [ 3:0] chk_log_lane = 4'd0;
  reg  [ 4:0] chk_log_type = 5'd0;
  reg         chk_log_multi = 1'b0;
  reg         chk_uncorr_evt = 1'b0;
  reg         ctl_vote_fix = 1'b0;

  erm_apb_regs #(
      .VARIANT(ERM_VARIANT_LP),
      .LANES  (16),
      .STAGES (8)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .pe_evt           (pe_evt),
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
      .ctl_vote_fix     (ctl_vote_fix),
      .irq              (irq)
  );

  // DP build on the same bus and inputs, which must read as the LP one
  // except for CONFIG
  wire [31:0] prdata_dp;
  wire        pready_dp;
  wire        pslverr_dp;
  wire        reg_enable_dp;
  wire        irq_dp;

  erm_apb_regs #(
      .VARIANT(ERM_VARIANT_DP),
      .LANES  (4),
      .STAGES (8)
  ) dut_dp (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .prdata           (prdata_dp),
      .pready           (pready_dp),
      .pslverr          (pslverr_dp),
      .reg_enable       (reg_enable_dp),
      .seq_idle         (seq_idle),
      .seq_slots_used   (seq_slots_used),
      .drn_empty        (drn_empty),
      .pe_evt           (pe_evt),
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
      .ctl_vote_fix     (ctl_vote_fix),
      .irq              (irq_dp)
  );

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #(CLK_HALF) clk = ~clk;

  // Bookkeeping
  integer errors;
  integer checks = 0;
  integer cycle;
  integer seed = SEED;
  integer n_reads = 0;
  integer n_writes = 0;
  integer n_slverr = 0;
  integer n_reads_dp = 0;
  integer n_config_dp = 0;
  bit     monitor_on = 1'b0;
  bit     random_events = 1'b0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic finish_test;
    $display("checks %0d, errors %0d, reads %0d, writes %0d, slverr %0d", checks, errors, n_reads,
             n_writes, n_slverr);
    $display("DP build: reads %0d, CONFIG reads %0d", n_reads_dp, n_config_dp);
    if (n_config_dp == 0) check(1'b0, "CONFIG of the DP build never read");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog expired after %0d cycles", cycle);
        errors++;
        finish_test();
      end
    end
  end

  // Reference model of the register block, written from the register table
  reg        m_live;
  reg        m_enable;
  reg [ 2:0] m_int_status;
  reg [ 2:0] m_int_enable;
  reg [ 9:0] m_proto;
  reg [ 3:0] m_flags;
  reg        m_log_valid;
  reg        m_log_overflow;
  reg [ 4:0] m_log_type;
  reg [ 3:0] m_log_slot;
  reg [ 2:0] m_log_row;
  reg [ 7:0] m_log_tag;
  reg [ 3:0] m_log_stage;
  reg [ 3:0] m_log_lane;
  reg [31:0] m_cnt_corr;
  reg [31:0] m_cnt_uncorr;
  reg [31:0] m_cnt_retired;

  function automatic [31:0] sat_count(input [31:0] value, input int count, input bit clear);
    if (clear) return 32'(count);
    if (64'(value) + 64'(count) > 64'hFFFF_FFFF) return 32'hFFFF_FFFF;
    return value + 32'(count);
  endfunction

  // Next-state terms of the model
  bit       m_wr;
  bit       m_corr;
  int       m_corr_count;
  bit [2:0] m_int_set;
  bit [2:0] m_int_clr;
  bit       m_log_clr;
  bit       m_log_valid_next;
  bit       m_log_overflow_next;
  bit       m_log_capture;

  always @* begin
    m_wr = psel && penable && pwrite && m_live;
    m_corr = drn_retire_valid && drn_retire_slot < 4'd10 && chk_replayed[drn_retire_slot]
        && !drn_retire_poison;
    m_corr_count = int'(m_corr) + int'(ctl_vote_fix);
    m_int_set = {m_corr || ctl_vote_fix, |pe_evt, chk_uncorr_evt};
    m_int_clr = (m_wr && paddr == OFS_INT_STATUS) ? pwdata[2:0] : 3'd0;
    m_log_clr = m_wr && paddr == OFS_ERRLOG0 && pwdata[0];
    m_log_valid_next = m_log_valid && !m_log_clr;
    m_log_overflow_next = m_log_overflow && !m_log_clr;
    m_log_capture = 1'b0;
    if (chk_log_valid) begin
      if (chk_log_multi) m_log_overflow_next = 1'b1;
      if (m_log_valid_next) begin
        m_log_overflow_next = 1'b1;
      end else begin
        m_log_valid_next = 1'b1;
        m_log_capture = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_live <= 1'b0;
      m_enable <= 1'b1;
      m_int_status <= 3'd0;
      m_int_enable <= 3'd0;
      m_proto <= 10'd0;
      m_flags <= 4'd0;
      m_log_valid <= 1'b0;
      m_log_overflow <= 1'b0;
      m_log_type <= 5'd0;
      m_log_slot <= 4'd0;
      m_log_row <= 3'd0;
      m_log_tag <= 8'd0;
      m_log_stage <= 4'd0;
      m_log_lane <= 4'd0;
      m_cnt_corr <= 32'd0;
      m_cnt_uncorr <= 32'd0;
      m_cnt_retired <= 32'd0;
    end else begin
      m_live <= 1'b1;
      if (m_wr && paddr == OFS_CTRL) m_enable <= pwdata[0];
      if (m_wr && paddr == OFS_INT_ENABLE) m_int_enable <= pwdata[2:0];
      m_int_status <= (m_int_status & ~m_int_clr) | m_int_set;
      m_proto <= (m_proto & ~((m_wr && paddr == OFS_PROTO_STATUS) ? pwdata[9:0] : 10'd0)) | pe_evt;
      m_flags <= (m_flags & ~((m_wr && paddr == OFS_FLAGS) ? pwdata[3:0] : 4'd0)) |
          (drn_retire_valid ? drn_retire_flags : 4'd0);
      m_log_valid <= m_log_valid_next;
      m_log_overflow <= m_log_overflow_next;
      if (m_log_capture) begin
        m_log_type  <= chk_log_type;
        m_log_slot  <= chk_log_slot;
        m_log_row   <= chk_log_row;
        m_log_tag   <= chk_log_tag;
        m_log_stage <= chk_log_stage;
        m_log_lane  <= chk_log_lane;
      end
      m_cnt_corr <= sat_count(m_cnt_corr, m_corr_count, m_wr && paddr == OFS_CNT_CORR);
      m_cnt_uncorr <= sat_count(
          m_cnt_uncorr, int'(chk_uncorr_evt), m_wr && paddr == OFS_CNT_UNCORR
      );
      m_cnt_retired <= sat_count(
          m_cnt_retired, int'(drn_retire_valid), m_wr && paddr == OFS_CNT_RETIRED
      );
    end
  end

  function automatic bit is_mapped(input [11:0] addr);
    case (addr)
      OFS_ID, OFS_VERSION, OFS_CONFIG, OFS_CTRL, OFS_STATUS, OFS_INT_STATUS, OFS_INT_ENABLE,
      OFS_PROTO_STATUS, OFS_FLAGS, OFS_ERRLOG0, OFS_ERRLOG1, OFS_CNT_CORR, OFS_CNT_UNCORR,
      OFS_CNT_RETIRED:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic [31:0] model_read(input [11:0] addr);
    case (addr)
      OFS_ID: return SPEC_ID;
      OFS_VERSION: return SPEC_VERSION;
      OFS_CONFIG: return SPEC_CONFIG_LP;
      OFS_CTRL: return {31'd0, m_enable};
      OFS_STATUS: return {20'd0, seq_slots_used, 7'd0, seq_idle & drn_empty};
      OFS_INT_STATUS: return {29'd0, m_int_status};
      OFS_INT_ENABLE: return {29'd0, m_int_enable};
      OFS_PROTO_STATUS: return {22'd0, m_proto};
      OFS_FLAGS: return {28'd0, m_flags};
      OFS_ERRLOG0:
      return {
        m_log_tag, 1'b0, m_log_row, m_log_slot, 3'd0, m_log_type, 6'd0, m_log_overflow, m_log_valid
      };
      OFS_ERRLOG1: return {20'd0, m_log_lane, 4'd0, m_log_stage};
      OFS_CNT_CORR: return m_cnt_corr;
      OFS_CNT_UNCORR: return m_cnt_uncorr;
      OFS_CNT_RETIRED: return m_cnt_retired;
      default: return 32'd0;
    endcase
  endfunction

  function automatic [11:0] reg_offset(input integer index);
    case (index)
      0: return OFS_ID;
      1: return OFS_VERSION;
      2: return OFS_CONFIG;
      3: return OFS_CTRL;
      4: return OFS_STATUS;
      5: return OFS_INT_STATUS;
      6: return OFS_INT_ENABLE;
      7: return OFS_PROTO_STATUS;
      8: return OFS_FLAGS;
      9: return OFS_ERRLOG0;
      10: return OFS_ERRLOG1;
      11: return OFS_CNT_CORR;
      12: return OFS_CNT_UNCORR;
      default: return OFS_CNT_RETIRED;
    endcase
  endfunction

  // Outputs that must follow the model in every cycle
  always @(negedge clk) begin
    #2;
    if (monitor_on) begin
      check(pready == m_live, $sformatf("pready %0b, expected %0b", pready, m_live));
      check(irq == |(m_int_status & m_int_enable), $sformatf(
            "irq %0b, status %03b enable %03b", irq, m_int_status, m_int_enable));
      check(reg_enable == m_enable, $sformatf("reg_enable %0b, expected %0b", reg_enable, m_enable
            ));
      if (!pready) check(!pslverr, "pslverr while pready is low");
      check({pready_dp, pslverr_dp, irq_dp, reg_enable_dp} == {pready, pslverr, irq, reg_enable},
            "DP build outputs differ from the LP build");
    end
  end

  // Stimulus helpers
  // Inputs change only just after a falling edge, so the design samples them
  // at the next rising edge without a race.
  task automatic random_event_inputs;
    bit [9:0] pe;
    pe = 10'd0;
    if ($urandom % 16 == 0) pe[$urandom%10] = 1'b1;
    if ($urandom % 64 == 0) pe = 10'($urandom);
    pe_evt = pe;
    drn_retire_valid = ($urandom % 6 == 0);
    drn_retire_slot = 4'($urandom % 12);
    drn_retire_poison = ($urandom % 4 == 0);
    drn_retire_flags = 4'($urandom);
    chk_uncorr_evt = ($urandom % 12 == 0);
    ctl_vote_fix = ($urandom % 10 == 0);
    chk_log_valid = ($urandom % 14 == 0);
    chk_log_multi = ($urandom % 4 == 0);
    {chk_log_tag, chk_log_slot, chk_log_row} = 15'($urandom);
    {chk_log_stage, chk_log_lane, chk_log_type} = 13'($urandom);
    if ($urandom % 50 == 0) chk_replayed = 10'($urandom);
    if ($urandom % 20 == 0) begin
      seq_idle = 1'($urandom);
      drn_empty = 1'($urandom);
      seq_slots_used = 4'($urandom % 11);
    end
  endtask

  task automatic next_cycle;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pe_evt = 10'd0;
    drn_retire_valid = 1'b0;
    drn_retire_flags = 4'd0;
    chk_log_valid = 1'b0;
    chk_log_multi = 1'b0;
    chk_uncorr_evt = 1'b0;
    ctl_vote_fix = 1'b0;
    if (random_events) random_event_inputs();
  endtask

  task automatic idle(input integer cycles);
    repeat (cycles) next_cycle();
  endtask

  task automatic apb_setup(input bit write, input [11:0] addr, input [31:0] data);
    next_cycle();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = 4'($urandom);
  endtask

  // Access phase; events for the completing cycle may be driven by the caller
  // between apb_access_start and apb_access_end.
  task automatic apb_access_start;
    next_cycle();
    psel = 1'b1;
    penable = 1'b1;
  endtask

  // Read data of the DP build in the last completed transfer
  bit [31:0] rdata_dp;

  task automatic apb_access_end(output [31:0] rdata, output bit err, output integer waits);
    waits = 0;
    #1;
    while (!pready) begin
      waits++;
      next_cycle();
      psel = 1'b1;
      penable = 1'b1;
      #1;
      if (waits > 4) begin
        check(1'b0, "transfer never completed");
        break;
      end
    end
    rdata = prdata;
    rdata_dp = prdata_dp;
    err = pslverr;
    if (pwrite) n_writes++;
    else n_reads++;
    if (err) n_slverr++;
  endtask

  // Full transfer with the checks every transfer gets
  task automatic apb_xfer(input bit write, input [11:0] addr, input [31:0] data,
                          output [31:0] rdata);
    bit err;
    integer waits;
    bit [31:0] expected;
    apb_setup(write, addr, data);
    apb_access_start();
    apb_access_end(rdata, err, waits);
    expected = model_read(addr);
    check(err == !is_mapped(addr), $sformatf(
          "%s 0x%03h pslverr %0b", write ? "write" : "read", addr, err));
    if (!write) begin
      check(rdata == expected, $sformatf(
            "read 0x%03h returned 0x%08h, expected 0x%08h", addr, rdata, expected));
      if (addr == OFS_CONFIG) begin
        expected = SPEC_CONFIG_DP;
        n_config_dp++;
      end
      check(rdata_dp == expected, $sformatf(
            "DP build: read 0x%03h returned 0x%08h, expected 0x%08h", addr, rdata_dp, expected));
      n_reads_dp++;
    end
    check(waits == 0, $sformatf("access to 0x%03h waited %0d cycles", addr, waits));
  endtask

  task automatic apb_write(input [11:0] addr, input [31:0] data);
    bit [31:0] unused_rdata;
    apb_xfer(1'b1, addr, data, unused_rdata);
  endtask

  task automatic apb_read(input [11:0] addr, output [31:0] rdata);
    apb_xfer(1'b0, addr, 32'd0, rdata);
  endtask

  task automatic expect_read(input [11:0] addr, input [31:0] expected, input string what);
    bit [31:0] rdata;
    apb_read(addr, rdata);
    check(rdata == expected, $sformatf(
          "%s: 0x%03h read 0x%08h, expected 0x%08h", what, addr, rdata, expected));
  endtask

  task automatic read_all_against_model;
    bit [31:0] rdata;
    for (integer i = 0; i < NUM_REGS; i++) apb_read(reg_offset(i), rdata);
  endtask

  task automatic do_reset;
    rst_n = 1'b0;
    idle(3);
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // C header for software, compared with the register table
  typedef bit [63:0] hdr_map_t[string];

  task automatic parse_header(output hdr_map_t defines, output bit ok);
    string root;
    string path;
    string line;
    string name;
    string text;
    integer fd;
    integer count;
    bit [63:0] value;
    ok = 1'b0;
    if (!$value$plusargs("root=%s", root)) root = ".";
    path = {root, "/rtl/erm_dpas_regs.h"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", path);
      return;
    end
    while (!$feof(
        fd
    )) begin
      line  = "";
      count = $fgets(line, fd);
      if (count == 0) break;
      if ($sscanf(line, "#define %s %s", name, text) != 2) continue;
      // Integer suffixes u and ull
      if (text.len() > 2 && (text.getc(text.len() - 1) == "l" || text.getc(text.len() - 1) == "L"))
        text = text.substr(0, text.len() - 3);
      if (text.len() > 0 && (text.getc(text.len() - 1) == "u" || text.getc(text.len() - 1) == "U"))
        text = text.substr(0, text.len() - 2);
      if (text.len() > 2 && text.substr(0, 1) == "0x") begin
        text = text.substr(2, text.len() - 1);
        void'($sscanf(text, "%h", value));
      end else begin
        void'($sscanf(text, "%d", value));
      end
      defines[name] = value;
    end
    $fclose(fd);
    ok = 1'b1;
  endtask

  task automatic check_define(input hdr_map_t defines, input string name,
                              input bit [63:0] expected);
    if (!defines.exists(name)) begin
      check(1'b0, $sformatf("header lacks %s", name));
    end else begin
      check(defines[name] == expected, $sformatf(
            "header %s = 0x%0h, expected 0x%0h", name, defines[name], expected));
    end
  endtask

  task automatic check_field(input hdr_map_t defines, input string name, input integer lsb,
                             input integer width);
    check_define(defines, {name, "_SHIFT"}, 32'(lsb));
    check_define(defines, {name, "_MASK"}, ((64'd1 << width) - 1) << lsb);
  endtask

  task automatic test_header;
    hdr_map_t defines;
    bit ok;
    parse_header(defines, ok);
    check(ok, "C header could not be read");
    if (!ok) return;
    check_define(defines, "ERM_DPAS_ID_OFFSET", 32'(OFS_ID));
    check_define(defines, "ERM_DPAS_VERSION_OFFSET", 32'(OFS_VERSION));
    check_define(defines, "ERM_DPAS_CONFIG_OFFSET", 32'(OFS_CONFIG));
    check_define(defines, "ERM_DPAS_CTRL_OFFSET", 32'(OFS_CTRL));
    check_define(defines, "ERM_DPAS_STATUS_OFFSET", 32'(OFS_STATUS));
    check_define(defines, "ERM_DPAS_INT_STATUS_OFFSET", 32'(OFS_INT_STATUS));
    check_define(defines, "ERM_DPAS_INT_ENABLE_OFFSET", 32'(OFS_INT_ENABLE));
    check_define(defines, "ERM_DPAS_PROTO_STATUS_OFFSET", 32'(OFS_PROTO_STATUS));
    check_define(defines, "ERM_DPAS_FLAGS_OFFSET", 32'(OFS_FLAGS));
    check_define(defines, "ERM_DPAS_ERRLOG0_OFFSET", 32'(OFS_ERRLOG0));
    check_define(defines, "ERM_DPAS_ERRLOG1_OFFSET", 32'(OFS_ERRLOG1));
    check_define(defines, "ERM_DPAS_CNT_CORR_OFFSET", 32'(OFS_CNT_CORR));
    check_define(defines, "ERM_DPAS_CNT_UNCORR_OFFSET", 32'(OFS_CNT_UNCORR));
    check_define(defines, "ERM_DPAS_CNT_RETIRED_OFFSET", 32'(OFS_CNT_RETIRED));

    check_define(defines, "ERM_DPAS_ID_RESET", 32'(SPEC_ID));
    check_define(defines, "ERM_DPAS_VERSION_RESET", 32'(SPEC_VERSION));
    check_define(defines, "ERM_DPAS_CONFIG_RESET_LP", 32'(SPEC_CONFIG_LP));
    check_define(defines, "ERM_DPAS_CONFIG_RESET_DP", 32'(SPEC_CONFIG_DP));
    check_define(defines, "ERM_DPAS_CTRL_RESET", 32'h1);
    check_define(defines, "ERM_DPAS_STATUS_RESET", 32'h1);
    check_define(defines, "ERM_DPAS_INT_STATUS_RESET", 32'h0);
    check_define(defines, "ERM_DPAS_INT_ENABLE_RESET", 32'h0);
    check_define(defines, "ERM_DPAS_PROTO_STATUS_RESET", 32'h0);
    check_define(defines, "ERM_DPAS_FLAGS_RESET", 32'h0);
    check_define(defines, "ERM_DPAS_ERRLOG0_RESET", 32'h0);
    check_define(defines, "ERM_DPAS_ERRLOG1_RESET", 32'h0);
    check_define(defines, "ERM_DPAS_CNT_CORR_RESET", 32'h0);
    check_define(defines, "ERM_DPAS_CNT_UNCORR_RESET", 32'h0);
    check_define(defines, "ERM_DPAS_CNT_RETIRED_RESET", 32'h0);

    check_field(defines, "ERM_DPAS_VERSION_MINOR", 0, 16);
    check_field(defines, "ERM_DPAS_VERSION_MAJOR", 16, 16);
    check_field(defines, "ERM_DPAS_CONFIG_VARIANT", 0, 2);
    check_field(defines, "ERM_DPAS_CONFIG_LANES", 8, 5);
    check_field(defines, "ERM_DPAS_CONFIG_STAGES", 16, 4);
    check_field(defines, "ERM_DPAS_CONFIG_SLOTS", 24, 4);
    check_field(defines, "ERM_DPAS_CONFIG_SR", 28, 1);
    check_field(defines, "ERM_DPAS_CONFIG_INT4", 29, 1);
    check_field(defines, "ERM_DPAS_CONFIG_BT", 30, 1);
    check_field(defines, "ERM_DPAS_CONFIG_MX", 31, 1);

    // Command word and formats, from the command word table
    check_field(defines, "ERM_DPAS_CMD_FMT", 0, 4);
    check_field(defines, "ERM_DPAS_CMD_REP", 4, 3);
    check_field(defines, "ERM_DPAS_CMD_IN_FLUSH", 8, 1);
    check_field(defines, "ERM_DPAS_CMD_OUT_FLUSH", 9, 1);
    check_field(defines, "ERM_DPAS_CMD_A_SIGNED", 10, 1);
    check_field(defines, "ERM_DPAS_CMD_B_SIGNED", 11, 1);
    check_field(defines, "ERM_DPAS_CMD_C_ZERO", 12, 1);
    check_field(defines, "ERM_DPAS_CMD_SR", 13, 1);
    check_field(defines, "ERM_DPAS_CMD_BT", 14, 1);
    check_field(defines, "ERM_DPAS_CMD_MX", 15, 1);
    check_field(defines, "ERM_DPAS_CMD_TAG", 16, 8);
    check_field(defines, "ERM_DPAS_CMD_SEED", 24, 16);
    check_define(defines, "ERM_DPAS_FMT_BF16", 0);
    check_define(defines, "ERM_DPAS_FMT_FP16", 1);
    check_define(defines, "ERM_DPAS_FMT_E4M3", 2);
    check_define(defines, "ERM_DPAS_FMT_E5M2", 3);
    check_define(defines, "ERM_DPAS_FMT_INT8", 4);
    check_define(defines, "ERM_DPAS_FMT_INT4", 5);
    check_define(defines, "ERM_DPAS_FMT_E2M1", 6);
    check_define(defines, "ERM_DPAS_FMT_E2M3", 7);
    check_define(defines, "ERM_DPAS_FMT_FP64", 8);
    check_define(defines, "ERM_DPAS_FMT_FP32", 9);
    check_define(defines, "ERM_DPAS_FMT_E3M2", 10);
    check_field(defines, "ERM_DPAS_CTRL_ENABLE", 0, 1);
    check_field(defines, "ERM_DPAS_STATUS_IDLE", 0, 1);
    check_field(defines, "ERM_DPAS_STATUS_SLOTS", 8, 4);
    check_field(defines, "ERM_DPAS_INT_UNCORR", 0, 1);
    check_field(defines, "ERM_DPAS_INT_PROTO", 1, 1);
    check_field(defines, "ERM_DPAS_INT_CORR", 2, 1);
    check_field(defines, "ERM_DPAS_PROTO_ILLEGAL", 0, 1);
    check_field(defines, "ERM_DPAS_PROTO_A_SHORT", 1, 1);
    check_field(defines, "ERM_DPAS_PROTO_A_LONG", 2, 1);
    check_field(defines, "ERM_DPAS_PROTO_A_STRAY", 3, 1);
    check_field(defines, "ERM_DPAS_PROTO_B_SHORT", 4, 1);
    check_field(defines, "ERM_DPAS_PROTO_B_LONG", 5, 1);
    check_field(defines, "ERM_DPAS_PROTO_B_STRAY", 6, 1);
    check_field(defines, "ERM_DPAS_PROTO_C_SHORT", 7, 1);
    check_field(defines, "ERM_DPAS_PROTO_C_LONG", 8, 1);
    check_field(defines, "ERM_DPAS_PROTO_C_STRAY", 9, 1);
    check_field(defines, "ERM_DPAS_FLAGS_NV", 0, 1);
    check_field(defines, "ERM_DPAS_FLAGS_OF", 1, 1);
    check_field(defines, "ERM_DPAS_FLAGS_UF", 2, 1);
    check_field(defines, "ERM_DPAS_FLAGS_NX", 3, 1);
    check_field(defines, "ERM_DPAS_ERRLOG0_VALID", 0, 1);
    check_field(defines, "ERM_DPAS_ERRLOG0_OVERFLOW", 1, 1);
    check_field(defines, "ERM_DPAS_ERRLOG0_TYPE", 8, 5);
    check_field(defines, "ERM_DPAS_ERRLOG0_SLOT", 16, 4);
    check_field(defines, "ERM_DPAS_ERRLOG0_ROW", 20, 3);
    check_field(defines, "ERM_DPAS_ERRLOG0_TAG", 24, 8);
    check_field(defines, "ERM_DPAS_ERRLOG1_STAGE", 0, 4);
    check_field(defines, "ERM_DPAS_ERRLOG1_LANE", 8, 4);
    check_define(defines, "ERM_DPAS_ERRLOG1_STAGE_DRAIN", 8);
    check_define(defines, "ERM_DPAS_ERRLOG1_STAGE_CTRL", 9);
    check_define(defines, "ERM_DPAS_CHK_APAR", 1);
    check_define(defines, "ERM_DPAS_CHK_SBPAR", 5);
    check_define(defines, "ERM_DPAS_CHK_CTLPAR", 10);
    check_define(defines, "ERM_DPAS_CHK_STATEPAR", 15);
    check_define(defines, "ERM_DPAS_CHK_TIMEOUT", 16);
  endtask

  // Reset values straight from the register table
  task automatic test_reset_values;
    expect_read(OFS_ID, SPEC_ID, "reset ID");
    expect_read(OFS_VERSION, SPEC_VERSION, "reset VERSION");
    expect_read(OFS_CONFIG, SPEC_CONFIG_LP, "reset CONFIG");
    check(rdata_dp == SPEC_CONFIG_DP, $sformatf("reset CONFIG of the DP build 0x%08h", rdata_dp));

    // Transposed B load in both builds, block scaling in the LP build only
    begin
      bit [31:0] config_lp;
      apb_read(OFS_CONFIG, config_lp);
      check(config_lp[30] == 1'b1 && config_lp[31] == 1'b1, "CONFIG bt and mx of the LP build");
      check(rdata_dp[30] == 1'b1 && rdata_dp[31] == 1'b0, "CONFIG bt and mx of the DP build");
    end
    expect_read(OFS_CTRL, 32'h1, "reset CTRL");
    expect_read(OFS_STATUS, 32'h1, "reset STATUS");
    expect_read(OFS_INT_STATUS, 32'h0, "reset INT_STATUS");
    expect_read(OFS_INT_ENABLE, 32'h0, "reset INT_ENABLE");
    expect_read(OFS_PROTO_STATUS, 32'h0, "reset PROTO_STATUS");
    expect_read(OFS_FLAGS, 32'h0, "reset FLAGS");
    expect_read(OFS_ERRLOG0, 32'h0, "reset ERRLOG0");
    expect_read(OFS_ERRLOG1, 32'h0, "reset ERRLOG1");
    expect_read(OFS_CNT_CORR, 32'h0, "reset CNT_CORR");
    expect_read(OFS_CNT_UNCORR, 32'h0, "reset CNT_UNCORR");
    expect_read(OFS_CNT_RETIRED, 32'h0, "reset CNT_RETIRED");
    check(reg_enable == 1'b1, "reg_enable after reset");
    check(irq == 1'b0, "irq after reset");
  endtask

  // Writable fields, read-only registers and reserved bits
  task automatic test_rw_fields;
    apb_write(OFS_CTRL, 32'hFFFF_FFFE);
    expect_read(OFS_CTRL, 32'h0, "CTRL.enable cleared, reserved bits zero");
    check(reg_enable == 1'b0, "reg_enable follows CTRL.enable clear");
    apb_write(OFS_CTRL, 32'hFFFF_FFFF);
    expect_read(OFS_CTRL, 32'h1, "CTRL.enable set");
    check(reg_enable == 1'b1, "reg_enable follows CTRL.enable set");

    for (integer value = 0; value < 8; value++) begin
      apb_write(OFS_INT_ENABLE, 32'hFFFF_FFF8 | 32'(value));
      expect_read(OFS_INT_ENABLE, 32'(value), "INT_ENABLE write");
    end

    // Byte strobes are ignored
    apb_setup(1'b1, OFS_INT_ENABLE, 32'h5);
    pstrb = 4'h0;
    begin
      bit [31:0] rdata;
      bit err;
      integer waits;
      apb_access_start();
      apb_access_end(rdata, err, waits);
      check(!err, "write with PSTRB zero flagged an error");
    end
    expect_read(OFS_INT_ENABLE, 32'h5, "write with PSTRB zero");
    apb_write(OFS_INT_ENABLE, 32'h0);

    // Read-only registers ignore writes
    apb_write(OFS_ID, 32'h0);
    apb_write(OFS_VERSION, 32'hFFFF_FFFF);
    apb_write(OFS_CONFIG, 32'h0);
    apb_write(OFS_STATUS, 32'h0);
    apb_write(OFS_ERRLOG1, 32'hFFFF_FFFF);
    apb_write(OFS_ERRLOG0, 32'hFFFF_FFFE);
    expect_read(OFS_ID, SPEC_ID, "ID after write");
    expect_read(OFS_VERSION, SPEC_VERSION, "VERSION after write");
    expect_read(OFS_CONFIG, SPEC_CONFIG_LP, "CONFIG after write");
    expect_read(OFS_ERRLOG1, 32'h0, "ERRLOG1 after write");
    expect_read(OFS_ERRLOG0, 32'h0, "ERRLOG0 after write");

    // STATUS follows its inputs
    for (integer i = 0; i < 16; i++) begin
      next_cycle();
      seq_idle = i[0];
      drn_empty = i[1];
      seq_slots_used = 4'(i * 3 % 11);
      expect_read(OFS_STATUS, {20'd0, 4'(i * 3 % 11), 7'd0, i[0] & i[1]}, "STATUS");
    end
    next_cycle();
    seq_idle = 1'b1;
    drn_empty = 1'b1;
    seq_slots_used = 4'd0;
  endtask

  // Unmapped offsets
  task automatic test_unmapped;
    bit [11:0] holes[$] = '{
        12'h00C,
        12'h028,
        12'h02C,
        12'h038,
        12'h03C,
        12'h04C,
        12'h050,
        12'h100,
        12'hFFC,
        12'h001,
        12'h012,
        12'h017,
        12'h041,
        12'h800
    };
    bit [31:0] rdata;
    foreach (holes[i]) begin
      apb_read(holes[i], rdata);
      check(rdata == 32'd0, $sformatf("unmapped read 0x%03h returned 0x%08h", holes[i], rdata));
      apb_write(holes[i], 32'hFFFF_FFFF);
    end
    read_all_against_model();
  endtask

  // One-cycle hardware events, driven after a falling edge
  task automatic pulse_uncorr;
    next_cycle();
    chk_uncorr_evt = 1'b1;
  endtask

  task automatic pulse_pe(input [9:0] bits);
    next_cycle();
    pe_evt = bits;
  endtask

  task automatic pulse_retire(input [3:0] slot, input bit poison, input [3:0] flags);
    next_cycle();
    drn_retire_valid  = 1'b1;
    drn_retire_slot   = slot;
    drn_retire_poison = poison;
    drn_retire_flags  = flags;
  endtask

  task automatic pulse_vote_fix;
    next_cycle();
    ctl_vote_fix = 1'b1;
  endtask

  task automatic pulse_log(input [3:0] stype, input [3:0] slot, input [2:0] row, input [7:0] tag,
                           input [3:0] stage, input [3:0] lane);
    next_cycle();
    chk_log_valid = 1'b1;
    chk_log_type  = stype;
    chk_log_slot  = slot;
    chk_log_row   = row;
    chk_log_tag   = tag;
    chk_log_stage = stage;
    chk_log_lane  = lane;
  endtask

  // W1C registers and their set sources
  task automatic test_w1c;
    pulse_uncorr();
    pulse_pe(10'h200);
    pulse_pe(10'h001);
    chk_replayed = 10'b00_0010_0000;
    pulse_retire(4'd5, 1'b0, 4'b1010);
    pulse_retire(4'd3, 1'b0, 4'b0001);
    idle(1);
    expect_read(OFS_INT_STATUS, 32'h7, "INT_STATUS set by events");
    expect_read(OFS_PROTO_STATUS, 32'h201, "PROTO_STATUS set by events");
    expect_read(OFS_FLAGS, 32'hB, "FLAGS set by retire");
    expect_read(OFS_CNT_CORR, 32'd1, "CNT_CORR counts a replayed clean retire");
    expect_read(OFS_CNT_RETIRED, 32'd2, "CNT_RETIRED");
    expect_read(OFS_CNT_UNCORR, 32'd1, "CNT_UNCORR");

    apb_write(OFS_INT_STATUS, 32'h0);
    expect_read(OFS_INT_STATUS, 32'h7, "INT_STATUS write 0");
    apb_write(OFS_INT_STATUS, 32'hFFFF_FFFA);
    expect_read(OFS_INT_STATUS, 32'h5, "INT_STATUS W1C of proto");
    apb_write(OFS_INT_STATUS, 32'h5);
    expect_read(OFS_INT_STATUS, 32'h0, "INT_STATUS W1C of the rest");

    apb_write(OFS_PROTO_STATUS, 32'h001);
    expect_read(OFS_PROTO_STATUS, 32'h200, "PROTO_STATUS W1C of illegal");
    for (integer b = 0; b < ERM_PE_W; b++) pulse_pe(10'd1 << b);
    idle(1);
    expect_read(OFS_PROTO_STATUS, 32'h3FF, "PROTO_STATUS every bit");
    apb_write(OFS_PROTO_STATUS, 32'hFFFF_FFFF);
    expect_read(OFS_PROTO_STATUS, 32'h0, "PROTO_STATUS cleared");

    apb_write(OFS_FLAGS, 32'h2);
    expect_read(OFS_FLAGS, 32'h9, "FLAGS W1C of one bit");
    apb_write(OFS_FLAGS, 32'hF);
    expect_read(OFS_FLAGS, 32'h0, "FLAGS cleared");

    // CNT_CORR needs replayed, clean and a real slot
    pulse_retire(4'd5, 1'b1, 4'h0);
    pulse_retire(4'd4, 1'b0, 4'h0);
    next_cycle();
    chk_replayed = 10'h3FF;
    pulse_retire(4'd12, 1'b0, 4'h0);
    pulse_retire(4'd15, 1'b0, 4'h0);
    pulse_retire(4'd9, 1'b0, 4'h0);
    pulse_retire(4'd0, 1'b0, 4'h0);
    idle(1);
    expect_read(OFS_CNT_CORR, 32'd3, "CNT_CORR conditions");
    expect_read(OFS_CNT_RETIRED, 32'd8, "CNT_RETIRED conditions");
    expect_read(OFS_INT_STATUS, 32'h6, "INT_STATUS.corr from CNT_CORR, proto from PROTO_STATUS");
    apb_write(OFS_INT_STATUS, 32'h7);
    chk_replayed = 10'h0;

    // Counters clear on any write
    apb_write(OFS_CNT_CORR, 32'hDEAD_BEEF);
    apb_write(OFS_CNT_UNCORR, 32'h0);
    apb_write(OFS_CNT_RETIRED, 32'h1234_5678);
    expect_read(OFS_CNT_CORR, 32'd0, "CNT_CORR write clears");
    expect_read(OFS_CNT_UNCORR, 32'd0, "CNT_UNCORR write clears");
    expect_read(OFS_CNT_RETIRED, 32'd0, "CNT_RETIRED write clears");
  endtask

  // A write whose access cycle meets the events set by the caller afterwards
  task automatic write_start(input [11:0] addr, input [31:0] data);
    apb_setup(1'b1, addr, data);
    apb_access_start();
  endtask

  task automatic xfer_end;
    bit [31:0] rdata;
    bit err;
    integer waits;
    apb_access_end(rdata, err, waits);
    check(!err && waits == 0, "same-cycle transfer did not complete cleanly");
  endtask

  task automatic read_start(input [11:0] addr);
    apb_setup(1'b0, addr, 32'd0);
    apb_access_start();
  endtask

  task automatic read_end(input [31:0] expected, input string what);
    bit [31:0] rdata;
    bit err;
    integer waits;
    apb_access_end(rdata, err, waits);
    check(!err && waits == 0 && rdata == expected, $sformatf(
          "%s: read 0x%08h, expected 0x%08h", what, rdata, expected));
  endtask

  task automatic test_same_cycle;
    // Set wins over W1C, for every bit of every W1C register
    pulse_uncorr();
    pulse_pe(10'h3FF);
    pulse_retire(4'd0, 1'b0, 4'hF);
    idle(1);
    expect_read(OFS_INT_STATUS, 32'h3, "INT_STATUS before same-cycle tests");

    write_start(OFS_INT_STATUS, 32'h7);
    chk_uncorr_evt = 1'b1;
    xfer_end();
    expect_read(OFS_INT_STATUS, 32'h1, "INT_STATUS.uncorr set and W1C together");

    write_start(OFS_INT_STATUS, 32'h7);
    pe_evt = 10'h080;
    xfer_end();
    expect_read(OFS_INT_STATUS, 32'h2, "INT_STATUS.proto set and W1C together");

    chk_replayed = 10'h001;
    write_start(OFS_INT_STATUS, 32'h7);
    drn_retire_valid  = 1'b1;
    drn_retire_slot   = 4'd0;
    drn_retire_poison = 1'b0;
    drn_retire_flags  = 4'h0;
    xfer_end();
    expect_read(OFS_INT_STATUS, 32'h4, "INT_STATUS.corr set and W1C together");
    chk_replayed = 10'h000;

    for (integer b = 0; b < ERM_PE_W; b++) begin
      write_start(OFS_PROTO_STATUS, 32'h3FF);
      pe_evt = 10'd1 << b;
      xfer_end();
      expect_read(OFS_PROTO_STATUS, 32'd1 << b, "PROTO_STATUS set and W1C together");
    end

    for (integer b = 0; b < ERM_FLAG_W; b++) begin
      write_start(OFS_FLAGS, 32'hF);
      drn_retire_valid  = 1'b1;
      drn_retire_slot   = 4'd1;
      drn_retire_poison = 1'b0;
      drn_retire_flags  = 4'd1 << b;
      xfer_end();
      expect_read(OFS_FLAGS, 32'd1 << b, "FLAGS set and W1C together");
    end
    apb_write(OFS_FLAGS, 32'hF);
    apb_write(OFS_PROTO_STATUS, 32'h3FF);

    // Error log: clear and capture in one cycle
    pulse_log(4'd4, 4'd2, 3'd1, 8'h11, 4'd3, 4'd7);
    pulse_log(4'd9, 4'd5, 3'd6, 8'h22, 4'd6, 4'd2);
    idle(1);
    expect_read(OFS_ERRLOG0, {8'h11, 1'b0, 3'd1, 4'd2, 4'd0, 4'd4, 6'd0, 1'b1, 1'b1},
                "ERRLOG0 before clear and capture");
    write_start(OFS_ERRLOG0, 32'h1);
    chk_log_valid = 1'b1;
    chk_log_type  = 4'd12;
    chk_log_slot  = 4'd9;
    chk_log_row   = 3'd7;
    chk_log_tag   = 8'hA5;
    chk_log_stage = 4'd8;
    chk_log_lane  = 4'd0;
    xfer_end();
    expect_read(OFS_ERRLOG0, {8'hA5, 1'b0, 3'd7, 4'd9, 4'd0, 4'd12, 6'd0, 1'b0, 1'b1},
                "ERRLOG0 cleared and captured in one cycle");
    expect_read(OFS_ERRLOG1, {20'd0, 4'd0, 4'd0, 4'd8}, "ERRLOG1 cleared and captured");
    apb_write(OFS_ERRLOG0, 32'h1);

    // Counters: count and write in one cycle read 1
    write_start(OFS_CNT_UNCORR, 32'h0);
    chk_uncorr_evt = 1'b1;
    xfer_end();
    expect_read(OFS_CNT_UNCORR, 32'd1, "CNT_UNCORR counted and written together");
    write_start(OFS_CNT_RETIRED, 32'hFFFF_FFFF);
    drn_retire_valid  = 1'b1;
    drn_retire_slot   = 4'd2;
    drn_retire_poison = 1'b1;
    xfer_end();
    expect_read(OFS_CNT_RETIRED, 32'd1, "CNT_RETIRED counted and written together");
    chk_replayed = 10'h004;
    write_start(OFS_CNT_CORR, 32'h0);
    drn_retire_valid  = 1'b1;
    drn_retire_slot   = 4'd2;
    drn_retire_poison = 1'b0;
    xfer_end();
    expect_read(OFS_CNT_CORR, 32'd1, "CNT_CORR counted and written together");
    chk_replayed = 10'h000;

    // CTRL.enable falls after the write cycle, not in it
    write_start(OFS_CTRL, 32'h0);
    #1 check(reg_enable == 1'b1, "reg_enable in the cycle CTRL.enable is written 0");
    xfer_end();
    next_cycle();
    #1 check(reg_enable == 1'b0, "reg_enable in the cycle after CTRL.enable is written 0");
    apb_write(OFS_CTRL, 32'h1);

    // A read meeting an update returns the old value
    apb_write(OFS_INT_STATUS, 32'h7);
    read_start(OFS_INT_STATUS);
    chk_uncorr_evt = 1'b1;
    read_end(32'h0, "INT_STATUS read while set");
    expect_read(OFS_INT_STATUS, 32'h1, "INT_STATUS after read while set");
    read_start(OFS_CNT_UNCORR);
    chk_uncorr_evt = 1'b1;
    read_end(32'd2, "CNT_UNCORR read while counting");
    expect_read(OFS_CNT_UNCORR, 32'd3, "CNT_UNCORR after read while counting");
    read_start(OFS_ERRLOG0);
    chk_log_valid = 1'b1;
    chk_log_type  = 4'd1;
    chk_log_slot  = 4'd3;
    chk_log_row   = 3'd2;
    chk_log_tag   = 8'h3C;
    read_end({8'hA5, 1'b0, 3'd7, 4'd9, 4'd0, 4'd12, 6'd0, 1'b0, 1'b0},
             "ERRLOG0 read while capturing keeps the cleared log");
    expect_read(OFS_ERRLOG0, {8'h3C, 1'b0, 3'd2, 4'd3, 4'd0, 4'd1, 6'd0, 1'b0, 1'b1},
                "ERRLOG0 after read while capturing");
    read_start(OFS_FLAGS);
    drn_retire_valid = 1'b1;
    drn_retire_flags = 4'h6;
    read_end(32'h0, "FLAGS read while set");
    expect_read(OFS_FLAGS, 32'h6, "FLAGS after read while set");
    apb_write(OFS_ERRLOG0, 32'h1);
    apb_write(OFS_FLAGS, 32'hF);
    apb_write(OFS_INT_STATUS, 32'h7);
  endtask

  // Saturation, with the counters preset close to the top
  // A force may not read an automatic variable
  reg [31:0] cnt_preset;

  task automatic preset_counters(input [31:0] value);
    next_cycle();
    cnt_preset = value;
    force dut.reg_cnt_corr_q = cnt_preset;
    force dut.reg_cnt_uncorr_q = cnt_preset;
    force dut.reg_cnt_retired_q = cnt_preset;
    force dut_dp.reg_cnt_corr_q = cnt_preset;
    force dut_dp.reg_cnt_uncorr_q = cnt_preset;
    force dut_dp.reg_cnt_retired_q = cnt_preset;
    force m_cnt_corr = cnt_preset;
    force m_cnt_uncorr = cnt_preset;
    force m_cnt_retired = cnt_preset;
    #1;
    release dut.reg_cnt_corr_q;
    release dut.reg_cnt_uncorr_q;
    release dut.reg_cnt_retired_q;
    release dut_dp.reg_cnt_corr_q;
    release dut_dp.reg_cnt_uncorr_q;
    release dut_dp.reg_cnt_retired_q;
    release m_cnt_corr;
    release m_cnt_uncorr;
    release m_cnt_retired;
  endtask

  // The preset jumps the counters, so the step assertion is paused around it.
  // The scope is ignored by Verilator, which pauses every assertion of the
  // model for these two cycles. The covers keep counting.
  task automatic test_saturation;
    chk_replayed = 10'h3FF;
    $assertcontrol(4, 255, 5, 0, dut.u_erm_apb_regs_sva.a_cnt_corr_step);
    idle(1);
    preset_counters(32'hFFFF_FFFD);
    idle(1);
    $assertcontrol(3, 255, 5, 0, dut.u_erm_apb_regs_sva.a_cnt_corr_step);
    expect_read(OFS_CNT_CORR, 32'hFFFF_FFFD, "CNT_CORR preset");
    repeat (5) begin
      next_cycle();
      drn_retire_valid = 1'b1;
      drn_retire_slot = 4'd1;
      drn_retire_poison = 1'b0;
      chk_uncorr_evt = 1'b1;
    end
    idle(1);
    expect_read(OFS_CNT_CORR, 32'hFFFF_FFFF, "CNT_CORR saturates");
    expect_read(OFS_CNT_UNCORR, 32'hFFFF_FFFF, "CNT_UNCORR saturates");
    expect_read(OFS_CNT_RETIRED, 32'hFFFF_FFFF, "CNT_RETIRED saturates");

    // Count and write at the top still read 1
    write_start(OFS_CNT_RETIRED, 32'h0);
    drn_retire_valid = 1'b1;
    xfer_end();
    expect_read(OFS_CNT_RETIRED, 32'd1, "CNT_RETIRED counted and cleared at the top");
    apb_write(OFS_CNT_CORR, 32'h0);
    apb_write(OFS_CNT_UNCORR, 32'h0);
    apb_write(OFS_CNT_RETIRED, 32'h0);
    expect_read(OFS_CNT_CORR, 32'h0, "CNT_CORR cleared after saturation");
    apb_write(OFS_INT_STATUS, 32'h7);
    chk_replayed = 10'h0;
  endtask

  // Control state repaired by the vote counts as corrected
  task automatic test_vote_fix;
    bit [31:0] log0;
    bit [31:0] log1;

    // Alone: CNT_CORR and INT_STATUS.corr, nothing uncorrected, no log
    apb_read(OFS_ERRLOG0, log0);
    apb_read(OFS_ERRLOG1, log1);
    check(log0[0] == 1'b0, "error log empty before the vote fix tests");
    pulse_vote_fix();
    idle(1);
    expect_read(OFS_CNT_CORR, 32'd1, "CNT_CORR after a vote fix");
    expect_read(OFS_CNT_UNCORR, 32'd0, "CNT_UNCORR after a vote fix");
    expect_read(OFS_CNT_RETIRED, 32'd0, "CNT_RETIRED after a vote fix");
    expect_read(OFS_INT_STATUS, 32'h4, "INT_STATUS after a vote fix");
    expect_read(OFS_ERRLOG0, log0, "ERRLOG0 after a vote fix");
    expect_read(OFS_ERRLOG1, log1, "ERRLOG1 after a vote fix");
    apb_write(OFS_INT_ENABLE, 32'h4);
    idle(1);
    #1 check(irq == 1'b1, "irq for a vote fix with corr enabled");
    apb_write(OFS_INT_STATUS, 32'h4);
    idle(1);
    #1 check(irq == 1'b0, "irq after the corr bit is cleared");
    pulse_vote_fix();
    idle(1);
    #1 check(irq == 1'b1, "irq for a second vote fix");
    apb_write(OFS_INT_ENABLE, 32'h0);
    apb_write(OFS_INT_STATUS, 32'h7);

    // With a replay-corrected retire in the same cycle: two counts
    chk_replayed = 10'h008;
    apb_write(OFS_CNT_CORR, 32'h0);
    pulse_retire(4'd3, 1'b0, 4'h0);
    ctl_vote_fix = 1'b1;
    idle(1);
    expect_read(OFS_CNT_CORR, 32'd2, "vote fix and replay-corrected retire together");
    expect_read(OFS_CNT_RETIRED, 32'd1, "CNT_RETIRED with a vote fix");

    // A poisoned or unreplayed retire adds nothing beside the vote fix
    pulse_retire(4'd3, 1'b1, 4'h0);
    ctl_vote_fix = 1'b1;
    pulse_retire(4'd4, 1'b0, 4'h0);
    ctl_vote_fix = 1'b1;
    idle(1);
    expect_read(OFS_CNT_CORR, 32'd4, "vote fix beside retires that were not corrected");

    // Back to back, one count each
    repeat (3) pulse_vote_fix();
    idle(1);
    expect_read(OFS_CNT_CORR, 32'd7, "vote fixes in consecutive cycles");

    // Write of the counter in the same cycle reads the amount of that cycle
    write_start(OFS_CNT_CORR, 32'h0);
    ctl_vote_fix = 1'b1;
    xfer_end();
    expect_read(OFS_CNT_CORR, 32'd1, "CNT_CORR written with a vote fix");
    write_start(OFS_CNT_CORR, 32'hFFFF_FFFF);
    ctl_vote_fix = 1'b1;
    drn_retire_valid = 1'b1;
    drn_retire_slot = 4'd3;
    drn_retire_poison = 1'b0;
    xfer_end();
    expect_read(OFS_CNT_CORR, 32'd2, "CNT_CORR written with a vote fix and a corrected retire");

    // The corrected bit stays set against a W1C in the same cycle
    write_start(OFS_INT_STATUS, 32'h7);
    ctl_vote_fix = 1'b1;
    xfer_end();
    expect_read(OFS_INT_STATUS, 32'h4, "INT_STATUS.corr set by a vote fix and W1C together");
    apb_write(OFS_INT_STATUS, 32'h7);

    // The log keeps its first event, overflow stays clear
    pulse_log(4'd3, 4'd6, 3'd5, 8'h6B, 4'd4, 4'd10);
    idle(1);
    apb_read(OFS_ERRLOG0, log0);
    apb_read(OFS_ERRLOG1, log1);
    repeat (4) pulse_vote_fix();
    idle(1);
    expect_read(OFS_ERRLOG0, log0, "ERRLOG0 held across vote fixes");
    expect_read(OFS_ERRLOG1, log1, "ERRLOG1 held across vote fixes");
    check(log0[1:0] == 2'b01, "log valid without overflow before the vote fixes");
    apb_write(OFS_ERRLOG0, 32'h1);
    pulse_vote_fix();
    idle(1);
    expect_read(OFS_ERRLOG0, {log0[31:2], 2'b00}, "ERRLOG0 stays empty after a vote fix");
    apb_write(OFS_CNT_CORR, 32'h0);
    apb_write(OFS_CNT_RETIRED, 32'h0);
    apb_write(OFS_INT_STATUS, 32'h7);
    chk_replayed = 10'h0;
  endtask

  // Two counts at the top of CNT_CORR saturate
  task automatic test_vote_fix_saturation;
    bit [31:0] start_value[3] = '{32'hFFFF_FFFD, 32'hFFFF_FFFE, 32'hFFFF_FFFF};
    chk_replayed = 10'h3FF;
    foreach (start_value[i]) begin
      $assertcontrol(4, 255, 5, 0, dut.u_erm_apb_regs_sva.a_cnt_corr_step);
      idle(1);
      preset_counters(start_value[i]);
      idle(1);
      $assertcontrol(3, 255, 5, 0, dut.u_erm_apb_regs_sva.a_cnt_corr_step);
      pulse_retire(4'd7, 1'b0, 4'h0);
      ctl_vote_fix = 1'b1;
      idle(1);
      expect_read(OFS_CNT_CORR, 32'hFFFF_FFFF, $sformatf(
                  "CNT_CORR from 0x%08h plus two", start_value[i]));
    end
    pulse_vote_fix();
    idle(1);
    expect_read(OFS_CNT_CORR, 32'hFFFF_FFFF, "CNT_CORR saturated plus a vote fix");
    apb_write(OFS_CNT_CORR, 32'h0);
    apb_write(OFS_CNT_UNCORR, 32'h0);
    apb_write(OFS_CNT_RETIRED, 32'h0);
    apb_write(OFS_INT_STATUS, 32'h7);
    chk_replayed = 10'h0;
  endtask

  // First event, overflow and clear
  task automatic test_error_log;
    pulse_log(4'd2, 4'd7, 3'd3, 8'h5C, 4'd1, 4'd15);
    idle(1);
    expect_read(OFS_ERRLOG0, {8'h5C, 1'b0, 3'd3, 4'd7, 4'd0, 4'd2, 6'd0, 1'b0, 1'b1},
                "ERRLOG0 first event");
    expect_read(OFS_ERRLOG1, {20'd0, 4'd15, 4'd0, 4'd1}, "ERRLOG1 first event");
    pulse_log(4'd14, 4'd1, 3'd0, 8'hEE, 4'd9, 4'd3);
    idle(1);
    expect_read(OFS_ERRLOG0, {8'h5C, 1'b0, 3'd3, 4'd7, 4'd0, 4'd2, 6'd0, 1'b1, 1'b1},
                "ERRLOG0 keeps the first event and overflows");
    expect_read(OFS_ERRLOG1, {20'd0, 4'd15, 4'd0, 4'd1}, "ERRLOG1 keeps the first event");
    apb_write(OFS_ERRLOG0, 32'h2);
    expect_read(OFS_ERRLOG0, {8'h5C, 1'b0, 3'd3, 4'd7, 4'd0, 4'd2, 6'd0, 1'b1, 1'b1},
                "ERRLOG0 ignores a write to overflow");
    apb_write(OFS_ERRLOG0, 32'h1);
    expect_read(OFS_ERRLOG0, {8'h5C, 1'b0, 3'd3, 4'd7, 4'd0, 4'd2, 6'd0, 1'b0, 1'b0},
                "ERRLOG0 cleared");
    pulse_log(4'd13, 4'd8, 3'd5, 8'h01, 4'd8, 4'd0);
    pulse_log(4'd10, 4'd0, 3'd0, 8'h02, 4'd4, 4'd4);
    idle(1);
    expect_read(OFS_ERRLOG0, {8'h01, 1'b0, 3'd5, 4'd8, 4'd0, 4'd13, 6'd0, 1'b1, 1'b1},
                "ERRLOG0 second capture");
    expect_read(OFS_ERRLOG1, {20'd0, 4'd0, 4'd0, 4'd8}, "ERRLOG1 second capture");
    apb_write(OFS_ERRLOG0, 32'h1);

    // Several events in one cycle: the oldest is presented, overflow is set
    pulse_log(4'd6, 4'd4, 3'd2, 8'h9A, 4'd5, 4'd11);
    chk_log_multi = 1'b1;
    idle(1);
    expect_read(OFS_ERRLOG0, {8'h9A, 1'b0, 3'd2, 4'd4, 4'd0, 4'd6, 6'd0, 1'b1, 1'b1},
                "ERRLOG0 several events in one cycle");
    expect_read(OFS_ERRLOG1, {20'd0, 4'd11, 4'd0, 4'd5}, "ERRLOG1 several events in one cycle");
    write_start(OFS_ERRLOG0, 32'h1);
    chk_log_valid = 1'b1;
    chk_log_multi = 1'b1;
    chk_log_type  = 4'd7;
    chk_log_slot  = 4'd1;
    chk_log_row   = 3'd4;
    chk_log_tag   = 8'h42;
    chk_log_stage = 4'd2;
    chk_log_lane  = 4'd9;
    xfer_end();
    expect_read(OFS_ERRLOG0, {8'h42, 1'b0, 3'd4, 4'd1, 4'd0, 4'd7, 6'd0, 1'b1, 1'b1},
                "ERRLOG0 cleared and captured several events in one cycle");
    apb_write(OFS_ERRLOG0, 32'h1);
    expect_read(OFS_ERRLOG0, {8'h42, 1'b0, 3'd4, 4'd1, 4'd0, 4'd7, 6'd0, 1'b0, 1'b0},
                "ERRLOG0 cleared after several events");
  endtask

  // irq against every combination of status and enable
  task automatic test_irq;
    for (integer enable = 0; enable < 8; enable++) begin
      apb_write(OFS_INT_ENABLE, 32'(enable));
      pulse_uncorr();
      idle(1);
      #1 check(irq == enable[0], "irq for uncorr");
      pulse_pe(10'h010);
      idle(1);
      #1 check(irq == (enable[0] | enable[1]), "irq for uncorr and proto");
      chk_replayed = 10'h3FF;
      pulse_retire(4'd6, 1'b0, 4'h0);
      idle(1);
      #1 check(irq == (enable != 0), "irq for all three");
      chk_replayed = 10'h0;
      apb_write(OFS_INT_STATUS, 32'h3);
      #1 check(irq == (enable != 0), "irq in the W1C cycle");
      idle(1);
      #1 check(irq == enable[2], "irq after W1C");
      apb_write(OFS_INT_STATUS, 32'h4);
      idle(1);
      #1 check(irq == 1'b0, "irq after full clear");
    end
    pulse_uncorr();
    idle(1);
    apb_write(OFS_INT_ENABLE, 32'h1);
    idle(1);
    #1 check(irq == 1'b1, "irq when enabled after the status");
    apb_write(OFS_INT_ENABLE, 32'h0);
    idle(1);
    #1 check(irq == 1'b0, "irq when disabled");
    apb_write(OFS_INT_STATUS, 32'h7);
    apb_write(OFS_PROTO_STATUS, 32'h3FF);
    apb_write(OFS_CNT_CORR, 32'h0);
    apb_write(OFS_CNT_UNCORR, 32'h0);
    apb_write(OFS_CNT_RETIRED, 32'h0);
  endtask

  // Reset release and the first accesses
  task automatic test_reset_release;
    bit [31:0] rdata;
    bit err;
    integer waits;

    // Setup in the release cycle, access completes one cycle later
    next_cycle();
    rst_n = 1'b0;
    idle(3);
    #1 check(pready == 1'b0 && irq == 1'b0, "pready or irq high in reset");
    @(posedge clk);
    #1 rst_n = 1'b1;
    apb_setup(1'b0, OFS_ID, 32'd0);
    #1 check(pready == 1'b0, "pready high in the release cycle");
    apb_access_start();
    apb_access_end(rdata, err, waits);
    check(waits == 0 && !err && rdata == SPEC_ID, $sformatf(
          "first access after reset: waits %0d err %0b data 0x%08h", waits, err, rdata));

    // Setup in reset, access phase in the release cycle waits one cycle
    next_cycle();
    rst_n = 1'b0;
    idle(2);
    apb_setup(1'b1, OFS_CTRL, 32'h0);
    @(posedge clk);
    #1 rst_n = 1'b1;
    apb_access_start();
    #1 check(pready == 1'b0 && reg_enable == 1'b1, "access phase in the release cycle");
    apb_access_end(rdata, err, waits);
    check(waits == 1 && !err, $sformatf("access from reset waited %0d cycles", waits));
    check(reg_enable == 1'b1, "CTRL written before the transfer completed");
    next_cycle();
    #1 check(reg_enable == 1'b0, "CTRL write in the first ready cycle lost");
    apb_write(OFS_CTRL, 32'h1);

    // Asynchronous reset in the middle of a cycle
    pulse_uncorr();
    pulse_log(4'd3, 4'd1, 3'd1, 8'h77, 4'd2, 4'd5);
    apb_write(OFS_INT_ENABLE, 32'h7);
    next_cycle();
    #3 rst_n = 1'b0;
    #1 check(pready == 1'b0 && irq == 1'b0 && reg_enable == 1'b1, "asynchronous reset");
    idle(2);
    @(posedge clk);
    #1 rst_n = 1'b1;
    next_cycle();
    test_reset_values();
  endtask

  // Random traffic against the model
  task automatic test_random;
    bit [31:0] rdata;
    bit [11:0] addr;
    bit [31:0] data;
    random_events = 1'b1;
    for (integer i = 0; i < RANDOM_CYCLES; i++) begin
      case ($urandom % 8)
        0, 1: idle(1 + $urandom % 3);
        default: begin
          if ($urandom % 10 == 0) addr = 12'($urandom);
          else addr = reg_offset($urandom % NUM_REGS);
          data = $urandom;
          if ($urandom % 2 == 0) data = data & 32'h0000_0007;
          if ($urandom % 3 == 0) apb_xfer(1'b1, addr, data, rdata);
          else apb_xfer(1'b0, addr, 32'd0, rdata);
        end
      endcase
    end
    random_events = 1'b0;
    next_cycle();
    read_all_against_model();
  endtask

  initial begin
    void'($urandom(seed));
    $display("seed 0x%08h", seed);
    test_header();
    do_reset();
    monitor_on = 1'b1;
    test_reset_values();
    test_rw_fields();
    test_unmapped();
    test_w1c();
    test_same_cycle();
    test_saturation();
    test_vote_fix();
    test_vote_fix_saturation();
    test_error_log();
    test_irq();
    test_reset_release();
    test_random();
    idle(4);
    finish_test();
  end

endmodule
