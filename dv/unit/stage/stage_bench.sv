// Body of the stage unit testbenches, instantiated by tb_stage and tb_stage_lp

module stage_bench #(
    parameter integer VARIANT = 1,
    parameter integer LANES = 3,
    parameter integer LANE_W = 64,
    parameter integer A_W = 512,
    parameter integer M_LAT = 3,
    parameter integer STAGE = 5,
    parameter integer COUNT_DEFAULT = 3000,
    parameter string BENCH = "stage",
    parameter string FILE_LIST = "rtl/erm_dpas_dp.f"
) ();

  `include "erm_dpas_defs.vh"

  import "DPI-C" function int erm_flip(
    input string path,
    input int bit_index
  );
  import "DPI-C" function int erm_flip_width(input string path);

  `include "erm_sample.svh"

  localparam integer STEPS = M_LAT + ERM_L;
  localparam integer STEP_P0 = M_LAT;
  localparam integer P_W = LANES * LANE_W;
  localparam integer LANE_PAR = LANE_W / 8;
  localparam integer SLICE_W = A_W / ERM_STAGES_MAX;
  localparam integer SLICE_BYTES = SLICE_W / 8;
  localparam integer MAX_ROWS = 50000;
  localparam integer HIST = 32;
  localparam integer WARM = 16;
  // LP lines end with mx, the two A scales and the B scale of every lane
  localparam integer SCALE_FIELDS = (VARIANT == ERM_VARIANT_LP) ? 2 + LANES : 0;
  localparam integer FIELDS = 9 + 4 * LANES + SCALE_FIELDS;
  localparam integer SCALE_GROUP = STAGE / ERM_SCALE_GROUP_STAGES;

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
  localparam integer F_ASPAR = 12;
  localparam integer F_ASPAR_QUIET = 13;
  localparam integer F_BSPAR = 14;
  localparam integer F_BSPAR_QUIET = 15;
  localparam integer F_CLASSES = 16;

  // Flip sweep. Rows enter back to back for BURST cycles, and the flip lands
  // FLIP_AT cycles in, when every register of the stage holds one of them.
  // Every bit is flipped in FLIP_ROUNDS bursts, each on other rows.
  localparam integer FLIP_AT = STEPS + 1;
  localparam integer BURST = STEPS + 3;
  localparam integer SETTLE = BURST + OUT_SEEN + 3;
  localparam integer FLIP_ROUNDS = 3;
  localparam integer MAX_FLOPS = 128;
  localparam integer MAX_CASES = 30;

  // Register groups of the sweep and the check each must meet
  localparam integer G_A = 0;
  localparam integer G_SB = 1;
  localparam integer G_CTL = 2;
  localparam integer G_FLAGS = 3;
  localparam integer G_REC = 4;
  localparam integer G_PART = 5;
  localparam integer G_LANE_FLAGS = 6;
  localparam integer G_SR = 7;
  localparam integer G_DOT = 8;
  localparam integer G_ASCALE = 9;
  localparam integer GROUPS = 10;

  // Outcomes of a flip
  localparam integer O_FLIPS = 0;
  localparam integer O_CHANGED = 1;
  localparam integer O_SPECIFIED = 2;
  localparam integer O_SHADOWED = 3;
  localparam integer O_OTHER = 4;
  localparam integer O_MISSED = 5;
  localparam integer O_FLAGGED = 6;
  localparam integer O_NONE = 7;
  localparam integer O_USED_SLICE = 8;
  localparam integer O_REC_FIELD = 9;
  localparam integer O_WAIVED = 10;
  localparam integer OUTCOMES = 11;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Vector store
  logic [3:0] vec_fmt[MAX_ROWS];
  logic [3:0] vec_modes[MAX_ROWS];
  logic vec_sr[MAX_ROWS];
  logic [15:0] vec_seed[MAX_ROWS];
  logic [2:0] vec_row[MAX_ROWS];
  logic [63:0] vec_a[MAX_ROWS];
  logic [63:0] vec_b[MAX_ROWS][LANES];
  logic [63:0] vec_c[MAX_ROWS][LANES];
  logic [63:0] vec_r[MAX_ROWS][LANES];
  logic [3:0] vec_flags[MAX_ROWS][LANES];
  logic vec_mx[MAX_ROWS];
  logic [2*ERM_SCALE_W-1:0] vec_ascale[MAX_ROWS];
  logic [ERM_SCALE_W-1:0] vec_bscale[MAX_ROWS][LANES];
  int vec_count;
  int errors;

  task automatic load_vectors(input string path);
    int fd;
    logic [63:0] word[FIELDS];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open vector file %s", path);
      errors++;
      return;
    end
    while (1) begin
      int got;
      got = 0;
      for (int k = 0; k < FIELDS; k++) begin
        if ($fscanf(fd, "%h", word[k]) != 1) break;
        got++;
      end
      if (got == 0) break;
      if (got != FIELDS) begin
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
      vec_modes[vec_count] = {word[4][0], word[3][0], word[2][0], word[1][0]};
      vec_sr[vec_count] = word[5][0];
      vec_seed[vec_count] = word[6][15:0];
      vec_row[vec_count] = word[7][2:0];
      vec_a[vec_count] = word[8];
      for (int lane = 0; lane < LANES; lane++) begin
        vec_b[vec_count][lane] = word[9+4*lane];
        vec_c[vec_count][lane] = word[10+4*lane];
        vec_r[vec_count][lane] = word[11+4*lane];
        vec_flags[vec_count][lane] = word[12+4*lane][3:0];
      end
      vec_mx[vec_count] = 1'b0;
      vec_ascale[vec_count] = '0;
      for (int lane = 0; lane < LANES; lane++) vec_bscale[vec_count][lane] = '0;
      if (SCALE_FIELDS != 0) begin
        vec_mx[vec_count] = word[9+4*LANES][0];
        vec_ascale[vec_count] = word[10+4*LANES][2*ERM_SCALE_W-1:0];
        for (int lane = 0; lane < LANES; lane++) begin
          vec_bscale[vec_count][lane] = word[11+4*LANES+lane][ERM_SCALE_W-1:0];
        end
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
  logic [2*ERM_SCALE_W-1:0] ascale_in;
  logic [1:0] aspar_in;
  logic [LANES*ERM_SCALE_W-1:0] bank_scale[2];
  logic [LANES-1:0] bank_spar[2];

  wire [ERM_SB_W-1:0] sb_out;
  wire [A_W-1:0] a_out;
  wire [A_W/8-1:0] apar_out;
  wire [2*ERM_SCALE_W-1:0] ascale_out;
  wire [1:0] aspar_out;
  wire [P_W-1:0] p_out;
  wire [P_W/8-1:0] ppar_out;
  wire [ERM_FLAG_W-1:0] flags_out;
  wire failed_out;
  wire fpar_out;
  wire [STEPS-1:0] rec_det;
  wire [STEPS*4-1:0] rec_lane;
  wire [STEPS*4-1:0] rec_type;

  erm_stage #(
      .VARIANT(VARIANT),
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
      .stg_ascale_in  (ascale_in),
      .stg_aspar_in   (aspar_in),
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
      .bh_bank0_scale (bank_scale[0]),
      .bh_bank0_spar  (bank_spar[0]),
      .bh_bank1_scale (bank_scale[1]),
      .bh_bank1_spar  (bank_spar[1]),
      .stg_sb_out     (sb_out),
      .stg_a_out      (a_out),
      .stg_apar_out   (apar_out),
      .stg_ascale_out (ascale_out),
      .stg_aspar_out  (aspar_out),
      .stg_p_out      (p_out),
      .stg_ppar_out   (ppar_out),
      .stg_flags_out  (flags_out),
      .stg_failed_out (failed_out),
      .stg_fpar_out   (fpar_out),
      .stg_rec_det    (rec_det),
      .stg_rec_lane   (rec_lane),
      .stg_rec_type   (rec_type)
  );

  function automatic logic [LANE_PAR-1:0] lane_par(input logic [LANE_W-1:0] word);
    for (int k = 0; k < LANE_PAR; k++) lane_par[k] = ^word[8*k+:8];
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
  logic [2*ERM_SCALE_W-1:0] h_ascale[HIST];
  logic [1:0] h_aspar[HIST];
  int h_row[HIST];
  logic [ERM_FLAG_W-1:0] h_flags_in[HIST];
  logic h_failed_in[HIST];
  logic [ERM_CHK_W-1:0] h_chk[HIST][STEPS][LANES];

  // An A scale byte rides the skew only in the LP build and only while a
  // later stage reads it
  function automatic bit scale_kept(input int group);
    return VARIANT == ERM_VARIANT_LP && group >= (STAGE + 1) / ERM_SCALE_GROUP_STAGES;
  endfunction

  function automatic logic [2*ERM_SCALE_W+1:0] scale_expected(input int past);
    logic [2*ERM_SCALE_W+1:0] expected;
    expected = '0;
    for (int group = 0; group < ERM_SCALE_GROUPS; group++) begin
      if (scale_kept(group)) begin
        expected[group*ERM_SCALE_W+:ERM_SCALE_W] = h_ascale[past][group*ERM_SCALE_W+:ERM_SCALE_W];
        expected[2*ERM_SCALE_W+group] = h_aspar[past][group];
      end
    end
    return expected;
  endfunction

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
  bit stop;

  // Flip sweep state: the burst in flight and what the ports showed for it
  bit flip_mode;
  int burst_start;
  int flip_row;
  bit obs_sb_change;
  bit obs_sb_par;
  bit obs_a_change;
  bit obs_a_par;
  bit obs_a_used;
  bit obs_ascale_change;
  bit obs_ascale_par;
  bit [LANES-1:0] obs_p_change;
  bit [LANES-1:0] obs_p_par;
  bit obs_flags_change;
  bit obs_failed_change;
  bit obs_fpar;
  bit [STEPS-1:0] obs_rec;
  bit obs_rec_field;
  logic [3:0] obs_rec_lane[STEPS];
  logic [3:0] obs_rec_type[STEPS];
  logic [ERM_CHK_W-1:0] obs_p3_lane0;
  logic [ERM_CHK_W-1:0] p3_lane0_now;
  logic [ERM_CHK_W-1:0] p3_lane0_last;
  string obs_text;

  task automatic report(input string what);
    mismatches++;
    if (mismatches <= 20) $display("MISMATCH cycle %0d: %s", cycle, what);
  endtask

  function automatic string row_text(input int row, input int lane);
    return $sformatf(
        "row %0d lane %0d fmt %h modes %b sr %b seed %h row index %0d mx %b xa %h xb %h a %h b %h c %h",
        row,
        lane,
        vec_fmt[row],
        vec_modes[row],
        vec_sr[row],
        vec_seed[row],
        vec_row[row],
        vec_mx[row],
        vec_ascale[row],
        vec_bscale[row][lane],
        vec_a[row],
        vec_b[row][lane],
        vec_c[row][lane]
    );
  endfunction

  // Outputs seen in this cycle
  task automatic check_outputs();
    int past;
    int row_cycle;
    int row;
    logic [8:0] record;
    logic [LANE_W-1:0] result;
    logic [ERM_FLAG_W-1:0] exp_flags;
    logic exp_failed;

    // Skew registers
    past = slot_of(cycle - SKEW_SEEN);
    if (sb_out !== h_sb[past]) report($sformatf("sb_out %h, expected %h", sb_out, h_sb[past]));
    if (h_sb[past][ERM_SB_VALID] && {a_out, apar_out} !== {h_a[past], h_apar[past]})
      report("A beat or its parity changed through the skew");
    if (h_sb[past][ERM_SB_VALID] && {aspar_out, ascale_out} !== scale_expected(past))
      report($sformatf(
             "A scales %h parity %b, expected %h", ascale_out, aspar_out, scale_expected(past)));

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
        if (result !== vec_r[row][lane][LANE_W-1:0] ||
            ppar_out[lane*LANE_PAR+:LANE_PAR] !== lane_par(
                result
            ))
          report($sformatf(
                 "%s: result %h par %h, expected %h",
                 row_text(
                     row, lane
                 ),
                 result,
                 ppar_out[lane*LANE_PAR+:LANE_PAR],
                 vec_r[row][lane][LANE_W-1:0]
                 ));
      end
      rows_out++;
    end
    // A bubble's flags are the stale lane flags, which no check reads
    if ((row >= 0 && flags_out !== exp_flags) || failed_out !== exp_failed)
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

  // Outputs seen in this cycle of a flip burst. Every difference from the
  // fault-free row and every parity error that the next stage would see is
  // noted for the flip in flight.
  task automatic observe_outputs();
    int past;
    int row_cycle;
    int row;
    logic [8:0] record;
    logic [LANE_W-1:0] result;
    logic [ERM_FLAG_W-1:0] exp_flags;
    logic exp_failed;

    // Sideband and A skew
    past = slot_of(cycle - SKEW_SEEN);
    if (sb_out !== h_sb[past]) begin
      if (!obs_sb_change && obs_text == "")
        obs_text = $sformatf("sb_out %h, expected %h", sb_out, h_sb[past]);
      obs_sb_change = 1'b1;
    end
    if (^sb_out !== 1'b0) obs_sb_par = 1'b1;
    if (h_sb[past][ERM_SB_VALID]) begin
      for (int k = 0; k < A_W / 8; k++) begin
        bit data_changed;
        bit par_bad;
        data_changed = a_out[8*k+:8] !== h_a[past][8*k+:8];
        par_bad = apar_out[k] !== ^a_out[8*k+:8];
        if (k / SLICE_BYTES > STAGE) begin
          if (data_changed && obs_text == "")
            obs_text = $sformatf(
                "A byte %0d of slice %0d %h, expected %h",
                k,
                k / SLICE_BYTES,
                a_out[8*k+:8],
                h_a[past][8*k+:8]
            );
          obs_a_change |= data_changed;
          obs_a_par |= par_bad;
        end else begin
          obs_a_used |= data_changed || apar_out[k] !== h_apar[past][k];
        end
      end
      for (int group = 0; group < ERM_SCALE_GROUPS; group++) begin
        if (scale_kept(group)) begin
          logic [ERM_SCALE_W-1:0] scale;
          scale = ascale_out[group*ERM_SCALE_W+:ERM_SCALE_W];
          if (scale !== h_ascale[past][group*ERM_SCALE_W+:ERM_SCALE_W]) begin
            if (obs_text == "")
              obs_text = $sformatf(
                  "A scale %0d %h, expected %h",
                  group,
                  scale,
                  h_ascale[past][group*ERM_SCALE_W+:ERM_SCALE_W]
              );
            obs_ascale_change = 1'b1;
          end
          obs_ascale_par |= aspar_out[group] !== ^scale;
        end
      end
    end

    // Records. The lane 0 checks of the P3 cell are read one edge before
    // the record they make, so that a lower type that hides the control
    // parity can be told from a wrong one.
    p3_lane0_last = p3_lane0_now;
    p3_lane0_now  = dut.stg_cell_chk[(STEPS-1)*LANES*ERM_CHK_W+:ERM_CHK_W];
    for (int step = 0; step < STEPS; step++) begin
      logic [8:0] expected;
      logic [8:0] seen;
      expected = expected_record(cycle - 2, step);
      seen = {rec_det[step], rec_lane[4*step+:4], rec_type[4*step+:4]};
      if (seen !== expected) begin
        if (seen[8] && !obs_rec[step]) begin
          obs_rec[step] = 1'b1;
          obs_rec_lane[step] = seen[7:4];
          obs_rec_type[step] = seen[3:0];
          if (step == STEPS - 1) obs_p3_lane0 = p3_lane0_last;
        end else if (!seen[8] && !expected[8]) begin
          obs_rec_field = 1'b1;
        end
      end
    end

    // Partial, flags and failed bit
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
        if (result !== vec_r[row][lane][LANE_W-1:0]) begin
          if (obs_text == "")
            obs_text = $sformatf(
                "%s: result %h, expected %h",
                row_text(
                    row, lane
                ),
                result,
                vec_r[row][lane][LANE_W-1:0]
            );
          obs_p_change[lane] = 1'b1;
        end
        if (ppar_out[lane*LANE_PAR+:LANE_PAR] !== lane_par(result)) obs_p_par[lane] = 1'b1;
      end
      if (flags_out !== exp_flags || failed_out !== exp_failed) begin
        if (obs_text == "")
          obs_text = $sformatf(
              "%s: flags %h failed %b, expected %h %b",
              row_text(
                  row, 0
              ),
              flags_out,
              failed_out,
              exp_flags,
              exp_failed
          );
        obs_flags_change |= flags_out !== exp_flags;
        obs_failed_change |= failed_out !== exp_failed;
      end
      if (fpar_out !== ^{flags_out, failed_out}) obs_fpar = 1'b1;
    end
  endtask

  // Inputs of this cycle: a row or a bubble at M0, and the partial of the
  // row that entered M_LAT cycles ago at P0. A flip burst injects no port fault.
  task automatic drive_inputs();
    int slot;
    int row;
    int p0_row;
    bit valid;
    bit faults;
    bit bsel;
    logic [ERM_SB_W-1:0] sb;
    logic [A_W-1:0] a;
    logic [A_W/8-1:0] apar;
    logic [P_W-1:0] data[2];
    logic [P_W/8-1:0] par[2];
    logic [ERM_SLOT_W-1:0] tag[2];
    logic tagpar[2];
    logic [2*ERM_SCALE_W-1:0] ascale;
    logic [1:0] aspar;
    logic [LANES*ERM_SCALE_W-1:0] scale[2];
    logic [LANES-1:0] spar[2];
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
    faults = !flip_mode;

    // Sideband
    if (flip_mode) begin
      valid = cycle >= burst_start && cycle < burst_start + BURST;
      row   = valid ? flip_row : -1;
      if (valid) flip_row = (flip_row + 1) % vec_count;
    end else begin
      valid = cycle >= WARM && next_row < vec_count && !chance(4);
      row   = valid ? next_row : -1;
      if (valid) next_row++;
    end
    sb = ERM_SB_W'({$urandom, $urandom});
    sb[ERM_SB_VALID] = valid;
    if (valid) begin
      sb[ERM_SB_SLOT_LSB+:ERM_SLOT_W] = 4'($urandom_range(0, ERM_SLOTS - 1));
      sb[ERM_SB_FMT_LSB+:4] = vec_fmt[row];
      sb[ERM_SB_INFLUSH] = vec_modes[row][0];
      sb[ERM_SB_OUTFLUSH] = vec_modes[row][1];
      sb[ERM_SB_ASIGNED] = vec_modes[row][2];
      sb[ERM_SB_BSIGNED] = vec_modes[row][3];
      sb[ERM_SB_ROW_LSB+:ERM_ROW_W] = vec_row[row];
      sb[ERM_SB_SR] = vec_sr[row];
      sb[ERM_SB_SEED_LSB+:ERM_SR_W] = vec_seed[row];

      // The DP cell must ignore mx, so its rows keep the random bit
      if (VARIANT == ERM_VARIANT_LP) sb[ERM_SB_MX] = vec_mx[row];
    end
    sb[ERM_SB_PAR] = 1'b0;
    sb[ERM_SB_PAR] = ^sb;
    if (faults && chance(20)) begin
      sb[ERM_SB_PAR] = ~sb[ERM_SB_PAR];
      h_chk[slot][ERM_STEP_M0][0][ERM_CHK_SBPAR] = 1'b1;
      fault_count[valid?F_SBPAR : F_SBPAR_BUBBLE]++;
    end
    bsel = sb[ERM_SB_BSEL];

    // A beat, with this stage's element in its slice
    for (int k = 0; k < A_W / 64; k++) a[64*k+:64] = rand64();
    if (valid) a[STAGE*SLICE_W+:SLICE_W] = vec_a[row][SLICE_W-1:0];
    for (int k = 0; k < A_W / 8; k++) apar[k] = ^a[8*k+:8];
    if (faults && chance(12)) begin
      int bit_index;
      bit_index = chance(2) ? STAGE * SLICE_BYTES + $urandom_range(0, SLICE_BYTES - 1) :
          $urandom_range(0, A_W / 8 - 1);
      apar[bit_index] = ~apar[bit_index];
      if (bit_index / SLICE_BYTES == STAGE) begin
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

    // A scales with good parity. A flip in the stage's own group is an A
    // parity error of every lane on an mx row and nothing otherwise.
    ascale = (valid && VARIANT == ERM_VARIANT_LP) ? vec_ascale[row] : 16'($urandom);
    for (int group = 0; group < ERM_SCALE_GROUPS; group++) begin
      aspar[group] = ^ascale[group*ERM_SCALE_W+:ERM_SCALE_W];
    end
    if (valid && VARIANT == ERM_VARIANT_LP && faults && chance(12)) begin
      int group;
      group = chance(2) ? SCALE_GROUP : $urandom_range(0, ERM_SCALE_GROUPS - 1);
      aspar[group] = ~aspar[group];
      if (group != SCALE_GROUP) begin
        fault_count[F_APAR_OTHER]++;
      end else if (vec_mx[row]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          h_chk[slot][ERM_STEP_M0][lane][ERM_CHK_APAR] = 1'b1;
        end
        fault_count[F_ASPAR]++;
      end else begin
        fault_count[F_ASPAR_QUIET]++;
      end
    end

    // B banks. The other bank holds noise with random parity and tag.
    for (int bank = 0; bank < 2; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        data[bank][lane*LANE_W+:LANE_W] = LANE_W'(rand64());
        par[bank][lane*LANE_PAR+:LANE_PAR] = LANE_PAR'($urandom);
      end
      tag[bank] = 4'($urandom);
      tagpar[bank] = 1'($urandom);
      for (int lane = 0; lane < LANES; lane++) begin
        scale[bank][lane*ERM_SCALE_W+:ERM_SCALE_W] = 8'($urandom);
        spar[bank][lane] = 1'($urandom);
      end
    end
    if (valid) begin
      tag[bsel] = sb[ERM_SB_SLOT_LSB+:ERM_SLOT_W];
      for (int lane = 0; lane < LANES; lane++) begin
        if (VARIANT == ERM_VARIANT_LP)
          scale[bsel][lane*ERM_SCALE_W+:ERM_SCALE_W] = vec_bscale[row][lane];
        spar[bsel][lane] = ^scale[bsel][lane*ERM_SCALE_W+:ERM_SCALE_W];
        if (VARIANT == ERM_VARIANT_LP && faults && chance(24)) begin
          spar[bsel][lane] = ~spar[bsel][lane];
          if (vec_mx[row]) begin
            h_chk[slot][ERM_STEP_M0][lane][ERM_CHK_BPAR] = 1'b1;
            fault_count[F_BSPAR]++;
          end else begin
            fault_count[F_BSPAR_QUIET]++;
          end
        end
        data[bsel][lane*LANE_W+:LANE_W] = vec_b[row][lane][LANE_W-1:0];
        par[bsel][lane*LANE_PAR+:LANE_PAR] = lane_par(vec_b[row][lane][LANE_W-1:0]);
        if (faults && chance(24)) begin
          flip = lane * LANE_PAR + $urandom_range(0, LANE_PAR - 1);
          par[bsel][flip] = ~par[bsel][flip];
          h_chk[slot][ERM_STEP_M0][lane][ERM_CHK_BPAR] = 1'b1;
          fault_count[F_BPAR]++;
          if (lane != 0) fault_count[F_HIGH_LANE]++;
        end
      end
      if (faults && chance(24)) begin
        tag[bsel] = tag[bsel] ^ (4'd1 << $urandom_range(0, 3));
        fault_count[F_TAG]++;
      end
      tagpar[bsel] = ^tag[bsel];
      if (faults && chance(24)) begin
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
      p[lane*LANE_W+:LANE_W] = (p0_row >= 0) ? vec_c[p0_row][lane][LANE_W-1:0] : LANE_W'(rand64());
      ppar[lane*LANE_PAR+:LANE_PAR] = (p0_row >= 0) ? lane_par(vec_c[p0_row][lane][LANE_W-1:0]) :
          LANE_PAR'($urandom);
      if (p0_row >= 0 && faults && chance(24)) begin
        flip = lane * LANE_PAR + $urandom_range(0, LANE_PAR - 1);
        ppar[flip] = ~ppar[flip];
        h_chk[slot][STEP_P0][lane][ERM_CHK_PPAR] = 1'b1;
        fault_count[F_PPAR]++;
        if (lane != 0) fault_count[F_HIGH_LANE]++;
      end
    end
    flags = 4'($urandom);
    if (p0_row >= 0) failed = faults ? chance(10) : 1'b0;
    else failed = 1'($urandom);
    fpar = (p0_row >= 0) ? ^{flags, failed} : 1'($urandom);
    if (p0_row >= 0 && failed) fault_count[F_FAILED_IN]++;
    if (p0_row >= 0 && faults && chance(20)) begin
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
    h_ascale[slot] = ascale;
    h_aspar[slot] = aspar;
    h_row[slot] = row;
    h_flags_in[slot] = flags;
    h_failed_in[slot] = failed;

    sb_in <= sb;
    a_in <= a;
    apar_in <= apar;
    ascale_in <= ascale;
    aspar_in <= aspar;
    bank_data <= data;
    bank_scale <= scale;
    bank_spar <= spar;
    bank_par <= par;
    bank_tag <= tag;
    bank_tagpar <= tagpar;
    p_in <= p;
    ppar_in <= ppar;
    flags_in <= flags;
    failed_in <= failed;
    fpar_in <= fpar;
  endtask

  // Scales at the LP cells in M0. A cell reads the A scale of its stage's
  // group and the B scale of its own lane from the row's bank.
  if (VARIANT == ERM_VARIANT_LP) begin : g_cell_scales
    localparam integer GROUP = STAGE / ERM_SCALE_GROUP_STAGES;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      wire [ERM_SCALE_W-1:0] ascale_seen = dut.g_lp.g_lane[lane].u_cell.cell_ascale_m0;
      wire aspar_seen = dut.g_lp.g_lane[lane].u_cell.cell_aspar_m0;
      wire [ERM_SCALE_W-1:0] bscale_seen = dut.g_lp.g_lane[lane].u_cell.cell_bscale_m0;
      wire bspar_seen = dut.g_lp.g_lane[lane].u_cell.cell_bspar_m0;
      wire bank = sb_in[ERM_SB_BSEL];

      always @(posedge clk) begin
        if (rst_n && !stop && !flip_mode && cycle >= WARM && sb_in[ERM_SB_VALID]) begin
          if ({aspar_seen, ascale_seen} !==
              {aspar_in[GROUP], ascale_in[GROUP*ERM_SCALE_W+:ERM_SCALE_W]})
            report($sformatf(
                   "lane %0d A scale %h parity %b at M0, expected %h",
                   lane,
                   ascale_seen,
                   aspar_seen,
                   ascale_in[GROUP*ERM_SCALE_W+:ERM_SCALE_W]
                   ));
          if ({bspar_seen, bscale_seen} !==
              {bank_spar[bank][lane], bank_scale[bank][lane*ERM_SCALE_W+:ERM_SCALE_W]})
            report($sformatf(
                   "lane %0d B scale %h parity %b at M0, expected %h of bank %0d",
                   lane,
                   bscale_seen,
                   bspar_seen,
                   bank_scale[bank][lane*ERM_SCALE_W+:ERM_SCALE_W],
                   bank
                   ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !stop && (!done || flip_mode)) begin
      if (cycle >= WARM) begin
        if (flip_mode) observe_outputs();
        else check_outputs();
      end
      drive_inputs();
      cycle <= cycle + 1;
      if (!flip_mode && next_row >= vec_count && rows_out >= vec_count) done <= 1'b1;
      if (cycle > watchdog_limit) begin
        $display("ERROR: watchdog after %0d cycles", cycle);
        errors++;
        done <= 1'b1;
        stop <= 1'b1;
      end
    end
  end

  // Flip sweep over the stage's own registers from the flop list: the A skew
  // with its parity, the A scale skew (LP), the sideband skew, the step controls with their parity,
  // the failed and flags path, the records, and the lane output registers of
  // the result and flags. In LP the random value and dot unit registers of
  // each lane are swept too, because they take their position, sideband
  // fields and INT4 enables from the stage. The other cell registers are swept
  // by the cell testbenches.
  string flop_path[MAX_FLOPS];
  int flop_width[MAX_FLOPS];
  int flop_group[MAX_FLOPS];
  int flop_lane[MAX_FLOPS];
  int flop_waiver[MAX_FLOPS];
  int flop_count;
  int outcome[GROUPS][OUTCOMES];
  int cases_shown;
  string waived_path[$];
  string waived_reason[$];

  // Registers whose flips can change a row's flags with no check of the
  // specification seeing it, each with its reason. A waiver covers only a flip
  // that changes nothing but the flags, and such flips are counted and printed.
  task automatic load_waivers(input string path);
    int fd;
    int split;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open waiver file %s", path);
      errors++;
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
      if (split >= line.len() - 2) begin
        $display("ERROR: waiver without a reason: %s", line);
        errors++;
        continue;
      end
      waived_path.push_back(line.substr(0, split - 1));
      waived_reason.push_back(line.substr(split + 1, line.len() - 2));
    end
    $fclose(fd);
  endtask

  function automatic int waiver_of(input string path);
    foreach (waived_path[k]) if (waived_path[k] == path) return k;
    return -1;
  endfunction

  function automatic bit starts_with(input string text, input string head);
    return text.len() >= head.len() && text.substr(0, head.len() - 1) == head;
  endfunction

  function automatic bit ends_with(input string text, input string tail);
    return text.len() >= tail.len() && text.substr(text.len() - tail.len(), text.len() - 1) == tail;
  endfunction

  // Stochastic rounding, the dot unit and the scale skew exist only in LP,
  // and stage 7 carries no scale
  function automatic bit group_used(input int group);
    if (group == G_ASCALE) return scale_kept(ERM_SCALE_GROUPS - 1);
    return VARIANT == ERM_VARIANT_LP || group < G_SR;
  endfunction

  function automatic bit group_full(input int group);
    return group == G_SR || group == G_DOT;
  endfunction

  function automatic string group_name(input int group);
    case (group)
      G_A: return "A skew";
      G_SB: return "sideband skew";
      G_CTL: return "step control";
      G_FLAGS: return "failed and flags";
      G_REC: return "records";
      G_PART: return "lane result";
      G_SR: return "random value";
      G_DOT: return "INT4 dot unit";
      G_ASCALE: return "A scale skew";
      default: return "lane flags";
    endcase
  endfunction

  function automatic string check_name(input int group);
    case (group)
      G_A: return "A parity (1) of the stage that owns the byte";
      G_SB: return "sideband parity (5) of the next stage";
      G_CTL:
      return "control parity (10) in this stage's P3 record, lane 0, or a lower type of lane 0";
      G_FLAGS: return "flags parity (11) of the next stage";
      G_REC: return "none, a record bit only replays the row";
      G_SR: return "type 7 in the P2 record or type 9 in the P3 record, same lane";
      G_DOT: return "type 6 in a record of the same lane";
      G_ASCALE: return "A parity (1) of the stage that reads the scale";
      default: return "partial parity (4) of the next stage in the same lane";
    endcase
  endfunction

  // Group of a register, or -1 for one the sweep does not take. A register
  // of the stage itself with no group fails the run.
  function automatic int group_of(input string path, output int lane);
    lane = 0;
    if (starts_with(path, "stg_a_skew_q") || starts_with(path, "stg_apar_skew_q")) return G_A;
    if (starts_with(path, "stg_sb_skew_q")) return G_SB;
    if (starts_with(path, "g_ascale.")) return G_ASCALE;
    if (starts_with(path, "stg_ctl_q") || starts_with(path, "stg_ctlpar_q")) return G_CTL;
    if (starts_with(
            path, "stg_fail_m_q"
        ) || starts_with(
            path, "stg_pfailed_q"
        ) || starts_with(
            path, "stg_pflags_q"
        ) || starts_with(
            path, "stg_pfpar_q"
        ))
      return G_FLAGS;
    if (starts_with(path, "stg_rec_")) return G_REC;
    for (int k = 0; k < LANES; k++) begin
      string prefix;
      prefix = $sformatf("%s.g_lane[%0d].u_cell.u_round.rnd_",
                         (VARIANT == ERM_VARIANT_DP) ? "g_dp" : "g_lp", k);
      if (starts_with(path, prefix)) begin
        lane = k;
        if (ends_with(path, "rnd_r_out") || ends_with(path, "rnd_rpar_q")) return G_PART;
        if (ends_with(path, "rnd_flags_out") || ends_with(path, "rnd_fpar_q")) return G_LANE_FLAGS;
      end
      if (VARIANT == ERM_VARIANT_LP) begin
        prefix = $sformatf("g_lp.g_lane[%0d].u_cell.", k);
        lane   = k;
        if (starts_with(path, {prefix, "u_sr."})) return G_SR;
        if (starts_with(path, {prefix, "u_mul."}) && !starts_with(path, {prefix, "u_mul.g_slice"}))
          return G_DOT;
      end
    end
    lane = 0;
    return -1;
  endfunction

  task automatic load_flops(input string path);
    int fd;
    int fields;
    int width;
    int group;
    int lane;
    string line;
    string name;
    string kind;
    flop_count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open flop list %s", path);
      errors++;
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
        errors++;
        continue;
      end
      group = group_of(name, lane);
      if (group < 0) begin
        if (!starts_with(name, "g_dp.") && !starts_with(name, "g_lp.")) begin
          $display("ERROR: stage register %s belongs to no flip group", name);
          errors++;
        end
        continue;
      end
      if (flop_count >= MAX_FLOPS) begin
        $display("ERROR: more than %0d registers to flip", MAX_FLOPS);
        errors++;
        break;
      end
      flop_path[flop_count]   = name;
      flop_width[flop_count]  = width;
      flop_group[flop_count]  = group;
      flop_lane[flop_count]   = lane;
      flop_waiver[flop_count] = waiver_of(name);
      flop_count++;
    end
    $fclose(fd);
    $display("flop list %s, %0d registers to flip", path, flop_count);
    if (flop_count == 0) errors++;
  endtask

  // A sampled sweep still flips one bit of every register. The random value
  // and dot unit registers are few, so they are flipped in full.
  function automatic bit flip_kept(input int index, input int bit_index, input int round);
    return group_full(flop_group[index]) || sample_keep(index, bit_index, round) ||
        (bit_index == sample_pick(index, 0, flop_width[index]) &&
         round == sample_pick(index, 1, FLIP_ROUNDS));
  endfunction

  function automatic string flagged_text();
    string text;
    text = "";
    if (obs_sb_par) text = {text, " sideband parity,"};
    if (obs_a_par) text = {text, " A parity,"};
    if (obs_ascale_par) text = {text, " A scale parity,"};
    for (int lane = 0; lane < LANES; lane++) begin
      if (obs_p_par[lane]) text = {text, $sformatf(" partial parity lane %0d,", lane)};
    end
    if (obs_fpar) text = {text, " flags parity,"};
    for (int step = 0; step < STEPS; step++) begin
      if (obs_rec[step])
        text = {
          text,
          $sformatf(
              " record step %0d lane %0d type %0d,", step, obs_rec_lane[step], obs_rec_type[step]
          )
        };
    end
    return (text == "") ? " none" : text.substr(0, text.len() - 2);
  endfunction

  // One flip of one bit in the middle of a burst, then the verdict
  task automatic flip_point(input int index, input int bit_index);
    int status;
    int first;
    int group;
    int lane;
    bit changed;
    bit flagged;
    bit specified;
    bit shadowed;
    bit waived;

    @(negedge clk);
    obs_sb_change = 1'b0;
    obs_sb_par = 1'b0;
    obs_a_change = 1'b0;
    obs_a_par = 1'b0;
    obs_a_used = 1'b0;
    obs_ascale_change = 1'b0;
    obs_ascale_par = 1'b0;
    obs_p_change = '0;
    obs_p_par = '0;
    obs_flags_change = 1'b0;
    obs_failed_change = 1'b0;
    obs_fpar = 1'b0;
    obs_rec = '0;
    obs_rec_field = 1'b0;
    obs_p3_lane0 = '0;
    obs_text = "";
    burst_start = cycle;
    first = flip_row;

    while (!stop && cycle < burst_start + FLIP_AT + 1) @(negedge clk);
    status = erm_flip({"tb_", BENCH, ".bench.dut.", flop_path[index]}, bit_index);
    if (status != 0) begin
      $display("ERROR: flip of %s bit %0d failed (%0d)", flop_path[index], bit_index, status);
      errors++;
    end
    while (!stop && cycle < burst_start + SETTLE) @(negedge clk);

    // Verdict
    group = flop_group[index];
    lane = flop_lane[index];
    changed = obs_sb_change || obs_a_change || obs_ascale_change || |obs_p_change || obs_flags_change ||
        obs_failed_change;
    flagged = obs_sb_par || obs_a_par || obs_ascale_par || |obs_p_par || obs_fpar || |obs_rec;
    shadowed = 1'b0;
    case (group)
      G_A: specified = obs_a_par;
      G_ASCALE: specified = obs_ascale_par;
      G_SB: specified = obs_sb_par;
      G_CTL: begin
        int lowest;
        lowest = ERM_CHK_CTLPAR;
        for (int chk = ERM_CHK_CTLPAR - 1; chk > 0; chk--) if (obs_p3_lane0[chk]) lowest = chk;
        specified = obs_rec[STEPS-1] && obs_rec_lane[STEPS-1] == 4'd0 &&
            obs_rec_type[STEPS-1] == 4'(ERM_CHK_CTLPAR) && lowest == ERM_CHK_CTLPAR;
        shadowed = obs_rec[STEPS-1] && obs_rec_lane[STEPS-1] == 4'd0 &&
            obs_rec_type[STEPS-1] == 4'(lowest) && lowest < ERM_CHK_CTLPAR;
      end
      G_FLAGS: specified = obs_fpar;
      G_REC: specified = 1'b0;
      G_SR:
      specified = (obs_rec[STEP_P0+2] && obs_rec_lane[STEP_P0+2] == 4'(lane) &&
                   obs_rec_type[STEP_P0+2] == 4'(ERM_CHK_ALNRES)) ||
          (obs_rec[STEPS-1] && obs_rec_lane[STEPS-1] == 4'(lane) &&
           obs_rec_type[STEPS-1] == 4'(ERM_CHK_RNDRES));
      G_DOT: begin
        specified = 1'b0;
        for (int step = 0; step < STEPS; step++) begin
          specified |= obs_rec[step] && obs_rec_lane[step] == 4'(lane) &&
              obs_rec_type[step] == 4'(ERM_CHK_MULRES);
        end
      end
      default: specified = obs_p_par[lane];
    endcase

    outcome[group][O_FLIPS]++;
    outcome[group][O_USED_SLICE] += int'(obs_a_used && !changed && !flagged);
    outcome[group][O_REC_FIELD] += int'(obs_rec_field && !changed && !flagged);
    if (!changed) begin
      outcome[group][flagged?O_FLAGGED : O_NONE]++;
      return;
    end
    outcome[group][O_CHANGED]++;
    if (specified) begin
      outcome[group][O_SPECIFIED]++;
    end else if (shadowed) begin
      outcome[group][O_SHADOWED]++;
    end else begin
      waived = flop_waiver[index] >= 0 && obs_flags_change && !obs_sb_change && !obs_a_change &&
          !obs_ascale_change &&
          !(|obs_p_change) && !obs_failed_change;
      if (waived) outcome[group][O_WAIVED]++;
      else outcome[group][flagged?O_OTHER : O_MISSED]++;
      if (cases_shown < MAX_CASES)
        $display(
            "FLIP %s %s bit %0d, flipped %0d cycles into a burst of rows %0d to %0d: %s; expected %s, seen%s",
            waived ? "WAIVED" : flagged ? "OTHER CHECK" : "MISS",
            flop_path[index],
            bit_index,
            FLIP_AT,
            first,
            (first + BURST - 1) % vec_count,
            obs_text,
            check_name(
                group
            ),
            flagged_text()
        );
      cases_shown++;
    end
  endtask

  task automatic flip_sweep(input string list_path, input string waiver_path);
    int points;
    int width;
    int missed;

    load_waivers(waiver_path);
    load_flops(list_path);
    if (errors != 0) return;

    // Widths as the model sees them, then the kept points
    points = 0;
    for (int f = 0; f < flop_count; f++) begin
      width = erm_flip_width({"tb_", BENCH, ".bench.dut.", flop_path[f]});
      if (width != flop_width[f]) begin
        $display("ERROR: register %s is %0d bits in the model, %0d in the list", flop_path[f],
                 width, flop_width[f]);
        errors++;
        return;
      end
      for (int b = 0; b < width; b++) begin
        for (int round = 0; round < FLIP_ROUNDS; round++) points += int'(flip_kept(f, b, round));
      end
    end
    watchdog_limit = cycle + points * (SETTLE + 2) + 1000;
    $display("flip sweep: %0d registers, %0d points", flop_count, points);

    for (int group = 0; group < GROUPS; group++) begin
      for (int k = 0; k < OUTCOMES; k++) outcome[group][k] = 0;
    end
    cases_shown = 0;
    flip_row = 0;

    // Bubbles until the port faults of the traffic have left the stage
    burst_start = -SETTLE;
    flip_mode = 1'b1;
    repeat (SETTLE) @(negedge clk);
    for (int f = 0; f < flop_count && !stop; f++) begin
      for (int b = 0; b < flop_width[f] && !stop; b++) begin
        for (int round = 0; round < FLIP_ROUNDS && !stop; round++) begin
          if (flip_kept(f, b, round)) flip_point(f, b);
        end
      end
    end
    flip_mode = 1'b0;

    $display("  %-17s %6s %8s %10s %9s %6s %7s %7s %8s %7s", "group", "flips", "changed",
             "specified", "shadowed", "other", "missed", "waived", "flagged", "none");
    missed = 0;
    for (int group = 0; group < GROUPS; group++) begin
      if (!group_used(group)) continue;
      $display("  %-17s %6d %8d %10d %9d %6d %7d %7d %8d %7d", group_name(group),
               outcome[group][O_FLIPS], outcome[group][O_CHANGED], outcome[group][O_SPECIFIED],
               outcome[group][O_SHADOWED], outcome[group][O_OTHER], outcome[group][O_MISSED],
               outcome[group][O_WAIVED], outcome[group][O_FLAGGED], outcome[group][O_NONE]);
      missed += outcome[group][O_OTHER] + outcome[group][O_MISSED];
      if (outcome[group][O_FLIPS] == 0) begin
        $display("ERROR: no flip in group %s", group_name(group));
        errors++;
      end
      if (group >= G_SR && outcome[group][O_CHANGED] == 0) begin
        $display("ERROR: no flip in group %s changed a row", group_name(group));
        errors++;
      end
    end
    $display("  changed: the row's result, flags, failed bit, sideband, or an A byte or scale");
    $display("  of a later stage differs. shadowed: a control flip whose P3 record names the");
    $display("  lower type that the lane 0 cell raised in the same step. flagged: unchanged,");
    $display("  but a record or a parity error downstream replays it.");
    $display("  none: unchanged and unflagged, of them %0d A flips in slices of this or an earlier",
             outcome[G_A][O_USED_SLICE]);
    $display("  stage and %0d record lane or type flips without a detection",
             outcome[G_REC][O_REC_FIELD]);
    foreach (waived_path[k]) $display("  waived %s: %s", waived_path[k], waived_reason[k]);
    if (missed != 0) begin
      $display("ERROR: %0d flips changed a row without the check the specification names for them",
               missed);
      errors++;
    end
  endtask

  string root;
  string build;
  string vec_path;
  string stage_arg;
  string list_path;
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
    stop = 1'b0;
    flip_mode = 1'b0;
    burst_start = 0;
    flip_row = 0;
    rst_n = 1'b0;
    for (int k = 0; k < F_CLASSES; k++) fault_count[k] = 0;

    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("build=%s", build)) build = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = COUNT_DEFAULT;
    void'($urandom(seed));
    sample_setup();
    errors += sample_errors;

    // Vectors from the reference, made again on every run
    // The LP rows need the stage number for their random values
    vec_path = {build, "/", BENCH, "_vectors.txt"};
    stage_arg = (VARIANT == ERM_VARIANT_LP) ? $sformatf(" --stage %0d", STAGE) : "";
    cmd = $sformatf(
        {
          "rm -f \"%s\" && \"${PY:-python3}\" \"%s/dv/unit/%s/gen_%s.py\"",
          " --seed %0d --count %0d --lanes %0d%s --out \"%s\""
        },
        vec_path,
        root,
        BENCH,
        BENCH,
        seed,
        count,
        LANES,
        stage_arg,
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
      h_ascale[k] = '0;
      h_aspar[k] = '0;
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
    ascale_in = '0;
    aspar_in = '0;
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
      bank_scale[bank] = '0;
      bank_spar[bank] = '0;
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
    if (VARIANT == ERM_VARIANT_LP)
      $display(
          "  faults: A scale parity %0d (no mx %0d), B scale parity %0d (no mx %0d)",
          fault_count[F_ASPAR],
          fault_count[F_ASPAR_QUIET],
          fault_count[F_BSPAR],
          fault_count[F_BSPAR_QUIET]
      );

    // Every fault class must have been injected, the scale classes in LP only
    for (int k = 0; k < F_CLASSES; k++) begin
      if (fault_count[k] == 0 && (VARIANT == ERM_VARIANT_LP || k < F_ASPAR)) begin
        $display("ERROR: fault class %0d never injected", k);
        errors++;
      end
    end

    // Flip sweep on the register list of this stage
    if ($test$plusargs("noflip")) begin
      $display("ERROR: flip sweep not run (+noflip), which fails the test");
      errors++;
    end else if (!stop && vec_count > 0) begin
      // The bound checkers assert fault-free behaviour, which the flips break
      $assertcontrol(4, 255, 5);
      list_path = {build, "/", BENCH, "_flops.txt"};
      cmd = $sformatf(
          {
            "rm -f \"%s\" && cd \"%s\" && \"${PY:-python3}\" dv/fault/erm_flops.py --files %s",
            " --top erm_stage --param VARIANT=%0d --param LANES=%0d --param LANE_W=%0d",
            " --param A_W=%0d --param M_LAT=%0d --param STEPS=%0d --param STAGE=%0d",
            " --out \"%s\" > \"%s.log\" 2>&1"
          },
          list_path,
          root,
          FILE_LIST,
          VARIANT,
          LANES,
          LANE_W,
          A_W,
          M_LAT,
          STEPS,
          STAGE,
          list_path,
          list_path
      );
      $display("listing flops: %s", cmd);
      if ($system(cmd) != 0) begin
        $display("ERROR: flop listing failed, see %s.log", list_path);
        errors++;
      end else begin
        flip_sweep(list_path, {root, "/dv/unit/stage/flip_waivers.txt"});
      end
    end

    pass = errors == 0 && mismatches == 0 && vec_count > 0 && rows_out == vec_count;
    $display("%0d rows, %0d mismatches, %0d errors", rows_out, mismatches, errors);
    if (pass) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
