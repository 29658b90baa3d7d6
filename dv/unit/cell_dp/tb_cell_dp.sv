// DP cell unit testbench

module tb_cell_dp;

  `include "erm_dpas_defs.vh"

  localparam integer MAX_VECS = 200000;
  localparam integer SEED_DEFAULT = 1;
  localparam integer GEN_COUNT = 20000;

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

  // Row pipeline, one register per step as the stage wrapper keeps it
  integer idx_m0, idx_m1, idx_m2, idx_p0, idx_p1, idx_p2, idx_p3, idx_out;
  logic valid_out;
  logic fault_a_m0, fault_b_m0, fault_c_p0;

  integer next_vec;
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

  task automatic drive_row(input integer idx);
    logic [7:0] flip_a, flip_b;
    ctl_m0 <= {2'b00, vec_modes[idx][1], vec_modes[idx][0], vec_fmt[idx], 1'b1};
    a_m0   <= vec_a[idx];
    b_m0   <= vec_b[idx];
    flip_a = par_fault();
    flip_b = par_fault();
    apar_m0 <= byte_par(vec_a[idx]) ^ flip_a;
    bpar_m0 <= byte_par(vec_b[idx]) ^ flip_b;
    fault_a_m0 <= |flip_a;
    fault_b_m0 <= |flip_b;
    idx_m0 <= idx;
  endtask

  task automatic drive_partial(input integer idx);
    logic [7:0] flip;
    flip = par_fault();
    c_p0 <= vec_c[idx];
    cpar_p0 <= byte_par(vec_c[idx]) ^ flip;
    fault_c_p0 <= |flip;
  endtask

  task automatic drive_bubble();
    // Bubbles carry random fields and parity faults, which must all be ignored
    ctl_m0 <= {8'($urandom), 1'b0};
    a_m0 <= {$urandom, $urandom};
    b_m0 <= {$urandom, $urandom};
    apar_m0 <= 8'($urandom);
    bpar_m0 <= 8'($urandom);
    fault_a_m0 <= 1'b0;
    fault_b_m0 <= 1'b0;
    idx_m0 <= -1;
  endtask

  // Check vectors of the steps in flight
  task automatic check_steps();
    logic [15:0] exp_m0;
    logic [15:0] exp_p0;
    exp_m0 = '0;
    exp_p0 = '0;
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
    if (idx == vec_count - 1) done = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && !done) begin
      cycle <= cycle + 1;

      // Input side, M0
      if (next_vec < vec_count && $urandom_range(0, 3) != 0) begin
        drive_row(next_vec);
        next_vec <= next_vec + 1;
      end else begin
        drive_bubble();
        bubbles <= bubbles + 1;
      end

      // Step pipeline, the partial enters at P0 = M0 + 3
      ctl_m1 <= ctl_m0;
      idx_m1 <= idx_m0;
      ctl_m2 <= ctl_m1;
      idx_m2 <= idx_m1;
      ctl_p0 <= ctl_m2;
      idx_p0 <= idx_m2;
      if (ctl_m2[ERM_CTL_VALID]) begin
        drive_partial(idx_m2);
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

      if (cycle > watchdog_limit) begin
        $display("ERROR: watchdog after %0d cycles", cycle);
        load_errors <= load_errors + 1;
        done <= 1'b1;
      end
    end
  end

  // Main sequence
  initial begin
    string root, build, vec_path, cmd;
    integer total_checked, total_failed;
    integer gen_count;
    bit pass;

    vec_count = 0;
    load_errors = 0;
    rst_n = 1'b0;

    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("build=%s", build)) build = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = SEED_DEFAULT;
    void'($urandom(seed));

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
    watchdog_limit = 4 * vec_count + 1000;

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
    apar_m0 = '0;
    bpar_m0 = '0;
    cpar_p0 = '0;
    idx_m0 = -1;
    next_vec = 0;
    chk_failed = 0;
    chk_faults = 0;
    bubbles = 0;
    cycle = 0;
    done = (vec_count == 0);

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (done);
    repeat (2) @(posedge clk);

    total_checked = checked[0] + checked[1];
    total_failed  = failed[0] + failed[1];
    for (int k = 0; k < 2; k++) begin
      $display("  %-6s checked %6d  failed %6d", fmt_name(k), checked[k], failed[k]);
    end
    $display("  expected flags: nv %0d, of %0d, uf %0d, nx %0d", flag_seen[ERM_FLAG_NV],
             flag_seen[ERM_FLAG_OF], flag_seen[ERM_FLAG_UF], flag_seen[ERM_FLAG_NX]);
    $display("  rows %0d of %0d, bubbles %0d, parity faults %0d, check mismatches %0d",
             total_checked, vec_count, bubbles, chk_faults, chk_failed);
    pass = (load_errors == 0) && (total_failed == 0) && (chk_failed == 0)
        && (total_checked == vec_count) && (vec_count > 0);
    $display("%0d passed, %0d failed", total_checked - total_failed,
             total_failed + (vec_count - total_checked));
    if (pass) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
