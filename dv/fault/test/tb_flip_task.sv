// Generated flip task self-test: every listed bit flips, and a flip reaches the logic it drives

module tb_flip_task;

  logic        clk;
  logic        rst_n;
  logic        hold;
  logic [ 7:0] dut_in;
  logic [ 2:0] dut_addr;
  logic        dut_write;
  logic [31:0] dut_sum_q;
  int          errors;

  flip_dut u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .hold     (hold),
      .dut_in   (dut_in),
      .dut_addr (dut_addr),
      .dut_write(dut_write),
      .dut_sum_q(dut_sum_q)
  );

  `include "erm_flip_targets.svh"

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string text);
    $display("ERROR: %s", text);
    errors++;
  endfunction

  function automatic int index_of(string path);
    for (int index = 0; index < FAULT_TARGETS; index++) if (fault_name(index) == path) return index;
    return -1;
  endfunction

  task automatic flip_checked(int index, int bit_index);
    int status;
    fault_flip(index, bit_index, status);
    if (status != 0)
      fail($sformatf("%s bit %0d: status %0d", fault_name(index), bit_index, status));
  endtask

  // Every line of the flop list in its own order, every bit, flipped twice
  task automatic flip_list(string list_path, output int lines, output int bits);
    int    fd;
    int    status;
    string line;
    string path;
    string kind;
    int    width;
    lines = 0;
    bits  = 0;
    fd    = $fopen(list_path, "r");
    if (fd == 0) begin
      fail({"cannot open ", list_path});
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%s %d %s", path, width, kind) != 3) begin
        fail({"unparsed line: ", line});
        continue;
      end
      if (fault_name(lines) != path)
        fail($sformatf("index %0d: %s, listed %s", lines, fault_name(lines), path));
      if (fault_width(lines) != width)
        fail($sformatf("%s: width %0d, listed %0d", path, fault_width(lines), width));
      fault_flip(lines, width, status);
      if (status != 1) fail({path, ": bit past the end accepted"});
      for (int bit_index = 0; bit_index < width; bit_index++) begin
        @(negedge clk);
        flip_checked(lines, bit_index);
        flip_checked(lines, bit_index);
        bits++;
      end
      lines++;
    end
    $fclose(fd);
  endtask

  initial begin
    string        list_path;
    int           lines;
    int           bits;
    int           status;
    logic  [31:0] sum_before;
    logic  [ 7:0] cell_before;
    logic  [69:0] wide_before;
    logic  [11:0] word_before;

    errors = 0;
    rst_n = 1'b0;
    hold = 1'b0;
    dut_in = 8'h5A;
    dut_addr = 3'd2;
    dut_write = 1'b1;
    if (!$value$plusargs("list=%s", list_path)) fail("no +list");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (12) begin
      @(negedge clk);
      dut_in   = dut_in * 8'd13 + 8'd7;
      dut_addr = dut_addr + 3'd1;
    end
    dut_write = 1'b0;
    hold = 1'b1;

    // Range checks
    fault_flip(FAULT_TARGETS, 0, status);
    if (status != 1) fail("target past the end accepted");
    fault_flip(-1, 0, status);
    if (status != 1) fail("negative target accepted");
    fault_flip(0, -1, status);
    if (status != 1) fail("negative bit accepted");
    if (fault_width(FAULT_TARGETS) != -1 || fault_name(FAULT_TARGETS) != "")
      fail("target past the end has a width or a name");

    flip_list(list_path, lines, bits);
    $display("flipped %0d bits of %0d listed registers and words", bits, lines);
    if (lines == 0) fail("empty flop list");
    if (lines != FAULT_TARGETS)
      fail($sformatf("flip task has %0d targets, the list %0d", FAULT_TARGETS, lines));

    // Exactly the named bit of a wide register and of a memory word
    @(negedge clk);
    wide_before = u_dut.dut_wide_q;
    flip_checked(index_of("dut_wide_q"), 66);
    if (u_dut.dut_wide_q !== (wide_before ^ (70'd1 << 66))) fail("wide register bit 66 missed");
    flip_checked(index_of("dut_wide_q"), 66);
    word_before = u_dut.dut_mem[3];
    flip_checked(index_of("dut_mem[3]"), 10);
    if (u_dut.dut_mem[3] !== (word_before ^ 12'h400)) fail("memory word bit 10 missed");
    flip_checked(index_of("dut_mem[3]"), 10);

    // A flip at the falling edge is seen by the next rising edge, both
    // through a plain register copy and through combinational logic
    @(negedge clk);
    cell_before = u_dut.g_lane[0].u_cell.cell_x_m1;
    flip_checked(index_of("g_lane[0].u_cell.cell_x_m1"), 3);
    @(negedge clk);
    if (u_dut.g_lane[0].u_cell.cell_x_m1 !== (cell_before ^ 8'h08))
      fail("held register lost its flip");
    if (u_dut.g_lane[0].u_cell.cell_y_m2 !== (cell_before ^ 8'h08))
      fail("register copy missed the flip");

    repeat (3) @(negedge clk);
    sum_before = dut_sum_q;
    flip_checked(index_of("dut_rd_q"), 5);
    @(negedge clk);
    if (dut_sum_q !== (sum_before ^ 32'h20)) fail("combinational path missed the flip");

    dut_addr = 3'd6;
    repeat (2) @(negedge clk);
    sum_before = dut_sum_q;
    flip_checked(index_of("dut_mem[6]"), 1);
    repeat (2) @(negedge clk);
    if (dut_sum_q !== (sum_before ^ 32'h2)) fail("memory word flip not read back");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
