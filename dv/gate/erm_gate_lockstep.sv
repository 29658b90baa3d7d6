// Control part netlist run beside its RTL on the same inputs
module erm_gate_lockstep #(
    parameter integer VARIANT = 1,
    parameter integer LANES = 4,
    parameter integer STAGES = 8,
    parameter integer A_W = (VARIANT == 1) ? 512 : 256,
    parameter integer C_W = (VARIANT == 1) ? 256 : 512,
    parameter integer LANE_W = (VARIANT == 1) ? 64 : 32,
    parameter integer STEPS = (VARIANT == 1) ? 7 : 6
) (
    input wire clk,
    input wire rst_n,

    input wire                      s_cmd_valid,
    input wire                      s_cmd_ready,
    input wire [              63:0] s_cmd_data,
    input wire                      s_a_tvalid,
    input wire                      s_a_tready,
    input wire [           A_W-1:0] s_a_tdata,
    input wire                      s_a_tlast,
    input wire [               7:0] s_a_tid,
    input wire [              15:0] s_a_tuser,
    input wire                      s_b_tvalid,
    input wire                      s_b_tready,
    input wire [             511:0] s_b_tdata,
    input wire                      s_b_tlast,
    input wire [               7:0] s_b_tid,
    input wire [              31:0] s_b_tuser,
    input wire                      s_c_tvalid,
    input wire                      s_c_tready,
    input wire [           C_W-1:0] s_c_tdata,
    input wire                      s_c_tlast,
    input wire [               7:0] s_c_tid,
    input wire                      m_r_tvalid,
    input wire                      m_r_tready,
    input wire [             511:0] m_r_tdata,
    input wire [              80:0] m_r_tuser,
    input wire                      m_r_tlast,
    input wire                      psel,
    input wire                      penable,
    input wire                      pwrite,
    input wire [              11:0] paddr,
    input wire [              31:0] pwdata,
    input wire [               3:0] pstrb,
    input wire [              31:0] prdata,
    input wire                      pready,
    input wire                      pslverr,
    input wire                      irq,
    input wire                      rst_n_sync,
    input wire                      sbuf_bwr_valid,
    input wire [               3:0] sbuf_bwr_slot,
    input wire [               2:0] sbuf_bwr_beat,
    input wire                      sbuf_bwr_bt,
    input wire [             511:0] sbuf_bwr_data,
    input wire [              63:0] sbuf_bwr_par,
    input wire [              31:0] sbuf_bwr_scale,
    input wire [               3:0] sbuf_bwr_spar,
    input wire [              51:0] seq_sb,
    input wire [           A_W-1:0] sbuf_a_row,
    input wire [         A_W/8-1:0] sbuf_apar_row,
    input wire [              15:0] sbuf_ascale_row,
    input wire [               1:0] sbuf_aspar_row,
    input wire [  LANES*LANE_W-1:0] sbuf_c_row,
    input wire [LANES*LANE_W/8-1:0] sbuf_cpar_row,
    input wire [              51:0] drn_sb_in,
    input wire [  LANES*LANE_W-1:0] drn_p_in,
    input wire [LANES*LANE_W/8-1:0] drn_ppar_in,
    input wire [               3:0] drn_flags_in,
    input wire                      drn_failed_in,
    input wire                      drn_fpar_in,
    input wire [  STAGES*STEPS-1:0] stg_rec_det,
    input wire [STAGES*STEPS*4-1:0] stg_rec_lane,
    input wire [STAGES*STEPS*4-1:0] stg_rec_type,

    // Issue side of the sequencer
    input wire        seq_iss_valid,
    input wire [ 3:0] seq_iss_slot,
    input wire [ 2:0] seq_iss_row,
    input wire        seq_iss_czero,
    input wire [79:0] seq_slot_tags
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer M_LAT = (VARIANT == ERM_VARIANT_DP) ? ERM_M_LAT_DP : ERM_M_LAT_LP;
  localparam integer C_ROW_W = LANES * LANE_W;

  wire                      gate_s_cmd_ready;
  wire                      gate_s_a_tready;
  wire                      gate_s_b_tready;
  wire                      gate_s_c_tready;
  wire                      gate_m_r_tvalid;
  wire [             511:0] gate_m_r_tdata;
  wire [              80:0] gate_m_r_tuser;
  wire                      gate_m_r_tlast;
  wire [              31:0] gate_prdata;
  wire                      gate_pready;
  wire                      gate_pslverr;
  wire                      gate_irq;
  wire                      gate_rst_n_sync;
  wire                      gate_bwr_valid;
  wire [               3:0] gate_bwr_slot;
  wire [               2:0] gate_bwr_beat;
  wire                      gate_bwr_bt;
  wire [             511:0] gate_bwr_data;
  wire [              63:0] gate_bwr_par;
  wire [              31:0] gate_bwr_scale;
  wire [               3:0] gate_bwr_spar;
  wire [              51:0] gate_seq_sb;
  wire [           A_W-1:0] gate_a_row;
  wire [         A_W/8-1:0] gate_apar_row;
  wire [              15:0] gate_ascale_row;
  wire [               1:0] gate_aspar_row;
  wire [  LANES*LANE_W-1:0] gate_c_row;
  wire [LANES*LANE_W/8-1:0] gate_cpar_row;

  erm_ctl_netlist u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cmd_valid    (s_cmd_valid),
      .s_cmd_ready    (gate_s_cmd_ready),
      .s_cmd_data     (s_cmd_data),
      .s_a_tvalid     (s_a_tvalid),
      .s_a_tready     (gate_s_a_tready),
      .s_a_tdata      (s_a_tdata),
      .s_a_tlast      (s_a_tlast),
      .s_a_tid        (s_a_tid),
      .s_a_tuser      (s_a_tuser),
      .s_b_tvalid     (s_b_tvalid),
      .s_b_tready     (gate_s_b_tready),
      .s_b_tdata      (s_b_tdata),
      .s_b_tlast      (s_b_tlast),
      .s_b_tid        (s_b_tid),
      .s_b_tuser      (s_b_tuser),
      .s_c_tvalid     (s_c_tvalid),
      .s_c_tready     (gate_s_c_tready),
      .s_c_tdata      (s_c_tdata),
      .s_c_tlast      (s_c_tlast),
      .s_c_tid        (s_c_tid),
      .m_r_tvalid     (gate_m_r_tvalid),
      .m_r_tready     (m_r_tready),
      .m_r_tdata      (gate_m_r_tdata),
      .m_r_tuser      (gate_m_r_tuser),
      .m_r_tlast      (gate_m_r_tlast),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (gate_prdata),
      .pready         (gate_pready),
      .pslverr        (gate_pslverr),
      .irq            (gate_irq),
      .rst_n_sync     (gate_rst_n_sync),
      .sbuf_bwr_valid (gate_bwr_valid),
      .sbuf_bwr_slot  (gate_bwr_slot),
      .sbuf_bwr_beat  (gate_bwr_beat),
      .sbuf_bwr_bt    (gate_bwr_bt),
      .sbuf_bwr_data  (gate_bwr_data),
      .sbuf_bwr_par   (gate_bwr_par),
      .sbuf_bwr_scale (gate_bwr_scale),
      .sbuf_bwr_spar  (gate_bwr_spar),
      .seq_sb         (gate_seq_sb),
      .sbuf_a_row     (gate_a_row),
      .sbuf_apar_row  (gate_apar_row),
      .sbuf_ascale_row(gate_ascale_row),
      .sbuf_aspar_row (gate_aspar_row),
      .sbuf_c_row     (gate_c_row),
      .sbuf_cpar_row  (gate_cpar_row),
      .drn_sb_in      (drn_sb_in),
      .drn_p_in       (drn_p_in),
      .drn_ppar_in    (drn_ppar_in),
      .drn_flags_in   (drn_flags_in),
      .drn_failed_in  (drn_failed_in),
      .drn_fpar_in    (drn_fpar_in),
      .stg_rec_det    (stg_rec_det),
      .stg_rec_lane   (stg_rec_lane),
      .stg_rec_type   (stg_rec_type)
  );

  longint cycle;

  // Both copies keep their power-up values until the first clock edge with
  // rst_n low, because the synchronized reset can start low and then has no
  // falling edge. Nothing is compared or recorded before that edge.
  logic   reset_seen;

  initial begin
    cycle = 0;
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Control outputs match in every cycle. A data word is compared only with
  // its valid, because registers without reset start from different random
  // values in the two copies.
  wire [61:0] gate_control = {
    gate_s_cmd_ready,
    gate_s_a_tready,
    gate_s_b_tready,
    gate_s_c_tready,
    gate_m_r_tvalid,
    gate_pready,
    gate_pslverr,
    gate_irq,
    gate_rst_n_sync,
    gate_bwr_valid,
    gate_seq_sb
  };
  wire [61:0] rtl_control = {
    s_cmd_ready,
    s_a_tready,
    s_b_tready,
    s_c_tready,
    m_r_tvalid,
    pready,
    pslverr,
    irq,
    rst_n_sync,
    sbuf_bwr_valid,
    seq_sb
  };

  always @(posedge clk) begin
    if (reset_seen) begin
      assert (gate_control == rtl_control)
      else
        $error(
            "gate: control output differs from the RTL in cycle %0d, readies cmd a b c %b, RTL %b, tvalid pready pslverr irq rst_n_sync bwr_valid %b, RTL %b, seq_sb %h, RTL %h",
            cycle,
            gate_control[61:58],
            rtl_control[61:58],
            gate_control[57:52],
            rtl_control[57:52],
            gate_seq_sb,
            seq_sb
        );
      if (psel && penable && pready)
        assert (gate_prdata == prdata)
        else
          $error(
              "gate: prdata %h, RTL %h, address %h in cycle %0d", gate_prdata, prdata, paddr, cycle
          );
      if (m_r_tvalid)
        assert ({gate_m_r_tdata, gate_m_r_tuser, gate_m_r_tlast} == {m_r_tdata, m_r_tuser, m_r_tlast})
        else
          $error(
              "gate: result beat differs from the RTL in cycle %0d, bytes differing:%s, tuser %h, RTL %h, tlast %b, RTL %b",
              cycle,
              byte_list(
                  1024'(gate_m_r_tdata), 1024'(m_r_tdata), 64
              ),
              gate_m_r_tuser,
              m_r_tuser,
              gate_m_r_tlast,
              m_r_tlast
          );
      if (sbuf_bwr_valid)
        assert ({gate_bwr_slot, gate_bwr_beat, gate_bwr_bt, gate_bwr_data, gate_bwr_par,
                 gate_bwr_scale, gate_bwr_spar} ==
                {sbuf_bwr_slot, sbuf_bwr_beat, sbuf_bwr_bt, sbuf_bwr_data, sbuf_bwr_par,
                 sbuf_bwr_scale, sbuf_bwr_spar})
        else
          $error(
              "gate: held B write differs from the RTL in cycle %0d, slot %0d beat %0d bt %b scale %h parity %h, RTL slot %0d beat %0d bt %b scale %h parity %h, bytes differing:%s, parity bits differing:%s",
              cycle,
              gate_bwr_slot,
              gate_bwr_beat,
              gate_bwr_bt,
              gate_bwr_scale,
              gate_bwr_spar,
              sbuf_bwr_slot,
              sbuf_bwr_beat,
              sbuf_bwr_bt,
              sbuf_bwr_scale,
              sbuf_bwr_spar,
              byte_list(
                  1024'(gate_bwr_data), 1024'(sbuf_bwr_data), 64
              ),
              bit_list(
                  128'(gate_bwr_par), 128'(sbuf_bwr_par), 64
              )
          );
    end
  end

  // Stage 0 rows
  //
  // The design document (section "Cycle numbering") puts the A row at stage 0
  // with the row sideband (M0, t0 + 2) and the C row, or zero for C = 0, at
  // P0, M_LAT cycles later. C is compared at P0 only, because at M0 its
  // register still holds the previous row's C or, before the first row, its
  // power-up value, which differs between the two copies.
  localparam integer HIST = M_LAT + 2;

  typedef struct packed {
    logic       valid;
    logic [3:0] slot;
    logic [2:0] row;
    logic       czero;
    logic [7:0] tag;
    logic       a_written;
    logic       c_written;
  } issue_t;

  wire a_due = seq_sb[ERM_SB_VALID];
  logic [M_LAT-1:0] c_due_pipe;
  wire c_due = c_due_pipe[M_LAT-1];
  wire stage0_c_used = erm_tb_top.u_dpas.g_stage[0].u_stage.stg_valid_p0;
  wire a_differs;
  wire c_differs;

  logic [ERM_HOLD_ROWS-1:0] a_written;
  logic [ERM_HOLD_ROWS-1:0] c_written;
  issue_t issue_hist[0:HIST-1];
  issue_t a_source;
  issue_t c_source;
  logic a_loaded;
  logic c_loaded;
  logic c_idle_noted;
  longint a_load_cycle;
  longint c_load_cycle;
  wire [ERM_HOLD_AW-1:0] issue_addr = {seq_iss_slot, seq_iss_row};

  assign a_differs = {gate_a_row, gate_apar_row, gate_ascale_row, gate_aspar_row} !=
      {sbuf_a_row, sbuf_apar_row, sbuf_ascale_row, sbuf_aspar_row};
  assign c_differs = {gate_c_row, gate_cpar_row} != {sbuf_c_row, sbuf_cpar_row};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_due_pipe <= '0;
    end else begin
      c_due_pipe <= {c_due_pipe[M_LAT-2:0], a_due};
    end
  end

  always @(posedge clk) begin
    if (reset_seen) begin
      if ((a_due && a_differs) || (c_due && c_differs)) report_rows();

      // The first difference of the unread C register at M0 is printed once, to
      // show where its value came from
      if (a_due && c_differs && !c_idle_noted) begin
        report_rows();
        c_idle_noted <= 1'b1;
      end

      if (a_due)
        assert (!a_differs)
        else $error("gate: stage 0 A row differs from the RTL");
      if (c_due)
        assert (!c_differs)
        else $error("gate: stage 0 C row differs from the RTL");

      assert (!stage0_c_used || c_due)
      else $error("gate: stage 0 takes a C row in a cycle the lockstep does not compare");

      // Both copies would agree on a row from a word never written only by chance
      if (a_due)
        assert (a_loaded && a_source.a_written)
        else $error("gate: stage 0 A row read from a hold word never written");
      if (c_due)
        assert (c_loaded && (c_source.czero || c_source.c_written))
        else $error("gate: stage 0 C row read from a hold word never written");
    end
  end

  // Source of each row register. The hold RAMs are not reset, so a word counts
  // as written from its first write after power-up.
  initial begin
    a_written = '0;
    c_written = '0;
    a_loaded = 1'b0;
    c_loaded = 1'b0;
    c_idle_noted = 1'b0;
    a_load_cycle = 0;
    c_load_cycle = 0;
    for (int depth = 0; depth < HIST; depth++) issue_hist[depth] = '0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (reset_seen && erm_tb_top.u_dpas.u_ctl.u_stage_buf.sbuf_a_write)
      a_written[erm_tb_top.u_dpas.u_ctl.u_stage_buf.sbuf_a_waddr] <= 1'b1;
    if (reset_seen && erm_tb_top.u_dpas.u_ctl.u_stage_buf.sbuf_c_write)
      c_written[erm_tb_top.u_dpas.u_ctl.u_stage_buf.sbuf_c_waddr] <= 1'b1;

    issue_hist[0] <= '{
        valid: reset_seen && seq_iss_valid,
        slot: seq_iss_slot,
        row: seq_iss_row,
        czero: seq_iss_czero,
        tag: seq_slot_tags[seq_iss_slot*8+:8],
        a_written: a_written[issue_addr],
        c_written: c_written[issue_addr]
    };
    for (int depth = 1; depth < HIST; depth++) issue_hist[depth] <= issue_hist[depth-1];

    if (issue_hist[0].valid) begin
      a_source <= issue_hist[0];
      a_loaded <= 1'b1;
      a_load_cycle <= cycle + 1;
    end
    if (issue_hist[M_LAT].valid) begin
      c_source <= issue_hist[M_LAT];
      c_loaded <= 1'b1;
      c_load_cycle <= cycle + 1;
    end
  end

  // Compare counts
  //
  // The run prints them at its end, and the make target fails without A and
  // C rows, result beats and held B writes, so a lockstep that never compared
  // (a bind that attached nowhere, a valid that never rose) cannot pass.
  longint compared_a_rows;
  longint compared_c_rows;
  longint compared_beats;
  longint compared_b_writes;
  longint compared_apb_reads;

  initial begin
    compared_a_rows = 0;
    compared_c_rows = 0;
    compared_beats = 0;
    compared_b_writes = 0;
    compared_apb_reads = 0;
  end

  always @(posedge clk) begin
    if (reset_seen) begin
      if (a_due) compared_a_rows <= compared_a_rows + 1;
      if (c_due) compared_c_rows <= compared_c_rows + 1;
      if (m_r_tvalid && m_r_tready) compared_beats <= compared_beats + 1;
      if (sbuf_bwr_valid) compared_b_writes <= compared_b_writes + 1;
      if (psel && penable && pready && !pwrite) compared_apb_reads <= compared_apb_reads + 1;
    end
  end

  final
    $display(
        "gate: compared %0d cycles, %0d A rows, %0d C rows, %0d result beats, %0d held B writes, %0d APB reads",
        cycle,
        compared_a_rows,
        compared_c_rows,
        compared_beats,
        compared_b_writes,
        compared_apb_reads
    );

  // Mismatch report
  function automatic string source_text(input logic loaded, input issue_t source,
                                        input longint load_cycle, input logic is_c);
    string text;
    logic [ERM_HOLD_AW-1:0] word;
    logic written;
    if (!loaded) return "never loaded since power-up";
    text = $sformatf(
        "loaded in cycle %0d for tag %02h slot %0d row %0d",
        load_cycle,
        source.tag,
        source.slot,
        source.row
    );
    if (is_c && source.czero) return {text, ", C = 0 instruction, so zero"};
    written = is_c ? source.c_written : source.a_written;
    word = {source.slot, source.row};
    text = {text, $sformatf(", hold word %0d", word)};
    return {text, written ? " written" : " never written"};
  endfunction

  function automatic string byte_list(input logic [1023:0] left, input logic [1023:0] right,
                                      input int count);
    string text = "";
    for (int idx = 0; idx < count; idx++) begin
      if (left[8*idx+:8] != right[8*idx+:8]) text = {text, $sformatf(" %0d", idx)};
    end
    return (text == "") ? " none" : text;
  endfunction

  function automatic string bit_list(input logic [127:0] left, input logic [127:0] right,
                                     input int count);
    string text = "";
    for (int idx = 0; idx < count; idx++) begin
      if (left[idx] != right[idx]) text = {text, $sformatf(" %0d", idx)};
    end
    return (text == "") ? " none" : text;
  endfunction

  task automatic report_rows();
    string a_text = source_text(a_loaded, a_source, a_load_cycle, 1'b0);
    string c_text = source_text(c_loaded, c_source, c_load_cycle, 1'b1);
    $display("gate: stage 0 rows in cycle %0d (time %0t), A %s, C %s", cycle, $time,
             a_due ? "at M0" : "not read", c_due ? "at P0" : "not read");
    $display("gate:   A row %s", a_text);
    $display("gate:   A bytes differing:%s", byte_list(
             1024'(gate_a_row), 1024'(sbuf_a_row), A_W / 8));
    $display("gate:   A parity bits differing:%s", bit_list(128'(gate_apar_row),
                                                            128'(sbuf_apar_row), A_W / 8));
    $display("gate:   A scale %h parity %b, RTL %h parity %b", gate_ascale_row, gate_aspar_row,
             sbuf_ascale_row, sbuf_aspar_row);
    $display("gate:   C row %s", c_text);
    $display("gate:   C bytes differing:%s", byte_list(1024'(gate_c_row), 1024'(sbuf_c_row),
                                                       C_ROW_W / 8));
    $display("gate:   C parity bits differing:%s", bit_list(128'(gate_cpar_row),
                                                            128'(sbuf_cpar_row), C_ROW_W / 8));
    $display("gate:   C row netlist %h", gate_c_row);
    $display("gate:   C row RTL     %h", sbuf_c_row);
  endtask

endmodule

bind erm_ctl erm_gate_lockstep #(
    .VARIANT(VARIANT),
    .LANES  (LANES),
    .STAGES (STAGES),
    .LANE_W (LANE_W),
    .STEPS  (STEPS)
) u_gate_lockstep (.*);
