// Bound checker for erm_apb_regs
module erm_apb_regs_sva #(
    parameter integer VARIANT = 0
) (
    input wire clk,
    input wire rst_n,

    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,
    input wire        irq,

    input wire [ 2:0] reg_int_status_q,
    input wire [ 2:0] reg_int_enable_q,
    input wire [ 2:0] reg_int_set,
    input wire [ 2:0] reg_int_clear,
    input wire        reg_log_valid_q,
    input wire        reg_log_overflow_q,
    input wire        reg_log_clear,
    input wire        chk_log_valid,
    input wire        chk_log_multi,
    input wire        ctl_vote_fix,
    input wire        reg_replay_corr,
    input wire [ 1:0] reg_corr_count,
    input wire [31:0] reg_cnt_corr_q,
    input wire [31:0] reg_cnt_uncorr_q,
    input wire [31:0] reg_cnt_retired_q,
    input wire        reg_wr_cnt_corr,
    input wire        reg_wr_cnt_uncorr,
    input wire        reg_wr_cnt_retired,
    input wire        reg_sel_mapped
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [31:0] CNT_MAX = 32'hFFFF_FFFF;

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  // Flops start from random values in simulation and an asynchronous reset
  // that is low from time zero has no edge, so the in-reset checks start at
  // the second clock edge seen in reset.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) reset_seen <= !rst_n;

  wire apb_setup = psel & ~penable;
  wire apb_access = psel & penable;
  wire apb_done = apb_access & pready;

  // Requester protocol
  a_penable_needs_psel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> (warm >= 1 |-> apb_access));

  a_access_after_setup_or_wait :
  assert property (@(posedge clk) disable iff (!rst_n) warm >= 1 && apb_access |-> $past(
      apb_setup
  ) || $past(
      apb_access && !pready
  ));

  a_wait_holds_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && !pready |=> (warm >= 1 |-> apb_access));

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) warm >= 1 && apb_access |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // Completer
  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !pready);

  a_pready_low_at_release :
  assert property (@(posedge clk) rst_n && reset_seen |-> !pready);

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !irq);

  a_pslverr_only_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> apb_done);

  a_pslverr_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |-> pslverr == !reg_sel_mapped);

  a_unmapped_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done && !pwrite && !reg_sel_mapped |-> prdata == 32'd0);

  // Transposed B load in both builds, block scaling in LP only
  a_config_bt_mx :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done && !pwrite && paddr == ERM_REG_CONFIG |->
          prdata[ERM_CONFIG_BT_BIT] && prdata[ERM_CONFIG_MX_BIT] == (VARIANT == ERM_VARIANT_LP));

  // Registers
  a_irq_matches_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(reg_int_status_q & reg_int_enable_q));

  a_int_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_int_set != 3'd0 |=> (warm >= 1 |-> (reg_int_status_q & $past(
      reg_int_set
  )) == $past(
      reg_int_set
  )));

  a_int_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_int_clear & reg_int_status_q) == 3'd0 |=> (warm >= 1 |-> (reg_int_status_q & $past(
      reg_int_status_q
  )) == $past(
      reg_int_status_q
  )));

  a_overflow_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) reg_log_overflow_q |-> reg_log_valid_q);

  a_log_event_sets_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_log_valid |=> (warm >= 1 |-> reg_log_valid_q));

  a_log_clear_then_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_log_clear && chk_log_valid |=> (warm >= 1 |->
          reg_log_valid_q && reg_log_overflow_q == $past(
      chk_log_multi
  )));

  a_cnt_corr_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cnt_corr_q == CNT_MAX && !reg_wr_cnt_corr |=> (warm >= 1 |-> reg_cnt_corr_q == CNT_MAX));

  a_cnt_uncorr_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cnt_uncorr_q == CNT_MAX && !reg_wr_cnt_uncorr |=> (warm >= 1 |->
          reg_cnt_uncorr_q == CNT_MAX));

  a_cnt_retired_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cnt_retired_q == CNT_MAX && !reg_wr_cnt_retired |=> (warm >= 1 |->
          reg_cnt_retired_q == CNT_MAX));

  // Corrected counter
  wire [32:0] cnt_corr_sum = {1'b0, reg_cnt_corr_q} + {31'd0, reg_corr_count};
  wire [31:0] cnt_corr_next = cnt_corr_sum[32] ? CNT_MAX : cnt_corr_sum[31:0];

  a_corr_count_sources :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_corr_count == 2'({1'b0, ctl_vote_fix} + {1'b0, reg_replay_corr}));

  a_cnt_corr_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reg_wr_cnt_corr |=> (warm >= 1 |-> reg_cnt_corr_q == $past(
      cnt_corr_next
  )));

  a_cnt_corr_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wr_cnt_corr |=> (warm >= 1 |-> reg_cnt_corr_q == 32'($past(
      reg_corr_count
  ))));

  a_vote_fix_sets_corr :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_vote_fix |=> (warm >= 1 |-> reg_int_status_q[ERM_INT_CORR]));

  // Error log stability
  a_log_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chk_log_valid && !reg_log_clear |=> (warm >= 1 |-> $stable(
      reg_log_valid_q
  ) && $stable(
      reg_log_overflow_q
  )));

  // Covers
  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) apb_done && pwrite);
  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) apb_done && !pwrite);
  c_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);
  c_waited_access :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && !pready);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) apb_done ##1 apb_setup && warm >= 1);
  c_set_and_clear :
  cover property (@(posedge clk) disable iff (!rst_n) (reg_int_set & reg_int_clear) != 3'd0);
  c_log_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) warm >= 1 && $rose(reg_log_overflow_q));
  c_log_clear_capture :
  cover property (@(posedge clk) disable iff (!rst_n) reg_log_clear && chk_log_valid);
  c_vote_fix :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_vote_fix);
  c_vote_fix_and_replay :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_vote_fix && reg_replay_corr);
  c_cnt_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) reg_cnt_retired_q == CNT_MAX);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) warm >= 1 && $rose(irq));

  // Reset in the first cycle
  bit run_started;

  initial run_started = 1'b0;

  always @(posedge clk) run_started <= 1'b1;

  a_reset_first :
  assert property (@(posedge clk) !run_started |-> !rst_n);

  wire block_idle = !pready && !pslverr && !irq && reg_int_status_q == 3'd0 && !reg_log_valid_q;

  c_reset_idle :
  cover property (@(posedge clk) $rose(rst_n) && block_idle);

endmodule

bind erm_apb_regs erm_apb_regs_sva #(
    .VARIANT(VARIANT)
) u_erm_apb_regs_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .prdata            (prdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq),
    .reg_int_status_q  (reg_int_status_q),
    .reg_int_enable_q  (reg_int_enable_q),
    .reg_int_set       (reg_int_set),
    .reg_int_clear     (reg_int_clear),
    .reg_log_valid_q   (reg_log_valid_q),
    .reg_log_overflow_q(reg_log_overflow_q),
    .reg_log_clear     (reg_log_clear),
    .chk_log_valid     (chk_log_valid),
    .chk_log_multi     (chk_log_multi),
    .ctl_vote_fix      (ctl_vote_fix),
    .reg_replay_corr   (reg_replay_corr),
    .reg_corr_count    (reg_corr_count),
    .reg_cnt_corr_q    (reg_cnt_corr_q),
    .reg_cnt_uncorr_q  (reg_cnt_uncorr_q),
    .reg_cnt_retired_q (reg_cnt_retired_q),
    .reg_wr_cnt_corr   (reg_wr_cnt_corr),
    .reg_wr_cnt_uncorr (reg_wr_cnt_uncorr),
    .reg_wr_cnt_retired(reg_wr_cnt_retired),
    .reg_sel_mapped    (reg_sel_mapped)
);
