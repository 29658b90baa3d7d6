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
    input wire                      s_b_tvalid,
    input wire                      s_b_tready,
    input wire [             511:0] s_b_tdata,
    input wire                      s_b_tlast,
    input wire [               7:0] s_b_tid,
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
    input wire [             511:0] sbuf_bwr_data,
    input wire [              63:0] sbuf_bwr_par,
    input wire [              33:0] seq_sb,
    input wire [           A_W-1:0] sbuf_a_row,
    input wire [         A_W/8-1:0] sbuf_apar_row,
    input wire [  LANES*LANE_W-1:0] sbuf_c_row,
    input wire [LANES*LANE_W/8-1:0] sbuf_cpar_row,
    input wire [              33:0] drn_sb_in,
    input wire [  LANES*LANE_W-1:0] drn_p_in,
    input wire [LANES*LANE_W/8-1:0] drn_ppar_in,
    input wire [               3:0] drn_flags_in,
    input wire                      drn_failed_in,
    input wire                      drn_fpar_in,
    input wire [  STAGES*STEPS-1:0] stg_rec_det,
    input wire [STAGES*STEPS*4-1:0] stg_rec_lane,
    input wire [STAGES*STEPS*4-1:0] stg_rec_type
);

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
  wire [             511:0] gate_bwr_data;
  wire [              63:0] gate_bwr_par;
  wire [              33:0] gate_seq_sb;
  wire [           A_W-1:0] gate_a_row;
  wire [         A_W/8-1:0] gate_apar_row;
  wire [  LANES*LANE_W-1:0] gate_c_row;
  wire [LANES*LANE_W/8-1:0] gate_cpar_row;

  erm_ctl_netlist u_netlist (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_cmd_valid   (s_cmd_valid),
      .s_cmd_ready   (gate_s_cmd_ready),
      .s_cmd_data    (s_cmd_data),
      .s_a_tvalid    (s_a_tvalid),
      .s_a_tready    (gate_s_a_tready),
      .s_a_tdata     (s_a_tdata),
      .s_a_tlast     (s_a_tlast),
      .s_a_tid       (s_a_tid),
      .s_b_tvalid    (s_b_tvalid),
      .s_b_tready    (gate_s_b_tready),
      .s_b_tdata     (s_b_tdata),
      .s_b_tlast     (s_b_tlast),
      .s_b_tid       (s_b_tid),
      .s_c_tvalid    (s_c_tvalid),
      .s_c_tready    (gate_s_c_tready),
      .s_c_tdata     (s_c_tdata),
      .s_c_tlast     (s_c_tlast),
      .s_c_tid       (s_c_tid),
      .m_r_tvalid    (gate_m_r_tvalid),
      .m_r_tready    (m_r_tready),
      .m_r_tdata     (gate_m_r_tdata),
      .m_r_tuser     (gate_m_r_tuser),
      .m_r_tlast     (gate_m_r_tlast),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (gate_prdata),
      .pready        (gate_pready),
      .pslverr       (gate_pslverr),
      .irq           (gate_irq),
      .rst_n_sync    (gate_rst_n_sync),
      .sbuf_bwr_valid(gate_bwr_valid),
      .sbuf_bwr_slot (gate_bwr_slot),
      .sbuf_bwr_beat (gate_bwr_beat),
      .sbuf_bwr_data (gate_bwr_data),
      .sbuf_bwr_par  (gate_bwr_par),
      .seq_sb        (gate_seq_sb),
      .sbuf_a_row    (gate_a_row),
      .sbuf_apar_row (gate_apar_row),
      .sbuf_c_row    (gate_c_row),
      .sbuf_cpar_row (gate_cpar_row),
      .drn_sb_in     (drn_sb_in),
      .drn_p_in      (drn_p_in),
      .drn_ppar_in   (drn_ppar_in),
      .drn_flags_in  (drn_flags_in),
      .drn_failed_in (drn_failed_in),
      .drn_fpar_in   (drn_fpar_in),
      .stg_rec_det   (stg_rec_det),
      .stg_rec_lane  (stg_rec_lane),
      .stg_rec_type  (stg_rec_type)
  );

  // Control outputs match in every cycle. A data word is compared only with
  // its valid, because registers without reset start from different random
  // values in the two copies.
  always @(posedge clk) begin
    assert ({gate_s_cmd_ready, gate_s_a_tready, gate_s_b_tready, gate_s_c_tready,
             gate_m_r_tvalid, gate_pready, gate_pslverr, gate_irq, gate_rst_n_sync,
             gate_bwr_valid, gate_seq_sb} ==
            {s_cmd_ready, s_a_tready, s_b_tready, s_c_tready, m_r_tvalid, pready, pslverr, irq,
             rst_n_sync, sbuf_bwr_valid, seq_sb})
    else $error("gate: control output differs from the RTL");
    if (psel && penable && pready)
      assert (gate_prdata == prdata)
      else $error("gate: prdata %h, RTL %h", gate_prdata, prdata);
    if (m_r_tvalid)
      assert ({gate_m_r_tdata, gate_m_r_tuser, gate_m_r_tlast} == {m_r_tdata, m_r_tuser, m_r_tlast})
      else $error("gate: result beat differs from the RTL");
    if (sbuf_bwr_valid)
      assert ({gate_bwr_slot, gate_bwr_beat, gate_bwr_data, gate_bwr_par} ==
              {sbuf_bwr_slot, sbuf_bwr_beat, sbuf_bwr_data, sbuf_bwr_par})
      else $error("gate: held B write differs from the RTL");
    if (seq_sb[0])
      assert ({gate_a_row, gate_apar_row, gate_c_row, gate_cpar_row} ==
              {sbuf_a_row, sbuf_apar_row, sbuf_c_row, sbuf_cpar_row})
      else $error("gate: stage 0 row differs from the RTL");
  end

endmodule

bind erm_ctl erm_gate_lockstep #(
    .VARIANT(VARIANT),
    .LANES  (LANES),
    .STAGES (STAGES),
    .LANE_W (LANE_W),
    .STEPS  (STEPS)
) u_gate_lockstep (.*);
