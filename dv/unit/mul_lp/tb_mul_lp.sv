// Unit testbench of the LP multiplier
module tb_mul_lp;

  localparam integer SLICES = 4;
  localparam integer SLICE_W = 12;
  localparam integer PROD_W = 2 * SLICE_W;
  localparam integer DIGITS = SLICE_W / 2;
  localparam integer RES_W = 2;
  localparam integer RANDOM_CYCLES = 250000;
  localparam integer STREAM_CYCLES = 200000;
  localparam longint RANDOM_PRODUCTS_MIN = 1000000;
  localparam longint WATCHDOG_CYCLES = 64'd6000000;
  localparam longint MAX_REPORTS = 20;
  localparam integer ELEMS = 8;
  localparam integer DOT_RANDOM_MIN = 100000;

  `include "erm_sample.svh"

  bit clk;
  bit rst_n;

  logic [SLICES-1:0] mul_en_m0;
  logic [SLICES-1:0] mul_en_m1;
  logic [SLICES*SLICE_W-1:0] mul_x_m0;
  logic [SLICES*SLICE_W-1:0] mul_y_m0;
  wire [SLICES*PROD_W-1:0] mul_s_p0;
  wire [SLICES*PROD_W-1:0] mul_c_p0;
  wire [RES_W*SLICES-1:0] mul_res_p0;
  wire [SLICES-1:0] mul_res_err_p0;

  logic mul_dot_en_m0;
  logic mul_dot_en_m1;
  logic mul_dot_sel_p0;
  logic [31:0] mul_a_m0;
  logic [31:0] mul_b_m0;
  logic mul_a_signed_m0;
  logic mul_b_signed_m0;
  logic mul_e2m1_m0;
  logic mul_in_flush_m0;

  erm_mul_lp dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .mul_en_m0      (mul_en_m0),
      .mul_en_m1      (mul_en_m1),
      .mul_x_m0       (mul_x_m0),
      .mul_y_m0       (mul_y_m0),
      .mul_dot_en_m0  (mul_dot_en_m0),
      .mul_dot_en_m1  (mul_dot_en_m1),
      .mul_dot_sel_p0 (mul_dot_sel_p0),
      .mul_a_m0       (mul_a_m0),
      .mul_b_m0       (mul_b_m0),
      .mul_a_signed_m0(mul_a_signed_m0),
      .mul_b_signed_m0(mul_b_signed_m0),
      .mul_e2m1_m0    (mul_e2m1_m0),
      .mul_in_flush_m0(mul_in_flush_m0),
      .mul_s_p0       (mul_s_p0),
      .mul_c_p0       (mul_c_p0),
      .mul_res_p0     (mul_res_p0),
      .mul_res_err_p0 (mul_res_err_p0)
  );

  always #1 clk = ~clk;

  // Fixed-seed generator, xorshift64
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  function automatic logic [SLICE_W-1:0] rng_bits();
    return SLICE_W'(rng_next() >> 20);
  endfunction

  // Reference model, one register pair per slice
  logic signed [PROD_W-1:0] model_m1[SLICES];
  logic signed [PROD_W-1:0] model_p0[SLICES];
  bit model_valid_m1[SLICES];
  bit model_valid_p0[SLICES];
  bit model_fresh_m1[SLICES];
  bit model_fresh_p0[SLICES];
  bit [SLICES-1:0] model_held;
  logic [PROD_W-1:0] last_s[SLICES];
  logic [PROD_W-1:0] last_c[SLICES];

  longint cycles;
  longint products;
  longint checks;
  longint holds;
  longint errors;
  longint residue_checks;
  bit [SLICES-1:0] track_held;
  bit fault_phase;

  // Booth digit patterns seen, per slice and digit position
  bit [7:0] booth_seen[SLICES][DIGITS];

  // E2M1 elements as 2v, from the reference model, without and with input flush
  longint e2m1_double[2][16];
  bit e2m1_loaded;

  // Reference of the dot unit: the plain sum of the eight products
  function automatic longint dot_sum(input logic [31:0] a, input logic [31:0] b, input bit a_signed,
                                     input bit b_signed, input bit e2m1, input bit in_flush);
    longint sum;
    sum = 0;
    for (int i = 0; i < ELEMS; i++) begin
      longint x;
      longint y;
      x = a_signed ? longint'($signed(a[4*i+:4])) : longint'(a[4*i+:4]);
      y = b_signed ? longint'($signed(b[4*i+:4])) : longint'(b[4*i+:4]);
      if (e2m1) begin
        x = e2m1_double[in_flush][a[4*i+:4]];
        y = e2m1_double[in_flush][b[4*i+:4]];
      end
      sum += x * y;
    end
    return sum;
  endfunction

  task automatic load_e2m1_table();
    string root;
    string build;
    string path;
    int file;
    int status;
    int in_flush;
    int code;
    longint value;
    e2m1_loaded = 1'b0;
    if (!$value$plusargs("root=%s", root) || !$value$plusargs("build=%s", build)) begin
      errors++;
      $display("ERROR +root and +build are needed for the E2M1 table");
      return;
    end
    path = {build, "/e2m1.txt"};
    status = $system({
      "rm -f ",
      path,
      " && \"$PY\" -c 'import sys; sys.path.insert(0, \"",
      root,
      "/dv/model\"); import erm_fp as fp; ",
      "[print(f, c, fp.e2m1_double(c, f)) for f in (0, 1) for c in range(16)]' > ",
      path
    });
    file = (status == 0) ? $fopen(path, "r") : 0;
    if (file == 0) begin
      errors++;
      $display("ERROR no E2M1 table from the model, status %0d", status);
      return;
    end
    for (int entry = 0; entry < 32; entry++) begin
      if ($fscanf(file, "%d %d %d", in_flush, code, value) != 3 || in_flush != entry / 16
          || code != entry % 16) begin
        errors++;
        $display("ERROR unparsed E2M1 table entry %0d", entry);
        break;
      end
      e2m1_double[in_flush][code] = value;
    end
    $fclose(file);
    e2m1_loaded = 1'b1;
  endtask

  longint dot_m1;
  longint dot_p0;
  bit dot_valid_m1;
  bit dot_valid_p0;
  bit dot_fresh_m1;
  bit dot_fresh_p0;
  bit dot_held;
  bit track_dot_held;
  logic [PROD_W-1:0] last_dot_s;
  logic [PROD_W-1:0] last_dot_c;
  longint dot_checks;
  longint dot_sums;
  longint dot_holds;

  always @(posedge clk) begin
    if (mul_dot_en_m0) begin
      dot_m1 <= dot_sum(mul_a_m0, mul_b_m0, mul_a_signed_m0, mul_b_signed_m0, mul_e2m1_m0,
                        mul_in_flush_m0);
      dot_valid_m1 <= 1'b1;
      dot_fresh_m1 <= 1'b1;
    end
    if (mul_dot_en_m1) begin
      dot_p0 <= dot_m1;
      dot_valid_p0 <= dot_valid_m1;
      if (!mul_dot_en_m0) dot_fresh_m1 <= 1'b0;
    end
    dot_fresh_p0 <= mul_dot_en_m1 && dot_fresh_m1;
    dot_held <= !mul_dot_en_m1;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    for (int k = 0; k < SLICES; k++) begin
      logic signed [PROD_W-1:0] x;
      logic signed [PROD_W-1:0] y;
      x = PROD_W'($signed(mul_x_m0[k*SLICE_W+:SLICE_W]));
      y = PROD_W'($signed(mul_y_m0[k*SLICE_W+:SLICE_W]));
      if (mul_en_m0[k]) begin
        model_m1[k] <= x * y;
        model_valid_m1[k] <= 1'b1;
        model_fresh_m1[k] <= 1'b1;
        for (int d = 0; d < DIGITS; d++) begin
          logic [SLICE_W:0] padded;
          padded = {x[SLICE_W-1:0], 1'b0};
          booth_seen[k][d][padded[2*d+:3]] <= 1'b1;
        end
      end
      if (mul_en_m1[k]) begin
        model_p0[k] <= model_m1[k];
        model_valid_p0[k] <= model_valid_m1[k];
        if (!mul_en_m0[k]) model_fresh_m1[k] <= 1'b0;
      end
      model_fresh_p0[k] <= mul_en_m1[k] && model_fresh_m1[k];
      model_held[k] <= !mul_en_m1[k];
    end
  end

  // Residue of a signed integer, 0 to 2
  function automatic logic [RES_W-1:0] residue_of(input longint value);
    longint remainder;
    remainder = value % 3;
    if (remainder < 0) remainder = remainder + 3;
    return RES_W'(remainder);
  endfunction

  // Slice 0's outputs when they come from the dot unit
  task automatic check_dot();
    logic [PROD_W-1:0] s;
    logic [PROD_W-1:0] c;
    logic [PROD_W-1:0] total;
    logic [ RES_W-1:0] residue;
    s = mul_s_p0[PROD_W-1:0];
    c = mul_c_p0[PROD_W-1:0];
    total = s + c;
    residue = mul_res_p0[RES_W-1:0];
    if (dot_valid_p0) begin
      dot_checks++;
      if (dot_fresh_p0) dot_sums++;
      if (track_dot_held && dot_held) begin
        dot_holds++;
        if (s !== last_dot_s || c !== last_dot_c) begin
          errors++;
          if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: held dot outputs changed", cycles);
        end
      end
      if (total !== PROD_W'(dot_p0) || residue !== residue_of(dot_p0) ||
          mul_res_err_p0[0] !== 1'b0) begin
        errors++;
        if (errors <= MAX_REPORTS)
          $display("ERROR cycle %0d dot: s + c = %06h residue %0d error %b, expected %06h (%0d)",
                   cycles, total, residue, mul_res_err_p0[0], PROD_W'(dot_p0), dot_p0);
      end
    end
    last_dot_s = s;
    last_dot_c = c;
    track_dot_held = dot_valid_p0;
  endtask

  // Checks half a cycle after the edge
  task automatic check_outputs();
    if (mul_dot_sel_p0) check_dot();
    else track_dot_held = 1'b0;
    for (int k = 0; k < SLICES; k++) begin
      logic [PROD_W-1:0] s;
      logic [PROD_W-1:0] c;
      logic [PROD_W-1:0] total;
      logic [ RES_W-1:0] residue;
      // Slice 0's own registers are not visible on an INT4 row
      if (k == 0 && mul_dot_sel_p0) begin
        track_held[0] = 1'b0;
        continue;
      end
      s = mul_s_p0[k*PROD_W+:PROD_W];
      c = mul_c_p0[k*PROD_W+:PROD_W];
      total = s + c;
      residue = mul_res_p0[k*RES_W+:RES_W];
      if (model_valid_p0[k]) begin
        if (track_held[k] && model_held[k]) begin
          holds++;
          if (s !== last_s[k] || c !== last_c[k]) begin
            errors++;
            if (errors <= MAX_REPORTS)
              $display("ERROR cycle %0d slice %0d: held outputs changed", cycles, k);
          end
        end else begin
          checks++;
        end
        if (model_fresh_p0[k]) products++;
        if (total !== $unsigned(model_p0[k])) begin
          errors++;
          if (errors <= MAX_REPORTS)
            $display(
                "ERROR cycle %0d slice %0d: s + c = %06h, expected %06h",
                cycles,
                k,
                total,
                model_p0[k]
            );
        end
        residue_checks++;
        if (residue !== residue_of(longint'(model_p0[k])) || mul_res_err_p0[k] !== 1'b0) begin
          errors++;
          if (errors <= MAX_REPORTS)
            $display(
                "ERROR cycle %0d slice %0d: residue %0d error %b, product %0d",
                cycles,
                k,
                residue,
                mul_res_err_p0[k],
                model_p0[k]
            );
        end
      end
      last_s[k] = s;
      last_c[k] = c;
      track_held[k] = model_valid_p0[k];
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog after %0d cycles", cycles);
      $display("TEST FAILED");
      $finish;
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (!fault_phase) check_outputs();
    end
  end

  // Stimulus helpers
  task automatic drive(input logic [SLICES-1:0] en_m0, input logic [SLICES-1:0] en_m1,
                       input logic [SLICES*SLICE_W-1:0] x, input logic [SLICES*SLICE_W-1:0] y);
    mul_en_m0 <= en_m0;
    mul_en_m1 <= en_m1;
    mul_x_m0  <= x;
    mul_y_m0  <= y;
    @(posedge clk);
  endtask

  // E2M1 mode of the dot unit rows that follow
  bit dot_e2m1;
  bit dot_in_flush;

  // Dot unit inputs for the next drive(), sampled at the same edge
  task automatic dot_inputs(input bit en_m0, input bit en_m1, input bit sel_p0,
                            input logic [31:0] a, input logic [31:0] b, input bit a_signed,
                            input bit b_signed);
    mul_dot_en_m0 <= en_m0;
    mul_dot_en_m1 <= en_m1;
    mul_dot_sel_p0 <= sel_p0;
    mul_a_m0 <= a;
    mul_b_m0 <= b;
    mul_a_signed_m0 <= a_signed;
    mul_b_signed_m0 <= b_signed;
    mul_e2m1_m0 <= dot_e2m1;
    mul_in_flush_m0 <= dot_in_flush;
  endtask

  function automatic logic [31:0] rng_word();
    return 32'(rng_next() >> 16);
  endfunction

  // INT4 elements weighted towards the ends of both ranges
  function automatic logic [31:0] pick_int4_word();
    logic [31:0] word;
    word = rng_word();
    for (int i = 0; i < ELEMS; i++) begin
      logic [7:0] draw;
      draw = 8'(rng_next() >> 24);
      if (draw[7:6] == 2'd0)
        word[4*i+:4] = draw[3] ? (draw[2] ? 4'h7 : 4'h8) : (draw[2] ? 4'hF : 4'h0);
    end
    return word;
  endfunction

  // Full-rate INT4 rows with the slices held: the row two cycles back is at
  // P0 and selected
  task automatic dot_stream(input logic [31:0] a, input logic [31:0] b, input bit a_signed,
                            input bit b_signed);
    dot_inputs(1'b1, 1'b1, 1'b1, a, b, a_signed, b_signed);
    drive('0, '0, {rng_bits(), rng_bits(), rng_bits(), rng_bits()}, {
          rng_bits(), rng_bits(), rng_bits(), rng_bits()});
  endtask

  // Last INT4 row through M1, one cycle of it held at P0, then idle
  task automatic dot_flush();
    dot_inputs(1'b0, 1'b1, 1'b1, rng_word(), rng_word(), 1'(rng_next()), 1'(rng_next() >> 1));
    idle(1);
    dot_inputs(1'b0, 1'b0, 1'b1, rng_word(), rng_word(), 1'(rng_next()), 1'(rng_next() >> 1));
    idle(1);
    dot_inputs(1'b0, 1'b0, 1'b0, rng_word(), rng_word(), 1'(rng_next()), 1'(rng_next() >> 1));
    idle(2);
  endtask

  // Idle inputs are random, so nothing may depend on them
  task automatic idle(input int count);
    repeat (count) begin
      drive('0, '0, {rng_bits(), rng_bits(), rng_bits(), rng_bits()}, {
            rng_bits(), rng_bits(), rng_bits(), rng_bits()});
    end
  endtask

  // Full-rate pipeline, every slice loads in both steps
  task automatic stream(input logic [SLICES*SLICE_W-1:0] x, input logic [SLICES*SLICE_W-1:0] y);
    drive('1, '1, x, y);
  endtask

  // Last row of a stream through M1, then idle
  task automatic flush();
    drive('0, '1, {rng_bits(), rng_bits(), rng_bits(), rng_bits()}, {
          rng_bits(), rng_bits(), rng_bits(), rng_bits()});
    idle(2);
  endtask

  function automatic logic [SLICE_W-1:0] pick_operand(input int kind);
    logic [SLICE_W-1:0] value;
    logic [SLICE_W-1:0] raw;
    raw = rng_bits();
    case (kind)
      0: value = 12'h800;  // -2048
      1: value = 12'h7FF;  // 2047
      2: value = 12'h000;
      3: value = 12'hFFF;  // -1
      4: value = {4'h0, raw[7:0]};  // unsigned INT8
      5: value = {{4{raw[7]}}, raw[7:0]};  // signed INT8
      6: value = {4'h0, 1'b1, raw[6:0]};  // BF16 significand
      7: value = {1'b0, 1'b1, raw[9:0]};  // FP16 significand
      8: value = {1'b0, raw[10:0]};  // up to 2047, denormals included
      9: value = {raw[11], {11{~raw[11]}}} ^ {11'h000, raw[0]};  // near the extremes
      default: value = raw;
    endcase
    return value;
  endfunction

  function automatic logic [SLICES*SLICE_W-1:0] pick_word();
    logic [SLICES*SLICE_W-1:0] word;
    for (int k = 0; k < SLICES; k++) begin
      word[k*SLICE_W+:SLICE_W] = pick_operand(int'(rng_next() % 14));
    end
    return word;
  endfunction

  // Fault injection

  import "DPI-C" function int erm_flip(
    input string path,
    input int bit_index
  );

  localparam int FAULT_OPERANDS = 4;
  localparam int FAULT_TIMINGS = 2;
  localparam int MAX_FLOPS = 4096;

  string flop_name[MAX_FLOPS];
  int flop_bit[MAX_FLOPS];
  bit flop_dot[MAX_FLOPS];
  int flop_count;
  int dot_bits;
  longint injections;
  longint detections;
  longint detected_unchanged;
  longint escapes;
  longint undetected_flops;
  longint skipped_flops;

  // Flop bits come from a Yosys netlist of the RTL, so a new register is
  // picked up without touching this list
  task automatic read_flop_list();
    string root;
    string build;
    string path;
    string name;
    string kind;
    int width;
    int file;
    int status;
    dot_bits = 0;
    if (!$value$plusargs("root=%s", root) || !$value$plusargs("build=%s", build)) begin
      errors++;
      $display("ERROR +root and +build are needed for the flop list");
      return;
    end
    path = {build, "/flops.txt"};
    status = $system({"cd ", root, " && \"$PY\" dv/fault/erm_flops.py --files dv/unit/mul_lp/rtl.f",
                      " --top erm_mul_lp --out ", path});
    if (status != 0) begin
      errors++;
      $display("ERROR flop list generation returned %0d", status);
      return;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      errors++;
      $display("ERROR cannot open %s", path);
      return;
    end
    flop_count = 0;
    while (!$feof(
        file
    )) begin
      string line;
      if ($fgets(line, file) == 0) break;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %s", name, width, kind) != 3 || kind != "flop") begin
        errors++;
        $display("ERROR unparsed line in %s: %s", path, line);
        break;
      end
      if (name.substr(0, 5) == "u_dot.") dot_bits += width;
      for (int bit_index = 0; bit_index < width; bit_index++) begin
        if (flop_count == MAX_FLOPS) begin
          errors++;
          $display("ERROR more than %0d flop bits", MAX_FLOPS);
          break;
        end
        flop_name[flop_count] = {"tb_mul_lp.dut.", name};
        flop_bit[flop_count]  = bit_index;
        flop_dot[flop_count]  = name.substr(0, 5) == "u_dot.";
        flop_count++;
      end
    end
    $fclose(file);
    if (flop_count == 0 || dot_bits == 0) begin
      errors++;
      $display("ERROR flop list without slice or dot unit registers");
    end
  endtask

  function automatic logic [SLICES*SLICE_W-1:0] fault_word(input int kind);
    case (kind)
      0: return pick_word();
      1: return {SLICES{12'h800}};
      2: return {12'h7FF, 12'h800, 12'hFFF, 12'h7FF};
      default: return '0;
    endcase
  endfunction

  // Operand sets of the dot unit: random, all -8 signed, 15 and 7 with A
  // signed and B unsigned, and zero
  task automatic dot_fault_word(input int kind, output logic [31:0] a, output logic [31:0] b,
                                output bit a_signed, output bit b_signed);
    case (kind)
      0: begin
        a = pick_int4_word();
        b = pick_int4_word();
        a_signed = 1'(rng_next());
        b_signed = 1'(rng_next() >> 1);
      end
      1: {a, b, a_signed, b_signed} = {32'h8888_8888, 32'h8888_8888, 2'b11};
      2: {a, b, a_signed, b_signed} = {32'hF7F7_F7F7, 32'h7F7F_7F7F, 2'b10};
      default: {a, b, a_signed, b_signed} = {32'h0000_0000, 32'h0000_0000, 2'b00};
    endcase
  endtask

  // One INT4 row with one bit of the dot unit flipped, in M1 (early) or in
  // P0 (late). Returns whether slice 0's error was raised for it.
  task automatic inject_dot(input int flop, input bit late, input int kind, output bit detected);
    int status;
    logic [31:0] a;
    logic [31:0] b;
    bit a_signed;
    bit b_signed;
    logic [PROD_W-1:0] total;
    logic [PROD_W-1:0] expected;

    dot_fault_word(kind, a, b, a_signed, b_signed);
    dot_inputs(1'b1, 1'b0, 1'b1, a, b, a_signed, b_signed);
    idle(1);
    dot_inputs(1'b0, 1'b1, 1'b1, rng_word(), rng_word(), 1'b0, 1'b0);
    if (!late) begin
      @(negedge clk);
      status = erm_flip(flop_name[flop], flop_bit[flop]);
    end
    @(posedge clk);
    mul_dot_en_m1 <= 1'b0;
    if (late) begin
      @(negedge clk);
      status = erm_flip(flop_name[flop], flop_bit[flop]);
    end
    if (status != 0) begin
      errors++;
      $display("ERROR flip of %s[%0d] returned %0d", flop_name[flop], flop_bit[flop], status);
    end

    @(posedge clk);
    @(negedge clk);
    injections++;
    total = mul_s_p0[PROD_W-1:0] + mul_c_p0[PROD_W-1:0];
    expected = PROD_W'(dot_sum(a, b, a_signed, b_signed, dot_e2m1, dot_in_flush));
    detected = mul_res_err_p0[0];
    if (total !== expected && !detected) begin
      escapes++;
      $display("ESCAPE %s[%0d] flipped in %s: dot %06h, expected %06h", flop_name[flop],
               flop_bit[flop], late ? "P0" : "M1", total, expected);
    end
    if (detected) detections++;
    if (detected && total === expected) detected_unchanged++;
    @(posedge clk);
    mul_dot_sel_p0 <= 1'b0;
  endtask

  // One live operation on all slices with one bit flipped, in M1 (early) or
  // in P0 (late). Returns whether any slice raised its error.
  task automatic inject(input int flop, input bit late, input logic [SLICES*SLICE_W-1:0] x,
                        input logic [SLICES*SLICE_W-1:0] y, output bit detected);
    int status;
    bit changed;
    detected = 1'b0;

    drive('1, '0, x, y);
    mul_en_m0 <= '0;
    mul_en_m1 <= '1;
    if (!late) begin
      @(negedge clk);
      status = erm_flip(flop_name[flop], flop_bit[flop]);
    end
    @(posedge clk);
    mul_en_m1 <= '0;
    if (late) begin
      @(negedge clk);
      status = erm_flip(flop_name[flop], flop_bit[flop]);
    end
    if (status != 0) begin
      errors++;
      $display("ERROR flip of %s[%0d] returned %0d", flop_name[flop], flop_bit[flop], status);
    end

    // Held P0 registers, combinational check settled
    @(posedge clk);
    @(negedge clk);
    injections++;
    changed = 1'b0;
    for (int k = 0; k < SLICES; k++) begin
      logic [PROD_W-1:0] total;
      logic [PROD_W-1:0] expected;
      total = mul_s_p0[k*PROD_W+:PROD_W] + mul_c_p0[k*PROD_W+:PROD_W];
      expected = PROD_W'($signed(x[k*SLICE_W+:SLICE_W]) * $signed(y[k*SLICE_W+:SLICE_W]));
      if (mul_res_err_p0[k]) detected = 1'b1;
      if (total !== expected) begin
        changed = 1'b1;
        if (!mul_res_err_p0[k]) begin
          escapes++;
          $display("ESCAPE %s[%0d] flipped in %s: slice %0d product %06h, expected %06h",
                   flop_name[flop], flop_bit[flop], late ? "P0" : "M1", k, total, expected);
        end
      end
    end
    if (detected) detections++;
    if (detected && !changed) detected_unchanged++;
  endtask

  // Every flop bit must be caught with every operand set in the step where
  // it holds a live value, and no flip may change a product unseen
  task automatic run_faults();
    fault_phase = 1'b1;
    $assertcontrol(4, 255, 5);
    read_flop_list();
    injections = 0;
    detections = 0;
    detected_unchanged = 0;
    escapes = 0;
    undetected_flops = 0;
    skipped_flops = 0;
    for (int flop = 0; flop < flop_count; flop++) begin
      int best;
      best = 0;
      if (!flop_dot[flop] && !sample_keep(flop, 0, 3) && flop_bit[flop] != 0) begin
        skipped_flops++;
        continue;
      end
      for (int timing = 0; timing < FAULT_TIMINGS; timing++) begin
        int caught;
        caught = 0;
        for (int kind = 0; kind < FAULT_OPERANDS; kind++) begin
          bit detected;
          if (flop_dot[flop]) inject_dot(flop, timing == 1, kind, detected);
          else
            inject(flop, timing == 1, fault_word(kind), fault_word((kind + 1) % FAULT_OPERANDS),
                   detected);
          if (detected) caught++;
        end
        if (caught > best) best = caught;
      end
      if (best != FAULT_OPERANDS) begin
        undetected_flops++;
        $display("UNDETECTED %s[%0d]: caught by %0d of %0d operand sets", flop_name[flop],
                 flop_bit[flop], best, FAULT_OPERANDS);
      end
    end
    idle(2);
    if (escapes != 0 || undetected_flops != 0) errors++;
    $display(
        "fault injection: %0d flop bits (%0d of the dot unit, %0d not sampled), %0d flips, %0d detected (%0d with the product unchanged), %0d escapes, %0d flop bits undetected",
        flop_count, dot_bits, skipped_flops, injections, detections, detected_unchanged, escapes,
        undetected_flops);
    if (injections == 0) begin
      errors++;
      $display("ERROR no flip injected");
    end
  endtask

  localparam int EDGE_COUNT = 16;
  localparam logic [SLICE_W-1:0] EDGE_VALUES[EDGE_COUNT] = '{
      12'h800,
      12'h7FF,
      12'h000,
      12'hFFF,
      12'h001,
      12'hFFE,
      12'h0FF,
      12'h080,
      12'h07F,
      12'hF80,
      12'h400,
      12'h7FE,
      12'h801,
      12'h555,
      12'hAAA,
      12'h0C0
  };

  initial begin
    logic [SLICES*SLICE_W-1:0] x_word;
    logic [SLICES*SLICE_W-1:0] y_word;
    logic [SLICES-1:0] en_m0;
    logic [SLICES-1:0] en_m1;
    logic [SLICES-1:0] valid_m0;
    logic [SLICES-1:0] valid_m1;
    longint booth_missing;
    longint random_first;
    longint random_min;
    longint exhaustive_pairs;
    longint dot_first;
    longint e2m1_first;
    bit int4_m0;
    bit int4_m1;

    mul_en_m0 = '0;
    mul_en_m1 = '0;
    mul_x_m0  = '0;
    mul_y_m0  = '0;
    mul_dot_en_m0 = 1'b0;
    mul_dot_en_m1 = 1'b0;
    mul_dot_sel_p0 = 1'b0;
    mul_a_m0 = '0;
    mul_b_m0 = '0;
    mul_a_signed_m0 = 1'b0;
    mul_b_signed_m0 = 1'b0;
    mul_e2m1_m0 = 1'b0;
    mul_in_flush_m0 = 1'b0;
    dot_e2m1 = 1'b0;
    dot_in_flush = 1'b0;
    dot_valid_m1 = 1'b0;
    dot_valid_p0 = 1'b0;
    dot_fresh_m1 = 1'b0;
    dot_fresh_p0 = 1'b0;
    track_dot_held = 1'b0;
    dot_checks = 0;
    dot_sums = 0;
    dot_holds = 0;
    for (int k = 0; k < SLICES; k++) begin
      model_valid_m1[k] = 1'b0;
      model_valid_p0[k] = 1'b0;
      model_fresh_m1[k] = 1'b0;
      model_fresh_p0[k] = 1'b0;
      for (int d = 0; d < DIGITS; d++) booth_seen[k][d] = '0;
    end
    track_held = '0;
    cycles = 0;
    products = 0;
    checks = 0;
    holds = 0;
    residue_checks = 0;
    fault_phase = 1'b0;
    errors = 0;
    sample_setup();
    if (!$value$plusargs("products=%d", random_min)) random_min = RANDOM_PRODUCTS_MIN;
    exhaustive_pairs = 0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    idle(3);

    // Edge values, all pairs on every slice
    for (int i = 0; i < EDGE_COUNT; i++) begin
      for (int j = 0; j < EDGE_COUNT; j++) begin
        for (int k = 0; k < SLICES; k++) begin
          x_word[k*SLICE_W+:SLICE_W] = EDGE_VALUES[i];
          y_word[k*SLICE_W+:SLICE_W] = EDGE_VALUES[(j+k)%EDGE_COUNT];
        end
        stream(x_word, y_word);
      end
    end
    flush();
    $display("edge values done, %0d products", products);

    // Every Booth pattern at every digit position, rest of x zero, ones or random
    for (int d = 0; d < DIGITS; d++) begin
      for (int pattern = 0; pattern < 8; pattern++) begin
        for (int fill = 0; fill < 3; fill++) begin
          for (int j = 0; j < EDGE_COUNT; j++) begin
            for (int k = 0; k < SLICES; k++) begin
              logic [SLICE_W:0] padded;
              padded = (fill == 0) ? '0 : (fill == 1) ? '1 : {rng_bits(), 1'b0};
              padded[2*d+:3] = 3'($unsigned(pattern));
              x_word[k*SLICE_W+:SLICE_W] = padded[SLICE_W:1];
              y_word[k*SLICE_W+:SLICE_W] = EDGE_VALUES[(j+k)%EDGE_COUNT];
            end
            // Bit x[-1] is always zero, so digit 0 only sees even patterns
            stream(x_word, y_word);
          end
        end
      end
    end
    flush();
    $display("Booth patterns done, %0d products", products);

    // Exhaustive, slice k takes pair 4n + k, or a share of the n under +sample
    for (int n = 0; n < (1 << (2 * SLICE_W - 2)); n++) begin
      if (!sample_keep(n, 1, 0)) continue;
      exhaustive_pairs += SLICES;
      for (int k = 0; k < SLICES; k++) begin
        logic [2*SLICE_W-1:0] pair;
        pair = (2 * SLICE_W)'($unsigned(4 * n + k));
        x_word[k*SLICE_W+:SLICE_W] = pair[2*SLICE_W-1:SLICE_W];
        y_word[k*SLICE_W+:SLICE_W] = pair[SLICE_W-1:0];
      end
      stream(x_word, y_word);
    end
    flush();
    $display("exhaustive done, %0d products, %0d of %0d pairs", products, exhaustive_pairs,
             64'd1 << (2 * SLICE_W));

    // Independent random enables per slice and step
    random_first = products;
    for (longint n = 0; n < RANDOM_CYCLES * random_min / RANDOM_PRODUCTS_MIN; n++) begin
      longint unsigned draw;
      draw  = rng_next();
      en_m0 = SLICES'(draw >> 40) | SLICES'(draw >> 44);
      en_m1 = SLICES'(draw >> 48) | SLICES'(draw >> 52);
      drive(en_m0, en_m1, pick_word(), pick_word());
    end
    idle(2);
    $display("random enables done, %0d products, %0d holds", products, holds);

    // INT4 rows, every value pair at each element position in the four
    // signedness modes, the other elements random
    for (int elem = 0; elem < ELEMS; elem++) begin
      for (int mode = 0; mode < 4; mode++) begin
        for (int pair = 0; pair < 256; pair++) begin
          logic [31:0] a;
          logic [31:0] b;
          a = rng_word();
          b = rng_word();
          a[4*elem+:4] = 4'(pair >> 4);
          b[4*elem+:4] = 4'(pair);
          dot_stream(a, b, mode[1], mode[0]);
        end
      end
    end

    // Ends of the dot sum range, 1,800 and -960
    dot_stream(32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b0, 1'b0);
    dot_stream(32'h8888_8888, 32'hFFFF_FFFF, 1'b1, 1'b0);
    dot_stream(32'hFFFF_FFFF, 32'h8888_8888, 1'b0, 1'b1);
    dot_flush();
    dot_first = dot_sums;
    $display("INT4 pairs done, %0d dot sums", dot_sums);

    // Random INT4 rows with independent enables and select
    for (longint n = 0; n < DOT_RANDOM_MIN * random_min / RANDOM_PRODUCTS_MIN; n++) begin
      longint unsigned draw;
      draw = rng_next();
      dot_inputs(draw[1:0] != 2'd0, draw[3:2] != 2'd0, draw[5:4] != 2'd0, pick_int4_word(),
                 pick_int4_word(), draw[6], draw[7]);
      drive('0, '0, pick_word(), pick_word());
    end
    dot_flush();
    $display("random INT4 rows done, %0d dot sums, %0d dot holds", dot_sums, dot_holds);

    // E2M1 rows, every code pair at each element position in both flush
    // modes, the ends of the sum, then random rows and enables
    load_e2m1_table();
    e2m1_first = dot_sums;
    dot_e2m1 = 1'b1;
    for (int elem = 0; elem < ELEMS; elem++) begin
      for (int mode = 0; mode < 2; mode++) begin
        dot_in_flush = mode[0];
        for (int pair = 0; pair < 256; pair++) begin
          logic [31:0] a;
          logic [31:0] b;
          a = rng_word();
          b = rng_word();
          a[4*elem+:4] = 4'(pair >> 4);
          b[4*elem+:4] = 4'(pair);
          dot_stream(a, b, 1'(rng_next()), 1'(rng_next() >> 1));
        end
      end
    end
    dot_in_flush = 1'b0;
    dot_stream(32'h7777_7777, 32'h7777_7777, 1'b0, 1'b0);
    dot_stream(32'h7777_7777, 32'hFFFF_FFFF, 1'b0, 1'b0);
    dot_stream(32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1, 1'b1);
    for (longint n = 0; n < DOT_RANDOM_MIN * random_min / RANDOM_PRODUCTS_MIN; n++) begin
      longint unsigned draw;
      draw = rng_next();
      dot_in_flush = draw[8];
      dot_inputs(draw[1:0] != 2'd0, draw[3:2] != 2'd0, draw[5:4] != 2'd0, rng_word(), rng_word(),
                 draw[6], draw[7]);
      drive('0, '0, pick_word(), pick_word());
    end
    dot_flush();
    dot_e2m1 = 1'b0;
    dot_in_flush = 1'b0;
    $display("E2M1 rows done, %0d dot sums", dot_sums - e2m1_first);

    // Row streams with bubbles, 16-bit rows hold slices 2 and 3 and INT4 rows
    // hold all four
    valid_m0 = '0;
    valid_m1 = '0;
    int4_m0 = 1'b0;
    int4_m1 = 1'b0;
    for (longint n = 0; n < STREAM_CYCLES * random_min / RANDOM_PRODUCTS_MIN; n++) begin
      longint unsigned draw;
      bit int4_p0;
      draw = rng_next();
      valid_m1 = valid_m0;
      int4_p0 = int4_m1;
      int4_m1 = int4_m0;
      int4_m0 = 1'b0;
      if (draw[3:0] < 4'd3) valid_m0 = '0;
      else if (draw[5:4] == 2'd0) valid_m0 = 4'b0011;
      else if (draw[7:6] == 2'd0) begin
        valid_m0 = '0;
        int4_m0  = 1'b1;
      end else valid_m0 = 4'b1111;
      dot_inputs(int4_m0, int4_m1, int4_p0, pick_int4_word(), pick_int4_word(), draw[8], draw[9]);
      drive(valid_m0, valid_m1, pick_word(), pick_word());
    end
    idle(1);
    dot_flush();
    $display("row streams done, %0d products, %0d holds, %0d dot sums", products, holds, dot_sums);

    run_faults();

    booth_missing = 0;
    for (int k = 0; k < SLICES; k++) begin
      for (int d = 0; d < DIGITS; d++) begin
        for (int pattern = 0; pattern < 8; pattern++) begin
          if (!booth_seen[k][d][pattern] && !(d == 0 && pattern[0])) booth_missing++;
        end
      end
    end
    if (booth_missing != 0) begin
      errors++;
      $display("ERROR %0d Booth digit cases never loaded", booth_missing);
    end
    if (random_min <= 0 || products - random_first < random_min ||
        holds < 1000 * random_min / RANDOM_PRODUCTS_MIN) begin
      errors++;
      $display("ERROR too few checks, %0d random products, %0d holds", products - random_first,
               holds);
    end
    if (!e2m1_loaded || dot_sums - e2m1_first < ELEMS * 2 * 256) begin
      errors++;
      $display("ERROR too few E2M1 checks, %0d dot sums", dot_sums - e2m1_first);
    end
    if (dot_first < ELEMS * 4 * 256 || dot_sums - dot_first < DOT_RANDOM_MIN / 4 * random_min /
        RANDOM_PRODUCTS_MIN || dot_holds == 0) begin
      errors++;
      $display("ERROR too few INT4 checks, %0d pair sums, %0d random, %0d holds", dot_first,
               dot_sums - dot_first, dot_holds);
    end

    $display(
        "cycles %0d, products %0d (random %0d), checks %0d, holds %0d, residue checks %0d, dot sums %0d, dot checks %0d, dot holds %0d, errors %0d",
        cycles, products, products - random_first, checks, holds, residue_checks, dot_sums,
        dot_checks, dot_holds, errors);
    errors += sample_errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
