// Flip library self-test: every listed bit flips, and a flip reaches the logic it drives

module tb_flip;

  import "DPI-C" function int erm_flip(
    input string path,
    input int bit_index
  );
  import "DPI-C" function int erm_flip_width(input string path);
  import "DPI-C" function int erm_flip_peek(
    input string path,
    input int bit_index
  );

  localparam string SCOPE = "tb_flip.u_dut.";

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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string text);
    $display("ERROR: %s", text);
    errors++;
  endfunction

  // Flip one bit and read it back
  function automatic void flip_checked(string path, int bit_index);
    int value_first;
    int value_second;
    int status;
    value_first = erm_flip_peek({SCOPE, path}, bit_index);
    status = erm_flip({SCOPE, path}, bit_index);
    value_second = erm_flip_peek({SCOPE, path}, bit_index);
    if (status != 0 || value_first < 0 || value_second != 1 - value_first)
      fail($sformatf(
           "%s bit %0d: status %0d, read %0d then %0d",
           path,
           bit_index,
           status,
           value_first,
           value_second
           ));
  endfunction

  // Every line of the flop list, every bit, flipped twice
  task automatic flip_list(string list_path, output int lines, output int bits);
    int    fd;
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
      lines++;
      if (erm_flip_width({SCOPE, path}) != width)
        fail($sformatf("%s: width %0d, listed %0d", path, erm_flip_width({SCOPE, path}), width));
      if (erm_flip({SCOPE, path}, width) == 0) fail({path, ": bit past the end accepted"});
      for (int bit_index = 0; bit_index < width; bit_index++) begin
        @(negedge clk);
        flip_checked(path, bit_index);
        flip_checked(path, bit_index);
        bits++;
      end
    end
    $fclose(fd);
  endtask

  initial begin
    string        list_path;
    int           lines;
    int           bits;
    logic  [31:0] sum_before;
    logic  [ 7:0] cell_before;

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

    // Lookup failures
    if (erm_flip({SCOPE, "no_such_reg"}, 0) == 0) fail("unknown path accepted");
    if (erm_flip_width({SCOPE, "no_such_reg"}) >= 0) fail("unknown path has a width");
    if (erm_flip({SCOPE, "dut_mem[8]"}, 0) == 0) fail("memory word past the end accepted");
    if (erm_flip({SCOPE, "dut_wide_q"}, -1) == 0) fail("negative bit accepted");

    flip_list(list_path, lines, bits);
    $display("flipped %0d bits of %0d listed registers and words", bits, lines);
    if (lines == 0) fail("empty flop list");

    // A flip at the falling edge is seen by the next rising edge, both
    // through a plain register copy and through combinational logic
    @(negedge clk);
    cell_before = u_dut.g_lane[0].u_cell.cell_x_m1;
    void'(erm_flip({SCOPE, "g_lane[0].u_cell.cell_x_m1"}, 3));
    @(negedge clk);
    if (u_dut.g_lane[0].u_cell.cell_x_m1 !== (cell_before ^ 8'h08))
      fail("held register lost its flip");
    if (u_dut.g_lane[0].u_cell.cell_y_m2 !== (cell_before ^ 8'h08))
      fail("register copy missed the flip");

    repeat (3) @(negedge clk);
    sum_before = dut_sum_q;
    void'(erm_flip({SCOPE, "dut_rd_q"}, 5));
    @(negedge clk);
    if (dut_sum_q !== (sum_before ^ 32'h20)) fail("combinational path missed the flip");

    dut_addr = 3'd6;
    repeat (2) @(negedge clk);
    sum_before = dut_sum_q;
    void'(erm_flip({SCOPE, "dut_mem[6]"}, 1));
    repeat (2) @(negedge clk);
    if (dut_sum_q !== (sum_before ^ 32'h2)) fail("memory word flip not read back");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
