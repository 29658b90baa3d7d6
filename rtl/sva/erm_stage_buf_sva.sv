// Bound checker for erm_stage_buf

// The checker samples rst_n for disable iff, the design uses it as an
// asynchronous reset.
// verilator lint_off SYNCASYNCNET
module erm_stage_buf_sva #(
    parameter integer VARIANT = 0,
    parameter integer LANES = 16,
    parameter integer LANE_W = 32,
    parameter integer A_W = 256,
    parameter integer C_W = 512,
    parameter integer C_DELAY = 2,
    parameter integer A_IN_W = (VARIANT == 1) ? A_W : A_W + 16,
    parameter integer B_IN_W = (VARIANT == 1) ? 512 : 544
) (
    input logic clk,
    input logic rst_n,

    input logic           s_a_tvalid,
    input logic           s_a_tready,
    input logic [A_W-1:0] s_a_tdata,
    input logic           s_a_tlast,
    input logic [    7:0] s_a_tid,
    input logic [   15:0] s_a_tuser,
    input logic           seq_afill_valid,
    input logic [    3:0] seq_afill_slot,
    input logic [    7:0] seq_afill_tag,
    input logic [    3:0] seq_afill_beats,
    input logic           sbuf_adone,
    input logic           sbuf_abad,

    input logic         s_b_tvalid,
    input logic         s_b_tready,
    input logic [511:0] s_b_tdata,
    input logic         s_b_tlast,
    input logic [  7:0] s_b_tid,
    input logic [ 31:0] s_b_tuser,
    input logic         seq_bfill_valid,
    input logic [  3:0] seq_bfill_slot,
    input logic [  7:0] seq_bfill_tag,
    input logic [  3:0] seq_bfill_beats,
    input logic         seq_bfill_bt,
    input logic         sbuf_bdone,
    input logic         sbuf_bbad,

    input logic           s_c_tvalid,
    input logic           s_c_tready,
    input logic [C_W-1:0] s_c_tdata,
    input logic           s_c_tlast,
    input logic [    7:0] s_c_tid,
    input logic           seq_cfill_valid,
    input logic [    3:0] seq_cfill_slot,
    input logic [    7:0] seq_cfill_tag,
    input logic [    3:0] seq_cfill_beats,
    input logic           sbuf_cdone,
    input logic           sbuf_cbad,

    input logic       seq_iss_valid,
    input logic [3:0] seq_iss_slot,
    input logic       seq_iss_czero,

    input logic [  LANES*LANE_W-1:0] sbuf_c_row,
    input logic [LANES*LANE_W/8-1:0] sbuf_cpar_row,
    input logic [              15:0] sbuf_ascale_row,
    input logic [               1:0] sbuf_aspar_row,

    input logic         sbuf_bwr_valid,
    input logic [  3:0] sbuf_bwr_slot,
    input logic [  2:0] sbuf_bwr_beat,
    input logic         sbuf_bwr_bt,
    input logic [511:0] sbuf_bwr_data,
    input logic [ 63:0] sbuf_bwr_par,
    input logic [ 31:0] sbuf_bwr_scale,
    input logic [  3:0] sbuf_bwr_spar,
    input logic [9:0] sbuf_pe_evt,

    // Internal state
    input logic sbuf_run,
    input logic [6:0] sbuf_raddr,
    input logic [C_DELAY:0] sbuf_c_valid,
    input logic [C_DELAY:0] sbuf_c_zero,
    input logic [C_DELAY*7-1:0] sbuf_c_addr,
    input logic [6:0] sbuf_c_waddr,
    input logic [6:0] sbuf_a_waddr,
    input logic sbuf_vote_fix,
    input logic sbuf_vote_any,
    input logic sbuf_a_write,
    input logic [3:0] sbuf_a_slot,
    input logic [2:0] sbuf_a_beat,
    input logic sbuf_a_short,
    input logic sbuf_a_long,
    input logic sbuf_a_stray,
    input logic sbuf_a_frm_write,
    input logic [2:0] sbuf_a_frm_beat,
    input logic sbuf_b_write,
    input logic [3:0] sbuf_b_slot,
    input logic [2:0] sbuf_b_beat,
    input logic sbuf_b_bt,
    input logic sbuf_b_short,
    input logic sbuf_b_long,
    input logic sbuf_b_stray,
    input logic sbuf_b_frm_write,
    input logic [2:0] sbuf_b_frm_beat,
    input logic sbuf_c_write,
    input logic [3:0] sbuf_c_slot,
    input logic [2:0] sbuf_c_beat,
    input logic sbuf_c_short,
    input logic sbuf_c_long,
    input logic sbuf_c_stray,
    input logic sbuf_c_frm_write,
    input logic [2:0] sbuf_c_frm_beat,

    // Proof twins, with the scale bytes above the A and B data in LP
    input logic [  A_IN_W-1:0] sbuf_a_data,
    input logic [A_IN_W/8-1:0] sbuf_a_par,
    input logic [  B_IN_W-1:0] sbuf_b_data,
    input logic [B_IN_W/8-1:0] sbuf_b_par,
    input logic [  C_W-1:0] sbuf_c_data,
    input logic [C_W/8-1:0] sbuf_c_par
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer M_LAT = (VARIANT == ERM_VARIANT_DP) ? ERM_M_LAT_DP : ERM_M_LAT_LP;
  localparam integer B_BEATS = (VARIANT == ERM_VARIANT_DP) ? ERM_B_BEATS_DP : ERM_B_BEATS_LP;
  localparam logic [3:0] SVA_SLOTS = ERM_SLOTS[3:0];
  localparam logic [3:0] SVA_ROWS = ERM_ROWS_MAX[3:0];
  localparam logic [3:0] SVA_B_BEATS = B_BEATS[3:0];

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  // Read side
  a_iss_slot :
  assert property (seq_iss_valid |-> seq_iss_slot < SVA_SLOTS);

  // A row is written from the slice one cycle after its beat is taken, which
  // must still be before the row is first read
  a_a_issue_unwritten :
  assert property (seq_iss_valid && sbuf_a_write |-> sbuf_a_waddr != sbuf_raddr);

  // The C row is read M_LAT cycles after issue, so nothing may write it between
  a_c_issue_unwritten :
  assert property (seq_iss_valid && !seq_iss_czero && sbuf_c_write |-> sbuf_c_waddr != sbuf_raddr);

  for (genvar delay = 0; delay < C_DELAY; delay++) begin : g_c_late
    a_c_row_unwritten :
    assert property (sbuf_c_valid[delay] && !sbuf_c_zero[delay] && sbuf_c_write |->
        sbuf_c_waddr != sbuf_c_addr[delay*7+:7]);
  end

  a_czero_row :
  assert property (warm >= 2 + M_LAT && $past(
      seq_iss_valid && seq_iss_czero, 2 + M_LAT
  ) |-> sbuf_c_row == '0 && sbuf_cpar_row == '0);

  a_bwr_slot :
  assert property (sbuf_bwr_valid |-> sbuf_bwr_slot < SVA_SLOTS);

  // The B write leaves the slice with the layout that was captured with its
  // beat, never the one the fill pointer names by then
  a_bwr_fields :
  assert property (sbuf_bwr_valid == sbuf_b_write && sbuf_bwr_slot == sbuf_b_slot &&
      sbuf_bwr_beat == sbuf_b_beat && sbuf_bwr_bt == sbuf_b_bt &&
      sbuf_bwr_data == sbuf_b_data[511:0] && sbuf_bwr_par == sbuf_b_par[63:0]);

  a_bwr_scale :
  assert property (VARIANT == ERM_VARIANT_DP ?
      sbuf_bwr_scale == '0 && sbuf_bwr_spar == '0 && sbuf_ascale_row == '0 &&
          sbuf_aspar_row == '0 :
      sbuf_bwr_scale == sbuf_b_data[B_IN_W-1-:32] && sbuf_bwr_spar == sbuf_b_par[B_IN_W/8-1-:4]);

  c_bwr_bt_pointer_moved :
  cover property (sbuf_bwr_valid && seq_bfill_valid && sbuf_bwr_bt != seq_bfill_bt);

  // B counterpart of the A rule above. A slot's first row, and with it the
  // stage 0 preload of its B entry, comes after the TLAST write of the slot's
  // B packet and not in the cycle of a B write to that slot. A packet is open
  // from its first taken beat until the write of its TLAST beat, one cycle
  // after the done pulse, which a_b_issue_unwritten covers.
  logic [ERM_SLOTS-1:0] b_open;
  logic [ERM_SLOTS-1:0] b_open_d;

  always_comb begin
    b_open_d = b_open;
    if (sbuf_b_frm_write && seq_bfill_slot < SVA_SLOTS) b_open_d[seq_bfill_slot] = 1'b1;
    if (sbuf_bdone && seq_bfill_slot < SVA_SLOTS) b_open_d[seq_bfill_slot] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_open <= '0;
    else b_open <= b_open_d;
  end

  a_b_issue_unwritten :
  assert property (seq_iss_valid && sbuf_b_write |-> sbuf_b_slot != seq_iss_slot);

  a_b_issue_open :
  assert property (seq_iss_valid && seq_iss_slot < SVA_SLOTS |-> !b_open[seq_iss_slot] &&
      !(sbuf_b_frm_write && seq_bfill_slot == seq_iss_slot));

  a_pe_illegal :
  assert property (!sbuf_pe_evt[ERM_PE_ILLEGAL]);

  c_czero :
  cover property (seq_iss_valid && seq_iss_czero);

  c_read_every_cycle :
  cover property (seq_iss_valid ##1 seq_iss_valid ##1 seq_iss_valid && warm >= 2);

  // Repair pulses
  a_vote_fix_exact :
  assert property (warm >= 1 |-> sbuf_vote_fix == $past(sbuf_vote_any));

  c_vote_fix :
  cover property (sbuf_vote_fix);

  // A port source rules
  a_a_valid_hold :
  assert property (s_a_tvalid && !s_a_tready |=> (warm >= 1 |-> s_a_tvalid));

  a_a_data_stable :
  assert property (s_a_tvalid && !s_a_tready |=> (warm >= 1 |-> $stable(
      s_a_tdata
  ) && $stable(
      s_a_tlast
  ) && $stable(
      s_a_tid
  )));

  // A fill pointer
  a_a_fill_legal :
  assert property (seq_afill_valid |-> seq_afill_slot < SVA_SLOTS && seq_afill_beats != 4'd0 &&
      seq_afill_beats <= SVA_ROWS);

  a_a_fill_held :
  assert property (seq_afill_valid && !sbuf_adone |=> (warm >= 1 |-> seq_afill_valid && $stable(
      seq_afill_slot
  ) && $stable(
      seq_afill_tag
  ) && $stable(
      seq_afill_beats
  )));

  // A ready
  a_a_ready_run :
  assert property (!sbuf_run |-> !s_a_tready);

  a_a_ready_full :
  assert property (s_a_tready == (sbuf_run && seq_afill_valid));

  // A packet end
  a_a_done_last :
  assert property (sbuf_adone |-> s_a_tvalid && s_a_tready && s_a_tlast);

  a_a_bad_done :
  assert property (sbuf_abad |-> sbuf_adone);

  a_a_bad_cause :
  assert property (sbuf_abad == (sbuf_a_short || sbuf_a_long));

  a_a_stray_alone :
  assert property (sbuf_a_stray |-> !sbuf_adone && !sbuf_a_frm_write);

  a_a_write_taken :
  assert property (sbuf_a_frm_write |-> s_a_tvalid && s_a_tready);

  // A slice
  a_a_slice :
  assert property (warm >= 1 |-> sbuf_a_write == $past(
      sbuf_a_frm_write
  ) && (!sbuf_a_write || (sbuf_a_slot == $past(
      seq_afill_slot
  ) && sbuf_a_beat == $past(
      sbuf_a_frm_beat
  ))));

  a_a_write_slot :
  assert property (sbuf_a_write |-> sbuf_a_slot < SVA_SLOTS);

  a_a_pe :
  assert property (warm >= 1 |-> sbuf_pe_evt[ERM_PE_A_SHORT] == $past(
      sbuf_a_short
  ) && sbuf_pe_evt[ERM_PE_A_LONG] == $past(
      sbuf_a_long
  ) && sbuf_pe_evt[ERM_PE_A_STRAY] == $past(
      sbuf_a_stray
  ));

  c_a_exact :
  cover property (sbuf_adone && !sbuf_abad);

  c_a_short :
  cover property (sbuf_a_short);

  c_a_long :
  cover property (sbuf_a_long);

  c_a_stray :
  cover property (sbuf_a_stray);

  c_a_done_back_to_back :
  cover property (sbuf_adone ##1 sbuf_a_frm_write && warm >= 1);

  c_a_stray_then_frame :
  cover property (sbuf_a_stray && s_a_tlast ##1 sbuf_a_frm_write && warm >= 1);

  c_a_wait_after_done :
  cover property (sbuf_adone ##1 s_a_tvalid && !s_a_tready && warm >= 1);

  // B port source rules
  a_b_valid_hold :
  assert property (s_b_tvalid && !s_b_tready |=> (warm >= 1 |-> s_b_tvalid));

  a_b_data_stable :
  assert property (s_b_tvalid && !s_b_tready |=> (warm >= 1 |-> $stable(
      s_b_tdata
  ) && $stable(
      s_b_tlast
  ) && $stable(
      s_b_tid
  )));

  // B fill pointer
  a_b_fill_legal :
  assert property (seq_bfill_valid |-> seq_bfill_slot < SVA_SLOTS && seq_bfill_beats == SVA_B_BEATS);

  a_b_fill_held :
  assert property (seq_bfill_valid && !sbuf_bdone |=> (warm >= 1 |-> seq_bfill_valid && $stable(
      seq_bfill_slot
  ) && $stable(
      seq_bfill_tag
  ) && $stable(
      seq_bfill_beats
  )));

  // B ready
  a_b_ready_run :
  assert property (!sbuf_run |-> !s_b_tready);

  a_b_ready_full :
  assert property (s_b_tready == (sbuf_run && seq_bfill_valid));

  // B packet end
  a_b_done_last :
  assert property (sbuf_bdone |-> s_b_tvalid && s_b_tready && s_b_tlast);

  a_b_bad_done :
  assert property (sbuf_bbad |-> sbuf_bdone);

  a_b_bad_cause :
  assert property (sbuf_bbad == (sbuf_b_short || sbuf_b_long));

  a_b_stray_alone :
  assert property (sbuf_b_stray |-> !sbuf_bdone && !sbuf_b_frm_write);

  a_b_write_taken :
  assert property (sbuf_b_frm_write |-> s_b_tvalid && s_b_tready);

  // B slice
  a_b_slice :
  assert property (warm >= 1 |-> sbuf_b_write == $past(
      sbuf_b_frm_write
  ) && (!sbuf_b_write || (sbuf_b_slot == $past(
      seq_bfill_slot
  ) && sbuf_b_beat == $past(
      sbuf_b_frm_beat
  ) && sbuf_b_bt == $past(
      seq_bfill_bt
  ))));

  a_b_write_slot :
  assert property (sbuf_b_write |-> sbuf_b_slot < SVA_SLOTS);

  a_b_pe :
  assert property (warm >= 1 |-> sbuf_pe_evt[ERM_PE_B_SHORT] == $past(
      sbuf_b_short
  ) && sbuf_pe_evt[ERM_PE_B_LONG] == $past(
      sbuf_b_long
  ) && sbuf_pe_evt[ERM_PE_B_STRAY] == $past(
      sbuf_b_stray
  ));

  c_b_exact :
  cover property (sbuf_bdone && !sbuf_bbad);

  c_b_short :
  cover property (sbuf_b_short);

  c_b_long :
  cover property (sbuf_b_long);

  c_b_stray :
  cover property (sbuf_b_stray);

  c_b_done_back_to_back :
  cover property (sbuf_bdone ##1 sbuf_b_frm_write && warm >= 1);

  c_b_stray_then_frame :
  cover property (sbuf_b_stray && s_b_tlast ##1 sbuf_b_frm_write && warm >= 1);

  c_b_wait_after_done :
  cover property (sbuf_bdone ##1 s_b_tvalid && !s_b_tready && warm >= 1);

  // C port source rules
  a_c_valid_hold :
  assert property (s_c_tvalid && !s_c_tready |=> (warm >= 1 |-> s_c_tvalid));

  a_c_data_stable :
  assert property (s_c_tvalid && !s_c_tready |=> (warm >= 1 |-> $stable(
      s_c_tdata
  ) && $stable(
      s_c_tlast
  ) && $stable(
      s_c_tid
  )));

  // C fill pointer
  a_c_fill_legal :
  assert property (seq_cfill_valid |-> seq_cfill_slot < SVA_SLOTS && seq_cfill_beats != 4'd0 &&
      seq_cfill_beats <= SVA_ROWS);

  a_c_fill_held :
  assert property (seq_cfill_valid && !sbuf_cdone |=> (warm >= 1 |-> seq_cfill_valid && $stable(
      seq_cfill_slot
  ) && $stable(
      seq_cfill_tag
  ) && $stable(
      seq_cfill_beats
  )));

  // C ready
  a_c_ready_run :
  assert property (!sbuf_run |-> !s_c_tready);

  a_c_ready_full :
  assert property (s_c_tready == (sbuf_run && seq_cfill_valid));

  // C packet end
  a_c_done_last :
  assert property (sbuf_cdone |-> s_c_tvalid && s_c_tready && s_c_tlast);

  a_c_bad_done :
  assert property (sbuf_cbad |-> sbuf_cdone);

  a_c_bad_cause :
  assert property (sbuf_cbad == (sbuf_c_short || sbuf_c_long));

  a_c_stray_alone :
  assert property (sbuf_c_stray |-> !sbuf_cdone && !sbuf_c_frm_write);

  a_c_write_taken :
  assert property (sbuf_c_frm_write |-> s_c_tvalid && s_c_tready);

  // C slice
  a_c_slice :
  assert property (warm >= 1 |-> sbuf_c_write == $past(
      sbuf_c_frm_write
  ) && (!sbuf_c_write || (sbuf_c_slot == $past(
      seq_cfill_slot
  ) && sbuf_c_beat == $past(
      sbuf_c_frm_beat
  ))));

  a_c_write_slot :
  assert property (sbuf_c_write |-> sbuf_c_slot < SVA_SLOTS);

  a_c_pe :
  assert property (warm >= 1 |-> sbuf_pe_evt[ERM_PE_C_SHORT] == $past(
      sbuf_c_short
  ) && sbuf_pe_evt[ERM_PE_C_LONG] == $past(
      sbuf_c_long
  ) && sbuf_pe_evt[ERM_PE_C_STRAY] == $past(
      sbuf_c_stray
  ));

  c_c_exact :
  cover property (sbuf_cdone && !sbuf_cbad);

  c_c_short :
  cover property (sbuf_c_short);

  c_c_long :
  cover property (sbuf_c_long);

  c_c_stray :
  cover property (sbuf_c_stray);

  c_c_done_back_to_back :
  cover property (sbuf_cdone ##1 sbuf_c_frm_write && warm >= 1);

  c_c_stray_then_frame :
  cover property (sbuf_c_stray && s_c_tlast ##1 sbuf_c_frm_write && warm >= 1);

  c_c_wait_after_done :
  cover property (sbuf_cdone ##1 s_c_tvalid && !s_c_tready && warm >= 1);

  // Operand port proof twins

  // The three ports side by side, data padded to the B width
  localparam int PORTS = 3;

  wire [PORTS-1:0] twin_fire = {
    s_c_tvalid && s_c_tready, s_b_tvalid && s_b_tready, s_a_tvalid && s_a_tready
  };
  wire [PORTS-1:0] twin_in_last = {s_c_tlast, s_b_tlast, s_a_tlast};
  logic [7:0] twin_in_id[PORTS];
  localparam int TW = 576;
  localparam bit LP_USER = VARIANT != ERM_VARIANT_DP;
  logic [TW-1:0] twin_in_data[PORTS];
  logic [3:0] twin_fill_slot[PORTS];
  logic [7:0] twin_fill_tag[PORTS];
  logic [3:0] twin_fill_beats[PORTS];
  logic [3:0] twin_slot[PORTS];
  logic [2:0] twin_beat[PORTS];
  logic [TW-1:0] twin_data[PORTS];
  logic [TW/8-1:0] twin_par[PORTS];

  always_comb begin
    twin_in_id[0] = s_a_tid;
    twin_in_id[1] = s_b_tid;
    twin_in_id[2] = s_c_tid;
    twin_in_data[0] = LP_USER ? TW'({s_a_tuser, s_a_tdata}) : TW'(s_a_tdata);
    twin_in_data[1] = LP_USER ? TW'({s_b_tuser, s_b_tdata}) : TW'(s_b_tdata);
    twin_in_data[2] = TW'(s_c_tdata);
    twin_fill_slot[0] = seq_afill_slot;
    twin_fill_slot[1] = seq_bfill_slot;
    twin_fill_slot[2] = seq_cfill_slot;
    twin_fill_tag[0] = seq_afill_tag;
    twin_fill_tag[1] = seq_bfill_tag;
    twin_fill_tag[2] = seq_cfill_tag;
    twin_fill_beats[0] = seq_afill_beats;
    twin_fill_beats[1] = seq_bfill_beats;
    twin_fill_beats[2] = seq_cfill_beats;
    twin_slot[0] = sbuf_a_slot;
    twin_slot[1] = sbuf_b_slot;
    twin_slot[2] = sbuf_c_slot;
    twin_beat[0] = sbuf_a_beat;
    twin_beat[1] = sbuf_b_beat;
    twin_beat[2] = sbuf_c_beat;
    twin_data[0] = TW'(sbuf_a_data);
    twin_data[1] = TW'(sbuf_b_data);
    twin_data[2] = TW'(sbuf_c_data);
    twin_par[0] = (TW / 8)'(sbuf_a_par);
    twin_par[1] = (TW / 8)'(sbuf_b_par);
    twin_par[2] = (TW / 8)'(sbuf_c_par);
  end

  wire [PORTS-1:0] twin_write = {sbuf_c_write, sbuf_b_write, sbuf_a_write};
  wire [PORTS-1:0] twin_done = {sbuf_cdone, sbuf_bdone, sbuf_adone};
  wire [PORTS-1:0] twin_bad = {sbuf_cbad, sbuf_bbad, sbuf_abad};
  wire [PORTS-1:0] twin_short = {sbuf_c_short, sbuf_b_short, sbuf_a_short};
  wire [PORTS-1:0] twin_long = {sbuf_c_long, sbuf_b_long, sbuf_a_long};
  wire [PORTS-1:0] twin_stray = {sbuf_c_stray, sbuf_b_stray, sbuf_a_stray};

  for (genvar port = 0; port < PORTS; port++) begin : g_twin
    // Reference framing. A packet matches when its first beat carries the
    // pointer's tag, its beats are numbered from zero, and beats of a
    // matching packet up to the beat count are kept.
    logic open;
    logic match;
    logic [3:0] pos;
    logic past_keep;
    logic [3:0] past_slot;
    logic [2:0] past_beat;
    logic [TW-1:0] past_data;

    wire beat_match = open ? match : twin_in_id[port] == twin_fill_tag[port];
    wire [3:0] beat_pos = open ? pos : 4'd0;
    wire beat_keep = beat_match && beat_pos < twin_fill_beats[port];
    wire packet_end = twin_fire[port] && twin_in_last[port];

    logic [TW/8-1:0] past_par;

    always_comb begin
      for (int byte_idx = 0; byte_idx < TW / 8; byte_idx++) begin
        past_par[byte_idx] = ^past_data[8*byte_idx+:8];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open <= 1'b0;
        match <= 1'b0;
        pos <= 4'd0;
        past_keep <= 1'b0;
      end else begin
        if (twin_fire[port]) begin
          open  <= !twin_in_last[port];
          match <= beat_match;
          pos   <= (beat_pos == 4'hf) ? 4'hf : beat_pos + 4'd1;
        end
        past_keep <= twin_fire[port] && beat_keep;
      end
    end

    always_ff @(posedge clk) begin
      past_slot <= twin_fill_slot[port];
      past_beat <= beat_pos[2:0];
      past_data <= twin_in_data[port];
    end

    // Every kept beat is written once, in the next cycle, at its slot and
    // beat with its data and parity, and nothing else is written
    a_twin_write :
    assert property (twin_write[port] == past_keep);

    a_twin_write_fields :
    assert property (past_keep |->
        twin_slot[port] == past_slot && twin_beat[port] == past_beat &&
        twin_data[port] == past_data && twin_par[port] == past_par);

    // Events against the reference
    a_twin_events :
    assert property (
        twin_done[port] == (packet_end && beat_match) &&
        twin_short[port] == (packet_end && beat_match && 5'(beat_pos) + 5'd1 < 5'(twin_fill_beats[port])) &&
        twin_long[port] == (packet_end && beat_match && beat_pos >= twin_fill_beats[port]) &&
        twin_bad[port] == (twin_short[port] || twin_long[port]) &&
        twin_stray[port] == (twin_fire[port] && !open && !beat_match));

    // Input rule of the symmetry proof. A packet that ends without a protocol
    // event was framed by the beat count of the pointer and its first beat
    // carried the pointer tag, so a run that ends with PROTO_STATUS clear kept
    // the rule on this port.
    logic stray_seen;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) stray_seen <= 1'b0;
      else if (twin_fire[port])
        stray_seen <= !twin_in_last[port] && (open ? stray_seen : twin_stray[port]);
    end

    a_sym_framed :
    assert property (packet_end && !twin_bad[port] && !twin_stray[port] && !(open && stray_seen) |->
        beat_match && 5'(beat_pos) + 5'd1 == 5'(twin_fill_beats[port]));

    c_sym_framed :
    cover property (packet_end && beat_match && 5'(beat_pos) + 5'd1 == 5'(twin_fill_beats[port]) &&
        beat_pos != 4'd0);
  end

  // Without an upset the copies agree and the vote never repairs. Tests that
  // upset voted copies with the checkers on pass +erm_upsets, because there a
  // repair is the outcome they check.
  bit upsets;
  initial upsets = $test$plusargs("erm_upsets");

  a_vote_quiet :
  assert property (disable iff (!rst_n || upsets) !sbuf_vote_any && !sbuf_vote_fix);

  // Reset in the first cycle
  bit run_started;

  initial run_started = 1'b0;

  always @(posedge clk) run_started <= 1'b1;

  // These two look at the reset itself, so they are never disabled
  a_reset_first :
  assert property (disable iff (1'b0) !run_started |-> !rst_n);

  wire block_idle = !s_a_tready && !s_b_tready && !s_c_tready && !sbuf_a_write && !sbuf_b_write &&
      !sbuf_c_write && !sbuf_bwr_valid && sbuf_c_valid == '0 && !sbuf_adone && !sbuf_bdone &&
      !sbuf_cdone;

  c_reset_idle :
  cover property (disable iff (1'b0) $rose(rst_n) && block_idle);

endmodule

bind erm_stage_buf erm_stage_buf_sva #(
    .VARIANT(VARIANT),
    .LANES  (LANES),
    .LANE_W (LANE_W),
    .A_W    (A_W),
    .C_W    (C_W),
    .C_DELAY(M_LAT),
    .A_IN_W (A_IN_W),
    .B_IN_W (B_IN_W)
) u_erm_stage_buf_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_a_tvalid(s_a_tvalid),
    .s_a_tready(s_a_tready),
    .s_a_tdata(s_a_tdata),
    .s_a_tlast(s_a_tlast),
    .s_a_tid(s_a_tid),
    .s_a_tuser(s_a_tuser),
    .seq_afill_valid(seq_afill_valid),
    .seq_afill_slot(seq_afill_slot),
    .seq_afill_tag(seq_afill_tag),
    .seq_afill_beats(seq_afill_beats),
    .sbuf_adone(sbuf_adone),
    .sbuf_abad(sbuf_abad),
    .s_b_tvalid(s_b_tvalid),
    .s_b_tready(s_b_tready),
    .s_b_tdata(s_b_tdata),
    .s_b_tlast(s_b_tlast),
    .s_b_tid(s_b_tid),
    .s_b_tuser(s_b_tuser),
    .seq_bfill_valid(seq_bfill_valid),
    .seq_bfill_slot(seq_bfill_slot),
    .seq_bfill_tag(seq_bfill_tag),
    .seq_bfill_beats(seq_bfill_beats),
    .seq_bfill_bt(seq_bfill_bt),
    .sbuf_bdone(sbuf_bdone),
    .sbuf_bbad(sbuf_bbad),
    .s_c_tvalid(s_c_tvalid),
    .s_c_tready(s_c_tready),
    .s_c_tdata(s_c_tdata),
    .s_c_tlast(s_c_tlast),
    .s_c_tid(s_c_tid),
    .seq_cfill_valid(seq_cfill_valid),
    .seq_cfill_slot(seq_cfill_slot),
    .seq_cfill_tag(seq_cfill_tag),
    .seq_cfill_beats(seq_cfill_beats),
    .sbuf_cdone(sbuf_cdone),
    .sbuf_cbad(sbuf_cbad),
    .seq_iss_valid(seq_iss_valid),
    .seq_iss_slot(seq_iss_slot),
    .seq_iss_czero(seq_iss_czero),
    .sbuf_c_row(sbuf_c_row),
    .sbuf_cpar_row(sbuf_cpar_row),
    .sbuf_ascale_row(sbuf_ascale_row),
    .sbuf_aspar_row(sbuf_aspar_row),
    .sbuf_bwr_valid(sbuf_bwr_valid),
    .sbuf_bwr_slot(sbuf_bwr_slot),
    .sbuf_bwr_beat(sbuf_bwr_beat),
    .sbuf_bwr_bt(sbuf_bwr_bt),
    .sbuf_bwr_data(sbuf_bwr_data),
    .sbuf_bwr_par(sbuf_bwr_par),
    .sbuf_bwr_scale(sbuf_bwr_scale),
    .sbuf_bwr_spar(sbuf_bwr_spar),
    .sbuf_pe_evt(sbuf_pe_evt),
    .sbuf_run(sbuf_run),
    .sbuf_raddr(sbuf_raddr),
    .sbuf_c_valid(sbuf_c_valid),
    .sbuf_c_zero(sbuf_c_zero),
    .sbuf_c_addr(sbuf_c_addr),
    .sbuf_c_waddr(sbuf_c_waddr),
    .sbuf_a_waddr(sbuf_a_waddr),
    .sbuf_vote_fix(sbuf_vote_fix),
    .sbuf_vote_any(sbuf_run_err || sbuf_rd_err || sbuf_a_vote_err || sbuf_b_vote_err ||
        sbuf_c_vote_err),
    .sbuf_a_write(sbuf_a_write),
    .sbuf_a_slot(sbuf_a_slot),
    .sbuf_a_beat(sbuf_a_beat),
    .sbuf_a_short(sbuf_a_short),
    .sbuf_a_long(sbuf_a_long),
    .sbuf_a_stray(sbuf_a_stray),
    .sbuf_a_frm_write(u_a_port.port_frm_write),
    .sbuf_a_frm_beat(u_a_port.port_frm_beat),
    .sbuf_b_write(sbuf_b_write),
    .sbuf_b_slot(sbuf_b_slot),
    .sbuf_b_beat(sbuf_b_beat),
    .sbuf_b_bt(sbuf_b_bt),
    .sbuf_b_short(sbuf_b_short),
    .sbuf_b_long(sbuf_b_long),
    .sbuf_b_stray(sbuf_b_stray),
    .sbuf_b_frm_write(u_b_port.port_frm_write),
    .sbuf_b_frm_beat(u_b_port.port_frm_beat),
    .sbuf_c_write(sbuf_c_write),
    .sbuf_c_slot(sbuf_c_slot),
    .sbuf_c_beat(sbuf_c_beat),
    .sbuf_c_short(sbuf_c_short),
    .sbuf_c_long(sbuf_c_long),
    .sbuf_c_stray(sbuf_c_stray),
    .sbuf_c_frm_write(u_c_port.port_frm_write),
    .sbuf_c_frm_beat(u_c_port.port_frm_beat),
    .sbuf_a_data(sbuf_a_data),
    .sbuf_a_par(sbuf_a_par),
    .sbuf_b_data(sbuf_b_data),
    .sbuf_b_par(sbuf_b_par),
    .sbuf_c_data(sbuf_c_data),
    .sbuf_c_par(sbuf_c_par)
);
