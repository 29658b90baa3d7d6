// DP stage unit testbench, 3 lanes at stage 5, driven from the ports

module tb_stage;

  `include "erm_dpas_defs.vh"

  localparam integer LANES = 3;
  localparam integer LANE_W = 64;
  localparam integer A_W = ERM_A_W_DP;
  localparam integer M_LAT = ERM_M_LAT_DP;
  localparam integer STEPS = M_LAT + ERM_L;
  localparam integer STEP_P0 = M_LAT;
  localparam integer STAGE = 5;
  localparam integer P_W = LANES * LANE_W;
  localparam integer SLICE_W = A_W / ERM_STAGES_MAX;
  localparam integer MAX_ROWS = 50000;
  localparam integer COUNT_DEFAULT = 3000;
  localparam integer HIST = 32;
  localparam integer WARM = 16;

  // A value driven in cycle n is registered at edge n+1 and read here one
  // edge later, so a path through k registers is seen k+1 cycles on.
  localparam integer SKEW_SEEN = ERM_L + 1;
  localparam integer OUT_SEEN = STEPS + 1;

  // Fault classes, counted so that a run that injects none of one fails
  localparam integer F_SBPAR = 0;
  localparam integer F_SBPAR_BUBBLE = 1;
  localparam integer F_TAG = 2;
  localparam integer F_TAGPAR = 3;
  localparam integer F_APAR = 4;
  localparam integer F_APAR_OTHER = 5;
  localparam integer F_BPAR = 6;
  localparam integer F_PPAR = 7;
  localparam integer F_FLGPAR = 8;
  localparam integer F_FAILED_IN = 9;
  localparam integer F_HIGH_LANE = 10;
  localparam integer F_TWO_TYPES = 11;
  localparam integer F_CLASSES = 12;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Vector store
  logic [3:0] vec_fmt[MAX_ROWS];
  logic [1:0] vec_modes[MAX_ROWS];
  logic [63:0] vec_a[MAX_ROWS];
  logic [63:0] vec_b[MAX_ROWS][LANES];
  logic [63:0] vec_c[MAX_ROWS][LANES];
  logic [63:0] vec_r[MAX_ROWS][LANES];
  logic [3:0] vec_flags[MAX_ROWS][LANES];
  int vec_count;
  int errors;

  task automatic load_vectors(input string path);
    int fd;
    logic [63:0] word[4+4*LANES];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open vector file %s", path);
      errors++;
      return;
    end
    while (1) begin
      int got;
      got = 0;
      for (int k = 0; k < 4 + 4 * LANES; k++) begin
        if ($fscanf(fd, "%h", word[k]) != 1) break;
        got++;
      end
      if (got == 0) break;
      if (got != 4 + 4 * LANES) begin
        $display("ERROR: row %0d of %s has %0d fields", vec_count, path, got);
        errors++;
        break;
      end
      if (vec_count >= MAX_ROWS) begin
        $display("ERROR: more than %0d rows", MAX_ROWS);
        errors++;
        break;
      end
      vec_fmt[vec_count] = word[0][3:0];
      vec_modes[vec_count] = {word[2][0], word[1][0]};
      vec_a[vec_count] = word[3];
      for (int lane = 0; lane < LANES; lane++) begin
        vec_b[vec_count][lane] = word[4+4*lane];
        vec_c[vec_count][lane] = word[5+4*lane];
        vec_r[vec_count][lane] = word[6+4*lane];
        vec_flags[vec_count][lane] = word[7+4*lane][3:0];
      end
      vec_count++;
    end
    $fclose(fd);
    $display("loaded %s, %0d rows", path, vec_count);
  endtask

  // Design under test
  logic [ERM_SB_W-1:0] sb_in;
  logic [A_W-1:0] a_in;
  logic [A_W/8-1:0] apar_in;
  logic [P_W-1:0] p_in;
  logic [P_W/8-1:0] ppar_in;
  logic [ERM_FLAG_W-1:0] flags_in;
  logic failed_in;
  logic fpar_in;
  logic [P_W-1:0] bank_data[2];
  logic [P_W/8-1:0] bank_par[2];
  logic [ERM_SLOT_W-1:0] bank_tag[2];
  logic bank_tagpar[2];

  wire [ERM_SB_W-1:0] sb_out;
  wire [A_W-1:0] a_out;
  wire [A_W/8-1:0] apar_out;
  wire [P_W-1:0] p_out;
  wire [P_W/8-1:0] ppar_out;
  wire [ERM_FLAG_W-1:0] flags_out;
  wire failed_out;
  wire fpar_out;
  wire [STEPS-1:0] rec_det;
  wire [STEPS*4-1:0] rec_lane;
  wire [STEPS*4-1:0] rec_type;

  erm_stage #(
      .VARIANT(ERM_VARIANT_DP),
      .LANES  (LANES),
      .LANE_W (LANE_W),
      .A_W    (A_W),
      .M_LAT  (M_LAT),
      .STEPS  (STEPS),
      .STAGE  (STAGE)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .stg_sb_in      (sb_in),
      .stg_a_in       (a_in),
      .stg_apar_in    (apar_in),
      .stg_p_in       (p_in),
      .stg_ppar_in    (ppar_in),
      .stg_flags_in   (flags_in),
      .stg_failed_in  (failed_in),
      .stg_fpar_in    (fpar_in),
      .bh_bank0_data  (bank_data[0]),
      .bh_bank0_par   (bank_par[0]),
      .bh_bank0_tag   (bank_tag[0]),
      .bh_bank0_tagpar(bank_tagpar[0]),
      .bh_bank1_data  (bank_data[1]),
      .bh_bank1_par   (bank_par[1]),
      .bh_bank1_tag   (bank_tag[1]),
      .bh_bank1_tagpar(bank_tagpar[1]),
      .stg_sb_out     (sb_out),
      .stg_a_out      (a_out),
      .stg_apar_out   (apar_out),
      .stg_p_out      (p_out),
      .stg_ppar_out   (ppar_out),
      .stg_flags_out  (flags_out),
      .stg_failed_out (failed_out),
      .stg_fpar_out   (fpar_out),
      .stg_rec_det    (rec_det),
      .stg_rec_lane   (rec_lane),
      .stg_rec_type   (rec_type)
  );

  function automatic logic [7:0] byte_par(input logic [63:0] word);
    for (int k = 0; k < 8; k++) byte_par[k] = ^word[8*k+:8];
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic bit chance(input int one_in);
    return $urandom_range(0, one_in - 1) == 0;
  endfunction

  // History by input cycle. chk holds the check vector that each step of
  // each lane must raise in that cycle, with the stage's own checks in lane 0.
  logic [ERM_SB_W-1:0] h_sb[HIST];
  logic [A_W-1:0] h_a[HIST];
  logic [A_W/8-1:0] h_apar[HIST];
  int h_row[HIST];
  logic [ERM_FLAG_W-1:0] h_flags_in[HIST];
  logic h_failed_in[HIST];
  logic [ERM_CHK_W-1:0] h_chk[HIST][STEPS][LANES];

  function automatic int slot_of(input int cycle);
    return ((cycle % HIST) + HIST) % HIST;
  endfunction

  // Expected record of one step: lowest failing lane, lowest type in it
  function automatic logic [8:0] expected_record(input int cycle, input int step);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int chk = 1; chk < ERM_CHK_W; chk++) begin
        if (h_chk[slot_of(cycle)][step][lane][chk]) return {1'b1, 4'(lane), 4'(chk)};
      end
    end
    return 9'd0;
  endfunction

  int cycle;
  int next_row;
  int rows_out;
  int records_seen;
  int fault_count[F_CLASSES];
  int mismatches;
  int watchdog_limit;
  bit done;

  task automatic report(input string what);
    mismatches++;
    if (mismatches <= 20) $display("MISMATCH cycle %0d: %s", cycle, what);
  endtask

  // Outputs seen in this cycle
  task automatic check_outputs();
    int past;
    int row_cycle;
    int row;
    logic [8:0] record;
    logic [63:0] result;
    logic [ERM_FLAG_W-1:0] exp_flags;
    logic exp_failed;

    // Skew registers
    past = slot_of(cycle - SKEW_SEEN);
    if (sb_out !== h_sb[past]) report($sformatf("sb_out %h, expected %h", sb_out, h_sb[past]));
    if (h_sb[past][ERM_SB_VALID] && {a_out, apar_out} !== {h_a[past], h_apar[past]})
      report("A beat or its parity changed through the skew");

    // Records of every step
    for (int step = 0; step < STEPS; step++) begin
      logic [8:0] expected;
      logic [8:0] seen;
      expected = expected_record(cycle - 2, step);
      seen = {rec_det[step], rec_lane[4*step+:4], rec_type[4*step+:4]};
      records_seen += int'(seen[8]);
      if (seen !== expected)
        report($sformatf(
               "step %0d record det %b lane %0d type %0d, expected det %b lane %0d type %0d",
               step,
               seen[8],
               seen[7:4],
               seen[3:0],
               expected[8],
               expected[7:4],
               expected[3:0]
               ));
    end

    // Partial, flags and failed bit of the row that entered OUT_SEEN cycles ago
    row_cycle = cycle - OUT_SEEN;
    row = h_row[slot_of(row_cycle)];
    exp_flags = h_flags_in[slot_of(row_cycle+M_LAT)];
    exp_failed = h_failed_in[slot_of(row_cycle+M_LAT)];
    for (int step = 0; step < STEPS; step++) begin
      record = expected_record(row_cycle + step, step);
      exp_failed = exp_failed | record[8];
    end
    if (row >= 0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        exp_flags = exp_flags | vec_flags[row][lane];
        result = p_out[lane*LANE_W+:LANE_W];
        if (result !== vec_r[row][lane] || ppar_out[lane*8+:8] !== byte_par(result))
          report($sformatf(
                 "row %0d lane %0d fmt %h modes %b a %h b %h c %h: result %h par %h, expected %h",
                 row,
                 lane,
                 vec_fmt[row],
                 vec_modes[row],
                 vec_a[row],
                 vec_b[row][lane],
                 vec_c[row][lane],
                 result,
                 ppar_out[lane*8+:8],
                 vec_r[row][lane]
                 ));
      end
      rows_out++;
    end
    if (flags_out !== exp_flags || failed_out !== exp_failed)
      report($sformatf(
             "row %0d flags %h failed %b, expected %h %b",
             row,
             flags_out,
             failed_out,
             exp_flags,
             exp_failed
             ));
    if (fpar_out !== ^{flags_out, failed_out}) report("flags parity out of step");
  endtask

  // Inputs of this cycle: a row or a bubble at M0, and the partial of the
  // row that entered M_LAT cycles ago at P0
  task automatic drive_inputs();
    int slot;
    int row;
    int p0_row;
    bit valid;
    bit bsel;
    logic [ERM_SB_W-1:0] sb;
    logic [A_W-1:0] a;
    logic [A_W/8-1:0] apar;
    logic [P_W-1:0] data[2];
    logic [P_W/8-1:0] par[2];
    logic [ERM_SLOT_W-1:0] tag[2];
    logic tagpar[2];
    logic [P_W-1:0] p;
    logic [P_W/8-1:0] ppar;
    logic [ERM_FLAG_W-1:0] flags;
    logic failed;
    logic fpar;
    int types;
    int flip;

    slot = slot_of(cycle);
    for (int step = 0; step < STEPS; step++) begin
      for (int lane = 0; lane < LANES; lane++) h_chk[slot][step][lane] = '0;
    end

    // Sideband
    valid = cycle >= WARM && next_row < vec_count && !chance(4);
    row = valid ? next_row : -1;
    sb = ERM_SB_W'({$urandom, $urandom});
    sb[ERM_SB_VALID] = valid;
    if (valid) begin
      sb[ERM_SB_SLOT_LSB+:ERM_SLOT_W] = 4'($urandom_range(0, ERM_SLOTS - 1));
      sb[ERM_SB_FMT_LSB+:4] = vec_fmt[row];
      sb[ERM_SB_INFLUSH] = vec_modes[row][0];
      sb[ERM_SB_OUTFLUSH] = vec_modes[row][1];
      sb[ERM_SB_ASIGNED] = 1'b0;
      sb[ERM_SB_BSIGNED] = 1'b0;
      next_row++;
    end
    sb[ERM_SB_PAR] = 1'b0;
    sb[ERM_SB_PAR] = ^sb;
    if (chance(20)) begin
      sb[ERM_SB_PAR] = ~sb[ERM_SB_PAR];
      h_chk[slot][ERM_STEP_M0][0][ERM_CHK_SBPAR] = 1'b1;
      fault_count[valid?F_SBPAR : F_SBPAR_BUBBLE]++;
    end
    bsel = sb[ERM_SB_BSEL];

    // A beat, with this stage's element in its slice
    for (int k = 0; k < A_W / 64; k++) a[64*k+:64] = rand64();
    if (valid) a[STAGE*SLICE_W+:SLICE_W] = vec_a[row];
    for (int k = 0; k < A_W / 8; k++) apar[k] = ^a[8*k+:8];
    if (chance(12)) begin
      int bit_index;
      bit_index = chance(2) ? STAGE * SLICE_W / 8 + $urandom_range(0, SLICE_W / 8 - 1) :
          $urandom_range(0, A_W / 8 - 1);
      apar[bit_index] = ~apar[bit_index];
      if (bit_index / (SLICE_W / 8) == STAGE) begin
        if (valid) begin
          for (int lane = 0; lane < LANES; lane++) begin
            h_chk[slot][ERM_STEP_M0][lane][ERM_CHK_APAR] = 1'b1;
          end
          fault_count[F_APAR]++;
        end
      end else begin
        fault_count[F_APAR_OTHER]++;
      end
    end

    // B banks. The other bank holds noise with random parity and tag.
    for (int bank = 0; bank < 2; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        data[bank][lane*LANE_W+:LANE_W] = rand64();
        par[bank][lane*8+:8] = 8'($urandom);
      end
      tag[bank] = 4'($urandom);
      tagpar[bank] = 1'($urandom);
    end
    if (valid) begin
      tag[bsel] = sb[ERM_SB_SLOT_LSB+:ERM_SLOT_W];
      for (int lane = 0; lane < LANES; lane++) begin
        data[bsel][lane*LANE_W+:LANE_W] = vec_b[row][lane];
        par[bsel][lane*8+:8] = byte_par(vec_b[row][lane]);
        if (chance(24)) begin
          flip = lane * 8 + $urandom_range(0, 7);
          par[bsel][flip] = ~par[bsel][flip];
          h_chk[slot][ERM_STEP_M0][lane][ERM_CHK_BPAR] = 1'b1;
          fault_count[F_BPAR]++;
          if (lane != 0) fault_count[F_HIGH_LANE]++;
        end
      end
      if (chance(24)) begin
        tag[bsel] = tag[bsel] ^ (4'd1 << $urandom_range(0, 3));
        fault_count[F_TAG]++;
      end
      tagpar[bsel] = ^tag[bsel];
      if (chance(24)) begin
        tagpar[bsel] = ~tagpar[bsel];
        fault_count[F_TAGPAR]++;
      end
      if (tag[bsel] != sb[ERM_SB_SLOT_LSB+:ERM_SLOT_W] || (^{tag[bsel], tagpar[bsel]})) begin
        h_chk[slot][ERM_STEP_M0][0][ERM_CHK_BTAG] = 1'b1;
      end
    end

    // Partial and flags at P0, noise behind a bubble
    p0_row = h_row[slot_of(cycle-M_LAT)];
    for (int lane = 0; lane < LANES; lane++) begin
      p[lane*LANE_W+:LANE_W] = (p0_row >= 0) ? vec_c[p0_row][lane] : rand64();
      ppar[lane*8+:8] = (p0_row >= 0) ? byte_par(vec_c[p0_row][lane]) : 8'($urandom);
      if (p0_row >= 0 && chance(24)) begin
        flip = lane * 8 + $urandom_range(0, 7);
        ppar[flip] = ~ppar[flip];
        h_chk[slot][STEP_P0][lane][ERM_CHK_PPAR] = 1'b1;
        fault_count[F_PPAR]++;
        if (lane != 0) fault_count[F_HIGH_LANE]++;
      end
    end
    flags  = 4'($urandom);
    failed = (p0_row >= 0) ? chance(10) : 1'($urandom);
    fpar   = (p0_row >= 0) ? ^{flags, failed} : 1'($urandom);
    if (p0_row >= 0 && failed) fault_count[F_FAILED_IN]++;
    if (p0_row >= 0 && chance(20)) begin
      fpar = ~fpar;
      h_chk[slot][STEP_P0][0][ERM_CHK_FLGPAR] = 1'b1;
      fault_count[F_FLGPAR]++;
    end

    for (int step = 0; step < STEPS; step++) begin
      types = 0;
      for (int chk = 1; chk < ERM_CHK_W; chk++) types += int'(h_chk[slot][step][0][chk]);
      if (types > 1) fault_count[F_TWO_TYPES]++;
    end

    h_sb[slot] = sb;
    h_a[slot] = a;
    h_apar[slot] = apar;
    h_row[slot] = row;
    h_flags_in[slot] = flags;
    h_failed_in[slot] = failed;

    sb_in <= sb;
    a_in <= a;
    apar_in <= apar;
    bank_data <= data;
    bank_par <= par;
    bank_tag <= tag;
    bank_tagpar <= tagpar;
    p_in <= p;
    ppar_in <= ppar;
    flags_in <= flags;
    failed_in <= failed;
    fpar_in <= fpar;
  endtask

  always @(posedge clk) begin
    if (rst_n && !done) begin
      if (cycle >= WARM) check_outputs();
      drive_inputs();
      cycle <= cycle + 1;
      if (next_row >= vec_count && rows_out >= vec_count) done <= 1'b1;
      if (cycle > watchdog_limit) begin
        $display("ERROR: watchdog after %0d cycles", cycle);
        errors++;
        done <= 1'b1;
      end
    end
  end

  string root;
  string build;
  string vec_path;
  string cmd;
  int seed;
  int count;
  bit pass;

  initial begin
    vec_count = 0;
    errors = 0;
    mismatches = 0;
    rows_out = 0;
    records_seen = 0;
    next_row = 0;
    cycle = 0;
    done = 1'b0;
    rst_n = 1'b0;
    for (int k = 0; k < F_CLASSES; k++) fault_count[k] = 0;

    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("build=%s", build)) build = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = COUNT_DEFAULT;
    void'($urandom(seed));

    // Vectors from SoftFloat, made again on every run
    vec_path = {build, "/stage_vectors.txt"};
    cmd = $sformatf(
        {
          "rm -f \"%s\" && \"${PY:-python3}\" \"%s/dv/unit/stage/gen_stage.py\"",
          " --seed %0d --count %0d --lanes %0d --out \"%s\""
        },
        vec_path,
        root,
        seed,
        count,
        LANES,
        vec_path
    );
    $display("generating: %s", cmd);
    if ($system(cmd) != 0) begin
      $display("ERROR: vector generation failed");
      errors++;
    end else begin
      load_vectors(vec_path);
    end
    watchdog_limit = 4 * vec_count + 1000;

    // Reset state is a run of bubbles with good parity
    for (int k = 0; k < HIST; k++) begin
      h_sb[k] = '0;
      h_a[k] = '0;
      h_apar[k] = '0;
      h_row[k] = -1;
      h_flags_in[k] = '0;
      h_failed_in[k] = 1'b0;
      for (int step = 0; step < STEPS; step++) begin
        for (int lane = 0; lane < LANES; lane++) h_chk[k][step][lane] = '0;
      end
    end
    sb_in = '0;
    a_in = '0;
    apar_in = '0;
    p_in = '0;
    ppar_in = '0;
    flags_in = '0;
    failed_in = 1'b0;
    fpar_in = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      bank_data[bank] = '0;
      bank_par[bank] = '0;
      bank_tag[bank] = '0;
      bank_tagpar[bank] = 1'b0;
    end

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    if (vec_count > 0) wait (done);

    $display("  rows %0d sent, %0d compared, %0d records", next_row, rows_out, records_seen);
    $display("  faults: sbpar %0d (bubble %0d), tag %0d, tagpar %0d, apar %0d (other slices %0d)",
             fault_count[F_SBPAR], fault_count[F_SBPAR_BUBBLE], fault_count[F_TAG],
             fault_count[F_TAGPAR], fault_count[F_APAR], fault_count[F_APAR_OTHER]);
    $display(
        "  faults: bpar %0d, ppar %0d, flgpar %0d, failed in %0d, high lane %0d, two types %0d",
        fault_count[F_BPAR], fault_count[F_PPAR], fault_count[F_FLGPAR], fault_count[F_FAILED_IN],
        fault_count[F_HIGH_LANE], fault_count[F_TWO_TYPES]);

    // Every fault class must have been injected
    for (int k = 0; k < F_CLASSES; k++) begin
      if (fault_count[k] == 0) begin
        $display("ERROR: fault class %0d never injected", k);
        errors++;
      end
    end

    pass = errors == 0 && mismatches == 0 && vec_count > 0 && rows_out == vec_count;
    $display("%0d rows, %0d mismatches, %0d errors", rows_out, mismatches, errors);
    if (pass) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
