// Unit testbench of the DP multiplier and its residue checks
module tb_mul_dp;

  localparam integer WIDTH = 53;
  localparam integer PROD_W = 2 * WIDTH;
  localparam integer MAG_W = WIDTH + 2;
  localparam integer DIGITS = WIDTH / 3 + 1;
  localparam integer WIDE_W = 132;
  localparam longint RANDOM_PRODUCTS = 1000000;
  localparam longint MIN_HOLDS = 100000;
  localparam integer SEGMENT_CYCLES = 64;
  localparam integer FAULT_SETS = 18;
  localparam longint MAX_REPORTS = 20;
  localparam longint WATCHDOG_CYCLES = 64'd4000000;

  typedef logic signed [WIDE_W-1:0] wide_t;

  `include "erm_sample.svh"

  import "DPI-C" function int erm_flip_width(input string path);
  import "DPI-C" function int erm_flip_peek(
    input string path,
    input int bit_index
  );
  import "DPI-C" function int erm_flip(
    input string path,
    input int bit_index
  );

  // Old value of the flipped bit, or -1 when the flip did not take
  function automatic int flip_bit(input string path, input int bit_index);
    int old_bit;
    old_bit = erm_flip_peek(path, bit_index);
    if (old_bit < 0 || erm_flip(path, bit_index) != 0) return -1;
    return old_bit;
  endfunction

  bit clk;
  bit rst_n;

  logic mul_en_m0;
  logic mul_en_m1;
  logic mul_en_m2;
  logic [WIDTH-1:0] mul_x_m0;
  logic [WIDTH-1:0] mul_y_m0;
  logic [MAG_W-1:0] mul_y3_m0;
  wire [PROD_W-1:0] mul_s_p0;
  wire [PROD_W-1:0] mul_c_p0;
  wire mul_wrap_p0;
  wire [1:0] mul_res_p0;
  wire mul_res_err_p0;
  wire mul_y3_err_m1;

  erm_mul_dp dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .mul_en_m0     (mul_en_m0),
      .mul_en_m1     (mul_en_m1),
      .mul_en_m2     (mul_en_m2),
      .mul_x_m0      (mul_x_m0),
      .mul_y_m0      (mul_y_m0),
      .mul_y3_m0     (mul_y3_m0),
      .mul_s_p0      (mul_s_p0),
      .mul_c_p0      (mul_c_p0),
      .mul_wrap_p0   (mul_wrap_p0),
      .mul_res_p0    (mul_res_p0),
      .mul_res_err_p0(mul_res_err_p0),
      .mul_y3_err_m1 (mul_y3_err_m1)
  );

  always #5 clk = ~clk;

  // Fixed-seed generator, xorshift64
  longint unsigned rng_state = 64'h2545_F491_4F6C_DD1D;

  function automatic longint unsigned rng_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state;
  endfunction

  // Independent arithmetic
  function automatic logic [127:0] exact_product(input logic [WIDTH-1:0] x,
                                                 input logic [WIDTH-1:0] y);
    return {75'd0, x} * {75'd0, y};
  endfunction

  function automatic int residue(input wide_t value);
    wide_t magnitude;
    int remainder;
    magnitude = (value < 0) ? -value : value;
    remainder = int'(magnitude % 3);
    return (value < 0 && remainder != 0) ? 3 - remainder : remainder;
  endfunction

  function automatic wide_t pair_value();
    return wide_t'({26'd0, mul_s_p0}) + wide_t'({26'd0, mul_c_p0})
        - (wide_t'(mul_wrap_p0) <<< PROD_W);
  endfunction

  function automatic logic [MAG_W-1:0] triple(input logic [WIDTH-1:0] y);
    return MAG_W'(y) * 3;
  endfunction

  localparam logic [WIDTH-1:0] UNIT = 1;
  localparam longint unsigned SHIFTS = 64'(WIDTH);

  function automatic logic [WIDTH-1:0] pick_operand();
    longint unsigned raw;
    longint unsigned kind;
    raw  = rng_next();
    kind = rng_next() % 16;
    case (kind)
      0: return '0;
      1: return '1;
      2: return UNIT << (raw % SHIFTS);
      3: return {1'b1, {(WIDTH - 1) {1'b0}}};
      4: return '1 ^ (UNIT << (raw % SHIFTS));
      5: return WIDTH'(raw[7:0]);
      6: return {1'b1, {(WIDTH - 1) {1'b0}}} | (UNIT << (raw % (SHIFTS - 1)));
      7, 8, 9, 10, 11: return {1'b1, raw[WIDTH-2:0]};
      default: return raw[WIDTH-1:0];
    endcase
  endfunction

  // Expected pipeline, one entry per step
  logic [127:0] model_m1;
  logic [127:0] model_m2;
  logic [127:0] model_p0;
  longint id_m1;
  longint id_m2;
  longint id_p0;
  longint next_id;
  bit valid_m1;
  bit valid_m2;
  bit valid_p0;

  always @(posedge clk) begin
    if (mul_en_m0) begin
      model_m1 <= exact_product(mul_x_m0, mul_y_m0);
      id_m1 <= next_id;
      next_id <= next_id + 1;
      valid_m1 <= 1'b1;
    end
    if (mul_en_m1) begin
      model_m2 <= model_m1;
      id_m2 <= id_m1;
      valid_m2 <= valid_m1;
    end
    if (mul_en_m2) begin
      model_p0 <= model_m2;
      id_p0 <= id_m2;
      valid_p0 <= valid_m2;
    end
  end

  longint cycles;
  longint products;
  longint checks;
  longint holds;
  longint errors;
  longint last_id;
  longint random_products;
  bit checking;

  always @(posedge clk) cycles <= cycles + 1;

  // Checks half a cycle after the edge
  task automatic check_outputs();
    if (valid_m1 && mul_y3_err_m1 !== 1'b0) begin
      errors++;
      if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: mul_y3_err_m1 raised", cycles);
    end
    if (valid_p0) begin
      checks++;
      if (id_p0 == last_id) holds++;
      else products++;
      last_id = id_p0;
      if ($isunknown({mul_s_p0, mul_c_p0, mul_wrap_p0, mul_res_p0, mul_res_err_p0})) begin
        errors++;
        if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: unknown P0 outputs", cycles);
      end else if (pair_value() != wide_t'(model_p0)) begin
        errors++;
        if (errors <= MAX_REPORTS)
          $display(
              "ERROR cycle %0d: s + c - wrap * 2^106 = %0h, expected %0h",
              cycles,
              pair_value(),
              model_p0
          );
      end
      if (mul_res_p0 !== 2'(model_p0 % 3)) begin
        errors++;
        if (errors <= MAX_REPORTS)
          $display(
              "ERROR cycle %0d: mul_res_p0 = %0d, expected %0d", cycles, mul_res_p0, model_p0 % 3
          );
      end
      if (mul_res_err_p0 !== 1'b0) begin
        errors++;
        if (errors <= MAX_REPORTS) $display("ERROR cycle %0d: mul_res_err_p0 raised", cycles);
      end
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
      if (checking) check_outputs();
    end
  end

  // Stimulus
  task automatic drive(input logic en_m0, input logic en_m1, input logic en_m2,
                       input logic [WIDTH-1:0] x, input logic [WIDTH-1:0] y);
    mul_en_m0 <= en_m0;
    mul_en_m1 <= en_m1;
    mul_en_m2 <= en_m2;
    mul_x_m0  <= x;
    mul_y_m0  <= y;
    mul_y3_m0 <= triple(y);
    @(posedge clk);
  endtask

  // Idle inputs are random, so nothing may depend on them
  task automatic idle(input int count);
    repeat (count) drive(1'b0, 1'b0, 1'b0, WIDTH'(rng_next()), WIDTH'(rng_next()));
  endtask

  // Random traffic in segments: full rate, independent enables, a valid
  // stream with bubbles as the cell makes it, and whole-pipe stalls
  task automatic random_traffic();
    logic [2:0] enables;
    logic stream_m1;
    logic stream_m2;
    longint unsigned draw;
    int mode;
    stream_m1 = 1'b0;
    stream_m2 = 1'b0;
    while (products < random_products) begin
      mode = int'(rng_next() % 4);
      for (int n = 0; n < SEGMENT_CYCLES; n++) begin
        draw = rng_next();
        case (mode)
          0: enables = 3'b111;
          1: enables = draw[2:0] | draw[5:3];
          2: begin
            enables   = {stream_m2, stream_m1, draw[1:0] != 2'd0};
            stream_m2 = stream_m1;
            stream_m1 = enables[0];
          end
          default: enables = {3{draw[1:0] != 2'd0}};
        endcase
        drive(enables[0], enables[1], enables[2], pick_operand(), pick_operand());
      end
    end
  endtask

  // Fault campaign. The register list comes from a Yosys netlist of the
  // multiplier after proc and flatten, so a new register is flipped too.
  localparam integer MAX_REGS = 64;

  string reg_names[MAX_REGS];
  int reg_widths[MAX_REGS];
  int reg_stages[MAX_REGS];
  int reg_count;

  // Strip the line end and trailing blanks
  function automatic string trimmed(input string line);
    while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == " ")) begin
      line = line.substr(0, line.len() - 2);
    end
    return line;
  endfunction

  task automatic list_registers(input string root, input string build);
    string list_path;
    string line;
    string name;
    string kind;
    int width;
    int fd;
    int status;

    list_path = {build, "/mul_dp_regs.txt"};
    void'($system({"rm -f ", list_path}));
    status = $system({"cd ", root, " && \"$PY\" dv/fault/erm_flops.py --files dv/unit/mul_dp/rtl.f",
                      " --top erm_mul_dp --out ", list_path});
    reg_count = 0;
    if (status != 0) begin
      errors++;
      $display("ERROR register list: the flop lister exited with %0d", status);
      return;
    end

    // Lines read NAME WIDTH flop
    fd = $fopen(list_path, "r");
    if (fd == 0) begin
      errors++;
      $display("ERROR register list: cannot open %0s", list_path);
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      line = trimmed(line);
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %s", name, width, kind) != 3 || kind != "flop"
          || reg_count == MAX_REGS) begin
        errors++;
        $display("ERROR register list: cannot use line '%0s'", line);
        continue;
      end
      reg_names[reg_count] = name;
      reg_count++;
    end
    $fclose(fd);
  endtask

  // Step after which a register holds the live operation, from its suffix
  function automatic int stage_of(input string name);
    string suffix;
    if (name.len() < 4) return 0;
    suffix = name.substr(name.len() - 3, name.len() - 1);
    if (suffix == "_m1") return 1;
    if (suffix == "_m2") return 2;
    if (suffix == "_p0") return 3;
    return 0;
  endfunction

  // Radix-8 Booth digit of x, d = -4 x[3i+2] + 2 x[3i+1] + x[3i] + x[3i-1]
  function automatic logic [3:0] booth_bits(input logic [WIDTH-1:0] x, input int index);
    logic [WIDTH+3:0] padded;
    padded = {3'b000, x, 1'b0};
    return padded[3*index+:4];
  endfunction

  function automatic int booth_digit(input logic [WIDTH-1:0] x, input int index);
    logic [3:0] bits;
    bits = booth_bits(x, index);
    return -4 * int'(bits[3]) + 2 * int'(bits[2]) + int'(bits[1]) + int'(bits[0]);
  endfunction

  // Row value for a sign and a set of magnitude selects, which are ORed as in a mux
  function automatic wide_t row_value(input logic negative, input logic [3:0] selects,
                                      input logic [WIDTH-1:0] y);
    logic [MAG_W-1:0] magnitude;
    magnitude = ({MAG_W{selects[0]}} & MAG_W'(y)) | ({MAG_W{selects[1]}} & (MAG_W'(y) << 1))
        | ({MAG_W{selects[2]}} & triple(y)) | ({MAG_W{selects[3]}} & (MAG_W'(y) << 2));
    return negative ? -wide_t'(magnitude) : wide_t'(magnitude);
  endfunction

  function automatic logic [3:0] digit_selects(input int digit);
    int magnitude;
    magnitude = (digit < 0) ? -digit : digit;
    return {magnitude == 4, magnitude == 3, magnitude == 2, magnitude == 1};
  endfunction

  // Sign and selects of digit i before and after a flip in a digit register
  function automatic bit digit_fault(input string name, input logic [WIDTH-1:0] x, input int index,
                                     output logic negative_before,
                                     output logic [3:0] selects_before, output logic negative_after,
                                     output logic [3:0] selects_after);
    int select;
    select = (name == "mul_neg_m1") ? 4 : (name == "mul_one_m1") ? 0 : (name == "mul_two_m1") ? 1
        : (name == "mul_three_m1") ? 2 : (name == "mul_four_m1") ? 3 : -1;
    negative_before = booth_bits(x, index) >= 4'd8;
    selects_before = digit_selects(booth_digit(x, index));
    negative_after = negative_before;
    selects_after = selects_before;
    if (select == 4) negative_after = ~negative_before;
    else if (select >= 0) selects_after[select] = ~selects_before[select];
    return select >= 0;
  endfunction

  // Error that a flip adds to the exact sum of the rows, before any wrap
  // modulo 2^106. Returns 0 with known = 0 for a register without a model.
  function automatic wide_t fault_error(input string name, input int bit_index, input int old_bit,
                                        input logic [WIDTH-1:0] x, input logic [WIDTH-1:0] y,
                                        output bit known);
    wide_t step;
    wide_t sum;
    int digit;
    logic negative_before;
    logic negative_after;
    logic [3:0] selects_before;
    logic [3:0] selects_after;
    known = 1'b1;
    step  = (old_bit != 0) ? -wide_t'(1) : wide_t'(1);
    if (name == "mul_s_p0" || name == "mul_c_p0") return step <<< bit_index;
    if (name == "mul_wrap_p0") return -(step <<< PROD_W);
    if (name == "mul_cut_m2") return step <<< (bit_index % PROD_W);
    if (name == "mul_res_m1" || name == "mul_res_m2" || name == "mul_res_p0") return 0;
    if (name == "mul_par_m1" || name == "mul_cut_par_m2") return 0;
    if (name == "mul_reg_err_m2" || name == "mul_reg_err_p0") return 0;
    if (name == "mul_y_m1" || name == "mul_y3_m1") begin
      sum = 0;
      for (int i = 0; i < DIGITS; i++) begin
        digit = booth_digit(x, i);
        if ((digit == 3 || digit == -3) == (name == "mul_y3_m1"))
          sum += (name == "mul_y3_m1") ? wide_t'(digit) / 3 <<< (3 * i) : wide_t'(digit) <<< (3 * i);
      end
      return (step <<< bit_index) * sum;
    end
    if (!digit_fault(
            name, x, bit_index, negative_before, selects_before, negative_after, selects_after
        )) begin
      known = 1'b0;
      return 0;
    end
    return (row_value(
        negative_after, selects_after, y
    ) - row_value(
        negative_before, selects_before, y
    )) <<< (3 * bit_index);
  endfunction

  function automatic wide_t wrap_value(input wide_t value);
    wide_t modulus;
    modulus = wide_t'(1) <<< PROD_W;
    value   = value % modulus;
    return (value < 0) ? value + modulus : value;
  endfunction

  // Why an escape is invisible to a mod-3 code, or "" if it should have been
  // caught. The pair, the wrap bit, the triple and the residue registers
  // have no escape class.
  function automatic string escape_reason(input string name, input int bit_index,
                                          input logic [WIDTH-1:0] x, input logic [WIDTH-1:0] y,
                                          input wide_t error, input bit wrapped);
    logic negative_before;
    logic negative_after;
    logic [3:0] selects_before;
    logic [3:0] selects_after;
    if (wrapped && residue(
            error
        ) != 0 && (name == "mul_cut_m2" || name == "mul_y_m1" || digit_fault(
            name, x, bit_index, negative_before, selects_before, negative_after, selects_after
        )))
      return "wrap modulo 2^106 turns the error into a multiple of 3";
    if (residue(error) != 0) return "";
    if (name == "mul_y_m1") return (residue(wide_t'(x)) == 0) ? "x is a multiple of 3" : "";
    if (!digit_fault(
            name, x, bit_index, negative_before, selects_before, negative_after, selects_after
        ))
      return "";
    if ($countones(selects_after) > 1) return "two selects ORed, arbitrary residue";
    if ((selects_before & 4'b1011) == 4'b0000 && (selects_after & 4'b1011) == 4'b0000)
      return "3y row added, removed or negated";
    if (residue(wide_t'(y)) == 0) return "y is a multiple of 3";
    return "";
  endfunction

  longint fault_flips;
  longint fault_changed;
  longint fault_detected;
  longint fault_checker_only;
  longint fault_escapes;
  longint fault_unexplained;

  task automatic fault_run(input int index, input logic [WIDTH-1:0] x, input logic [WIDTH-1:0] y,
                           input int bit_index, input int set, inout longint escapes);
    string path;
    int old_bit;
    bit y3_seen;
    bit res_seen;
    bit known;
    wide_t product;
    wide_t observed;
    wide_t error;
    wide_t predicted;
    wide_t magnitude;
    string reason;
    path = {"tb_mul_dp.dut.", reg_names[index]};
    product = wide_t'(exact_product(x, y));
    old_bit = 0;

    // One operation through M0, M1 and M2 with the flip in its own step
    drive(1'b1, 1'b0, 1'b0, x, y);
    if (reg_stages[index] == 1) begin
      #2 old_bit = flip_bit(path, bit_index);
    end
    #2 y3_seen = mul_y3_err_m1;
    drive(1'b0, 1'b1, 1'b0, WIDTH'(rng_next()), WIDTH'(rng_next()));
    if (reg_stages[index] == 2) begin
      #2 old_bit = flip_bit(path, bit_index);
    end
    drive(1'b0, 1'b0, 1'b1, WIDTH'(rng_next()), WIDTH'(rng_next()));
    if (reg_stages[index] == 3) begin
      #2 old_bit = flip_bit(path, bit_index);
    end
    #2 res_seen = mul_res_err_p0;
    observed = pair_value();
    drive(1'b0, 1'b0, 1'b0, WIDTH'(rng_next()), WIDTH'(rng_next()));

    if (old_bit < 0) begin
      errors++;
      $display("ERROR fault: cannot flip %0s[%0d]", path, bit_index);
      return;
    end
    fault_flips++;

    // The exact pair may wrap modulo 2^106 up to M2, where the wrap bit is formed
    error = fault_error(reg_names[index], bit_index, old_bit, x, y, known);
    predicted = (reg_stages[index] == 3) ? product + error : wrap_value(product + error);
    if (!known || observed != predicted) begin
      fault_unexplained++;
      errors++;
      $display("ERROR fault %0s[%0d] set %0d: observed %0h, fault model %0h", reg_names[index],
               bit_index, set, observed, predicted);
    end

    if (y3_seen || res_seen) begin
      if (observed == product) fault_checker_only++;
      else fault_detected++;
    end
    if (observed == product) return;
    fault_changed++;
    if (y3_seen || res_seen) return;

    // Escape, printed with the reason the residue cannot see it
    fault_escapes++;
    escapes++;
    reason = escape_reason(reg_names[index], bit_index, x, y, error, predicted != product + error);
    if (reason == "") begin
      reason = "UNEXPLAINED";
      fault_unexplained++;
      errors++;
    end
    error = observed - product;
    magnitude = (error < 0) ? -error : error;
    $display("ESCAPE %0s[%0d] set %0d x%%3=%0d y%%3=%0d error %0s%0h: %0s", reg_names[index],
             bit_index, set, residue(wide_t'(x)), residue(wide_t'(y)), (error < 0) ? "-" : "+",
             magnitude[PROD_W:0], reason);
  endtask

  task automatic fault_campaign(input string root, input string build);
    logic [WIDTH-1:0] set_x[FAULT_SETS];
    logic [WIDTH-1:0] set_y[FAULT_SETS];
    longint escapes;
    longint flips_before;
    longint detected_before;

    list_registers(root, build);
    if (reg_count == 0) begin
      errors++;
      $display("ERROR fault: empty register list");
      return;
    end

    // Normal significands, one set for every pair of residues of x and y.
    // The second nine have the top three bits set, so the product is above
    // 3 * 2^104 and a flip near the top of the pair can wrap.
    for (int set = 0; set < FAULT_SETS; set++) begin
      do begin
        set_x[set] = {1'b1, (WIDTH - 1)'(rng_next())};
        set_y[set] = {1'b1, (WIDTH - 1)'(rng_next())};
        if (set >= 9) begin
          set_x[set][WIDTH-2-:2] = 2'b11;
          set_y[set][WIDTH-2-:2] = 2'b11;
        end
      end while (residue(
          wide_t'(set_x[set])
      ) != set % 9 / 3 || residue(
          wide_t'(set_y[set])
      ) != set % 3);
    end

    for (int index = 0; index < reg_count; index++) begin
      reg_widths[index] = erm_flip_width({"tb_mul_dp.dut.", reg_names[index]});
      reg_stages[index] = stage_of(reg_names[index]);
      if (reg_widths[index] <= 0 || reg_stages[index] == 0) begin
        errors++;
        $display("ERROR fault: register %0s has no width or step", reg_names[index]);
        continue;
      end
      escapes = 0;
      flips_before = fault_flips;
      detected_before = fault_detected + fault_checker_only;
      for (int bit_index = 0; bit_index < reg_widths[index]; bit_index++) begin
        for (int set = 0; set < FAULT_SETS; set++) begin
          if (sample_keep(index, bit_index, set) ||
              (bit_index == sample_pick(index, 0, reg_widths[index]) &&
               set == sample_pick(index, 1, FAULT_SETS)))
            fault_run(index, set_x[set], set_y[set], bit_index, set, escapes);
        end
      end
      $display("fault %-14s %4d bits, %5d flips, %5d detected, %4d escapes", reg_names[index],
               reg_widths[index], fault_flips - flips_before,
               fault_detected + fault_checker_only - detected_before, escapes);
    end
  endtask

  initial begin
    string root;
    string build;

    if (!$value$plusargs("root=%s", root)) root = "../../..";
    if (!$value$plusargs("build=%s", build)) build = ".";
    if (!$value$plusargs("products=%d", random_products)) random_products = RANDOM_PRODUCTS;
    sample_setup();

    mul_en_m0 = 1'b0;
    mul_en_m1 = 1'b0;
    mul_en_m2 = 1'b0;
    mul_x_m0 = '0;
    mul_y_m0 = '0;
    mul_y3_m0 = '0;
    valid_m1 = 1'b0;
    valid_m2 = 1'b0;
    valid_p0 = 1'b0;
    next_id = 0;
    last_id = -1;
    checking = 1'b0;
    cycles = 0;
    products = 0;
    checks = 0;
    holds = 0;
    errors = 0;
    fault_flips = 0;
    fault_changed = 0;
    fault_detected = 0;
    fault_checker_only = 0;
    fault_escapes = 0;
    fault_unexplained = 0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    idle(2);

    // No false alarm and exact products
    checking = 1'b1;
    random_traffic();
    idle(4);
    checking = 1'b0;
    $display("random: %0d products, %0d checks, %0d holds, %0d cycles", products, checks, holds,
             cycles);
    // The hold floor scales with the product count
    if (random_products <= 0 || products < random_products ||
        holds < MIN_HOLDS * random_products / RANDOM_PRODUCTS) begin
      errors++;
      $display("ERROR too few checks, %0d products, %0d holds", products, holds);
    end

    // Single-bit flips in every register. The bound checker asserts a
    // fault-free multiplier, so it is switched off for the campaign.
    $assertcontrol(4, 255, 5);
    fault_campaign(root, build);
    $display("fault: %0d flips, %0d change the product, %0d detected with a changed product,",
             fault_flips, fault_changed, fault_detected);
    $display("fault: %0d detected with the product intact, %0d escapes, %0d unexplained",
             fault_checker_only, fault_escapes, fault_unexplained);

    if (fault_flips == 0) begin
      errors++;
      $display("ERROR fault: no flip run");
    end
    errors += sample_errors;
    $display("cycles %0d, errors %0d", cycles, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
