// Fault injector: single-bit flips into live rows and stored operands

module erm_tb_fault
  import erm_tb_pkg::*;
#(
    parameter int VARIANT = 0,
    parameter int STAGES  = 8,
    parameter int LANES   = 16
) (
    input logic   clk,
    input logic   rst_n,
    input longint cycle
);

  localparam bit DP = VARIANT == ERM_VARIANT_DP;
  localparam int LANE_W = DP ? 64 : 32;
  localparam int LANE_PAR_W = LANE_W / 8;
  localparam int A_SLICE_W = LANE_W;
  localparam int A_W = DP ? ERM_A_W_DP : ERM_A_W_LP;
  localparam int SKEW = ERM_L;
  localparam int LOG_DEPTH = 64;
  localparam int DETECT_LIMIT = 100;
  localparam int REPLAY_LIMIT = 48;
  // Steps M0 to P3 of a stage, three multiplier steps in DP
  localparam int M_LAT = DP ? ERM_M_LAT_DP : ERM_M_LAT_LP;
  localparam int STEP_P0 = M_LAT;
  localparam int STEP_P3 = M_LAT + ERM_L - 1;
  localparam int FIRST_PFLAGS = STEP_P0 + 1;
  localparam int OUT_STEP = STEP_P3 + 1;
  // Held B store halves, lanes 0 to LANES/2-1 in the low half
  localparam int HALF_LANES = LANES / 2;
  // No DP cell result register is named here, so the DP build skips the
  // stage partial target and rotates over the other six
  localparam int LIVE_KINDS = DP ? 6 : 7;
  localparam int CHECKER_QUIET = 64;
  localparam int HOLD_LIMIT = 2000;
  localparam int BEAT_LIMIT = 400;
  // Arrival at the drain in periods after issue, and the lateness allowed
  // for a record of the flipped copy
  localparam int ARRIVAL = ERM_RD_LAT + SKEW * STAGES + M_LAT;
  localparam int RECORD_SLACK = 1;

  // Cell register targets, generated from the build's flop list. Other builds
  // of this file get one dummy target, and the cell tests fail there.
`ifdef ERM_TB_CELL_TARGETS
  `include "erm_tb_cell_targets.svh"
`else
  localparam bit CELL_BUILT = 1'b0;
  localparam int CELL_CLASSES = 1;
  localparam int CELL_TARGETS = 1;
  localparam int CELL_UNCLASSED = 0;
  localparam int CELL_CLASS[CELL_TARGETS] = '{0};
  localparam int CELL_LOW[CELL_TARGETS] = '{0};
  localparam int CELL_WIDTH[CELL_TARGETS] = '{1};
  localparam int CELL_STEP[CELL_TARGETS] = '{1};

  function automatic string cell_class_name(int index);
    return "none";
  endfunction

  function automatic string cell_target_name(int index);
    return "none";
  endfunction
`endif

  typedef enum int {
    K_ASKEW,
    K_SBDATA,
    K_SBVALID,
    K_SBSLOT,
    K_PART,
    K_BANK,
    K_FLAGS,
    K_HOLD_A,
    K_HOLD_C,
    K_STORE,
    K_CELL,
    K_COUNT
  } kind_t;

  typedef enum int {
    OP_PEEK,
    OP_FLIP
  } op_t;

  // Rows by what their instruction rounds or multiplies
  localparam int ROW_OTHER = 0;
  localparam int ROW_SR = 1;
  localparam int ROW_INT4 = 2;
  localparam int ROW_CLASSES = 3;

  // One flip: where, and the row it hit
  typedef struct {
    kind_t      kind;
    int         stage;
    int         pos;
    int         slice;
    int         lane;
    int         bit_index;
    bit         parity;
    int         field;
    int         bank;
    int         slot;
    int         row;
    logic [7:0] tag;
    longint     issued;
    longint     when;
  } flip_t;

  // Access request, served by the block of the named stage
  event                   access_ev;
  op_t                    req_op;
  flip_t                  req;
  int                     served;
  logic                   served_value;

  // Issue log, indexed by period modulo its depth
  longint                 tick;
  longint                 last_restart;
  longint                 sideband_hit;
  logic                   log_valid        [   LOG_DEPTH];
  logic   [          3:0] log_slot         [   LOG_DEPTH];
  logic   [          2:0] log_row          [   LOG_DEPTH];
  logic   [          7:0] log_tag          [   LOG_DEPTH];

  // Design signals sampled in the middle of each period
  logic   [ ERM_SB_W-1:0] sb_skew          [      STAGES] [     SKEW];
  logic   [ ERM_SB_W-1:0] sb_in            [      STAGES];
  logic   [ERM_CTL_W-1:0] ctl_step         [      STAGES] [1:STEP_P3];
  logic                   out_valid        [      STAGES];

  // Results
  int                     errors;
  int                     injected         [     K_COUNT];
  int                     corrected        [     K_COUNT];
  int                     poisoned         [     K_COUNT];
  int                     latency_worst;
  int                     latency_count;
  int                     uncorr_expected;
  int                     poisoned_rows;
  logic   [         31:0] rng_state;

  // Cell flip results by class
  int                     cell_class_next;
  int                     cell_injected    [CELL_CLASSES];
  int                     cell_corrected   [CELL_CLASSES];
  int                     cell_poisoned    [CELL_CLASSES];
  int                     cell_no_effect   [CELL_CLASSES];
  int                     cell_wrong       [CELL_CLASSES];
  int                     double_corrected;

  // Corrected rows by row class, and whether sideband flips may hit the
  // stochastic rounding fields
  int                     class_corrected  [ ROW_CLASSES];
  bit                     sb_seed_targets;

  function automatic void fail(string text);
    $display("ERROR: cycle %0d: fault: %s", cycle, text);
    errors++;
  endfunction

  // Kind index for callers outside this module, where Verilator cannot reach
  // the enum items of a parameterized instance
  function automatic int sideband_data_kind();
    return int'(K_SBDATA);
  endfunction

  function automatic string kind_name(kind_t kind);
    case (kind)
      K_ASKEW:   return "A skew";
      K_SBDATA:  return "sideband data";
      K_SBVALID: return "sideband valid";
      K_SBSLOT:  return "sideband slot";
      K_PART:    return "stage partial";
      K_BANK:    return "B bank";
      K_FLAGS:   return "flags path";
      K_HOLD_A:  return "A hold RAM";
      K_HOLD_C:  return "C hold RAM";
      K_STORE:   return "held B store";
      K_CELL:    return "cell register";
      default:   return "?";
    endcase
  endfunction

  function automatic string describe(flip_t flip);
    string where;
    case (flip.kind)
      K_ASKEW:
      where = $sformatf(
          "stage %0d skew %0d slice %0d %s bit %0d",
          flip.stage,
          flip.pos,
          flip.slice,
          flip.parity ? "parity" : "data",
          flip.bit_index
      );
      K_SBDATA, K_SBVALID, K_SBSLOT:
      where =
          $sformatf("stage %0d skew %0d sideband bit %0d", flip.stage, flip.pos, flip.bit_index);
      K_PART:
      where = $sformatf(
          "stage %0d lane %0d result %s bit %0d",
          flip.stage,
          flip.lane,
          flip.parity ? "parity" : "data",
          flip.bit_index
      );
      K_BANK:
      where = $sformatf(
          "stage %0d bank %0d lane %0d %s bit %0d",
          flip.stage,
          flip.bank,
          flip.lane,
          flip.parity ? "parity" : "data",
          flip.bit_index
      );
      K_HOLD_A:
      where = $sformatf(
          "address %0d slice %0d %s bit %0d",
          flip.pos,
          flip.slice,
          flip.parity ? "parity" : "data",
          flip.bit_index
      );
      K_HOLD_C:
      where = $sformatf(
          "address %0d lane %0d %s bit %0d",
          flip.pos,
          flip.lane,
          flip.parity ? "parity" : "data",
          flip.bit_index
      );
      K_STORE:
      where = $sformatf(
          "stage %0d lane %0d %s bit %0d",
          flip.stage,
          flip.lane,
          flip.parity ? "parity" : "data",
          flip.bit_index
      );
      K_CELL:
      where = $sformatf(
          "%s %s bit %0d, stage %0d lane %0d step %0d, cycle %0d",
          cell_class_name(
              CELL_CLASS[flip.field]
          ),
          cell_target_name(
              flip.field
          ),
          flip.bit_index + CELL_LOW[flip.field],
          flip.stage,
          flip.lane,
          flip.pos,
          flip.when
      );
      default:
      where = $sformatf("stage %0d step %0d field %0d bit %0d", flip.stage, flip.pos, flip.field,
                        flip.bit_index);
    endcase
    return $sformatf(
        "%s (%s), slot %0d row %0d tag %02h, %s",
        kind_name(
            flip.kind
        ),
        where,
        flip.slot,
        flip.row,
        flip.tag,
        (flip.issued < 0) ? "waiting to issue" : $sformatf(
            "issue cycle %0d", flip.issued
        )
    );
  endfunction

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % unsigned'(high - low + 1));
  endfunction

  initial begin
    errors = 0;
    tick = 0;
    last_restart = -1000;
    sideband_hit = -1;
    served = 0;
    latency_worst = 0;
    latency_count = 0;
    uncorr_expected = 0;
    poisoned_rows = 0;
    rng_state = 32'hFA17_0001;
    foreach (injected[i]) begin
      injected[i]  = 0;
      corrected[i] = 0;
      poisoned[i]  = 0;
    end
    foreach (log_valid[i]) log_valid[i] = 1'b0;
    cell_class_next  = 0;
    double_corrected = 0;
    sb_seed_targets  = $test$plusargs("sbseed");
    foreach (class_corrected[i]) class_corrected[i] = 0;
    foreach (cell_injected[i]) begin
      cell_injected[i]  = 0;
      cell_corrected[i] = 0;
      cell_poisoned[i]  = 0;
      cell_no_effect[i] = 0;
      cell_wrong[i]     = 0;
    end
  end

  function automatic void seed(int unsigned value);
    rng_state = value ^ 32'hFA17_0001;
    if (rng_state == 32'd0) rng_state = 32'h1;
  endfunction

  // Periods advance at the rising edge, and the middle of a period is where
  // we look and flip
  always begin
    @(posedge clk);
    tick++;
  end

  always begin
    int index;
    @(negedge clk);
    index = int'(tick % longint'(LOG_DEPTH));
    if (erm_tb_top.u_dpas.u_ctl.chk_restart_valid) last_restart = tick;
    log_valid[index] = rst_n && erm_tb_top.u_dpas.u_ctl.seq_iss_valid;
    log_slot[index]  = erm_tb_top.u_dpas.u_ctl.seq_iss_slot;
    log_row[index]   = erm_tb_top.u_dpas.u_ctl.seq_iss_row;
    log_tag[index]   = erm_tb_top.u_dpas.u_ctl.seq_slot_tags[8*erm_tb_top.u_dpas.u_ctl.seq_iss_slot+:8];
  end

  // Row copy issued a given number of periods before the current one
  function automatic bit issued_row(int age, output int slot, output int row,
                                    output logic [7:0] tag, output longint issued);
    int index;
    issued = tick - longint'(age);
    if (age < 0 || age >= LOG_DEPTH || issued < 0) return 1'b0;
    index = int'(issued % longint'(LOG_DEPTH));
    slot  = int'(log_slot[index]);
    row   = int'(log_row[index]);
    tag   = log_tag[index];
    return log_valid[index];
  endfunction

  // Per-stage probes and access
  genvar stage_g;
  genvar lane_g;
  generate
    for (stage_g = 0; stage_g < STAGES; stage_g++) begin : g_stage
      for (genvar pos_g = 0; pos_g < SKEW; pos_g++) begin : g_skew
        assign sb_skew[stage_g][pos_g] =
            erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_sb_skew_q[pos_g];
      end
      for (genvar step_g = 1; step_g <= STEP_P3; step_g++) begin : g_ctl
        assign ctl_step[stage_g][step_g] =
            erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_ctl_q[step_g];
      end
      assign sb_in[stage_g] = erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_sb_in;
      always @(posedge clk) out_valid[stage_g] <= ctl_step[stage_g][STEP_P3][ERM_CTL_VALID];

      always @(access_ev) begin
        int index;
        if (req.stage == stage_g) begin
          case (req.kind)
            K_ASKEW: begin
              if (req.parity) begin
                index = req.pos * A_W / 8 + req.slice * A_SLICE_W / 8 + req.bit_index;
                if (req_op == OP_FLIP)
                  erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_apar_skew_q[index] =
                      ~erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_apar_skew_q[index];
                served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_apar_skew_q[index];
              end else begin
                index = req.pos * A_W + req.slice * A_SLICE_W + req.bit_index;
                if (req_op == OP_FLIP)
                  erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_a_skew_q[index] =
                      ~erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_a_skew_q[index];
                served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_a_skew_q[index];
              end
              served++;
            end
            K_SBDATA, K_SBVALID, K_SBSLOT: begin
              if (req_op == OP_FLIP)
                erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_sb_skew_q[req.pos][req.bit_index] =
                    ~erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_sb_skew_q[req.pos][req.bit_index];
              served_value =
                  erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_sb_skew_q[req.pos][req.bit_index];
              served++;
            end
            K_BANK: begin
              index = req.parity ? req.lane * LANE_PAR_W + req.bit_index :
                  req.lane * LANE_W + req.bit_index;
              case ({
                req.bank[0], req.parity
              })
                2'b00: begin
                  if (req_op == OP_FLIP)
                    erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank0_data_q[index] =
                        ~erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank0_data_q[index];
                  served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank0_data_q[index];
                end
                2'b01: begin
                  if (req_op == OP_FLIP)
                    erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank0_par_q[index] =
                        ~erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank0_par_q[index];
                  served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank0_par_q[index];
                end
                2'b10: begin
                  if (req_op == OP_FLIP)
                    erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank1_data_q[index] =
                        ~erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank1_data_q[index];
                  served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank1_data_q[index];
                end
                default: begin
                  if (req_op == OP_FLIP)
                    erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank1_par_q[index] =
                        ~erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank1_par_q[index];
                  served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.bh_bank1_par_q[index];
                end
              endcase
              served++;
            end
            K_FLAGS: begin
              case (req.field)
                0: begin
                  if (req_op == OP_FLIP)
                    erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_pflags_q[req.pos][req.bit_index] =
                        ~erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_pflags_q[req.pos][req.bit_index];
                  served_value =
                      erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_pflags_q[req.pos][req.bit_index];
                end
                1: begin
                  if (req_op == OP_FLIP)
                    erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_pfailed_q[req.pos] =
                        ~erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_pfailed_q[req.pos];
                  served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_pfailed_q[req.pos];
                end
                default: begin
                  if (req_op == OP_FLIP)
                    erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_pfpar_q[req.pos] =
                        ~erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_pfpar_q[req.pos];
                  served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_stage.stg_pfpar_q[req.pos];
                end
              endcase
              served++;
            end
            default: ;
          endcase
        end
      end

      // Held B store entries, data then parity
      for (genvar half_g = 0; half_g < 2; half_g++) begin : g_half
        for (genvar slot_g = 0; slot_g < ERM_SLOTS; slot_g++) begin : g_slot
          always @(access_ev) begin
            int index;
            if (req.stage == stage_g && req.kind == K_STORE && req.lane / HALF_LANES == half_g &&
                req.slot == slot_g) begin
              index = req.parity ?
                  HALF_LANES * LANE_W + (req.lane % HALF_LANES) * LANE_PAR_W + req.bit_index :
                  (req.lane % HALF_LANES) * LANE_W + req.bit_index;
              if (req_op == OP_FLIP)
                erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.g_half[half_g].g_slot[slot_g]
                    .bh_entry_q[index] = ~erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.g_half[half_g]
                    .g_slot[slot_g].bh_entry_q[index];
              served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_bhold.g_half[half_g]
                  .g_slot[slot_g].bh_entry_q[index];
              served++;
            end
          end
        end
      end

      // Cell result registers of the LP lanes, one block per lane
      if (!DP) begin : g_lp_cells
        for (lane_g = 0; lane_g < LANES; lane_g++) begin : g_lane
          always @(access_ev) begin
            if (req.stage == stage_g && req.kind == K_PART && req.lane == lane_g) begin
              if (req.parity) begin
                if (req_op == OP_FLIP)
                  erm_tb_top.u_dpas.g_stage[stage_g].u_stage.g_lp.g_lane[lane_g].u_cell.u_round
                      .rnd_rpar_q[req.bit_index] = ~erm_tb_top.u_dpas.g_stage[stage_g].u_stage.g_lp
                      .g_lane[lane_g].u_cell.u_round.rnd_rpar_q[req.bit_index];
                served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_stage.g_lp.g_lane[lane_g].u_cell
                    .u_round.rnd_rpar_q[req.bit_index];
              end else begin
                if (req_op == OP_FLIP)
                  erm_tb_top.u_dpas.g_stage[stage_g].u_stage.g_lp.g_lane[lane_g].u_cell.u_round
                      .rnd_r_out[req.bit_index] = ~erm_tb_top.u_dpas.g_stage[stage_g].u_stage.g_lp
                      .g_lane[lane_g].u_cell.u_round.rnd_r_out[req.bit_index];
                served_value = erm_tb_top.u_dpas.g_stage[stage_g].u_stage.g_lp.g_lane[lane_g].u_cell
                    .u_round.rnd_r_out[req.bit_index];
              end
              served++;
            end
          end
        end
      end

      // Cell registers of every lane
`ifdef ERM_TB_CELL_TARGETS
      for (lane_g = 0; lane_g < LANES; lane_g++) begin : g_cell_lane
        always @(access_ev) begin
          if (req.stage == stage_g && req.kind == K_CELL && req.lane == lane_g) begin
            case (req.field)
              `include "erm_tb_cell_access.svh"
              default: ;
            endcase
            served++;
          end
        end
      end
`endif
    end
  endgenerate

  // Hold RAMs, address slot * 8 + row, data then byte parity. An LP A row has
  // its two scale bytes between the data and the parity.
  always @(access_ev) begin
    int index;
    if (req.kind == K_HOLD_A) begin
      index = req.parity ? A_W + (DP ? 0 : ERM_A_USER_W) + req.slice * A_SLICE_W / 8 + req.bit_index :
          req.slice * A_SLICE_W + req.bit_index;
      if (req_op == OP_FLIP)
        erm_tb_top.u_dpas.u_ctl.u_stage_buf.u_a_ram.ram_mem[req.pos][index] =
            ~erm_tb_top.u_dpas.u_ctl.u_stage_buf.u_a_ram.ram_mem[req.pos][index];
      served_value = erm_tb_top.u_dpas.u_ctl.u_stage_buf.u_a_ram.ram_mem[req.pos][index];
      served++;
    end else if (req.kind == K_HOLD_C) begin
      index = req.parity ? LANES * LANE_W + req.lane * LANE_PAR_W + req.bit_index :
          req.lane * LANE_W + req.bit_index;
      if (req_op == OP_FLIP)
        erm_tb_top.u_dpas.u_ctl.u_stage_buf.u_c_ram.ram_mem[req.pos][index] =
            ~erm_tb_top.u_dpas.u_ctl.u_stage_buf.u_c_ram.ram_mem[req.pos][index];
      served_value = erm_tb_top.u_dpas.u_ctl.u_stage_buf.u_c_ram.ram_mem[req.pos][index];
      served++;
    end
  end

  // Flip one bit and read it back, so that a write the simulator dropped
  // cannot pass as an undetected fault
  task automatic flip_now(flip_t flip, output bit ok);
    logic old_value;
    logic new_value;
    logic kept_value;
    // The bound checkers assert the fault-free transfer of every register,
    // so we switch their assertions off from the flip until the fault has
    // left the block. Control 4 with directive types 5 (assert and assume)
    // leaves the covers counting, which see the checks that the flip sets off.
    $assertcontrol(4, 255, 5);
    req = flip;
    served = 0;
    req_op = OP_PEEK;
    ->access_ev;
    #1 old_value = served_value;
    req_op = OP_FLIP;
    ->access_ev;
    #1 new_value = served_value;
    req_op = OP_PEEK;
    ->access_ev;
    #1 kept_value = served_value;
    ok = (served == 3) && (new_value === ~old_value) && (kept_value === new_value);
    if (!ok)
      fail($sformatf(
           "flip not stored (served %0d, %b then %b, %b): %s",
           served,
           old_value,
           new_value,
           kept_value,
           describe(
               flip
           )
           ));
  endtask

  // Random register of a cell class
  function automatic int cell_pick(int class_index);
    int count;
    int chosen;
    count = 0;
    for (int index = 0; index < CELL_TARGETS; index++)
    if (CELL_CLASS[index] == class_index) count++;
    chosen = pick(0, count - 1);
    for (int index = 0; index < CELL_TARGETS; index++) begin
      if (CELL_CLASS[index] == class_index) begin
        if (chosen == 0) return index;
        chosen--;
      end
    end
    return 0;
  endfunction

  // Random target of a kind, the row is filled in when it is found live
  function automatic flip_t choose(kind_t kind);
    flip_t flip;
    flip.kind = kind;
    flip.slice = 0;
    flip.field = 0;
    flip.bank = 0;
    flip.slot = -1;
    flip.row = 0;
    flip.tag = 8'h00;
    flip.issued = 0;
    flip.when = 0;
    flip.stage = pick(0, STAGES - 1);
    flip.pos = pick(0, SKEW - 1);
    flip.lane = pick(0, LANES - 1);
    flip.parity = pick(0, 8) == 0;
    flip.bit_index = flip.parity ? pick(0, LANE_PAR_W - 1) : pick(0, LANE_W - 1);
    case (kind)
      K_ASKEW: begin
        flip.stage = pick(0, STAGES - 2);
        flip.slice = pick(flip.stage + 1, STAGES - 1);
      end
      K_SBDATA: begin
        // ISN, format, row, or sr and seed
        case (pick(
            0, sb_seed_targets ? 3 : 2
        ))
          0: flip.bit_index = pick(ERM_SB_ISN_LSB, ERM_SB_ISN_LSB + ERM_ISN_W - 1);
          1: flip.bit_index = pick(ERM_SB_FMT_LSB, ERM_SB_FMT_LSB + 3);
          2: flip.bit_index = pick(ERM_SB_ROW_LSB, ERM_SB_ROW_LSB + ERM_ROW_W - 1);
          default: flip.bit_index = pick(ERM_SB_SR, ERM_SB_SEED_LSB + ERM_CMD_SEED_W - 1);
        endcase
      end
      K_SBVALID: flip.bit_index = ERM_SB_VALID;
      K_CELL: begin
        flip.field = cell_pick(cell_class_next);
        flip.pos = CELL_STEP[flip.field];
        flip.parity = 1'b0;
        flip.bit_index = pick(0, CELL_WIDTH[flip.field] - 1);
      end
      K_SBSLOT:  flip.bit_index = pick(ERM_SB_SLOT_LSB, ERM_SB_SLOT_LSB + ERM_SLOT_W - 1);
      K_FLAGS: begin
        flip.pos = pick(FIRST_PFLAGS, OUT_STEP);
        flip.field = pick(0, 2);
        flip.bit_index = (flip.field == 0) ? pick(0, ERM_FLAG_W - 1) : 0;
      end
      default:   ;
    endcase
    return flip;
  endfunction

  // Step of the stage at which the target holds its row, counted from M0
  function automatic int target_step(flip_t flip);
    case (flip.kind)
      K_ASKEW, K_SBDATA, K_SBVALID, K_SBSLOT: return flip.pos + 1;
      K_PART: return OUT_STEP;
      K_BANK: return 0;
      default: return flip.pos;
    endcase
  endfunction

  // Valid bit of the design's own copy of the row at the target
  function automatic logic design_valid(flip_t flip);
    case (flip.kind)
      K_ASKEW, K_SBDATA, K_SBVALID, K_SBSLOT: return sb_skew[flip.stage][flip.pos][ERM_SB_VALID];
      K_BANK: return sb_in[flip.stage][ERM_SB_VALID];
      K_PART: return out_valid[flip.stage];
      default:
      return (flip.pos == OUT_STEP) ? out_valid[flip.stage] :
          ctl_step[flip.stage][flip.pos][ERM_CTL_VALID];
    endcase
  endfunction

  // Fills in the row at the target in this period, checks the design's view
  function automatic bit live_row(ref flip_t flip);
    int            slot;
    int            row;
    logic   [ 7:0] tag;
    longint        issued;
    bit            valid;
    logic   [ERM_SB_W-1:0] sb;
    valid = issued_row(ERM_RD_LAT + ERM_L * flip.stage + target_step(flip), slot, row, tag, issued);
    // The copy presented in a restart cycle is dropped on its way
    if (valid !== design_valid(flip)) begin
      if (tick - last_restart < 64) return 1'b0;
      fail($sformatf(
           "row at the target disagrees with the issue cycle numbering: %s", describe(flip)));
      return 1'b0;
    end
    if (!valid) return 1'b0;
    sb = (flip.kind == K_BANK) ? sb_in[flip.stage] : sb_skew[flip.stage][flip.pos];
    // The copy whose sideband we flipped carries the flip on to the later
    // stages, so it is no target and no error
    if (flip.kind inside {K_ASKEW, K_SBDATA, K_SBVALID, K_SBSLOT, K_BANK} &&
        (int'(sb[ERM_SB_SLOT_LSB+:ERM_SLOT_W]) != slot || int'(sb[ERM_SB_ROW_LSB+:ERM_ROW_W]) != row)) begin
      if (issued == sideband_hit) return 1'b0;
      fail($sformatf(
           "sideband names slot %0d row %0d at the target, issue log slot %0d row %0d",
           sb[ERM_SB_SLOT_LSB+:ERM_SLOT_W],
           sb[ERM_SB_ROW_LSB+:ERM_ROW_W],
           slot,
           row
           ));
      return 1'b0;
    end
    if (flip.kind == K_BANK) flip.bank = int'(sb[ERM_SB_BSEL]);
    flip.slot = slot;
    flip.row = row;
    flip.tag = tag;
    flip.issued = issued;
    flip.when = tick;
    return 1'b1;
  endfunction

  // Expected error log entry of a poisoned row hit by a flip
  function automatic void expected_log(flip_t flip, output int stage, output int lane,
                                       output int check);
    bit at_drain;
    at_drain = flip.kind inside {K_SBDATA, K_SBVALID, K_SBSLOT, K_PART, K_FLAGS} &&
        flip.stage == STAGES - 1;
    lane = 0;
    case (flip.kind)
      K_ASKEW: begin
        stage = flip.slice;
        check = ERM_CHK_APAR;
      end
      K_BANK: begin
        stage = flip.stage;
        lane  = flip.lane;
        check = ERM_CHK_BPAR;
      end
      K_SBDATA, K_SBVALID: check = at_drain ? ERM_CHK_LOST : ERM_CHK_SBPAR;
      K_SBSLOT: check = at_drain ? ERM_CHK_LOST : ERM_CHK_BTAG;
      K_PART: begin
        check = ERM_CHK_PPAR;
        lane  = at_drain ? 0 : flip.lane;
      end
      K_HOLD_A: begin
        stage = flip.slice;
        check = ERM_CHK_APAR;
      end
      K_HOLD_C: begin
        stage = 0;
        lane  = flip.lane;
        check = ERM_CHK_PPAR;
      end
      K_STORE: begin
        stage = flip.stage;
        lane  = flip.lane;
        check = ERM_CHK_BPAR;
      end
      default: check = ERM_CHK_FLGPAR;
    endcase
    if (flip.kind inside {K_SBDATA, K_SBVALID, K_SBSLOT, K_PART, K_FLAGS})
      stage = at_drain ? int'(ERM_LOG_STAGE_DRAIN) : flip.stage + 1;
  endfunction

  // Waits for a live row at a random target of the kind and flips it there
  task automatic inject(kind_t kind, int want_slot, int min_row, longint issued_after,
                        output flip_t flip);
    inject_rows(kind, want_slot, min_row, ERM_ROWS_MAX - 1, 0, issued_after, flip);
  endtask

  // Rows behind a live row in its instruction, -1 once its beat has left
  function automatic int rows_after(flip_t flip);
    int index;
    index = beat_index(flip.tag, flip.row);
    if (index < 0) return -1;
    return rows_of(index) - 1 - flip.row;
  endfunction

  // As inject, with the row of a wanted slot at most max_row, and any row
  // with at least spare rows behind it in its instruction
  task automatic inject_rows(kind_t kind, int want_slot, int min_row, int max_row, int spare,
                             longint issued_after, output flip_t flip);
    bit ok;
    int tries;
    tries = 0;
    forever begin
      flip = choose(kind);
      for (int wait_period = 0; wait_period < 200; wait_period++) begin
        @(negedge clk);
        #1;
        if (live_row(
                flip
            ) && (want_slot < 0 || (flip.slot == want_slot && flip.row >= min_row &&
                                    flip.row <= max_row && flip.issued > issued_after &&
                                    poison_fits(
                flip
            ))) && (spare == 0 || rows_after(
                flip
            ) >= spare)) begin
          flip_now(flip, ok);
          if (kind inside {K_SBDATA, K_SBVALID, K_SBSLOT}) sideband_hit = flip.issued;
          injected[kind]++;
          return;
        end
      end
      tries++;
      if (tries > 20) begin
        fail($sformatf("no live row found for a %s flip", kind_name(kind)));
        flip.slot = -1;
        return;
      end
    end
  endtask

  // First record after a flip, taken as the cycle the check fired
  task automatic wait_detection(flip_t flip, output longint fired);
    fired = -1;
    for (int wait_period = 0; wait_period < DETECT_LIMIT; wait_period++) begin
      @(negedge clk);
      #1;
      if (erm_tb_top.u_dpas.stg_rec_det != '0 || erm_tb_top.u_dpas.u_ctl.drn_rec_det) begin
        fired = tick - 1;
        return;
      end
    end
    fail($sformatf("flip never detected: %s", describe(flip)));
  endtask

  // Registered restart after a detection, named by the checker
  task automatic wait_restart(flip_t flip, output longint restart_at);
    restart_at = -1;
    for (int wait_period = 0; wait_period < 8; wait_period++) begin
      if (erm_tb_top.u_dpas.u_ctl.chk_restart_valid) begin
        restart_at = tick;
        if (int'(erm_tb_top.u_dpas.u_ctl.chk_restart_slot) != flip.slot ||
            int'(erm_tb_top.u_dpas.u_ctl.chk_restart_row) != flip.row)
          fail($sformatf(
               "restart at slot %0d row %0d: %s",
               erm_tb_top.u_dpas.u_ctl.chk_restart_slot,
               erm_tb_top.u_dpas.u_ctl.chk_restart_row,
               describe(
                   flip
               )
               ));
        return;
      end
      @(negedge clk);
      #1;
    end
    fail($sformatf("no restart after the detection: %s", describe(flip)));
  endtask

  // Period in which the beat of a row is taken on the result port
  task automatic wait_beat(logic [7:0] tag, int row, output longint taken,
                           output logic [ERM_RUSER_W-1:0] user);
    taken = -1;
    for (int wait_period = 0; wait_period < 400; wait_period++) begin
      if (erm_tb_top.m_r_tvalid && erm_tb_top.m_r_tready &&
          erm_tb_top.m_r_tuser[ERM_RU_TAG_LSB+:ERM_TAG_W] == tag &&
          int'(erm_tb_top.m_r_tuser[ERM_RU_ROW_LSB+:ERM_ROW_W]) == row) begin
        taken = tick;
        user  = erm_tb_top.m_r_tuser;
        return;
      end
      @(negedge clk);
      #1;
    end
    fail($sformatf("beat of tag %02h row %0d never taken", tag, row));
  endtask

  // One transient flip, corrected by one replay
  task automatic transient(int kind_index);
    kind_t                    kind;
    flip_t                    flip;
    longint                   fired;
    longint                   restart_at;
    longint                   taken;
    logic   [ERM_RUSER_W-1:0] user;
    int                       latency;
    int                       row_kind;

    kind = kind_t'(kind_index);
    inject(kind, -1, 0, 0, flip);
    if (flip.slot < 0) return;
    row_kind = row_class(flip.tag, flip.row);
    wait_detection(flip, fired);
    if (fired < 0) return;
    wait_restart(flip, restart_at);
    wait_beat(flip.tag, flip.row, taken, user);
    if (taken < 0) return;
    latency = int'(taken - fired);
    $display("fault %0d: %s, fired in cycle %0d, replay latency %0d cycles", latency_count + 1,
             describe(flip), fired, latency);
    latency_count++;
    if (latency > latency_worst) latency_worst = latency;
    if (latency > REPLAY_LIMIT)
      fail($sformatf("replay latency %0d above %0d", latency, REPLAY_LIMIT));
    if (user[ERM_RU_POISON_BIT]) begin
      fail("replayed row left poisoned");
    end else begin
      corrected[kind]++;
      class_corrected[row_kind]++;
    end
  endtask

  // A live flip whose check restarts its instruction, for tests that look at
  // the instruction after its replay. Slot is -1 when no restart came.
  task automatic start_replay(int kind_index, output int slot, output logic [7:0] tag,
                              output int row);
    flip_t  flip;
    longint fired;
    longint restart_at;
    slot = -1;
    tag  = '0;
    row  = 0;
    inject(kind_t'(kind_index), -1, 0, 0, flip);
    if (flip.slot < 0) return;
    wait_detection(flip, fired);
    if (fired < 0) return;
    wait_restart(flip, restart_at);
    if (restart_at < 0) return;
    $display("replay started: %s, fired in cycle %0d", describe(flip), fired);
    slot = flip.slot;
    tag  = flip.tag;
    row  = flip.row;
  endtask

  // A flip, then a second one in the replay of the same instruction
  task automatic double_fault(int first_index, int second_index);
    kind_t  first_kind;
    kind_t  second_kind;
    flip_t  first;
    flip_t  second;
    longint fired;
    longint restart_at;
    int     stage;
    int     lane;
    int     check;
    int     rows;

    first_kind  = kind_t'(first_index);
    second_kind = kind_t'(second_index);
    inject(first_kind, -1, 0, 0, first);
    if (first.slot < 0) return;
    wait_detection(first, fired);
    if (fired < 0) return;
    wait_restart(first, restart_at);
    if (restart_at < 0) return;

    inject(second_kind, first.slot, first.row, restart_at, second);
    if (second.slot < 0) return;
    rows = expect_poison(second);
    uncorr_expected += rows;
    poisoned_rows += rows;
    poisoned[second_kind] += rows;
    expected_log(second, stage, lane, check);
    $display("double fault: first %s", describe(first));
    $display("  second %s, %0d rows poisoned", describe(second), rows);
    check_uncorr(second, rows, stage, lane, check, uncorr_expected);
  endtask

  // A replay, then a second flip in it that poisons the last row of the
  // instruction. With earlier set, the second flip is a B bank flip of an
  // earlier row, which poisons that row and every row after it.
  task automatic poison_last(int first_index, int second_index, bit earlier, output int slot,
                             output logic [7:0] tag, output int first_row, output int rows,
                             output logic [31:0] log0, output logic [31:0] log1);
    flip_t  first;
    flip_t  second;
    longint fired;
    longint restart_at;
    int     last_row;
    int     stage;
    int     lane;
    int     check;

    slot = -1;
    tag = '0;
    first_row = 0;
    rows = 0;
    log0 = '0;
    log1 = '0;
    inject_rows(kind_t'(first_index), -1, 0, ERM_ROWS_MAX - 1, earlier ? 1 : 0, 0, first);
    if (first.slot < 0) return;
    wait_detection(first, fired);
    if (fired < 0) return;
    wait_restart(first, restart_at);
    if (restart_at < 0) return;
    last_row = rows_of(beat_index(first.tag, first.row)) - 1;

    if (earlier) inject_rows(K_BANK, first.slot, first.row, last_row - 1, 0, restart_at, second);
    else inject_rows(kind_t'(second_index), first.slot, last_row, last_row, 0, restart_at, second);
    if (second.slot < 0) return;
    rows = expect_poison(second);
    poisoned_rows += rows;
    poisoned[second.kind] += rows;
    $display("poisoned last row: first %s", describe(first));
    $display("  second %s, %0d rows poisoned", describe(second), rows);

    expected_log(second, stage, lane, check);
    log0 = 32'h1;
    log0[1] = rows > 1;
    log0[12:8] = 5'(check);
    log0[19:16] = 4'(second.slot);
    log0[22:20] = 3'(second.row);
    log0[31:24] = second.tag;
    log1[3:0] = 4'(stage);
    log1[11:8] = 4'(lane);
    slot = second.slot;
    tag = second.tag;
    first_row = second.row;
  endtask

  // Class of the instruction of a row still to leave
  function automatic int row_class(logic [7:0] tag, int row);
    int          index;
    logic [63:0] cmd;
    index = beat_index(tag, row);
    if (index < 0) return ROW_OTHER;
    cmd = erm_tb_top.vectors.instr[erm_tb_top.u_scoreboard.expected_instr[index]].cmd;
    if (DP) return ROW_OTHER;
    if (cmd_fmt(cmd) == ERM_FMT_INT4) return ROW_INT4;
    if (cmd_sr(cmd) && cmd_fmt(cmd) <= ERM_FMT_E5M2) return ROW_SR;
    return ROW_OTHER;
  endfunction

  // Expected beat of a row still to leave
  function automatic int beat_index(logic [7:0] tag, int row);
    for (
        int index = erm_tb_top.u_scoreboard.next;
        index < erm_tb_top.u_scoreboard.expected.size();
        index++
    ) begin
      if (erm_tb_top.u_scoreboard.expected[index].user[ERM_RU_TAG_LSB+:ERM_TAG_W] == tag &&
          int'(erm_tb_top.u_scoreboard.expected[index].user[ERM_RU_ROW_LSB+:ERM_ROW_W]) == row)
        return index;
    end
    return -1;
  endfunction

  function automatic logic [ERM_FLAG_W-1:0] flags_before(int index, int row);
    if (row == 0) return '0;
    return erm_tb_top.u_scoreboard.expected[index-1].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W];
  endfunction

  function automatic int rows_of(int index);
    return cmd_rows(erm_tb_top.vectors.instr[erm_tb_top.u_scoreboard.expected_instr[index]].cmd);
  endfunction

  // The vectors give each beat's flags ORed over rows 0 to r, so the flags
  // left after removing one poisoned row are known only when that row adds
  // nothing new or is the last. A bank flip poisons every later row of the
  // segment, which is always known.
  function automatic bit poison_fits(flip_t flip);
    int index;
    index = beat_index(flip.tag, flip.row);
    if (index < 0) return 1'b0;
    if (flip.kind == K_BANK || flip.kind == K_STORE || flip.row == rows_of(index) - 1) return 1'b1;
    return erm_tb_top.u_scoreboard.expected[index].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W] ==
        flags_before(
        index, flip.row
    );
  endfunction

  // Poisoned beats: same tag, row and TLAST, poison set, zero data, and the
  // flags of the rows before the first poisoned one
  function automatic int expect_poison(flip_t flip);
    int index;
    int last_row;
    logic [ERM_FLAG_W-1:0] flags;
    index = beat_index(flip.tag, flip.row);
    if (index < 0) begin
      fail($sformatf("no expected beat left for %s", describe(flip)));
      return 0;
    end
    flags = flags_before(index, flip.row);
    last_row = (flip.kind == K_BANK || flip.kind == K_STORE) ? rows_of(index) - 1 : flip.row;
    for (int row = flip.row; row <= last_row; row++) begin
      erm_tb_top.u_scoreboard.expected[index+row-flip.row].data = '0;
      erm_tb_top.u_scoreboard.expected[index+row-flip.row].user[ERM_RU_POISON_BIT] = 1'b1;
      erm_tb_top.u_scoreboard.expected[index+row-flip.row].user[ERM_RU_FLAGS_LSB+:ERM_FLAG_W] =
          flags;
    end
    return last_row - flip.row + 1;
  endfunction

  // Error log, interrupt and counter once the instruction has left, then
  // clear the log and the status for the next event
  task automatic check_uncorr(flip_t flip, int rows, int stage, int lane, int check, int total);
    int          last_index;
    logic [31:0] log0;
    logic [31:0] log1;
    last_index = beat_index(flip.tag, rows_of(beat_index(flip.tag, flip.row)) - 1);
    while (erm_tb_top.u_scoreboard.next <= last_index) @(posedge clk);
    repeat (4) @(posedge clk);
    // A cell flip may be caught by any of the four residue checks. A flip of
    // the cell's output registers spoils the result parity instead, which the
    // next stage or the drain reports as a partial parity error.
    if (check < 0) begin
      erm_tb_top.u_apb.read(ERM_REG_ERRLOG0, log0);
      if (flip.kind == K_CELL && flip.pos == OUT_STEP && int'(log0[11:8]) == ERM_CHK_PPAR) begin
        stage = stage + 1;
        // The drain reports its checks as lane 0
        if (stage == STAGES) lane = 0;
      end else if (int'(log0[11:8]) < ERM_CHK_MULRES || int'(log0[11:8]) > ERM_CHK_RNDRES) begin
        fail($sformatf("error log type %0d is no residue check: %s", log0[11:8], describe(flip)));
      end
      check = int'(log0[11:8]);
    end
    log0 = 32'h1;
    log0[1] = rows > 1;
    log0[11:8] = 4'(check);
    log0[19:16] = 4'(flip.slot);
    log0[22:20] = 3'(flip.row);
    log0[31:24] = flip.tag;
    log1 = 32'h0;
    log1[3:0] = 4'(stage);
    log1[11:8] = 4'(lane);
    erm_tb_top.expect_reg(ERM_REG_ERRLOG0, log0, "error log after a second failure");
    erm_tb_top.expect_reg(ERM_REG_ERRLOG1, log1, "error log stage and lane");
    erm_tb_top.expect_reg(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_UNCORR, "uncorrected interrupt");
    erm_tb_top.expect_reg(ERM_REG_CNT_UNCORR, unsigned'(total), "uncorrected count");
    if (erm_tb_top.irq !== 1'b1) fail("irq low with INT_STATUS.uncorr enabled");
    erm_tb_top.u_apb.write(ERM_REG_ERRLOG0, 32'h1);
    erm_tb_top.u_apb.write(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_UNCORR);
    erm_tb_top.u_apb.read(ERM_REG_ERRLOG0, log0);
    if (log0[1:0] !== 2'b00) fail($sformatf("error log valid or overflow left set: %h", log0));
    erm_tb_top.expect_irq(1'b0, "uncorrected status cleared");
  endtask

  // A flip in stored operands of an instruction waiting to issue. The write
  // is seen in one period and lands at its end, so we flip in the next.
  task automatic hold_fault(int kind_index);
    kind_t kind;
    flip_t flip;
    bit    ok;
    bit    written;
    int    address;
    int    stage;
    int    lane;
    int    check;
    int    rows;

    kind = kind_t'(kind_index);
    flip = choose(K_PART);
    flip.kind = kind;
    flip.slice = pick(0, STAGES - 1);
    for (int wait_period = 0; wait_period < HOLD_LIMIT; wait_period++) begin
      @(negedge clk);
      #1;
      case (kind)
        K_HOLD_A: begin
          written = erm_tb_top.u_dpas.u_ctl.u_stage_buf.sbuf_a_write;
          address = int'(erm_tb_top.u_dpas.u_ctl.u_stage_buf.sbuf_a_waddr);
        end
        K_HOLD_C: begin
          written = erm_tb_top.u_dpas.u_ctl.u_stage_buf.sbuf_c_write;
          address = int'(erm_tb_top.u_dpas.u_ctl.u_stage_buf.sbuf_c_waddr);
        end
        default: begin
          // A DP beat b fills stages 2b and 2b+1
          written = erm_tb_top.u_dpas.sbuf_bwr_valid &&
              int'(erm_tb_top.u_dpas.sbuf_bwr_beat) == (DP ? flip.stage / 2 : flip.stage);
          address = 8 * int'(erm_tb_top.u_dpas.sbuf_bwr_slot);
        end
      endcase
      if (!written) continue;
      flip.pos = address;
      flip.slot = address / 8;
      flip.row = (kind == K_STORE) ? 0 : address % 8;
      flip.tag = erm_tb_top.u_dpas.u_ctl.seq_slot_tags[8*flip.slot+:8];
      flip.issued = -1;
      flip.when = tick + 1;
      if (!poison_fits(flip)) continue;
      @(negedge clk);
      #1;
      flip_now(flip, ok);
      injected[kind]++;
      rows = expect_poison(flip);
      uncorr_expected += rows;
      poisoned_rows += rows;
      poisoned[kind] += rows;
      expected_log(flip, stage, lane, check);
      $display("hold fault: %s, %0d rows poisoned", describe(flip), rows);
      check_uncorr(flip, rows, stage, lane, check, uncorr_expected);
      return;
    end
    fail($sformatf("no write seen for a %s flip", kind_name(kind)));
  endtask

  // Issue cycle of the row behind each record of this period, compared with
  // the flipped copy's. Rows move one step per cycle, so a stage record at
  // stage s step k fired in period t belongs to the copy issued at
  // t - (RD_LAT + L s + k), and a drain record to the copy issued ARRIVAL
  // periods earlier. Records of other copies, such as the dead copies of a
  // first fault's rows, are skipped.
  function automatic bit record_of_flip(flip_t flip, longint fired, output string seen);
    int     steps;
    longint implied;
    int     age;
    bit     match;
    steps = $bits(erm_tb_top.u_dpas.stg_rec_det) / STAGES;
    match = 1'b0;
    seen  = "";
    for (int index = 0; index < $bits(erm_tb_top.u_dpas.stg_rec_det); index++) begin
      if (erm_tb_top.u_dpas.stg_rec_det[index]) begin
        age = ERM_RD_LAT + SKEW * (index / steps) + index % steps;
        implied = fired - longint'(age);
        seen = {
          seen,
          $sformatf(
              " stage %0d step %0d (issue offset %0d)",
              index / steps,
              index % steps,
              implied - flip.issued
          )
        };
        if (implied >= flip.issued && implied <= flip.issued + longint'(RECORD_SLACK)) match = 1'b1;
      end
    end
    if (erm_tb_top.u_dpas.u_ctl.drn_rec_det) begin
      implied = fired - longint'(ARRIVAL);
      seen = {seen, $sformatf(" drain (issue offset %0d)", implied - flip.issued)};
      if (implied >= flip.issued && implied <= flip.issued + longint'(RECORD_SLACK)) match = 1'b1;
    end
    return match;
  endfunction

  // A cell flip either fires a check or reaches the port in the row's beat,
  // which is then compared with the fault-free beat
  task automatic cell_outcome(flip_t flip, output bit detected, output longint fired);
    int         index;
    int         class_index;
    tb_result_t expected;

    detected = 1'b0;
    fired = -1;
    class_index = CELL_CLASS[flip.field];
    index = beat_index(flip.tag, flip.row);
    if (index < 0) begin
      fail($sformatf("no expected beat left for %s", describe(flip)));
      return;
    end
    expected = erm_tb_top.u_scoreboard.expected[index];
    for (int wait_period = 0; wait_period < BEAT_LIMIT; wait_period++) begin
      string seen;
      @(negedge clk);
      #1;
      if (erm_tb_top.u_dpas.stg_rec_det != '0 || erm_tb_top.u_dpas.u_ctl.drn_rec_det) begin
        if (record_of_flip(flip, tick - 1, seen)) begin
          detected = 1'b1;
          fired = tick - 1;
          return;
        end
        $display("  record of another copy skipped:%s", seen);
      end
      if (erm_tb_top.m_r_tvalid && erm_tb_top.m_r_tready &&
          erm_tb_top.m_r_tuser[ERM_RU_TAG_LSB+:ERM_TAG_W] == flip.tag &&
          int'(erm_tb_top.m_r_tuser[ERM_RU_ROW_LSB+:ERM_ROW_W]) == flip.row) begin
        if (erm_tb_top.m_r_tdata === expected.data && erm_tb_top.m_r_tuser[ERM_RU_META_W-1:0] === expected.user) begin
          cell_no_effect[class_index]++;
        end else begin
          cell_wrong[class_index]++;
          fail($sformatf(
               "undetected cell flip left a wrong beat: %s, expected %h user %h, seen %h user %h",
               describe(
                   flip
               ),
               expected.data[LANE_W*flip.lane+:LANE_W],
               expected.user,
               erm_tb_top.m_r_tdata[LANE_W*flip.lane+:LANE_W],
               erm_tb_top.m_r_tuser
               ));
        end
        return;
      end
    end
    fail($sformatf("cell flip neither detected nor its beat taken: %s", describe(flip)));
  endtask

  // One cell flip in a live row, corrected by one replay when detected
  task automatic cell_transient(int class_index);
    flip_t                    flip;
    bit                       detected;
    longint                   fired;
    longint                   restart_at;
    longint                   taken;
    logic   [ERM_RUSER_W-1:0] user;
    int                       latency;
    int                       row_kind;

    if (!CELL_BUILT) begin
      fail("no cell targets in this build");
      return;
    end
    cell_class_next = class_index;
    inject(K_CELL, -1, 0, 0, flip);
    if (flip.slot < 0) return;
    row_kind = row_class(flip.tag, flip.row);
    cell_injected[class_index]++;
    cell_outcome(flip, detected, fired);
    if (!detected) return;

    wait_restart(flip, restart_at);
    wait_beat(flip.tag, flip.row, taken, user);
    if (taken < 0) return;
    latency = int'(taken - fired);
    $display("fault %0d: %s, fired in cycle %0d, replay latency %0d cycles", latency_count + 1,
             describe(flip), fired, latency);
    latency_count++;
    if (latency > latency_worst) latency_worst = latency;
    if (latency > REPLAY_LIMIT)
      fail($sformatf("replay latency %0d above %0d: %s", latency, REPLAY_LIMIT, describe(flip)));
    if (user[ERM_RU_POISON_BIT]) begin
      fail($sformatf("replayed row left poisoned: %s", describe(flip)));
    end else begin
      corrected[K_CELL]++;
      cell_corrected[class_index]++;
      class_corrected[row_kind]++;
    end
  endtask

  // A detected flip, then a cell flip in the replayed copy of the same row
  task automatic cell_double(int first_index, int class_index);
    flip_t  first;
    flip_t  second;
    bit     detected;
    longint fired;
    longint restart_at;
    int     rows;

    if (!CELL_BUILT) begin
      fail("no cell targets in this build");
      return;
    end
    inject(kind_t'(first_index), -1, 0, 0, first);
    if (first.slot < 0) return;
    wait_detection(first, fired);
    if (fired < 0) return;
    wait_restart(first, restart_at);
    if (restart_at < 0) return;

    cell_class_next = class_index;
    inject(K_CELL, first.slot, first.row, restart_at, second);
    if (second.slot < 0) return;
    cell_injected[class_index]++;
    $display("double fault: first %s", describe(first));
    cell_outcome(second, detected, fired);

    // An undetected second flip leaves the first one corrected
    if (!detected) begin
      $display("  second %s, no detection", describe(second));
      double_corrected++;
      settle_corrected(second);
      return;
    end

    rows = expect_poison(second);
    uncorr_expected += rows;
    poisoned_rows += rows;
    poisoned[K_CELL] += rows;
    cell_poisoned[class_index] += rows;
    $display("  second %s, fired in cycle %0d, %0d rows poisoned", describe(second), fired, rows);
    check_uncorr(second, rows, second.stage, second.lane, -1, uncorr_expected);
  endtask

  // Corrected count and status once the instruction has left, then clear the
  // status for the next event
  task automatic settle_corrected(flip_t flip);
    int last_index;
    last_index = beat_index(flip.tag, rows_of(beat_index(flip.tag, flip.row)) - 1);
    while (erm_tb_top.u_scoreboard.next <= last_index) @(posedge clk);
    repeat (4) @(posedge clk);
    erm_tb_top.expect_reg(ERM_REG_CNT_CORR, unsigned'(double_corrected), "corrected count");
    erm_tb_top.expect_reg(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_CORR, "corrected interrupt");
    erm_tb_top.u_apb.write(ERM_REG_INT_STATUS, 32'h1 << ERM_INT_CORR);
  endtask

  task automatic cell_report();
    $display("cell targets %0d, cell registers in no class %0d", CELL_TARGETS, CELL_UNCLASSED);
    for (int class_index = 0; class_index < CELL_CLASSES; class_index++)
      $display(
          "cell class %-10s injected %0d, corrected %0d, rows poisoned %0d, no effect %0d, wrong beats %0d",
          cell_class_name(
              class_index
          ),
          cell_injected[class_index],
          cell_corrected[class_index],
          cell_poisoned[class_index],
          cell_no_effect[class_index],
          cell_wrong[class_index]
      );
  endtask

  // Target kinds of live rows in rotation order
  function automatic int live_kind(int index);
    if (DP && index >= int'(K_PART)) return index + 1;
    return index;
  endfunction

  // Stored operand kinds: A hold RAM, C hold RAM, held B store
  function automatic int hold_kind(int index);
    return int'(K_HOLD_A) + index;
  endfunction

  task automatic checkers_on();
    repeat (CHECKER_QUIET) @(posedge clk);
    $assertcontrol(3, 255, 5);
  endtask

  task automatic report();
    $display("corrected rows: stochastic %0d, INT4 %0d, other %0d", class_corrected[ROW_SR],
             class_corrected[ROW_INT4], class_corrected[ROW_OTHER]);
    for (int kind = 0; kind < K_CELL; kind++)
      $display(
          "fault target %-15s injected %0d, corrected %0d, rows poisoned %0d",
          kind_name(
              kind_t'(kind)
          ),
          injected[kind],
          corrected[kind],
          poisoned[kind]
      );
  endtask

endmodule
