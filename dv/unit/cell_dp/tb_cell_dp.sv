// DP cell unit testbench

module tb_cell_dp;

  `include "erm_dpas_defs.vh"

  import "DPI-C" function int erm_flip(
    input string path,
    input int bit_index
  );
  import "DPI-C" function int erm_flip_width(input string path);

  localparam integer MAX_VECS = 250000;
  localparam integer SEED_DEFAULT = 1;
  localparam integer GEN_COUNT = 200000;
  localparam integer SILENT_COUNT = 850000;
  localparam integer MAX_FLOPS = 512;
  localparam integer FLIP_OPS = 7;
  localparam integer OUT_STEP = 7;

  `include "erm_sample.svh"

  localparam integer PHASE_VEC = 0;
  localparam integer PHASE_SILENT = 1;
  localparam integer PHASE_DRAIN = 2;
  localparam integer PHASE_FLIP = 3;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Vector store
  logic [3:0] vec_fmt[MAX_VECS];
  logic [1:0] vec_modes[MAX_VECS];
  logic [63:0] vec_a[MAX_VECS];
  logic [63:0] vec_b[MAX_VECS];
  logic [63:0] vec_c[MAX_VECS];
  logic [63:0] vec_r[MAX_VECS];
  logic [3:0] vec_flags[MAX_VECS];
  integer vec_count;
  integer load_errors;

  function automatic integer fmt_index(input logic [3:0] fmt);
    return (fmt == ERM_FMT_FP32) ? 1 : 0;
  endfunction

  function automatic string fmt_name(input integer index);
    return (index == 1) ? "fp32" : "fp64";
  endfunction

  task automatic load_vectors(input string path);
    integer fd;
    integer fields;
    integer lines;
    string  line;
    logic [63:0] f_fmt, f_in, f_out, f_a, f_b, f_c, f_r, f_flags;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open vector file %s", path);
      load_errors++;
      return;
    end
    lines = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      lines++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      fields =
          $sscanf(line, "%h %h %h %h %h %h %h %h", f_fmt, f_in, f_out, f_a, f_b, f_c, f_r, f_flags);
      if (fields != 8) begin
        $display("ERROR: %s line %0d: %0d fields", path, lines, fields);
        load_errors++;
        continue;
      end
      if (vec_count >= MAX_VECS) begin
        $display("ERROR: more than %0d vectors", MAX_VECS);
        load_errors++;
        break;
      end
      vec_fmt[vec_count] = f_fmt[3:0];
      vec_modes[vec_count] = {f_out[0], f_in[0]};
      vec_a[vec_count] = f_a;
      vec_b[vec_count] = f_b;
      vec_c[vec_count] = f_c;
      vec_r[vec_count] = f_r;
      vec_flags[vec_count] = f_flags[3:0];
      vec_count++;
    end
    $fclose(fd);
    $display("loaded %s, %0d vectors", path, vec_count);
  endtask

  // Design under test
  logic [8:0] ctl_m0, ctl_m1, ctl_m2, ctl_p0, ctl_p1, ctl_p2, ctl_p3;
  logic [63:0] a_m0, b_m0, c_p0;
  logic [7:0] apar_m0, bpar_m0, cpar_p0;
  wire [63:0] r_out;
  wire [ 7:0] rpar_out;
  wire [ 3:0] flags_out;
  wire [15:0] chk_m0, chk_m1, chk_m2, chk_p0, chk_p1, chk_p2, chk_p3;

  erm_cell_dp dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cell_ctl_m0   (ctl_m0),
      .cell_ctl_m1   (ctl_m1),
      .cell_ctl_m2   (ctl_m2),
      .cell_ctl_p0   (ctl_p0),
      .cell_ctl_p1   (ctl_p1),
      .cell_ctl_p2   (ctl_p2),
      .cell_ctl_p3   (ctl_p3),
      .cell_a_m0     (a_m0),
      .cell_apar_m0  (apar_m0),
      .cell_b_m0     (b_m0),
      .cell_bpar_m0  (bpar_m0),
      .cell_c_p0     (c_p0),
      .cell_cpar_p0  (cpar_p0),
      .cell_r_out    (r_out),
      .cell_rpar_out (rpar_out),
      .cell_flags_out(flags_out),
      .cell_chk_m0   (chk_m0),
      .cell_chk_m1   (chk_m1),
      .cell_chk_m2   (chk_m2),
      .cell_chk_p0   (chk_p0),
      .cell_chk_p1   (chk_p1),
      .cell_chk_p2   (chk_p2),
      .cell_chk_p3   (chk_p3)
  );

  function automatic logic [7:0] byte_par(input logic [63:0] word);
    for (int k = 0; k < 8; k++) byte_par[k] = ^word[8*k+:8];
  endfunction

  function automatic logic [7:0] par_fault();
    return ($urandom_range(0, 19) == 0) ? (8'd1 << $urandom_range(0, 7)) : 8'd0;
  endfunction

  // Random operands for the silent phase, biased to the classes that reach
  // the special paths, the denormal grid and deep cancellation
  function automatic logic [63:0] rand_field(input bit fp32, input integer exp, input bit sign);
    logic [63:0] frac;
    integer kind;
    integer exp_max;
    exp_max = fp32 ? 255 : 2047;
    kind = $urandom_range(0, 7);
    frac = {$urandom, $urandom};
    if (kind == 0) frac = '1;
    else if (kind == 1) frac = 64'd1 << $urandom_range(0, fp32 ? 22 : 51);
    else if (kind == 2) frac = frac << $urandom_range(fp32 ? 12 : 26, fp32 ? 22 : 51);
    else if (kind == 3) frac = 64'd0;
    if (exp < 0) exp = 0;
    if (exp > exp_max) exp = exp_max;
    if (fp32) return {$urandom, sign, 8'(exp), frac[22:0]};
    return {sign, 11'(exp), frac[51:0]};
  endfunction

  function automatic logic [63:0] rand_special(input bit fp32);
    logic [63:0] word;
    word = rand_field(fp32, 0, 1'($urandom));
    case ($urandom_range(
        0, 7
    ))
      0: word = rand_field(fp32, 0, 1'($urandom));
      1: word = fp32 ? {word[63:31], 31'h7F80_0000} : {word[63], 63'h7FF0_0000_0000_0000};
      2: word = fp32 ? {word[63:31], 31'h7FC0_0001} : {word[63], 63'h7FF8_0000_0000_0001};
      3: word = fp32 ? {word[63:31], 31'h7F80_0003} : {word[63], 63'h7FF0_0000_0000_0005};
      4: word = fp32 ? {word[63:31], 31'd0} : {word[63], 63'd0};
      5: word = fp32 ? {word[63:31], 31'd1} : {word[63], 63'd1};
      6: word = rand_field(fp32, fp32 ? 254 : 2046, 1'($urandom));
      default: word = rand_field(fp32, 1, 1'($urandom));
    endcase
    return word;
  endfunction

  task automatic rand_row(output logic [3:0] fmt, output logic [1:0] modes, output logic [63:0] a,
                          output logic [63:0] b, output logic [63:0] c);
    bit fp32;
    integer bias, exp_max, ea, eb, ec, kind;
    fp32 = ($urandom_range(0, 2) == 0);
    fmt = fp32 ? ERM_FMT_FP32 : ERM_FMT_FP64;
    modes = 2'($urandom);
    bias = fp32 ? 127 : 1023;
    exp_max = fp32 ? 254 : 2046;
    kind = $urandom_range(0, 15);
    if (kind < 8) begin
      ea = bias + $signed($urandom_range(0, 80)) - 40;
      eb = bias + $signed($urandom_range(0, 80)) - 40;
    end else begin
      ea = $urandom_range(1, exp_max);
      eb = $urandom_range(1, exp_max);
    end
    ec = ea + eb - bias + $signed($urandom_range(0, 240)) - 120;
    a  = rand_field(fp32, ea, 1'($urandom));
    b  = rand_field(fp32, eb, 1'($urandom));
    c  = rand_field(fp32, ec, 1'($urandom));
    if (kind == 0) a = rand_special(fp32);
    if (kind == 1) b = rand_special(fp32);
    if (kind == 2) c = rand_special(fp32);
    if (kind == 3) c = {$urandom, $urandom};
    if (kind == 4 && !fp32) begin
      // Deep cancellation against the product rounded by the host
      c = $realtobits(-($bitstoreal(a) * $bitstoreal(b)));
      c[3:0] = c[3:0] ^ 4'($urandom_range(0, 3));
    end
  endtask

  // Row pipeline, one register per step as the stage wrapper keeps it
  integer idx_m0, idx_m1, idx_m2, idx_p0, idx_p1, idx_p2, idx_p3, idx_out;
  logic [63:0] pc_m0, pc_m1, pc_m2;
  logic valid_out;
  logic fault_a_m0, fault_b_m0, fault_c_p0;

  integer phase;
  integer next_vec;
  integer silent_count;
  integer silent_sent;
  integer rows_in;
  integer rows_out;
  integer silent_done;
  integer checked[2];
  integer failed[2];
  integer flag_seen[4];
  integer chk_failed;
  integer chk_faults;
  integer bubbles;
  integer cycle;
  integer watchdog_limit;
  integer seed;
  bit done;

  // Flip campaign handshake
  bit flip_go;
  logic [3:0] flip_fmt;
  logic [1:0] flip_modes;
  logic [63:0] flip_a, flip_b, flip_c;
  logic [15:0] flip_chk_acc;
  logic [15:0] flip_chk_step[7];
  integer flip_top_caught;
  logic [63:0] last_r;
  logic [7:0] last_rpar;
  logic [3:0] last_flags;
  integer results_seen;

  task automatic drive_row(input logic [3:0] fmt, input logic [1:0] modes, input logic [63:0] a,
                           input logic [63:0] b, input logic [63:0] c, input integer idx,
                           input bit faults);
    logic [7:0] flip_pa, flip_pb;
    ctl_m0 <= {2'b00, modes[1], modes[0], fmt, 1'b1};
    a_m0   <= a;
    b_m0   <= b;
    pc_m0  <= c;
    flip_pa = faults ? par_fault() : 8'd0;
    flip_pb = faults ? par_fault() : 8'd0;
    apar_m0 <= byte_par(a) ^ flip_pa;
    bpar_m0 <= byte_par(b) ^ flip_pb;
    fault_a_m0 <= |flip_pa;
    fault_b_m0 <= |flip_pb;
    idx_m0 <= idx;
  endtask

  task automatic drive_partial(input logic [63:0] c, input bit faults);
    logic [7:0] flip;
    flip = faults ? par_fault() : 8'd0;
    c_p0 <= c;
    cpar_p0 <= byte_par(c) ^ flip;
    fault_c_p0 <= |flip;
  endtask

  task automatic drive_bubble();
    // Bubbles carry random fields and parity faults, which must all be ignored
    ctl_m0 <= {8'($urandom), 1'b0};
    a_m0 <= {$urandom, $urandom};
    b_m0 <= {$urandom, $urandom};
    pc_m0 <= {$urandom, $urandom};
    apar_m0 <= 8'($urandom);
    bpar_m0 <= 8'($urandom);
    fault_a_m0 <= 1'b0;
    fault_b_m0 <= 1'b0;
    idx_m0 <= -1;
  endtask

  // Check vectors of the steps in flight. Only the injected parity faults
  // may fire while the stream runs.
  task automatic check_steps();
    logic [15:0] exp_m0;
    logic [15:0] exp_p0;
    exp_m0 = '0;
    exp_p0 = '0;
    if (phase == PHASE_FLIP) begin
      flip_chk_acc |= chk_m0 | chk_m1 | chk_m2 | chk_p0 | chk_p1 | chk_p2 | chk_p3;
      flip_chk_step[0] |= chk_m0;
      flip_chk_step[1] |= chk_m1;
      flip_chk_step[2] |= chk_m2;
      flip_chk_step[3] |= chk_p0;
      flip_chk_step[4] |= chk_p1;
      flip_chk_step[5] |= chk_p2;
      flip_chk_step[6] |= chk_p3;
      flip_top_caught += int'(chk_p2[ERM_CHK_ADDRES] && dut.u_add.add_mag_top_p2 != '0);
      return;
    end
    if (ctl_m0[ERM_CTL_VALID]) begin
      exp_m0[ERM_CHK_APAR] = fault_a_m0;
      exp_m0[ERM_CHK_BPAR] = fault_b_m0;
      chk_faults += int'(fault_a_m0) + int'(fault_b_m0);
    end
    if (ctl_p0[ERM_CTL_VALID]) begin
      exp_p0[ERM_CHK_PPAR] = fault_c_p0;
      chk_faults += int'(fault_c_p0);
    end
    if (chk_m0 !== exp_m0 || chk_p0 !== exp_p0 || chk_m1 !== 16'd0 || chk_m2 !== 16'd0
        || chk_p1 !== 16'd0 || chk_p2 !== 16'd0 || chk_p3 !== 16'd0) begin
      chk_failed++;
      if (chk_failed <= 10)
        $display(
            "CHK MISMATCH cycle %0d: m0 %h (exp %h) p0 %h (exp %h) m1 %h m2 %h p1 %h p2 %h p3 %h",
            cycle,
            chk_m0,
            exp_m0,
            chk_p0,
            exp_p0,
            chk_m1,
            chk_m2,
            chk_p1,
            chk_p2,
            chk_p3
        );
    end
  endtask

  // Result of the row that left P3 in the previous cycle
  task automatic check_result(input integer idx);
    integer fi;
    integer total_failed;
    rows_out++;
    last_r = r_out;
    last_rpar = rpar_out;
    last_flags = flags_out;
    results_seen++;
    if (idx < 0) return;
    fi = fmt_index(vec_fmt[idx]);
    checked[fi]++;
    for (int k = 0; k < 4; k++) flag_seen[k] += int'(vec_flags[idx][k]);
    if (r_out !== vec_r[idx] || flags_out !== vec_flags[idx] || rpar_out !== byte_par(r_out)) begin
      failed[fi]++;
      total_failed = failed[0] + failed[1];
      if (total_failed <= 20)
        $display(
            "MISMATCH vec %0d %s in%0d out%0d a %h b %h c %h: got %h/%h par %h, exp %h/%h",
            idx,
            fmt_name(
                fi
            ),
            vec_modes[idx][0],
            vec_modes[idx][1],
            vec_a[idx],
            vec_b[idx],
            vec_c[idx],
            r_out,
            flags_out,
            rpar_out,
            vec_r[idx],
            vec_flags[idx]
        );
    end
  endtask

  always @(posedge clk) begin
    logic [3:0] row_fmt;
    logic [1:0] row_modes;
    logic [63:0] row_a, row_b, row_c;
    if (rst_n && !done) begin
      cycle <= cycle + 1;

      // Input side, M0
      if (phase == PHASE_VEC && $urandom_range(0, 3) != 0) begin
        drive_row(vec_fmt[next_vec], vec_modes[next_vec], vec_a[next_vec], vec_b[next_vec],
                  vec_c[next_vec], next_vec, 1'b1);
        rows_in <= rows_in + 1;
        if (next_vec + 1 >= vec_count) phase <= (silent_count > 0) ? PHASE_SILENT : PHASE_DRAIN;
        next_vec <= next_vec + 1;
      end else if (phase == PHASE_SILENT && $urandom_range(0, 7) != 0) begin
        rand_row(row_fmt, row_modes, row_a, row_b, row_c);
        drive_row(row_fmt, row_modes, row_a, row_b, row_c, -2, 1'b1);
        rows_in <= rows_in + 1;
        if (silent_sent + 1 >= silent_count) phase <= PHASE_DRAIN;
        silent_sent <= silent_sent + 1;
      end else if (phase == PHASE_FLIP && flip_go) begin
        drive_row(flip_fmt, flip_modes, flip_a, flip_b, flip_c, -3, 1'b0);
        flip_go <= 1'b0;
      end else begin
        drive_bubble();
        bubbles <= bubbles + 1;
      end

      // Step pipeline, the partial enters at P0 = M0 + 3
      ctl_m1 <= ctl_m0;
      idx_m1 <= idx_m0;
      pc_m1  <= pc_m0;
      ctl_m2 <= ctl_m1;
      idx_m2 <= idx_m1;
      pc_m2  <= pc_m1;
      ctl_p0 <= ctl_m2;
      idx_p0 <= idx_m2;
      if (ctl_m2[ERM_CTL_VALID]) begin
        drive_partial(pc_m2, phase != PHASE_FLIP);
      end else begin
        c_p0 <= {$urandom, $urandom};
        cpar_p0 <= 8'($urandom);
        fault_c_p0 <= 1'b0;
      end
      ctl_p1 <= ctl_p0;
      idx_p1 <= idx_p0;
      ctl_p2 <= ctl_p1;
      idx_p2 <= idx_p1;
      ctl_p3 <= ctl_p2;
      idx_p3 <= idx_p2;
      valid_out <= ctl_p3[ERM_CTL_VALID];
      idx_out <= idx_p3;

      check_steps();
      if (valid_out) check_result(idx_out);
      if (phase == PHASE_DRAIN && rows_out == rows_in) silent_done <= 1;

      if (cycle > watchdog_limit) begin
        $display("ERROR: watchdog after %0d cycles", cycle);
        load_errors <= load_errors + 1;
        done <= 1'b1;
      end
    end
  end

  // Flip campaign. Every bit of every cell register from the flop list is
  // flipped in the cycle in which it holds a live row, and the row's result
  // is compared with its fault-free run.
  string flop_path[MAX_FLOPS];
  integer flop_width[MAX_FLOPS];
  integer flop_count;
  string waived_path[$];
  string waived_reason[$];
  integer flip_errors;

  task automatic load_flops(input string path);
    integer fd;
    string line, name, kind;
    integer width, fields;
    flop_count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open flop list %s", path);
      flip_errors++;
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      fields = $sscanf(line, "%s %d %s", name, width, kind);
      if (fields != 3 || kind != "flop" || width < 1) begin
        $display("ERROR: flop list line not understood: %s", line);
        flip_errors++;
        continue;
      end
      if (flop_count >= MAX_FLOPS) begin
        $display("ERROR: more than %0d registers in the flop list", MAX_FLOPS);
        flip_errors++;
        break;
      end
      flop_path[flop_count]  = name;
      flop_width[flop_count] = width;
      flop_count++;
    end
    $fclose(fd);
    $display("flop list %s, %0d registers", path, flop_count);
    if (flop_count == 0) flip_errors++;
  endtask

  task automatic load_waivers(input string path);
    integer fd;
    string line, name;
    integer split;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open waiver file %s", path);
      flip_errors++;
      return;
    end
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      split = 0;
      while (split < line.len() && line[split] != " ") split++;
      waived_path.push_back(line.substr(0, split - 1));
      waived_reason.push_back(line.substr(split + 1, line.len() - 2));
    end
    $fclose(fd);
  endtask

  // Step in which a register holds the row, from its name suffix
  function automatic integer step_of(input string path);
    string tail;
    if (path.len() < 4) return -1;
    tail = path.substr(path.len() - 3, path.len() - 1);
    if (tail == "_m1") return 1;
    if (tail == "_m2") return 2;
    if (tail == "_p0") return 3;
    if (tail == "_p1") return 4;
    if (tail == "_p2") return 5;
    if (tail == "_p3") return 6;
    if (path.len() >= 5 && path.substr(path.len() - 4, path.len() - 1) == "_out") return OUT_STEP;
    if (path.len() >= 10 && path.substr(0, 7) == "u_round." && tail.substr(1, 2) == "_q")
      return OUT_STEP;
    return -1;
  endfunction

  function automatic string step_name(input integer step);
    string names[8] = '{"m0", "m1", "m2", "p0", "p1", "p2", "p3", "out"};
    return (step >= 0 && step < 8) ? names[step] : "?";
  endfunction

  function automatic integer waiver_of(input string path);
    foreach (waived_path[k]) if (waived_path[k] == path) return k;
    return -1;
  endfunction

  // One operation through the cell, with an optional flip at a step
  task automatic run_op(input integer op, input string path, input integer bit_index,
                        input integer step, output logic [15:0] chk, output logic [63:0] r,
                        output logic [7:0] rpar, output logic [3:0] flags);
    integer seen;
    @(negedge clk);
    flip_fmt = vec_fmt[op];
    flip_modes = vec_modes[op];
    flip_a = vec_a[op];
    flip_b = vec_b[op];
    flip_c = vec_c[op];
    flip_chk_acc = '0;
    seen = results_seen;
    flip_go = 1'b1;
    @(posedge clk);
    if (step >= 0) begin
      repeat (step) @(posedge clk);
      @(negedge clk);
      if (erm_flip({"tb_cell_dp.dut.", path}, bit_index) != 0) begin
        $display("ERROR: flip of %s bit %0d failed", path, bit_index);
        flip_errors++;
      end
    end
    while (results_seen == seen) @(posedge clk);
    @(negedge clk);
    chk = flip_chk_acc;
    r = last_r;
    rpar = last_rpar;
    flags = last_flags;
  endtask

  task automatic flip_campaign(input string list_path, input string waiver_path);
    logic [15:0] chk, gold_chk;
    logic [63:0] r, gold_r[FLIP_OPS];
    logic [7:0] rpar, gold_rpar[FLIP_OPS];
    logic [3:0] flags, gold_flags[FLIP_OPS];
    integer step, width, waiver;
    integer flips, altered, caught, downstream, missed, waived, masked;
    integer bits_total;
    integer op_idx[FLIP_OPS];

    load_flops(list_path);
    load_waivers(waiver_path);
    if (flip_errors != 0) return;

    // The generator writes the campaign's operations first
    for (int k = 0; k < FLIP_OPS; k++) begin
      op_idx[k] = k;
      run_op(op_idx[k], "", 0, -1, gold_chk, gold_r[k], gold_rpar[k], gold_flags[k]);
      if (gold_chk != 16'd0 || gold_r[k] !== vec_r[op_idx[k]]
          || gold_flags[k] !== vec_flags[op_idx[k]]) begin
        $display("ERROR: fault-free run of vector %0d: chk %h r %h/%h exp %h/%h", op_idx[k],
                 gold_chk, gold_r[k], gold_flags[k], vec_r[op_idx[k]], vec_flags[op_idx[k]]);
        flip_errors++;
      end
    end

    flips = 0;
    altered = 0;
    caught = 0;
    downstream = 0;
    missed = 0;
    waived = 0;
    masked = 0;
    bits_total = 0;
    for (int f = 0; f < flop_count; f++) begin
      step  = step_of(flop_path[f]);
      width = erm_flip_width({"tb_cell_dp.dut.", flop_path[f]});
      if (step < 0 || width != flop_width[f]) begin
        $display("ERROR: register %s: step %0d, width %0d in the model, %0d in the list",
                 flop_path[f], step, width, flop_width[f]);
        flip_errors++;
        continue;
      end
      bits_total += width;
      waiver = waiver_of(flop_path[f]);
      for (int b = 0; b < width; b++) begin
        for (int k = 0; k < FLIP_OPS; k++) begin
          if (!sample_keep(f, b, k) &&
              !(b == sample_pick(f, 0, width) && k == sample_pick(f, 1, FLIP_OPS)))
            continue;
          run_op(op_idx[k], flop_path[f], b, step, chk, r, rpar, flags);
          flips++;
          if (chk != 16'd0) caught++;
          if (r === gold_r[k] && flags === gold_flags[k] && rpar === gold_rpar[k]) begin
            masked += int'(chk == 16'd0);
            continue;
          end
          altered++;
          if (chk != 16'd0) continue;
          if (rpar !== byte_par(r)) begin
            downstream++;
            continue;
          end
          if (waiver >= 0) begin
            waived++;
            continue;
          end
          missed++;
          $display("MISS %s bit %0d step %s op %0d: r %h/%h, fault-free %h/%h", flop_path[f], b,
                   step_name(step), k, r, flags, gold_r[k], gold_flags[k]);
        end
      end
    end
    foreach (waived_path[k]) begin
      if (waived_path[k] != "") $display("  waived %s: %s", waived_path[k], waived_reason[k]);
    end
    $display("  flips: %0d registers, %0d bits, %0d runs, %0d caught by a cell check", flop_count,
             bits_total, flips, caught);
    $display("  result altered %0d: caught in the cell %0d, by result parity only %0d,", altered,
             altered - downstream - waived - missed, downstream);
    $display("  waived %0d, missed %0d; neither altered nor caught %0d", waived, missed, masked);
    $display("  caught by the adder with its top bits set: %0d", flip_top_caught);
    if (missed != 0 || flips == 0) flip_errors++;

    // The small-product operations must wrap the frame sum at least once
    if (flip_top_caught == 0) begin
      $display("ERROR: no flip reached the adder's top-bit check");
      flip_errors++;
    end
  endtask

  // Forced faults. The alignment shifter, the adder, the normalizing shifter
  // and the rounder are combinational, and a register flip that reaches them
  // is also seen by a later residue check, so a flip never tells whether the
  // step's own check works. We force one bit of a wire inside the step for
  // the cycle in which the row is there, and the check of that step must
  // flag the row.
  localparam integer FORCE_POINTS = 4;
  localparam integer FORCE_ROWS = 16;

  // Rows per point, +force_rows. No rows fails the test.
  integer force_rows;

  logic [163:0] force_addend;
  logic [167:0] force_sum;
  logic [164:0] force_sig;
  logic [62:0] force_rounded;
  bit force_right;

  function automatic string force_name(input integer point);
    case (point)
      0: return "u_align.aln_addend_p0";
      1: return "u_add.add_mag_full_p1";
      2: return "u_norm.nrm_left_p2 or nrm_right_p2";
      default: return "u_round.rnd_rounded_p3";
    endcase
  endfunction

  // Step of the forced wire, numbered as in step_of, and the step and check
  // type that must flag it. The rounding check sits in P3 itself.
  function automatic integer force_step(input integer point);
    return point + 3;
  endfunction

  function automatic integer force_check_step(input integer point);
    return (point == 3) ? 6 : point + 4;
  endfunction

  function automatic integer force_check(input integer point);
    case (point)
      0: return ERM_CHK_ALNRES;
      1: return ERM_CHK_ADDRES;
      default: return ERM_CHK_RNDRES;
    endcase
  endfunction

  // The frame's top bits have a check of their own, so the sum is forced
  // below them. A binary32 result uses the low 31 bits of the rounded word.
  function automatic integer force_width(input integer point, input integer idx);
    case (point)
      0: return 164;
      1: return 165;
      2: return 165;
      default: return (vec_fmt[idx] == ERM_FMT_FP32) ? 31 : 63;
    endcase
  endfunction

  task automatic force_on(input integer point, input integer bit_index);
    case (point)
      0: begin
        force_addend = dut.u_align.aln_addend_p0 ^ (164'd1 << bit_index);
        force dut.u_align.aln_addend_p0 = force_addend;
      end
      1: begin
        force_sum = dut.u_add.add_mag_full_p1 ^ (168'd1 << bit_index);
        force dut.u_add.add_mag_full_p1 = force_sum;
      end
      2: begin
        force_right = dut.u_norm.nrm_below_p2;
        if (force_right) begin
          force_sig = dut.u_norm.nrm_right_p2 ^ (165'd1 << bit_index);
          force dut.u_norm.nrm_right_p2 = force_sig;
        end else begin
          force_sig = dut.u_norm.nrm_left_p2 ^ (165'd1 << bit_index);
          force dut.u_norm.nrm_left_p2 = force_sig;
        end
      end
      default: begin
        force_rounded = dut.u_round.rnd_rounded_p3 ^ (63'd1 << bit_index);
        force dut.u_round.rnd_rounded_p3 = force_rounded;
      end
    endcase
  endtask

  task automatic force_off(input integer point);
    case (point)
      0: release dut.u_align.aln_addend_p0;
      1: release dut.u_add.add_mag_full_p1;
      2: begin
        if (force_right) release dut.u_norm.nrm_right_p2;
        else release dut.u_norm.nrm_left_p2;
      end
      default: release dut.u_round.rnd_rounded_p3;
    endcase
  endtask

  // The forced value is taken at the falling edge and held until the next
  // one, so that the registers of the step load it on the rising edge between
  task automatic run_forced(input integer op, input integer point, input integer bit_index);
    integer seen;
    @(negedge clk);
    flip_fmt = vec_fmt[op];
    flip_modes = vec_modes[op];
    flip_a = vec_a[op];
    flip_b = vec_b[op];
    flip_c = vec_c[op];
    flip_chk_acc = '0;
    for (int step = 0; step < 7; step++) flip_chk_step[step] = '0;
    seen = results_seen;
    flip_go = 1'b1;
    @(posedge clk);
    repeat (force_step(point)) @(posedge clk);
    @(negedge clk);
    force_on(point, bit_index);
    @(posedge clk);
    @(negedge clk);
    force_off(point);
    while (results_seen == seen) @(posedge clk);
    @(negedge clk);
  endtask

  // The rounded word reaches the result only for a finite normal result
  function automatic bit force_row_fits(input integer point, input integer idx);
    logic [63:0] r;
    r = vec_r[idx];
    if (point != 3) return 1'b1;
    if (vec_fmt[idx] == ERM_FMT_FP32) return r[30:23] != 8'hFF && r[30:23] != 8'd0;
    return r[62:52] != 11'h7FF && r[62:52] != 11'd0;
  endfunction

  task automatic force_campaign(output bit force_pass);
    integer idx, bit_index, runs, flagged, tries;
    if (!$value$plusargs("force_rows=%d", force_rows)) force_rows = FORCE_ROWS;
    force_pass = (vec_count > 0) && (force_rows > 0);
    for (int point = 0; point < FORCE_POINTS; point++) begin
      runs = 0;
      flagged = 0;
      tries = 0;
      while (runs < force_rows && tries < 100 * force_rows && vec_count > 0) begin
        tries++;
        idx = $urandom_range(0, vec_count - 1);
        if (!force_row_fits(point, idx)) continue;
        bit_index = $urandom_range(0, force_width(point, idx) - 1);
        run_forced(idx, point, bit_index);
        runs++;
        if (flip_chk_step[force_check_step(point)][force_check(point)]) flagged++;
        else
          $display("UNFLAGGED %s bit %0d vector %0d %s: checks %h %h %h %h %h %h %h",
                   force_name(point), bit_index, idx, fmt_name(fmt_index(vec_fmt[idx])),
                   flip_chk_step[0], flip_chk_step[1], flip_chk_step[2], flip_chk_step[3],
                   flip_chk_step[4], flip_chk_step[5], flip_chk_step[6]);
      end
      $display("forced %s: %0d rows, %0d flagged by their step", force_name(point), runs, flagged);
      if (runs < force_rows || flagged != runs) force_pass = 1'b0;
    end
  endtask

  // Main sequence
  initial begin
    string root, build, vec_path, cmd, list_path;
    integer total_checked, total_failed;
    integer gen_count;
    bit pass;
    bit flips_on;
    bit force_pass;

    vec_count = 0;
    load_errors = 0;
    flip_errors = 0;
    flip_top_caught = 0;
    rst_n = 1'b0;

    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("build=%s", build)) build = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = SEED_DEFAULT;
    if (!$value$plusargs("silent=%d", silent_count)) silent_count = SILENT_COUNT;
    flips_on = !$test$plusargs("noflip");
    void'($urandom(seed));
    sample_setup();
    flip_errors += sample_errors;

    // Vectors come from SoftFloat through the generator, regenerated on every
    // run unless a file is given
    if (!$value$plusargs("count=%d", gen_count)) gen_count = GEN_COUNT;
    if (!$value$plusargs("vec=%s", vec_path)) begin
      vec_path = {build, "/cell_dp_vectors.txt"};
      cmd = $sformatf(
          {
            "rm -f \"%s\" && \"${PY:-python3}\" \"%s/dv/unit/cell_dp/gen_cell_dp.py\"",
            " --seed %0d --count %0d --out \"%s\""
          },
          vec_path,
          root,
          seed,
          gen_count,
          vec_path
      );
      $display("generating: %s", cmd);
      if ($system(cmd) != 0) begin
        $display("ERROR: vector generation failed");
        load_errors++;
      end
    end
    load_vectors(vec_path);

    for (int k = 0; k < 2; k++) begin
      checked[k] = 0;
      failed[k]  = 0;
    end
    for (int k = 0; k < 4; k++) flag_seen[k] = 0;
    watchdog_limit = 4 * (vec_count + silent_count) + 1000;

    ctl_m0 = '0;
    ctl_m1 = '0;
    ctl_m2 = '0;
    ctl_p0 = '0;
    ctl_p1 = '0;
    ctl_p2 = '0;
    ctl_p3 = '0;
    valid_out = 1'b0;
    fault_a_m0 = 1'b0;
    fault_b_m0 = 1'b0;
    fault_c_p0 = 1'b0;
    a_m0 = '0;
    b_m0 = '0;
    c_p0 = '0;
    pc_m0 = '0;
    pc_m1 = '0;
    pc_m2 = '0;
    apar_m0 = '0;
    bpar_m0 = '0;
    cpar_p0 = '0;
    idx_m0 = -1;
    next_vec = 0;
    silent_sent = 0;
    silent_done = 0;
    rows_in = 0;
    rows_out = 0;
    results_seen = 0;
    flip_go = 1'b0;
    chk_failed = 0;
    chk_faults = 0;
    bubbles = 0;
    cycle = 0;
    phase = (vec_count > 0) ? PHASE_VEC : PHASE_DRAIN;
    done = 1'b0;

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (silent_done != 0 || done);

    total_checked = checked[0] + checked[1];
    total_failed  = failed[0] + failed[1];
    for (int k = 0; k < 2; k++) begin
      $display("  %-6s checked %6d  failed %6d", fmt_name(k), checked[k], failed[k]);
    end
    $display("  expected flags: nv %0d, of %0d, uf %0d, nx %0d", flag_seen[ERM_FLAG_NV],
             flag_seen[ERM_FLAG_OF], flag_seen[ERM_FLAG_UF], flag_seen[ERM_FLAG_NX]);
    $display("  rows %0d compared of %0d, %0d random rows for check silence only", total_checked,
             vec_count, silent_sent);
    $display("  bubbles %0d, parity faults %0d, check mismatches %0d", bubbles, chk_faults,
             chk_failed);

    // Flip campaign on the register list from the RTL
    if (flips_on && !done) begin
      // The bound checkers assert fault-free behaviour, which the flips break
      $assertcontrol(4, 255, 5);
      phase = PHASE_FLIP;
      watchdog_limit = 32'h7fff_ffff;
      list_path = {build, "/cell_dp_flops.txt"};
      cmd = $sformatf(
          {
            "rm -f \"%s\" && cd \"%s\" && \"${PY:-python3}\" dv/fault/erm_flops.py",
            " --files rtl/erm_dpas_dp.f --top erm_cell_dp --out \"%s\" > \"%s.log\" 2>&1"
          },
          list_path,
          root,
          list_path,
          list_path
      );
      $display("listing flops: %s", cmd);
      if ($system(cmd) != 0) begin
        $display("ERROR: flop listing failed, see %s.log", list_path);
        flip_errors++;
      end else begin
        flip_campaign(list_path, {root, "/dv/unit/cell_dp/flip_waivers.txt"});
      end
      force_campaign(force_pass);
      if (!force_pass) flip_errors++;
    end else if (!flips_on) begin
      $display("flip campaign not run (+noflip), which fails the test");
      flip_errors++;
    end

    pass = (load_errors == 0) && (total_failed == 0) && (chk_failed == 0) && (flip_errors == 0)
        && (total_checked == vec_count) && (vec_count > 0) && (silent_sent == silent_count);
    $display("%0d passed, %0d failed, %0d flip campaign errors", total_checked - total_failed,
             total_failed + (vec_count - total_checked), flip_errors);
    if (pass) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
