// Bound checker for erm_chk

// The checker samples rst_n for disable iff, the design uses it as an
// asynchronous reset.
// verilator lint_off SYNCASYNCNET
module erm_chk_sva #(
    parameter int TAP_ACC = 38,
    parameter int NTAP = 39
) (
    input logic clk,
    input logic rst_n,

    input logic seq_iss_valid,
    input logic seq_alloc_valid,
    input logic [3:0] seq_alloc_slot,

    input logic       chk_restart_valid,
    input logic [3:0] chk_restart_slot,
    input logic       chk_restart_poison,

    input logic chk_hacc_valid,
    input logic chk_hacc_live,
    input logic chk_hacc_poison,
    input logic chk_harr_valid,
    input logic chk_harr_live,
    input logic chk_hacc_ok,
    input logic chk_harr_ok,

    input logic [9:0] chk_replayed,
    input logic       chk_log_valid,
    input logic [4:0] chk_log_type,
    input logic [3:0] chk_log_stage,
    input logic       chk_uncorr_evt,
    input logic       drn_fifo_err,
    input logic       ctl_state_err,
    input logic       drn_hol_err,

    // Internal state
    input logic            chk_hist_err,
    input logic            chk_restart_go,
    input logic            chk_rec_restart,
    input logic            chk_rec_poison,
    input logic [NTAP-1:0] chk_pois_mask,
    input logic [NTAP-1:0] chk_tap_restartable,
    input logic [NTAP-1:0] chk_rs_above,
    input logic            chk_pois_any,
    input logic            hist1_live,
    input logic            chk_hist_idle,
    input logic            chk_hist_pend_q,
    input logic            chk_pend_idle,
    input logic            chk_pend_hol_q,
    input logic            chk_ctl_err,
    input logic            chk_state_fix
);

  // verilator lint_off UNUSEDPARAM
  `include "erm_dpas_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  // The history, with the issue outputs as tap 0, fits the budgeted depth
  initial begin
    a_hist_depth : assert (TAP_ACC < ERM_HIST_DEPTH);
  end

  // Restart
  a_restart_replayed :
  assert property (@(posedge clk) disable iff (!rst_n) warm >= 1 && chk_restart_valid && !$past(
      seq_alloc_valid && seq_alloc_slot == chk_restart_slot
  ) |-> chk_replayed[chk_restart_slot]);
  a_restart_poison_valid :
  assert property (@(posedge clk) disable iff (!rst_n) chk_restart_poison |-> chk_restart_valid);
  a_restart_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_restart_go |=> (warm >= 1 |-> chk_restart_valid));

  // The row presented with a registered restart enters dead
  a_restart_kills_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_restart_valid && seq_iss_valid |=> (warm >= 1 |-> !hist1_live));

  // Selection: nothing restartable is poisoned, nothing younger than the
  // candidate is poisoned, and the candidate is the oldest restartable row
  a_no_poison_restartable :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_pois_mask & chk_tap_restartable) == '0);
  a_poison_older_only :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_pois_mask & chk_rs_above) == '0);
  a_poison_pick :
  assert property (@(posedge clk) disable iff (!rst_n) chk_pois_any == |chk_pois_mask);
  a_hist_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_hist_err && !chk_hist_idle && !chk_hist_pend_q ##1 !chk_pend_idle ##1 warm >= 2 |->
          chk_restart_valid);
  a_hist_idle_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_hist_err && chk_hist_idle |->
          ##1 (warm >= 1 -> !chk_restart_valid) ##1 (warm >= 2 -> !chk_restart_valid));
  a_hist_pend_kills_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_hist_pend_q && seq_iss_valid |=> (warm >= 1 |-> !hist1_live));
  a_history_error_wins :
  assert property (@(posedge clk) disable iff (!rst_n) chk_hist_err |-> !chk_rec_restart && !chk_rec_poison);

  // A drain timeout flushes the history like a history error
  a_timeout_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      drn_hol_err && !chk_hist_idle && !chk_hist_pend_q ##1 !chk_pend_idle ##1 warm >= 2 |->
          chk_restart_valid);
  a_timeout_wins :
  assert property (@(posedge clk) disable iff (!rst_n) drn_hol_err |-> !chk_rec_restart && !chk_rec_poison);
  a_timeout_kills_entry :
  assert property (@(posedge clk) disable iff (!rst_n) drn_hol_err |=> (warm >= 1 |-> !hist1_live));

  // Events
  a_log_with_event :
  assert property (@(posedge clk) disable iff (!rst_n) chk_log_valid == chk_uncorr_evt);
  a_fifo_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      drn_fifo_err |=> (warm >= 1 |-> chk_log_valid));

  // Repaired control state upsets do not reach the checker, so every log
  // entry has one of its own sources behind it
  a_log_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) warm >= 1 && chk_log_valid |-> $past(
      drn_fifo_err || ctl_state_err || drn_hol_err || chk_hist_pend_q || chk_rec_poison
  ));

  a_ctl_state_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_state_err && !drn_fifo_err |=> (warm >= 1 |-> chk_log_valid &&
          chk_log_type == 5'(ERM_CHK_STATEPAR) && chk_log_stage == ERM_LOG_STAGE_CTRL));

  a_timeout_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      drn_hol_err && !drn_fifo_err && !ctl_state_err |=> (warm >= 1 |-> chk_log_valid &&
          chk_log_type == 5'(ERM_CHK_TIMEOUT) && chk_log_stage == ERM_LOG_STAGE_DRAIN));

  // One repair pulse for each cycle with disagreeing copies or an idle
  // history error, and nothing else
  a_state_fix_exact :
  assert property (@(posedge clk) disable iff (!rst_n) warm >= 1 |-> chk_state_fix == $past(
      chk_ctl_err || (chk_hist_err && chk_hist_idle) || (chk_pend_idle && !chk_pend_hol_q)
  ));

  // Drain taps. An entry with a parity error may show any combination, and the
  // drain ignores it through the ok bit.
  a_hacc_live_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_hacc_ok && chk_hacc_live |-> chk_hacc_valid);
  a_harr_live_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_harr_ok && chk_harr_live |-> chk_harr_valid);

  // Covers
  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) chk_rec_restart);
  c_poison :
  cover property (@(posedge clk) disable iff (!rst_n) chk_rec_poison);
  c_restart_and_poison :
  cover property (@(posedge clk) disable iff (!rst_n) chk_rec_restart && chk_rec_poison);
  c_poison_two :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(chk_pois_mask) > 1);
  c_hist_err :
  cover property (@(posedge clk) disable iff (!rst_n) chk_hist_err);
  c_hist_idle :
  cover property (@(posedge clk) disable iff (!rst_n) chk_hist_err && chk_hist_idle);
  c_pend_idle :
  cover property (@(posedge clk) disable iff (!rst_n) chk_pend_idle);
  c_ctl_err :
  cover property (@(posedge clk) disable iff (!rst_n) chk_ctl_err);
  c_hist_poison :
  cover property (@(posedge clk) disable iff (!rst_n) chk_restart_valid && chk_restart_poison);
  c_fifo_err :
  cover property (@(posedge clk) disable iff (!rst_n) drn_fifo_err);
  c_ctl_state_err :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_state_err);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) drn_hol_err);
  c_accept_poison :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_hacc_valid && chk_hacc_live && chk_hacc_poison);

endmodule

bind erm_chk erm_chk_sva #(
    .TAP_ACC(TAP_ACC),
    .NTAP(NTAP)
) u_erm_chk_sva (
    .hist1_live(chk_hist_q[1][HE_LIVE]),
    .*
);
