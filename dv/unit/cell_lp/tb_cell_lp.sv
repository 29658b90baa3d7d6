// LP cell unit testbench

module tb_cell_lp;

  `include "erm_dpas_defs.vh"

  localparam integer MAX_VECS = 300000;
  localparam integer FMTS = 17;
  localparam integer SEED_DEFAULT = 1;
  localparam integer GEN_COUNT = 100000;
  localparam integer CORNER_REPEAT = 100;
  localparam integer RAND_OPS = 1000000;
  localparam integer RAND_IDX = -2;
  localparam integer SR_COUNT = 40000;
  localparam integer INT4_COUNT = 10000;
  localparam integer MX_COUNT = 40000;
  localparam integer ANY_PLACE = -1;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Vector store
  logic [3:0] vec_fmt[MAX_VECS];
  logic [3:0] vec_modes[MAX_VECS];
  logic [31:0] vec_a[MAX_VECS];
  logic [31:0] vec_b[MAX_VECS];
  logic [31:0] vec_c[MAX_VECS];
  logic [31:0] vec_r[MAX_VECS];
  logic [3:0] vec_flags[MAX_VECS];
  logic vec_sr[MAX_VECS];
  logic [15:0] vec_seed[MAX_VECS];
  logic [2:0] vec_row[MAX_VECS];
  integer vec_stage[MAX_VECS];
  integer vec_lane[MAX_VECS];
  logic vec_mx[MAX_VECS];
  logic [7:0] vec_xa[MAX_VECS];
  logic [7:0] vec_xb[MAX_VECS];
  integer vec_count;
  integer load_errors;

  // Counters per format, and per format again for mx rows
  localparam integer IDX_E2M1 = 6;
  localparam integer IDX_E2M3 = 7;
  localparam integer IDX_E3M2 = 8;
  localparam integer IDX_MX = 9;
  localparam integer MX_KINDS = 6;

  function automatic integer fmt_index(input logic [3:0] fmt, input logic mx);
    integer index;
    case (fmt)
      ERM_FMT_E2M1: index = IDX_E2M1;
      ERM_FMT_E2M3: index = IDX_E2M3;
      ERM_FMT_E3M2: index = IDX_E3M2;
      default: index = (fmt <= ERM_FMT_INT4) ? int'(fmt) : FMTS - 1;
    endcase
    if (!mx) return index;
    if (index >= IDX_E2M1 && index <= IDX_E3M2) return IDX_MX + index - IDX_E2M1;
    if (index >= 2 && index <= 4) return IDX_MX + 3 + index - 2;
    return FMTS - 1;
  endfunction

  function automatic string index_name(input integer index);
    case (index)
      0: return "bf16";
      1: return "fp16";
      2: return "e4m3";
      3: return "e5m2";
      4: return "int8";
      5: return "int4";
      IDX_E2M1: return "e2m1";
      IDX_E2M3: return "e2m3";
      IDX_E3M2: return "e3m2";
      IDX_MX: return "mxe2m1";
      IDX_MX + 1: return "mxe2m3";
      IDX_MX + 2: return "mxe3m2";
      IDX_MX + 3: return "mxe4m3";
      IDX_MX + 4: return "mxe5m2";
      IDX_MX + 5: return "mxint8";
      default: return "other";
    endcase
  endfunction

  function automatic string fmt_name(input logic [3:0] fmt);
    return index_name(fmt_index(fmt, 1'b0));
  endfunction

  function automatic integer field_count(input string line);
    integer count;
    bit in_field;
    count = 0;
    in_field = 1'b0;
    for (int k = 0; k < line.len(); k++) begin
      if (line[k] == " " || line[k] == "\t" || line[k] == "\n" || line[k] == "\r") in_field = 1'b0;
      else if (!in_field) begin
        in_field = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  task automatic load_vectors(input string path, input bit required);
    integer fd;
    integer fields;
    integer expected;
    integer lines;
    string  line;
    logic [31:0] f_fmt, f_in, f_out, f_as, f_bs, f_a, f_b, f_c, f_r, f_flags;
    logic [31:0] f_sr, f_seed, f_row, f_stage, f_lane, f_mx, f_xa, f_xb;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      if (required) begin
        $display("ERROR: cannot open vector file %s", path);
        load_errors++;
      end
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
      // Release 1.0 lines have no stochastic rounding fields and fit any stage
      // and lane
      expected = field_count(line);
      fields = -1;
      if (expected == 10) begin
        fields = $sscanf(
            line, "%h %h %h %h %h %h %h %h %h %h", f_fmt, f_in, f_out, f_as, f_bs, f_a, f_b, f_c, f_r,
            f_flags);
        f_sr = '0;
        f_seed = $urandom;
        f_row = $urandom;
        f_stage = ANY_PLACE;
        f_lane = ANY_PLACE;
        f_mx = '0;
        f_xa = $urandom;
        f_xb = $urandom;
      end else if (expected == 18) begin
        fields = $sscanf(
            line,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            f_fmt,
            f_in,
            f_out,
            f_as,
            f_bs,
            f_sr,
            f_seed,
            f_row,
            f_stage,
            f_lane,
            f_mx,
            f_xa,
            f_xb,
            f_a,
            f_b,
            f_c,
            f_r,
            f_flags
        );
      end else if (expected == 15) begin
        fields = $sscanf(
            line,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            f_fmt,
            f_in,
            f_out,
            f_as,
            f_bs,
            f_sr,
            f_seed,
            f_row,
            f_stage,
            f_lane,
            f_a,
            f_b,
            f_c,
            f_r,
            f_flags
        );
        f_mx = '0;
        f_xa = $urandom;
        f_xb = $urandom;
      end
      if (fields != expected || (expected != 10 && expected != 15 && expected != 18)) begin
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
      vec_modes[vec_count] = {f_bs[0], f_as[0], f_out[0], f_in[0]};
      vec_a[vec_count] = f_a;
      vec_b[vec_count] = f_b;
      vec_c[vec_count] = f_c;
      vec_r[vec_count] = f_r;
      vec_flags[vec_count] = f_flags[3:0];
      vec_sr[vec_count] = f_sr[0];
      vec_seed[vec_count] = f_seed[15:0];
      vec_row[vec_count] = f_row[2:0];
      vec_stage[vec_count] = int'($signed(f_stage));
      vec_lane[vec_count] = int'($signed(f_lane));
      vec_mx[vec_count] = f_mx[0];
      vec_xa[vec_count] = f_xa[7:0];
      vec_xb[vec_count] = f_xb[7:0];
      vec_count++;
    end
    $fclose(fd);
    $display("loaded %s, %0d vectors in total", path, vec_count);
  endtask

  // Design under test
  logic [9:0] ctl_m0, ctl_m1, ctl_p0, ctl_p1, ctl_p2, ctl_p3;
  logic [7:0] ascale_m0, bscale_m0;
  logic aspar_m0, bspar_m0;
  logic [31:0] a_m0, b_m0, c_p0;
  logic [3:0] apar_m0, bpar_m0, cpar_p0;
  logic [2:0] stage_tie;
  logic [3:0] lane_tie;
  logic sr_p1;
  logic [15:0] seed_p1;
  logic [2:0] row_p1;
  wire [31:0] r_out;
  wire [ 3:0] rpar_out;
  wire [ 3:0] flags_out;
  wire [15:0] chk_m0, chk_m1, chk_p0, chk_p1, chk_p2, chk_p3;

  erm_cell_lp dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cell_ctl_m0   (ctl_m0),
      .cell_ctl_m1   (ctl_m1),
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
      .cell_ascale_m0(ascale_m0),
      .cell_aspar_m0 (aspar_m0),
      .cell_bscale_m0(bscale_m0),
      .cell_bspar_m0 (bspar_m0),
      .cell_stage    (stage_tie),
      .cell_lane     (lane_tie),
      .cell_sr_p1    (sr_p1),
      .cell_seed_p1  (seed_p1),
      .cell_row_p1   (row_p1),
      .cell_r_out    (r_out),
      .cell_rpar_out (rpar_out),
      .cell_flags_out(flags_out),
      .cell_chk_m0   (chk_m0),
      .cell_chk_m1   (chk_m1),
      .cell_chk_p0   (chk_p0),
      .cell_chk_p1   (chk_p1),
      .cell_chk_p2   (chk_p2),
      .cell_chk_p3   (chk_p3)
  );

  function automatic logic [3:0] byte_par(input logic [31:0] word);
    for (int k = 0; k < 4; k++) byte_par[k] = ^word[8*k+:8];
  endfunction

  // Random operands for the silence check, weighted towards the corners
  function automatic logic [15:0] random_elem(input logic [3:0] fmt);
    int exp_w, frac_w, width, bias, exp_top, pick;
    logic sign;
    logic [15:0] exp, frac;
    case (fmt)
      ERM_FMT_BF16: begin
        exp_w  = 8;
        frac_w = 7;
      end
      ERM_FMT_FP16: begin
        exp_w  = 5;
        frac_w = 10;
      end
      ERM_FMT_E4M3: begin
        exp_w  = 4;
        frac_w = 3;
      end
      default: begin
        exp_w  = 5;
        frac_w = 2;
      end
    endcase
    width = 1 + exp_w + frac_w;
    bias = (1 << (exp_w - 1)) - 1;
    exp_top = (1 << exp_w) - 1;
    sign = 1'($urandom);
    frac = 16'($urandom) & 16'((1 << frac_w) - 1);
    pick = $urandom_range(0, 99);
    if (pick < 5) exp = 16'(exp_top);
    else if (pick < 12) begin
      exp = 16'd0;
      if (pick < 8) frac = 16'd0;
    end else if (pick < 16) begin
      exp  = 16'($urandom_range(0, exp_top));
      frac = 16'd0;
    end else if (pick < 20) exp = 16'($urandom_range(1, 3));
    else if (pick < 24) exp = 16'(exp_top - $urandom_range(0, 1));
    else if (pick < 70) exp = 16'(bias + $urandom_range(0, 6) - 3);
    else exp = 16'($urandom_range(0, exp_top));
    return 16'((32'(sign) << (width - 1)) | (32'(exp) << frac_w) | 32'(frac));
  endfunction

  function automatic logic [31:0] random_fp32();
    int pick;
    logic [7:0] exp;
    pick = $urandom_range(0, 99);
    if (pick < 10) exp = 8'd0;
    else if (pick < 14) exp = 8'hFF;
    else if (pick < 20) exp = 8'($urandom_range(1, 3));
    else if (pick < 26) exp = 8'($urandom_range(250, 254));
    else if (pick < 70) exp = 8'($urandom_range(110, 145));
    else exp = 8'($urandom);
    return {1'($urandom), exp, (pick < 5) ? 23'd0 : 23'($urandom)};
  endfunction

  // Formats of the random rows, and the ones that may take mx
  localparam logic [3:0] RANDOM_FMTS[9] = '{
      ERM_FMT_BF16,
      ERM_FMT_FP16,
      ERM_FMT_E4M3,
      ERM_FMT_E5M2,
      ERM_FMT_INT8,
      ERM_FMT_INT4,
      ERM_FMT_E2M1,
      ERM_FMT_E2M3,
      ERM_FMT_E3M2
  };

  function automatic bit mx_fmt(input logic [3:0] fmt);
    return fmt == ERM_FMT_E4M3 || fmt == ERM_FMT_E5M2 || fmt == ERM_FMT_INT8
        || fmt == ERM_FMT_E2M1 || fmt == ERM_FMT_E2M3 || fmt == ERM_FMT_E3M2;
  endfunction

  function automatic logic [7:0] random_scale();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 60) return 8'(127 + $urandom_range(0, 16) - 8);
    if (pick < 90) return 8'($urandom_range(0, 254));
    if (pick < 95) return 8'($urandom_range(0, 1) != 0 ? 254 : 0);
    return ERM_SCALE_NAN;
  endfunction

  task automatic random_operands(output logic [3:0] fmt, output logic [3:0] modes,
                                 output logic [31:0] a, output logic [31:0] b,
                                 output logic [31:0] c, output logic mx);
    logic [15:0] elem_a[4];
    logic [15:0] elem_b[4];
    int count;
    fmt = RANDOM_FMTS[$urandom_range(0, 8)];
    modes = 4'($urandom);
    mx = mx_fmt(fmt) && $urandom_range(0, 1) != 0;
    c = random_fp32();
    if (fmt == ERM_FMT_INT8 || fmt == ERM_FMT_INT4 || fmt == ERM_FMT_E2M1 || fmt == ERM_FMT_E2M3
        || fmt == ERM_FMT_E3M2) begin
      a = $urandom;
      b = $urandom;
      if ($urandom_range(0, 3) == 0)
        c = {($urandom_range(0, 1) != 0) ? 2'b01 : 2'b10, 30'($urandom)};
      return;
    end
    count = (fmt <= ERM_FMT_FP16) ? 2 : 4;
    for (int k = 0; k < count; k++) begin
      elem_a[k] = random_elem(fmt);
      elem_b[k] = random_elem(fmt);
    end

    // Pairwise cancellation of the products
    if ($urandom_range(0, 6) == 0) begin
      for (int k = 0; k < count; k += 2) begin
        elem_a[k+1] = elem_a[k] ^ ((count == 2) ? 16'h8000 : 16'h0080);
        elem_b[k+1] = elem_b[k];
      end
      if ($urandom_range(0, 1) == 0) c = {1'($urandom), 31'd0};
    end
    a = '0;
    b = '0;
    for (int k = 0; k < count; k++) begin
      if (count == 2) begin
        a[16*k+:16] = elem_a[k];
        b[16*k+:16] = elem_b[k];
      end else begin
        a[8*k+:8] = elem_a[k][7:0];
        b[8*k+:8] = elem_b[k][7:0];
      end
    end
  endtask

  // Scales of a row at M0, with a parity fault now and then on an mx row.
  // Rows without mx get random scales and parity, which must be ignored.
  task automatic drive_scales(input logic mx, input logic [7:0] xa, input logic [7:0] xb,
                              input bit faults, output logic fault_a, output logic fault_b);
    fault_a = 1'b0;
    fault_b = 1'b0;
    if (mx) begin
      fault_a = faults && $urandom_range(0, 39) == 0;
      fault_b = faults && $urandom_range(0, 39) == 0;
      ascale_m0 <= xa;
      bscale_m0 <= xb;
      aspar_m0 <= (^xa) ^ fault_a;
      bspar_m0 <= (^xb) ^ fault_b;
    end else begin
      ascale_m0 <= 8'($urandom);
      bscale_m0 <= 8'($urandom);
      aspar_m0 <= 1'($urandom);
      bspar_m0 <= 1'($urandom);
    end
  endtask

  // Row pipeline, one register per step as the stage wrapper keeps it
  integer idx_m0, idx_m1, idx_p0, idx_p1, idx_p2, idx_p3, idx_out;
  logic valid_out;
  logic fault_a_m0, fault_b_m0, fault_c_p0;

  integer next_vec;
  integer total_ops;
  integer ops_out;
  integer rand_ops;
  integer rand_checked;
  integer rand_failed;
  logic [31:0] rand_c_m0, rand_c_m1;
  integer checked[FMTS];
  integer checked_sr;
  integer failed[FMTS];
  integer chk_failed;
  integer chk_faults;
  integer bubbles;
  integer moves;
  integer cycle;
  integer watchdog_limit;
  integer seed;
  bit done;

  task automatic drive_row(input integer idx);
    logic [3:0] par_flip_a, par_flip_b;
    logic scale_fault_a, scale_fault_b;
    ctl_m0 <= {
      vec_mx[idx],
      vec_modes[idx][3],
      vec_modes[idx][2],
      vec_modes[idx][1],
      vec_modes[idx][0],
      vec_fmt[idx],
      1'b1
    };
    a_m0 <= vec_a[idx];
    b_m0 <= vec_b[idx];
    par_flip_a = ($urandom_range(0, 19) == 0) ? 4'(1 << $urandom_range(0, 3)) : 4'd0;
    par_flip_b = ($urandom_range(0, 19) == 0) ? 4'(1 << $urandom_range(0, 3)) : 4'd0;
    apar_m0 <= byte_par(vec_a[idx]) ^ par_flip_a;
    bpar_m0 <= byte_par(vec_b[idx]) ^ par_flip_b;
    drive_scales(vec_mx[idx], vec_xa[idx], vec_xb[idx], 1'b1, scale_fault_a, scale_fault_b);
    fault_a_m0 <= |par_flip_a | scale_fault_a;
    fault_b_m0 <= |par_flip_b | scale_fault_b;
    idx_m0 <= idx;
  endtask

  task automatic drive_random();
    logic [3:0] fmt, modes;
    logic [31:0] a, b, c;
    logic mx, scale_fault_a, scale_fault_b;
    random_operands(fmt, modes, a, b, c, mx);
    ctl_m0 <= {mx, modes, fmt, 1'b1};
    a_m0 <= a;
    b_m0 <= b;
    apar_m0 <= byte_par(a);
    bpar_m0 <= byte_par(b);
    drive_scales(mx, random_scale(), random_scale(), 1'b0, scale_fault_a, scale_fault_b);
    fault_a_m0 <= 1'b0;
    fault_b_m0 <= 1'b0;
    rand_c_m0 <= c;
    idx_m0 <= RAND_IDX;
  endtask

  task automatic drive_partial(input integer idx);
    logic [ 3:0] par_flip;
    logic [31:0] c;
    c = (idx == RAND_IDX) ? rand_c_m1 : vec_c[idx];
    par_flip = ($urandom_range(0, 19) == 0) ? 4'(1 << $urandom_range(0, 3)) : 4'd0;
    c_p0 <= c;
    cpar_p0 <= byte_par(c) ^ par_flip;
    fault_c_p0 <= |par_flip;
  endtask

  // Sideband fields of step P1: the row's own, random ones for a random row
  // and noise behind a bubble
  task automatic drive_side(input integer idx, input logic valid);
    if (valid && idx >= 0) begin
      sr_p1   <= vec_sr[idx];
      seed_p1 <= vec_seed[idx];
      row_p1  <= vec_row[idx];
    end else begin
      sr_p1   <= 1'($urandom);
      seed_p1 <= 16'($urandom);
      row_p1  <= 3'($urandom);
    end
  endtask

  // A row that names its stage and lane waits until the pipeline is empty
  // before the two constants change
  function automatic bit placed(input integer idx);
    if (idx >= vec_count || vec_stage[idx] == ANY_PLACE) return 1'b1;
    return stage_tie == 3'(vec_stage[idx]) && lane_tie == 4'(vec_lane[idx]);
  endfunction

  function automatic bit pipe_empty();
    return !(ctl_m0[ERM_CTL_VALID] || ctl_m1[ERM_CTL_VALID] || ctl_p0[ERM_CTL_VALID] ||
             ctl_p1[ERM_CTL_VALID] || ctl_p2[ERM_CTL_VALID] || ctl_p3[ERM_CTL_VALID]);
  endfunction

  task automatic drive_bubble();
    // Bubbles carry random fields and parity faults, which must all be ignored
    ctl_m0 <= {9'($urandom), 1'b0};
    a_m0 <= $urandom;
    b_m0 <= $urandom;
    apar_m0 <= 4'($urandom);
    bpar_m0 <= 4'($urandom);
    ascale_m0 <= 8'($urandom);
    bscale_m0 <= 8'($urandom);
    aspar_m0 <= 1'($urandom);
    bspar_m0 <= 1'($urandom);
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
    if (chk_m0 !== exp_m0 || chk_p0 !== exp_p0 || chk_m1 !== 16'd0 || chk_p1 !== 16'd0
        || chk_p2 !== 16'd0 || chk_p3 !== 16'd0) begin
      chk_failed++;
      if (chk_failed <= 10)
        $display(
            "CHK MISMATCH cycle %0d: m0 %h (exp %h) p0 %h (exp %h) m1 %h p1 %h p2 %h p3 %h",
            cycle,
            chk_m0,
            exp_m0,
            chk_p0,
            exp_p0,
            chk_m1,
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
    fi = fmt_index(vec_fmt[idx], vec_mx[idx]);
    checked[fi]++;
    if (vec_sr[idx] && !int_row(idx)) checked_sr++;
    if (r_out !== vec_r[idx] || flags_out !== vec_flags[idx] || rpar_out !== byte_par(r_out)) begin
      failed[fi]++;
      total_failed = 0;
      for (int k = 0; k < FMTS; k++) total_failed += failed[k];
      if (total_failed <= 20)
        $display("MISMATCH vec %0d %s mx%0d xa %h xb %h in%0d out%0d as%0d bs%0d sr%0d seed %h row %0d %s",
                 idx, fmt_name(vec_fmt[idx]), vec_mx[idx], vec_xa[idx], vec_xb[idx],
                 vec_modes[idx][0], vec_modes[idx][1], vec_modes[idx][2],
                 vec_modes[idx][3], vec_sr[idx], vec_seed[idx], vec_row[idx], $sformatf(
                 "stage %0d lane %0d a %h b %h c %h: got %h/%h par %h, exp %h/%h", stage_tie,
                 lane_tie, vec_a[idx], vec_b[idx], vec_c[idx], r_out, flags_out, rpar_out,
                 vec_r[idx], vec_flags[idx]));
    end
  endtask

  // Random rows have no expected value, only the result parity is checked
  task automatic check_random();
    rand_checked++;
    if (rpar_out !== byte_par(r_out)) begin
      rand_failed++;
      if (rand_failed <= 10)
        $display("RPAR MISMATCH cycle %0d: r %h par %h", cycle, r_out, rpar_out);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && !done) begin
      cycle <= cycle + 1;

      // Input side, M0
      if (next_vec < total_ops && !placed(next_vec)) begin
        if (pipe_empty()) begin
          stage_tie <= 3'(vec_stage[next_vec]);
          lane_tie  <= 4'(vec_lane[next_vec]);
          moves <= moves + 1;
        end
        drive_bubble();
        bubbles <= bubbles + 1;
      end else if (next_vec < total_ops && $urandom_range(0, 3) != 0) begin
        if (next_vec < vec_count) drive_row(next_vec);
        else drive_random();
        next_vec <= next_vec + 1;
      end else begin
        drive_bubble();
        bubbles <= bubbles + 1;
      end

      // Step pipeline
      ctl_m1 <= ctl_m0;
      idx_m1 <= idx_m0;
      rand_c_m1 <= rand_c_m0;
      ctl_p0 <= ctl_m1;
      idx_p0 <= idx_m1;
      if (ctl_m1[ERM_CTL_VALID]) begin
        drive_partial(idx_m1);
      end else begin
        c_p0 <= $urandom;
        cpar_p0 <= 4'($urandom);
        fault_c_p0 <= 1'b0;
      end
      ctl_p1 <= ctl_p0;
      idx_p1 <= idx_p0;
      drive_side(idx_p0, ctl_p0[ERM_CTL_VALID]);
      ctl_p2 <= ctl_p1;
      idx_p2 <= idx_p1;
      ctl_p3 <= ctl_p2;
      idx_p3 <= idx_p2;
      valid_out <= ctl_p3[ERM_CTL_VALID];
      idx_out <= idx_p3;

      check_steps();
      if (valid_out) begin
        if (idx_out == RAND_IDX) check_random();
        else check_result(idx_out);
        ops_out <= ops_out + 1;
        if (ops_out + 1 == total_ops) done <= 1'b1;
      end

      if (cycle > watchdog_limit) begin
        $display("ERROR: watchdog after %0d cycles", cycle);
        load_errors <= load_errors + 1;
        done <= 1'b1;
      end
    end
  end

  // Fault campaign. Every bit of every cell register listed from the RTL is
  // flipped once in each cycle of an isolated live row, and the row is
  // compared with its fault-free run.
  import "DPI-C" function int erm_flip(
    input string path,
    input int bit_index
  );
  import "DPI-C" function int erm_flip_width(input string path);

  `include "erm_sample.svh"

  localparam string DUT_SCOPE = "tb_cell_lp.dut.";
  localparam integer FLIP_CYCLES = 7;
  localparam integer MAX_REGS = 256;
  localparam integer MAX_OPS = 80;
  localparam integer MISS_PRINT = 300;

  string flop_path[MAX_REGS];
  integer flop_width[MAX_REGS];
  integer flop_count;
  integer flop_bits;
  integer camp_errors;

  function automatic string cycle_name(input integer flip_cycle);
    case (flip_cycle)
      0: return "M0";
      1: return "M1";
      2: return "P0";
      3: return "P1";
      4: return "P2";
      5: return "P3";
      default: return "OUT";
    endcase
  endfunction

  task automatic load_flops(input string path);
    integer fd;
    integer width;
    string line, name, kind;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open flop list %s", path);
      camp_errors++;
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%s %d %s", name, width, kind) != 3 || kind != "flop") begin
        $display("ERROR: unparsed flop list line: %s", line);
        camp_errors++;
        continue;
      end
      if (flop_count >= MAX_REGS) begin
        $display("ERROR: more than %0d registers", MAX_REGS);
        camp_errors++;
        break;
      end
      if (erm_flip_width({DUT_SCOPE, name}) != width) begin
        $display("ERROR: %s is %0d bits in the model, %0d in the list", name, erm_flip_width(
                 {DUT_SCOPE, name}), width);
        camp_errors++;
      end
      flop_path[flop_count]  = name;
      flop_width[flop_count] = width;
      flop_count++;
      flop_bits += width;
    end
    $fclose(fd);
    $display("flop list %s: %0d registers, %0d bits", path, flop_count, flop_bits);
  endtask

  task automatic place_row(input integer idx);
    if (vec_stage[idx] != ANY_PLACE) begin
      stage_tie <= 3'(vec_stage[idx]);
      lane_tie  <= 4'(vec_lane[idx]);
    end
  endtask

  // One row alone in the cell, with an optional flip in one cycle of its life.
  // Checks are sampled at each rising edge, before the registers move on.
  task automatic run_row(input integer idx, input string path, input integer bit_index,
                         input integer flip_cycle, output logic [15:0] chk_step[6],
                         output logic [31:0] result, output logic [3:0] flags,
                         output logic par_bad);
    @(posedge clk);
    place_row(idx);
    ctl_m0 <= {
      vec_mx[idx],
      vec_modes[idx][3],
      vec_modes[idx][2],
      vec_modes[idx][1],
      vec_modes[idx][0],
      vec_fmt[idx],
      1'b1
    };
    a_m0 <= vec_a[idx];
    b_m0 <= vec_b[idx];
    apar_m0 <= byte_par(vec_a[idx]);
    bpar_m0 <= byte_par(vec_b[idx]);
    ascale_m0 <= vec_xa[idx];
    bscale_m0 <= vec_xb[idx];
    aspar_m0 <= ^vec_xa[idx];
    bspar_m0 <= ^vec_xb[idx];
    for (int step = 0; step < 6; step++) chk_step[step] = '0;
    result = '0;
    flags = '0;
    par_bad = 1'b0;
    for (int flip_at = 0; flip_at < FLIP_CYCLES; flip_at++) begin
      @(negedge clk);
      if (flip_at == flip_cycle && erm_flip({DUT_SCOPE, path}, bit_index) != 0) begin
        $display("ERROR: flip of %s bit %0d failed", path, bit_index);
        camp_errors++;
      end
      @(posedge clk);
      chk_step[0] |= chk_m0;
      chk_step[1] |= chk_m1;
      chk_step[2] |= chk_p0;
      chk_step[3] |= chk_p1;
      chk_step[4] |= chk_p2;
      chk_step[5] |= chk_p3;
      if (flip_at == FLIP_CYCLES - 1) begin
        result  = r_out;
        flags   = flags_out;
        par_bad = rpar_out !== byte_par(r_out);
      end
      ctl_m0 <= '0;
      ctl_m1 <= ctl_m0;
      ctl_p0 <= ctl_m1;
      ctl_p1 <= ctl_p0;
      ctl_p2 <= ctl_p1;
      ctl_p3 <= ctl_p2;
      c_p0 <= (flip_at == 1) ? vec_c[idx] : 32'd0;
      cpar_p0 <= (flip_at == 1) ? byte_par(vec_c[idx]) : 4'd0;
      sr_p1 <= (flip_at == 2) ? vec_sr[idx] : 1'b0;
      seed_p1 <= (flip_at == 2) ? vec_seed[idx] : 16'd0;
      row_p1 <= (flip_at == 2) ? vec_row[idx] : 3'd0;
    end
  endtask

  // Rows for the campaign: per format the first model rows with a finite
  // non-zero result, one row each with a special, a denormal and a zero float
  // result, and per floating format the first stochastic rows
  localparam integer ROWS_PER_FMT = 3;
  localparam integer SR_ROWS_PER_FMT = 2;

  function automatic bit int_row(input integer idx);
    return (vec_fmt[idx] == ERM_FMT_INT8 && !vec_mx[idx]) || vec_fmt[idx] == ERM_FMT_INT4;
  endfunction

  task automatic pick_rows(input integer first, output integer rows[MAX_OPS],
                           output integer row_count);
    integer per_fmt[FMTS];
    integer sr_per_fmt[FMTS];
    bit have_special, have_denorm, have_zero;
    logic [31:0] r;
    integer fi;
    row_count = 0;
    have_special = 1'b0;
    have_denorm = 1'b0;
    have_zero = 1'b0;
    for (int k = 0; k < FMTS; k++) begin
      per_fmt[k] = 0;
      sr_per_fmt[k] = 0;
    end
    for (int idx = first; idx < vec_count && row_count < MAX_OPS; idx++) begin
      r  = vec_r[idx];
      fi = fmt_index(vec_fmt[idx], vec_mx[idx]);
      if (vec_sr[idx] && !int_row(idx)) begin
        if (sr_per_fmt[fi] < SR_ROWS_PER_FMT) begin
          sr_per_fmt[fi]++;
          rows[row_count++] = idx;
        end
      end else if (int_row(idx) || (r[30:23] != 8'hFF && r[30:23] != 8'd0)) begin
        if (per_fmt[fi] < ROWS_PER_FMT) begin
          per_fmt[fi]++;
          rows[row_count++] = idx;
        end
      end else if (r[30:23] == 8'hFF) begin
        if (!have_special) rows[row_count++] = idx;
        have_special = 1'b1;
      end else if (r[30:0] != 31'd0) begin
        if (!have_denorm) rows[row_count++] = idx;
        have_denorm = 1'b1;
      end else begin
        if (!have_zero) rows[row_count++] = idx;
        have_zero = 1'b1;
      end
    end
  endtask

  // The registers of stochastic rounding, of the dot unit and of the scale
  // sum must be caught by their own checks, and they are flipped in full on
  // the rows that use them. Every other register may be caught by any check.
  localparam integer C_OTHER = 0;
  localparam integer C_SR = 1;
  localparam integer C_DOT = 2;
  localparam integer C_SCALE = 3;
  localparam integer CLASSES = 4;

  function automatic integer flop_class(input string path);
    if (path.len() > 5 && path.substr(0, 4) == "u_sr.") return C_SR;
    if (path.len() > 11 && path.substr(0, 10) == "cell_scale_") return C_SCALE;
    if (path.len() > 6 && path.substr(0, 5) == "u_mul." &&
        !(path.len() > 13 && path.substr(0, 12) == "u_mul.g_slice"))
      return C_DOT;
    return C_OTHER;
  endfunction

  function automatic bit full_sweep(input integer flop_cls, input integer idx);
    if (flop_cls == C_SR) return vec_sr[idx] && !int_row(idx);
    if (flop_cls == C_DOT) return vec_fmt[idx] == ERM_FMT_INT4 || vec_fmt[idx] == ERM_FMT_E2M1;
    if (flop_cls == C_SCALE) return vec_mx[idx];
    return 1'b0;
  endfunction

  function automatic string class_name(input integer flop_cls);
    case (flop_cls)
      C_SR: return "stochastic rounding";
      C_DOT: return "dot unit";
      C_SCALE: return "scale sum";
      default: return "other";
    endcase
  endfunction

  // Type 7 in P2 or type 9 in P3 for stochastic rounding, type 6 in any step
  // for the dot unit
  function automatic bit class_caught(input integer flop_cls, input logic [15:0] chk_step[6]);
    case (flop_cls)
      C_SR: return chk_step[4][ERM_CHK_ALNRES] || chk_step[5][ERM_CHK_RNDRES];
      C_SCALE: return chk_step[1][ERM_CHK_ALNRES] || chk_step[2][ERM_CHK_ALNRES];
      C_DOT: begin
        for (int step = 0; step < 6; step++) if (chk_step[step][ERM_CHK_MULRES]) return 1'b1;
        return 1'b0;
      end
      default: return 1'b0;
    endcase
  endfunction

  task automatic fault_campaign(input integer first, output bit camp_pass);
    integer rows[MAX_OPS];
    integer row_count;
    integer flips, altered, detected, missed, benign_detected;
    integer reg_missed[MAX_REGS];
    integer reg_class[MAX_REGS];
    integer class_regs[CLASSES];
    integer class_flips[CLASSES];
    integer class_altered[CLASSES];
    integer class_other[CLASSES];
    logic [15:0] chk_step[6];
    logic [15:0] chk_seen;
    logic [31:0] gold_r, result;
    logic [3:0] gold_flags, flags;
    logic par_bad;
    bit alters, caught, own;

    pick_rows(first, rows, row_count);
    flips = 0;
    altered = 0;
    detected = 0;
    missed = 0;
    benign_detected = 0;
    for (int k = 0; k < CLASSES; k++) begin
      class_regs[k] = 0;
      class_flips[k] = 0;
      class_altered[k] = 0;
      class_other[k] = 0;
    end
    for (int k = 0; k < flop_count; k++) begin
      reg_missed[k] = 0;
      reg_class[k]  = flop_class(flop_path[k]);
      class_regs[reg_class[k]]++;
    end

    for (int row = 0; row < row_count; row++) begin
      run_row(rows[row], "", 0, -1, chk_step, gold_r, gold_flags, par_bad);
      chk_seen = chk_step[0] | chk_step[1] | chk_step[2] | chk_step[3] | chk_step[4] | chk_step[5];
      if (chk_seen != 0 || par_bad || gold_r !== vec_r[rows[row]]
          || gold_flags !== vec_flags[rows[row]]) begin
        $display("ERROR: fault-free campaign row %0d: chk %h par_bad %0d r %h/%h exp %h/%h",
                 rows[row], chk_seen, par_bad, gold_r, gold_flags, vec_r[rows[row]],
                 vec_flags[rows[row]]);
        camp_errors++;
      end
      for (int reg_idx = 0; reg_idx < flop_count; reg_idx++) begin
        for (int bit_index = 0; bit_index < flop_width[reg_idx]; bit_index++) begin
          for (int flip_cycle = 0; flip_cycle < FLIP_CYCLES; flip_cycle++) begin
            if (!full_sweep(reg_class[reg_idx], rows[row]) &&
                !sample_keep(row * MAX_REGS + reg_idx, bit_index, flip_cycle) &&
                !(bit_index == sample_pick(row, reg_idx, flop_width[reg_idx]) &&
                  flip_cycle == sample_pick(row, reg_idx + MAX_REGS, FLIP_CYCLES)))
              continue;
            run_row(rows[row], flop_path[reg_idx], bit_index, flip_cycle, chk_step, result, flags,
                    par_bad);
            chk_seen = chk_step[0] | chk_step[1] | chk_step[2] | chk_step[3] | chk_step[4] |
                chk_step[5];
            flips++;
            class_flips[reg_class[reg_idx]]++;
            alters = (result !== gold_r) || (flags !== gold_flags);
            caught = (chk_seen != 0) || par_bad;
            own = reg_class[reg_idx] == C_OTHER ? caught : class_caught(reg_class[reg_idx], chk_step);
            if (alters) begin
              altered++;
              class_altered[reg_class[reg_idx]]++;
            end
            if (alters && own) detected++;
            if (!alters && caught) benign_detected++;
            if (alters && !own) begin
              missed++;
              reg_missed[reg_idx]++;
              if (caught) class_other[reg_class[reg_idx]]++;
              if (missed <= MISS_PRINT)
                $display(
                    "%s %s bit %0d step %s row %0d %s sr%0d: r %h/%h, fault-free %h/%h, checks %h %h %h %h %h %h",
                    caught ? "OTHER CHECK" : "MISS",
                    flop_path[reg_idx],
                    bit_index,
                    cycle_name(
                        flip_cycle
                    ),
                    rows[row],
                    fmt_name(
                        vec_fmt[rows[row]]
                    ),
                    vec_sr[rows[row]],
                    result,
                    flags,
                    gold_r,
                    gold_flags,
                    chk_step[0],
                    chk_step[1],
                    chk_step[2],
                    chk_step[3],
                    chk_step[4],
                    chk_step[5]
                );
            end
          end
        end
      end
    end

    $display("fault campaign: %0d rows, %0d registers, %0d bits, %0d flips", row_count, flop_count,
             flop_bits, flips);
    $display("  result-altering %0d, detected %0d, missed %0d, detected without effect %0d",
             altered, detected, missed, benign_detected);
    for (int k = 0; k < CLASSES; k++)
      $display("  %-20s %3d registers, %6d flips, %5d result-altering, %0d caught by another check",
               class_name(k), class_regs[k], class_flips[k], class_altered[k], class_other[k]);
    for (int k = 0; k < flop_count; k++)
      if (reg_missed[k] != 0) $display("  missed in %s: %0d", flop_path[k], reg_missed[k]);
    if (altered > 0)
      $display("  detected %0.3f%% of result-altering flips", 100.0 * detected / altered);

    // A class whose flips never changed a row has not been tested
    for (int k = 0; k < CLASSES; k++) begin
      if (class_regs[k] == 0 || class_altered[k] == 0) begin
        $display("ERROR: no result-altering flip among the %s registers", class_name(k));
        camp_errors++;
      end
    end
    camp_pass = (camp_errors == 0) && (row_count > 0) && (flop_count > 0) && (missed == 0)
        && (flips > 0) && (sample_errors == 0);
  endtask

  // Forced faults. The product resolve, the alignment shifter, the adder and
  // the rounder are combinational, and a register flip that reaches them is
  // also seen by a later residue check, so a flip never tells whether the
  // step's own check works. We force one bit of a wire inside the step for
  // the cycle in which the row is there, and the check of that step must
  // flag the row.
  localparam integer FORCE_POINTS = 4;
  localparam integer FORCE_ROWS = 16;

  // Rows per point, +force_rows. No rows fails the test.
  integer force_rows;

  logic [23:0] force_prod;
  logic [259:0] force_term;
  logic [50:0] force_mag;
  logic [30:0] force_packed;

  function automatic string force_name(input integer point);
    case (point)
      0: return "u_align.aln_prod0_p0";
      1: return "u_align.aln_term_p1";
      2: return "u_add.add_mag_p2";
      default: return "u_round.rnd_packed_p3";
    endcase
  endfunction

  // Cycle of the row's life in which the point is forced, as in run_row
  function automatic integer force_cycle(input integer point);
    case (point)
      0: return 2;
      1: return 3;
      2: return 4;
      default: return 5;
    endcase
  endfunction

  // Step and check type that must flag the forced row. The rounding check
  // sits in P3 itself, the others check the register the point loads.
  function automatic integer force_check_step(input integer point);
    return (point == 3) ? 5 : force_cycle(point) + 1;
  endfunction

  function automatic integer force_check(input integer point);
    return (point == 3) ? ERM_CHK_RNDRES : (point == 2) ? ERM_CHK_ADDRES : ERM_CHK_ALNRES;
  endfunction

  function automatic integer force_width(input integer point);
    case (point)
      0: return 24;
      1: return 260;
      2: return 51;
      default: return 31;
    endcase
  endfunction

  // Product slot 0 is in use in every format. It holds the slice 0 product,
  // the dot sum or the magnitude of an exact product sum.
  task automatic force_on(input integer point, input integer bit_index);
    case (point)
      0: begin
        force_prod = dut.u_align.aln_prod0_p0 ^ (24'd1 << bit_index);
        force dut.u_align.aln_prod0_p0 = force_prod;
      end
      1: begin
        force_term = dut.u_align.aln_term_p1 ^ (260'd1 << bit_index);
        force dut.u_align.aln_term_p1 = force_term;
      end
      2: begin
        force_mag = dut.u_add.add_mag_p2 ^ (51'd1 << bit_index);
        force dut.u_add.add_mag_p2 = force_mag;
      end
      default: begin
        force_packed = dut.u_round.rnd_packed_p3 ^ (31'd1 << bit_index);
        force dut.u_round.rnd_packed_p3 = force_packed;
      end
    endcase
  endtask

  task automatic force_off(input integer point);
    case (point)
      0: release dut.u_align.aln_prod0_p0;
      1: release dut.u_align.aln_term_p1;
      2: release dut.u_add.add_mag_p2;
      default: release dut.u_round.rnd_packed_p3;
    endcase
  endtask

  // The forced value is taken at the falling edge and held until the next
  // one, so that the registers of the step load it on the rising edge between
  task automatic run_forced(input integer idx, input integer point, input integer bit_index,
                            output logic [15:0] chk_step[6]);
    integer at;
    @(posedge clk);
    place_row(idx);
    ctl_m0 <= {
      vec_mx[idx],
      vec_modes[idx][3],
      vec_modes[idx][2],
      vec_modes[idx][1],
      vec_modes[idx][0],
      vec_fmt[idx],
      1'b1
    };
    a_m0 <= vec_a[idx];
    b_m0 <= vec_b[idx];
    apar_m0 <= byte_par(vec_a[idx]);
    bpar_m0 <= byte_par(vec_b[idx]);
    ascale_m0 <= vec_xa[idx];
    bscale_m0 <= vec_xb[idx];
    aspar_m0 <= ^vec_xa[idx];
    bspar_m0 <= ^vec_xb[idx];
    for (int step = 0; step < 6; step++) chk_step[step] = '0;
    at = force_cycle(point);
    for (int flip_at = 0; flip_at < FLIP_CYCLES; flip_at++) begin
      @(negedge clk);
      if (flip_at == at + 1) force_off(point);
      if (flip_at == at) force_on(point, bit_index);
      @(posedge clk);
      chk_step[0] |= chk_m0;
      chk_step[1] |= chk_m1;
      chk_step[2] |= chk_p0;
      chk_step[3] |= chk_p1;
      chk_step[4] |= chk_p2;
      chk_step[5] |= chk_p3;
      ctl_m0 <= '0;
      ctl_m1 <= ctl_m0;
      ctl_p0 <= ctl_m1;
      ctl_p1 <= ctl_p0;
      ctl_p2 <= ctl_p1;
      ctl_p3 <= ctl_p2;
      c_p0 <= (flip_at == 1) ? vec_c[idx] : 32'd0;
      cpar_p0 <= (flip_at == 1) ? byte_par(vec_c[idx]) : 4'd0;
      sr_p1 <= (flip_at == 2) ? vec_sr[idx] : 1'b0;
      seed_p1 <= (flip_at == 2) ? vec_seed[idx] : 16'd0;
      row_p1 <= (flip_at == 2) ? vec_row[idx] : 3'd0;
    end
    if (at + 1 >= FLIP_CYCLES) force_off(point);
  endtask

  // The rounder's packed word reaches the result only for a finite normal
  // float result
  function automatic bit force_row_fits(input integer point, input integer idx);
    logic [31:0] r;
    r = vec_r[idx];
    if (point != 3) return 1'b1;
    return !int_row(idx) && r[30:23] != 8'hFF && r[30:23] != 8'd0;
  endfunction

  task automatic force_campaign(input integer first, output bit force_pass);
    logic [15:0] chk_step[6];
    integer idx, bit_index, check_step, runs, flagged, tries;
    if (!$value$plusargs("force_rows=%d", force_rows)) force_rows = FORCE_ROWS;
    force_pass = (vec_count > first) && (force_rows > 0);
    for (int point = 0; point < FORCE_POINTS; point++) begin
      runs = 0;
      flagged = 0;
      tries = 0;
      check_step = force_check_step(point);
      while (runs < force_rows && tries < 100 * force_rows && vec_count > first) begin
        tries++;
        idx = $urandom_range(first, vec_count - 1);
        if (!force_row_fits(point, idx)) continue;
        bit_index = $urandom_range(0, force_width(point) - 1);
        run_forced(idx, point, bit_index, chk_step);
        runs++;
        if (chk_step[check_step][force_check(point)]) flagged++;
        else
          $display("UNFLAGGED %s bit %0d row %0d %s: checks %h %h %h %h %h %h", force_name(point),
                   bit_index, idx, fmt_name(vec_fmt[idx]), chk_step[0], chk_step[1], chk_step[2],
                   chk_step[3], chk_step[4], chk_step[5]);
      end
      $display("forced %s: %0d rows, %0d flagged by their step", force_name(point), runs, flagged);
      if (runs < force_rows || flagged != runs) force_pass = 1'b0;
    end
  endtask

  // Main sequence
  initial begin
    string root, build, vec_path, directed_path, corner_path, sr_path, mx_path, flop_list, cmd;
    integer model_first;
    integer sr_count, int4_count, mx_count;
    bit camp_pass;
    bit force_pass;
    integer total_checked, total_failed;
    integer gen_count;
    bit pass;

    vec_count = 0;
    load_errors = 0;
    rst_n = 1'b0;
    ascale_m0 = 8'd127;
    bscale_m0 = 8'd127;
    aspar_m0 = 1'b1;
    bspar_m0 = 1'b1;

    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("build=%s", build)) build = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = SEED_DEFAULT;
    void'($urandom(seed));
    sample_setup();
    if (!$value$plusargs("directed=%s", directed_path))
      directed_path = {root, "/dv/tests/cases/cell_directed.txt"};
    load_vectors(directed_path, 1'b1);

    // Random vectors come from the reference model, regenerated on every run
    // so that they follow the model
    if (!$value$plusargs("count=%d", gen_count)) gen_count = GEN_COUNT;
    if (!$value$plusargs("vec=%s", vec_path)) begin
      vec_path = {build, "/cell_vectors.txt"};

      cmd = $sformatf(
          {
            "rm -f \"%s\" && \"${PY:-python3}\" \"%s/dv/model/erm_gen.py\" cell",
            " --seed %0d --count %0d --fmt mixed --out \"%s\""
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
    model_first = vec_count;
    load_vectors(vec_path, 1'b1);

    // Directed corners, with results from the reference model
    corner_path = {build, "/cell_corners.txt"};
    cmd = $sformatf(
        {
          "rm -f \"%s\" && \"${PY:-python3}\" \"%s/dv/unit/cell_lp/cell_corners.py\"",
          " --seed %0d --repeat %0d --out \"%s\""
        },
        corner_path,
        root,
        seed,
        CORNER_REPEAT,
        corner_path
    );
    $display("generating: %s", cmd);
    if ($system(cmd) != 0) begin
      $display("ERROR: corner generation failed");
      load_errors++;
    end
    load_vectors(corner_path, 1'b1);

    // Stochastic rounding and INT4 rows from the model
    if (!$value$plusargs("sr_count=%d", sr_count)) sr_count = SR_COUNT;
    if (!$value$plusargs("int4_count=%d", int4_count)) int4_count = INT4_COUNT;
    sr_path = {build, "/cell_sr_int4.txt"};
    cmd = $sformatf(
        {
          "rm -f \"%s\" && \"${PY:-python3}\" \"%s/dv/unit/cell_lp/gen_cell_lp.py\"",
          " --seed %0d --sr-count %0d --int4-count %0d --out \"%s\""
        },
        sr_path,
        root,
        seed,
        sr_count,
        int4_count,
        sr_path
    );
    $display("generating: %s", cmd);
    if ($system(cmd) != 0) begin
      $display("ERROR: stochastic rounding and INT4 generation failed");
      load_errors++;
    end
    load_vectors(sr_path, 1'b1);

    // New element formats and block-scaled rows from the model
    if (!$value$plusargs("mx_count=%d", mx_count)) mx_count = MX_COUNT;
    mx_path = {build, "/cell_mx.txt"};
    cmd = $sformatf(
        {
          "rm -f \"%s\" && \"${PY:-python3}\" \"%s/dv/unit/cell_lp/gen_cell_mx.py\"",
          " --seed %0d --count %0d --out \"%s\""
        },
        mx_path,
        root,
        seed,
        mx_count,
        mx_path
    );
    $display("generating: %s", cmd);
    if ($system(cmd) != 0) begin
      $display("ERROR: block-scaled row generation failed");
      load_errors++;
    end
    load_vectors(mx_path, 1'b1);

    if (!$value$plusargs("rand_ops=%d", rand_ops)) rand_ops = RAND_OPS;
    total_ops = vec_count + rand_ops;
    ops_out = 0;
    rand_checked = 0;
    rand_failed = 0;
    rand_c_m0 = '0;
    checked_sr = 0;
    moves = 0;

    for (int k = 0; k < FMTS; k++) begin
      checked[k] = 0;
      failed[k]  = 0;
    end
    watchdog_limit = 4 * total_ops + 1000;

    ctl_m0 = '0;
    ctl_m1 = '0;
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
    stage_tie = '0;
    lane_tie = '0;
    sr_p1 = 1'b0;
    seed_p1 = '0;
    row_p1 = '0;
    idx_m0 = -1;
    next_vec = 0;
    chk_failed = 0;
    chk_faults = 0;
    bubbles = 0;
    cycle = 0;
    done = (total_ops == 0);

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (done);
    repeat (2) @(posedge clk);

    total_checked = 0;
    total_failed  = 0;
    for (int k = 0; k < FMTS; k++) begin
      if (checked[k] != 0 || failed[k] != 0)
        $display("  %-6s checked %6d  failed %6d", index_name(k), checked[k], failed[k]);
      total_checked += checked[k];
      total_failed += failed[k];
    end
    $display("  rows %0d of %0d, bubbles %0d, parity faults %0d, check mismatches %0d",
             total_checked, vec_count, bubbles, chk_faults, chk_failed);
    $display("  stochastic rows %0d, stage and lane changes %0d", checked_sr, moves);
    pass = (load_errors == 0) && (total_failed == 0) && (chk_failed == 0)
        && (total_checked == vec_count) && (vec_count > 0) && (checked_sr > 0)
        && (checked[fmt_index(ERM_FMT_INT4, 1'b0)] > 0) && (checked[IDX_E2M1] > 0)
        && (checked[IDX_E2M3] > 0) && (checked[IDX_E3M2] > 0);
    for (int k = IDX_MX; k < IDX_MX + MX_KINDS; k++) pass = pass && (checked[k] > 0);
    $display("  random rows %0d of %0d, result parity mismatches %0d", rand_checked, rand_ops,
             rand_failed);
    pass = pass && (rand_checked == rand_ops) && (rand_failed == 0) && (rand_ops > 0);
    $display("%0d passed, %0d failed", total_checked - total_failed + rand_checked - rand_failed,
             total_failed + (vec_count - total_checked) + rand_failed + (rand_ops - rand_checked));

    // Register list from the RTL, then the campaign
    flop_count = 0;
    flop_bits = 0;
    camp_errors = 0;
    flop_list = {build, "/cell_flops.list"};
    cmd = $sformatf(
        {
          "rm -f \"%s\" && cd \"%s\" && \"${PY:-python3}\" dv/fault/erm_flops.py",
          " --files dv/unit/cell_lp/cell.f --top erm_cell_lp --out \"%s\""
        },
        flop_list,
        root,
        flop_list
    );
    $display("listing: %s", cmd);
    if ($system(cmd) != 0) begin
      $display("ERROR: flop listing failed");
      camp_errors++;
    end
    load_flops(flop_list);

    // The bound checker would stop on the first flip it sees
    $assertcontrol(4, 255, 5);
    fault_campaign(model_first, camp_pass);
    force_campaign(model_first, force_pass);
    $assertcontrol(3, 255, 5);
    pass = pass && camp_pass && force_pass;

    if (pass) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
