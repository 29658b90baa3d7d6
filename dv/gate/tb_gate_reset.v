// Reset of the control part netlist from an unknown state
`timescale 1ns / 1ps

module tb_gate_reset;

  localparam integer LANES = 16;
  localparam integer LANE_W = 32;
  localparam integer STAGES = 8;
  localparam integer STEPS = 6;
  localparam integer A_W = 256;
  localparam integer C_W = 512;
  localparam integer P_W = LANES * LANE_W;
  localparam integer RESET_CYCLES = 8;
  localparam integer SYNC_LIMIT = 16;
  localparam integer CHECK_CYCLES = 32;

  reg              clk;
  reg              rst_n;

  wire             s_cmd_ready;
  wire             s_a_tready;
  wire             s_b_tready;
  wire             s_c_tready;
  wire             m_r_tvalid;
  wire [    511:0] m_r_tdata;
  wire [     80:0] m_r_tuser;
  wire             m_r_tlast;
  wire [     31:0] prdata;
  wire             pready;
  wire             pslverr;
  wire             irq;
  wire             rst_n_sync;
  wire             sbuf_bwr_valid;
  wire [      3:0] sbuf_bwr_slot;
  wire [      2:0] sbuf_bwr_beat;
  wire             sbuf_bwr_bt;
  wire [    511:0] sbuf_bwr_data;
  wire [     63:0] sbuf_bwr_par;
  wire [     31:0] sbuf_bwr_scale;
  wire [      3:0] sbuf_bwr_spar;
  wire [     51:0] seq_sb;
  wire [  A_W-1:0] sbuf_a_row;
  wire [A_W/8-1:0] sbuf_apar_row;
  wire [     15:0] sbuf_ascale_row;
  wire [      1:0] sbuf_aspar_row;
  wire [  P_W-1:0] sbuf_c_row;
  wire [P_W/8-1:0] sbuf_cpar_row;

  // Every input idle and known, the state is left unknown
  erm_ctl u_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cmd_valid    (1'b0),
      .s_cmd_ready    (s_cmd_ready),
      .s_cmd_data     (64'd0),
      .s_a_tvalid     (1'b0),
      .s_a_tready     (s_a_tready),
      .s_a_tdata      ({A_W{1'b0}}),
      .s_a_tlast      (1'b0),
      .s_a_tid        (8'd0),
      .s_a_tuser      (16'd0),
      .s_b_tvalid     (1'b0),
      .s_b_tready     (s_b_tready),
      .s_b_tdata      (512'd0),
      .s_b_tlast      (1'b0),
      .s_b_tid        (8'd0),
      .s_b_tuser      (32'd0),
      .s_c_tvalid     (1'b0),
      .s_c_tready     (s_c_tready),
      .s_c_tdata      ({C_W{1'b0}}),
      .s_c_tlast      (1'b0),
      .s_c_tid        (8'd0),
      .m_r_tvalid     (m_r_tvalid),
      .m_r_tready     (1'b1),
      .m_r_tdata      (m_r_tdata),
      .m_r_tuser      (m_r_tuser),
      .m_r_tlast      (m_r_tlast),
      .psel           (1'b0),
      .penable        (1'b0),
      .pwrite         (1'b0),
      .paddr          (12'd0),
      .pwdata         (32'd0),
      .pstrb          (4'd0),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .rst_n_sync     (rst_n_sync),
      .sbuf_bwr_valid (sbuf_bwr_valid),
      .sbuf_bwr_slot  (sbuf_bwr_slot),
      .sbuf_bwr_beat  (sbuf_bwr_beat),
      .sbuf_bwr_bt    (sbuf_bwr_bt),
      .sbuf_bwr_data  (sbuf_bwr_data),
      .sbuf_bwr_par   (sbuf_bwr_par),
      .sbuf_bwr_scale (sbuf_bwr_scale),
      .sbuf_bwr_spar  (sbuf_bwr_spar),
      .seq_sb         (seq_sb),
      .sbuf_a_row     (sbuf_a_row),
      .sbuf_apar_row  (sbuf_apar_row),
      .sbuf_ascale_row(sbuf_ascale_row),
      .sbuf_aspar_row (sbuf_aspar_row),
      .sbuf_c_row     (sbuf_c_row),
      .sbuf_cpar_row  (sbuf_cpar_row),
      .drn_sb_in      (52'd0),
      .drn_p_in       ({P_W{1'b0}}),
      .drn_ppar_in    ({P_W / 8{1'b0}}),
      .drn_flags_in   (4'd0),
      .drn_failed_in  (1'b0),
      .drn_fpar_in    (1'b0),
      .stg_rec_det    ({STAGES * STEPS{1'b0}}),
      .stg_rec_lane   ({STAGES * STEPS * 4{1'b0}}),
      .stg_rec_type   ({STAGES * STEPS * 4{1'b0}})
  );

  // 400 MHz
  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  integer errors;
  integer cycle;
  integer checked;

  function integer count_x;
    input [511:0] value;
    integer index;
    begin
      count_x = 0;
      for (index = 0; index < 512; index = index + 1)
      if (value[index] !== 1'b0 && value[index] !== 1'b1) count_x = count_x + 1;
    end
  endfunction

  task check_control;
    input [8*16-1:0] name;
    input integer unknown;
    begin
      checked = checked + 1;
      if (unknown != 0) begin
        $display("cycle %0d: control output %0s has %0d unknown bits", cycle, name, unknown);
        errors = errors + 1;
      end
    end
  endtask

  // A data output may be unknown while its valid is low
  task check_data;
    input [8*16-1:0] name;
    input valid;
    input integer unknown;
    begin
      checked = checked + 1;
      if (valid === 1'b1 && unknown != 0) begin
        $display("cycle %0d: data output %0s has %0d unknown bits with its valid high", cycle,
                 name, unknown);
        errors = errors + 1;
      end
    end
  endtask

  // Every output port of erm_ctl, by name. The Makefile checks this list
  // against the ports of the netlist.
  task check_outputs;
    begin
      checked = 0;

      // Control
      check_control("s_cmd_ready", count_x(s_cmd_ready));
      check_control("s_a_tready", count_x(s_a_tready));
      check_control("s_b_tready", count_x(s_b_tready));
      check_control("s_c_tready", count_x(s_c_tready));
      check_control("m_r_tvalid", count_x(m_r_tvalid));
      check_control("m_r_tuser", count_x(m_r_tuser));
      check_control("m_r_tlast", count_x(m_r_tlast));
      check_control("prdata", count_x(prdata));
      check_control("pready", count_x(pready));
      check_control("pslverr", count_x(pslverr));
      check_control("irq", count_x(irq));
      check_control("rst_n_sync", count_x(rst_n_sync));
      check_control("sbuf_bwr_valid", count_x(sbuf_bwr_valid));
      check_control("sbuf_bwr_slot", count_x(sbuf_bwr_slot));
      check_control("sbuf_bwr_beat", count_x(sbuf_bwr_beat));
      check_control("sbuf_bwr_bt", count_x(sbuf_bwr_bt));
      check_control("seq_sb", count_x(seq_sb));

      // Data
      check_data("m_r_tdata", m_r_tvalid, count_x(m_r_tdata));
      check_data("sbuf_bwr_data", sbuf_bwr_valid, count_x(sbuf_bwr_data));
      check_data("sbuf_bwr_par", sbuf_bwr_valid, count_x(sbuf_bwr_par));
      check_data("sbuf_bwr_scale", sbuf_bwr_valid, count_x(sbuf_bwr_scale));
      check_data("sbuf_bwr_spar", sbuf_bwr_valid, count_x(sbuf_bwr_spar));
      check_data("sbuf_a_row", seq_sb[0], count_x(sbuf_a_row));
      check_data("sbuf_apar_row", seq_sb[0], count_x(sbuf_apar_row));
      check_data("sbuf_ascale_row", seq_sb[0], count_x(sbuf_ascale_row));
      check_data("sbuf_aspar_row", seq_sb[0], count_x(sbuf_aspar_row));
      check_data("sbuf_c_row", seq_sb[0], count_x(sbuf_c_row));
      check_data("sbuf_cpar_row", seq_sb[0], count_x(sbuf_cpar_row));
    end
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    while (rst_n_sync !== 1'b1 && cycle < SYNC_LIMIT) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    if (rst_n_sync !== 1'b1) begin
      $display("rst_n_sync not released %0d cycles after rst_n", SYNC_LIMIT);
      errors = errors + 1;
    end
    $display("rst_n_sync released after %0d cycles", cycle);

    // The first cycle with an unknown output ends the check
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if (errors == 0) check_outputs;
      @(posedge clk);
      cycle = cycle + 1;
    end
    $display("%0d outputs checked in each of %0d cycles", checked, CHECK_CYCLES);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d unknown outputs", errors);
    $finish;
  end

endmodule
