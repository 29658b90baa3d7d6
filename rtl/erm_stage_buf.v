// Operand staging for the three operand ports. Beats are framed as they are
// taken and pass a register slice, and then A and C rows go to their hold RAMs
// and B beats to the held B stores of the stages. A rows are read with the
// issue address and C rows with the same address M_LAT cycles later, so each
// reaches stage 0 in the cycle it is used. In the LP build the TUSER scales
// ride with their beat as extra bytes of the port data, so they get byte
// parity at the input and land beside the data.
module erm_stage_buf #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer LANE_W = 32,
    parameter integer A_W = 256,
    parameter integer C_W = 512
) (
    input wire clk,
    input wire rst_n,

    // A port
    input  wire           s_a_tvalid,
    output wire           s_a_tready,
    input  wire [A_W-1:0] s_a_tdata,
    input  wire           s_a_tlast,
    input  wire [    7:0] s_a_tid,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [   15:0] s_a_tuser,
    // verilator lint_on UNUSEDSIGNAL

    // B port
    input  wire         s_b_tvalid,
    output wire         s_b_tready,
    input  wire [511:0] s_b_tdata,
    input  wire         s_b_tlast,
    input  wire [  7:0] s_b_tid,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 31:0] s_b_tuser,
    // verilator lint_on UNUSEDSIGNAL

    // C port
    input  wire           s_c_tvalid,
    output wire           s_c_tready,
    input  wire [C_W-1:0] s_c_tdata,
    input  wire           s_c_tlast,
    input  wire [    7:0] s_c_tid,

    // Fill pointers
    input  wire       seq_afill_valid,
    input  wire [3:0] seq_afill_slot,
    input  wire [7:0] seq_afill_tag,
    input  wire [3:0] seq_afill_beats,
    output wire       sbuf_adone,
    output wire       sbuf_abad,
    input  wire       seq_bfill_valid,
    input  wire [3:0] seq_bfill_slot,
    input  wire [7:0] seq_bfill_tag,
    input  wire [3:0] seq_bfill_beats,
    input  wire       seq_bfill_bt,
    output wire       sbuf_bdone,
    output wire       sbuf_bbad,
    input  wire       seq_cfill_valid,
    input  wire [3:0] seq_cfill_slot,
    input  wire [7:0] seq_cfill_tag,
    input  wire [3:0] seq_cfill_beats,
    output wire       sbuf_cdone,
    output wire       sbuf_cbad,

    // Held B write
    output wire         sbuf_bwr_valid,
    output wire [  3:0] sbuf_bwr_slot,
    output wire [  2:0] sbuf_bwr_beat,
    output wire         sbuf_bwr_bt,
    output wire [511:0] sbuf_bwr_data,
    output wire [ 63:0] sbuf_bwr_par,
    output wire [ 31:0] sbuf_bwr_scale,
    output wire [  3:0] sbuf_bwr_spar,

    // Hold RAM read, cycle t0
    input wire       seq_iss_valid,
    input wire [3:0] seq_iss_slot,
    input wire [2:0] seq_iss_row,
    input wire       seq_iss_czero,

    // Stage 0 operands: A at t0 + 2, C at t0 + 2 + M_LAT
    output wire [           A_W-1:0] sbuf_a_row,
    output wire [         A_W/8-1:0] sbuf_apar_row,
    output wire [              15:0] sbuf_ascale_row,
    output wire [               1:0] sbuf_aspar_row,
    output wire [  LANES*LANE_W-1:0] sbuf_c_row,
    output wire [LANES*LANE_W/8-1:0] sbuf_cpar_row,

    // Protocol events and vote repairs
    output wire [9:0] sbuf_pe_evt,
    output wire       sbuf_vote_fix
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer M_LAT = (VARIANT == ERM_VARIANT_DP) ? ERM_M_LAT_DP : ERM_M_LAT_LP;
  localparam integer SCALES = (VARIANT == ERM_VARIANT_DP) ? 0 : 1;
  localparam integer AP_W = A_W / 8;
  localparam integer A_IN_W = A_W + SCALES * ERM_A_USER_W;
  localparam integer AIP_W = A_IN_W / 8;
  localparam integer A_ROW_W = A_IN_W + AIP_W;
  localparam integer P_W = LANES * LANE_W;
  localparam integer PP_W = P_W / 8;
  localparam integer C_ROW_W = P_W + PP_W;
  localparam integer CP_W = C_W / 8;
  localparam integer BP_W = ERM_B_W / 8;
  localparam integer B_IN_W = ERM_B_W + SCALES * ERM_B_USER_W;
  localparam integer BIP_W = B_IN_W / 8;

  localparam integer RD_W = 2 * (M_LAT + 1) + M_LAT * ERM_HOLD_AW;
  localparam integer RD_ZERO_LSB = M_LAT + 1;
  localparam integer RD_ADDR_LSB = RD_ZERO_LSB + M_LAT + 1;

  wire                         sbuf_run;
  wire                         sbuf_run_err;

  // Port outputs
  // The A and C ports keep no side bits and drive their side output zero
  // verilator lint_off UNUSEDSIGNAL
  wire                         sbuf_a_side;
  wire                         sbuf_c_side;
  // verilator lint_on UNUSEDSIGNAL
  wire                         sbuf_a_write;
  wire [       ERM_SLOT_W-1:0] sbuf_a_slot;
  wire [        ERM_ROW_W-1:0] sbuf_a_beat;
  wire [           A_IN_W-1:0] sbuf_a_in;
  wire [           A_IN_W-1:0] sbuf_a_data;
  wire [            AIP_W-1:0] sbuf_a_par;
  wire                         sbuf_a_short;
  wire                         sbuf_a_long;
  wire                         sbuf_a_stray;
  wire                         sbuf_a_vote_err;
  wire                         sbuf_b_write;
  wire [       ERM_SLOT_W-1:0] sbuf_b_slot;
  wire [        ERM_ROW_W-1:0] sbuf_b_beat;
  wire                         sbuf_b_bt;
  wire [           B_IN_W-1:0] sbuf_b_in;
  wire [           B_IN_W-1:0] sbuf_b_data;
  wire [            BIP_W-1:0] sbuf_b_par;
  wire                         sbuf_b_short;
  wire                         sbuf_b_long;
  wire                         sbuf_b_stray;
  wire                         sbuf_b_vote_err;
  wire                         sbuf_c_write;
  wire [       ERM_SLOT_W-1:0] sbuf_c_slot;
  wire [        ERM_ROW_W-1:0] sbuf_c_beat;
  wire [              C_W-1:0] sbuf_c_data;
  wire [             CP_W-1:0] sbuf_c_par;
  wire                         sbuf_c_short;
  wire                         sbuf_c_long;
  wire                         sbuf_c_stray;
  wire                         sbuf_c_vote_err;

  // Hold RAMs
  wire [      ERM_HOLD_AW-1:0] sbuf_a_waddr;
  wire [          A_ROW_W-1:0] sbuf_a_wdata;
  wire [      ERM_HOLD_AW-1:0] sbuf_c_waddr;
  wire [          C_ROW_W-1:0] sbuf_c_wdata;
  wire [      ERM_HOLD_AW-1:0] sbuf_raddr;
  wire [      ERM_HOLD_AW-1:0] sbuf_c_raddr;
  wire                         sbuf_c_re;
  wire [          A_ROW_W-1:0] sbuf_a_rdata;
  wire [          C_ROW_W-1:0] sbuf_c_rdata;

  // Read pipeline, bit d of the pipes is the row issued d + 1 cycles ago
  wire [             RD_W-1:0] sbuf_rd_d;
  wire [             RD_W-1:0] sbuf_rd_q;
  wire                         sbuf_rd_err;
  wire [              M_LAT:0] sbuf_c_valid;
  wire [              M_LAT:0] sbuf_c_zero;
  wire [M_LAT*ERM_HOLD_AW-1:0] sbuf_c_addr;
  reg  [          A_ROW_W-1:0] sbuf_a_row_q;
  reg  [          C_ROW_W-1:0] sbuf_c_row_q;

  reg  [         ERM_PE_W-1:0] sbuf_pe_q;
  reg                          sbuf_vote_fix_q;

  // Ready outputs stay low in the cycle the reset is released
  erm_stage_buf_vote #(
      .WIDTH(1)
  ) u_run_vote (
      .clk     (clk),
      .rst_n   (rst_n),
      .vote_d  (1'b1),
      .vote_q  (sbuf_run),
      .vote_err(sbuf_run_err)
  );

  // Port data, with the scale bytes above the operand in LP
  generate
    if (SCALES != 0) begin : g_user
      assign sbuf_a_in = {s_a_tuser, s_a_tdata};
      assign sbuf_b_in = {s_b_tuser, s_b_tdata};
    end else begin : g_no_user
      assign sbuf_a_in = s_a_tdata;
      assign sbuf_b_in = s_b_tdata;
    end
  endgenerate

  // Operand ports
  erm_stage_buf_port #(
      .DATA_W(A_IN_W)
  ) u_a_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_run       (sbuf_run),
      .port_in_valid  (s_a_tvalid),
      .port_in_ready  (s_a_tready),
      .port_in_data   (sbuf_a_in),
      .port_in_last   (s_a_tlast),
      .port_in_id     (s_a_tid),
      .port_fill_valid(seq_afill_valid),
      .port_fill_slot (seq_afill_slot),
      .port_fill_tag  (seq_afill_tag),
      .port_fill_beats(seq_afill_beats),
      .port_fill_side (1'b0),
      .port_write     (sbuf_a_write),
      .port_slot      (sbuf_a_slot),
      .port_beat      (sbuf_a_beat),
      .port_side      (sbuf_a_side),
      .port_data      (sbuf_a_data),
      .port_par       (sbuf_a_par),
      .port_done      (sbuf_adone),
      .port_bad       (sbuf_abad),
      .port_short     (sbuf_a_short),
      .port_long      (sbuf_a_long),
      .port_stray     (sbuf_a_stray),
      .port_vote_err  (sbuf_a_vote_err)
  );

  erm_stage_buf_port #(
      .DATA_W (B_IN_W),
      .SIDE_W (1),
      .SIDE_EN(1)
  ) u_b_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_run       (sbuf_run),
      .port_in_valid  (s_b_tvalid),
      .port_in_ready  (s_b_tready),
      .port_in_data   (sbuf_b_in),
      .port_in_last   (s_b_tlast),
      .port_in_id     (s_b_tid),
      .port_fill_valid(seq_bfill_valid),
      .port_fill_slot (seq_bfill_slot),
      .port_fill_tag  (seq_bfill_tag),
      .port_fill_beats(seq_bfill_beats),
      .port_fill_side (seq_bfill_bt),
      .port_write     (sbuf_b_write),
      .port_slot      (sbuf_b_slot),
      .port_beat      (sbuf_b_beat),
      .port_side      (sbuf_b_bt),
      .port_data      (sbuf_b_data),
      .port_par       (sbuf_b_par),
      .port_done      (sbuf_bdone),
      .port_bad       (sbuf_bbad),
      .port_short     (sbuf_b_short),
      .port_long      (sbuf_b_long),
      .port_stray     (sbuf_b_stray),
      .port_vote_err  (sbuf_b_vote_err)
  );

  erm_stage_buf_port #(
      .DATA_W(C_W)
  ) u_c_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_run       (sbuf_run),
      .port_in_valid  (s_c_tvalid),
      .port_in_ready  (s_c_tready),
      .port_in_data   (s_c_tdata),
      .port_in_last   (s_c_tlast),
      .port_in_id     (s_c_tid),
      .port_fill_valid(seq_cfill_valid),
      .port_fill_slot (seq_cfill_slot),
      .port_fill_tag  (seq_cfill_tag),
      .port_fill_beats(seq_cfill_beats),
      .port_fill_side (1'b0),
      .port_write     (sbuf_c_write),
      .port_slot      (sbuf_c_slot),
      .port_beat      (sbuf_c_beat),
      .port_side      (sbuf_c_side),
      .port_data      (sbuf_c_data),
      .port_par       (sbuf_c_par),
      .port_done      (sbuf_cdone),
      .port_bad       (sbuf_cbad),
      .port_short     (sbuf_c_short),
      .port_long      (sbuf_c_long),
      .port_stray     (sbuf_c_stray),
      .port_vote_err  (sbuf_c_vote_err)
  );

  // Hold RAM writes, row address is slot * 8 + beat
  assign sbuf_a_waddr = {sbuf_a_slot, sbuf_a_beat};
  assign sbuf_a_wdata = {sbuf_a_par, sbuf_a_data};
  assign sbuf_c_waddr = {sbuf_c_slot, sbuf_c_beat};
  assign sbuf_c_wdata = {sbuf_c_par[PP_W-1:0], sbuf_c_data[P_W-1:0]};

  // Hold RAM reads, A at t0 and C at t0 + M_LAT
  assign sbuf_raddr   = {seq_iss_slot, seq_iss_row};
  assign sbuf_c_raddr = sbuf_c_addr[(M_LAT-1)*ERM_HOLD_AW+:ERM_HOLD_AW];
  assign sbuf_c_re    = sbuf_c_valid[M_LAT-1] & ~sbuf_c_zero[M_LAT-1];

  erm_ram_1r1w #(
      .DEPTH(ERM_HOLD_ROWS),
      .WIDTH(A_ROW_W),
      .AW   (ERM_HOLD_AW)
  ) u_a_ram (
      .clk      (clk),
      .ram_we   (sbuf_a_write),
      .ram_waddr(sbuf_a_waddr),
      .ram_wdata(sbuf_a_wdata),
      .ram_re   (seq_iss_valid),
      .ram_raddr(sbuf_raddr),
      .ram_rdata(sbuf_a_rdata)
  );

  erm_ram_1r1w #(
      .DEPTH(ERM_HOLD_ROWS),
      .WIDTH(C_ROW_W),
      .AW   (ERM_HOLD_AW)
  ) u_c_ram (
      .clk      (clk),
      .ram_we   (sbuf_c_write),
      .ram_waddr(sbuf_c_waddr),
      .ram_wdata(sbuf_c_wdata),
      .ram_re   (sbuf_c_re),
      .ram_raddr(sbuf_c_raddr),
      .ram_rdata(sbuf_c_rdata)
  );

  // Read pipeline
  assign sbuf_rd_d[0+:M_LAT+1] = {sbuf_c_valid[M_LAT-1:0], seq_iss_valid};
  assign sbuf_rd_d[RD_ZERO_LSB+:M_LAT+1] = {sbuf_c_zero[M_LAT-1:0], seq_iss_czero};
  assign sbuf_rd_d[RD_ADDR_LSB+:M_LAT*ERM_HOLD_AW] = {
    sbuf_c_addr[0+:(M_LAT-1)*ERM_HOLD_AW], sbuf_raddr
  };

  erm_stage_buf_vote #(
      .WIDTH(RD_W)
  ) u_rd_vote (
      .clk     (clk),
      .rst_n   (rst_n),
      .vote_d  (sbuf_rd_d),
      .vote_q  (sbuf_rd_q),
      .vote_err(sbuf_rd_err)
  );

  assign sbuf_c_valid = sbuf_rd_q[0+:M_LAT+1];
  assign sbuf_c_zero  = sbuf_rd_q[RD_ZERO_LSB+:M_LAT+1];
  assign sbuf_c_addr  = sbuf_rd_q[RD_ADDR_LSB+:M_LAT*ERM_HOLD_AW];

  // A row at t0 + 2
  always @(posedge clk) begin
    if (sbuf_c_valid[0]) begin
      sbuf_a_row_q <= sbuf_a_rdata;
    end
  end

  // C row at t0 + 2 + M_LAT, zero with zero parity for C = 0
  always @(posedge clk) begin
    if (sbuf_c_valid[M_LAT]) begin
      sbuf_c_row_q <= sbuf_c_zero[M_LAT] ? {C_ROW_W{1'b0}} : sbuf_c_rdata;
    end
  end

  assign sbuf_a_row = sbuf_a_row_q[A_W-1:0];
  assign sbuf_apar_row = sbuf_a_row_q[A_IN_W+:AP_W];
  assign sbuf_c_row = sbuf_c_row_q[P_W-1:0];
  assign sbuf_cpar_row = sbuf_c_row_q[P_W+:PP_W];

  // Held B write
  assign sbuf_bwr_valid = sbuf_b_write;
  assign sbuf_bwr_slot = sbuf_b_slot;
  assign sbuf_bwr_beat = sbuf_b_beat;
  assign sbuf_bwr_bt = sbuf_b_bt;
  assign sbuf_bwr_data = sbuf_b_data[ERM_B_W-1:0];
  assign sbuf_bwr_par = sbuf_b_par[BP_W-1:0];

  // Scales of the A row and the B write
  generate
    if (SCALES != 0) begin : g_scale
      assign sbuf_ascale_row = sbuf_a_row_q[A_W+:ERM_A_USER_W];
      assign sbuf_aspar_row  = sbuf_a_row_q[A_IN_W+AP_W+:ERM_A_USER_W/8];
      assign sbuf_bwr_scale  = sbuf_b_data[ERM_B_W+:ERM_B_USER_W];
      assign sbuf_bwr_spar   = sbuf_b_par[BP_W+:ERM_B_USER_W/8];
    end else begin : g_no_scale
      assign sbuf_ascale_row = {ERM_A_USER_W{1'b0}};
      assign sbuf_aspar_row  = {(ERM_A_USER_W / 8) {1'b0}};
      assign sbuf_bwr_scale  = {ERM_B_USER_W{1'b0}};
      assign sbuf_bwr_spar   = {(ERM_B_USER_W / 8) {1'b0}};
    end
  endgenerate

  // Protocol events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbuf_pe_q <= {ERM_PE_W{1'b0}};
    end else begin
      sbuf_pe_q <= {ERM_PE_W{1'b0}};
      sbuf_pe_q[ERM_PE_A_SHORT] <= sbuf_a_short;
      sbuf_pe_q[ERM_PE_A_LONG] <= sbuf_a_long;
      sbuf_pe_q[ERM_PE_A_STRAY] <= sbuf_a_stray;
      sbuf_pe_q[ERM_PE_B_SHORT] <= sbuf_b_short;
      sbuf_pe_q[ERM_PE_B_LONG] <= sbuf_b_long;
      sbuf_pe_q[ERM_PE_B_STRAY] <= sbuf_b_stray;
      sbuf_pe_q[ERM_PE_C_SHORT] <= sbuf_c_short;
      sbuf_pe_q[ERM_PE_C_LONG] <= sbuf_c_long;
      sbuf_pe_q[ERM_PE_C_STRAY] <= sbuf_c_stray;
    end
  end

  assign sbuf_pe_evt = sbuf_pe_q;

  // Repair report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbuf_vote_fix_q <= 1'b0;
    end else begin
      sbuf_vote_fix_q <= sbuf_run_err | sbuf_rd_err | sbuf_a_vote_err | sbuf_b_vote_err |
          sbuf_c_vote_err;
    end
  end

  assign sbuf_vote_fix = sbuf_vote_fix_q;

endmodule
