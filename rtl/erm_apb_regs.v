// APB4 completer for the control, status, interrupt, counter and error log
// registers. Every access completes in its first access cycle once the block is
// out of reset. A hardware set wins over a W1C write to the same bit, and a
// counter written while it counts reads the amount counted in that cycle.
module erm_apb_regs #(
    parameter integer VARIANT = 0,
    parameter integer LANES   = 16,
    parameter integer STAGES  = 8
) (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    // Writes ignore the byte strobes
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 3:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire reg_enable,

    // Status
    input wire       seq_idle,
    input wire [3:0] seq_slots_used,
    input wire       drn_empty,

    // Events
    input wire [9:0] pe_evt,
    input wire       drn_retire_valid,
    input wire [3:0] drn_retire_slot,
    input wire       drn_retire_poison,
    input wire [3:0] drn_retire_flags,
    input wire [9:0] chk_replayed,
    input wire       chk_log_valid,
    input wire [7:0] chk_log_tag,
    input wire [3:0] chk_log_slot,
    input wire [2:0] chk_log_row,
    input wire [3:0] chk_log_stage,
    input wire [3:0] chk_log_lane,
    input wire [4:0] chk_log_type,
    input wire       chk_log_multi,
    input wire       chk_uncorr_evt,
    input wire       ctl_vote_fix,

    output wire irq
);

  `include "erm_dpas_defs.vh"

  localparam integer CNT_W = 32;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // Field positions
  localparam integer CTRL_ENABLE = 0;
  localparam integer STATUS_IDLE = 0;
  localparam integer STATUS_SLOTS_LSB = 8;
  localparam integer ERRLOG0_VALID = 0;
  localparam integer ERRLOG0_OVERFLOW = 1;
  localparam integer ERRLOG0_TYPE_LSB = 8;
  localparam integer ERRLOG0_SLOT_LSB = 16;
  localparam integer ERRLOG0_ROW_LSB = 20;
  localparam integer ERRLOG0_TAG_LSB = 24;
  localparam integer ERRLOG1_STAGE_LSB = 0;
  localparam integer ERRLOG1_LANE_LSB = 8;

  localparam [1:0] CONFIG_VARIANT = VARIANT[1:0];
  localparam [4:0] CONFIG_LANES = LANES[4:0];
  localparam [3:0] CONFIG_STAGES = STAGES[3:0];
  localparam [3:0] CONFIG_SLOTS = ERM_SLOTS[3:0];
  localparam [0:0] CONFIG_SR = (VARIANT == ERM_VARIANT_LP) ? 1'b1 : 1'b0;
  localparam [0:0] CONFIG_INT4 = (VARIANT == ERM_VARIANT_LP) ? 1'b1 : 1'b0;
  localparam [0:0] CONFIG_BT = 1'b1;
  localparam [0:0] CONFIG_MX = (VARIANT == ERM_VARIANT_LP) ? 1'b1 : 1'b0;

  reg                  reg_live_q;
  reg                  reg_ctrl_enable_q;
  reg [ ERM_INT_W-1:0] reg_int_status_q;
  reg [ ERM_INT_W-1:0] reg_int_enable_q;
  reg [  ERM_PE_W-1:0] reg_proto_status_q;
  reg [ERM_FLAG_W-1:0] reg_flags_q;
  reg                  reg_log_valid_q;
  reg                  reg_log_overflow_q;
  reg [           4:0] reg_log_type_q;
  reg [           3:0] reg_log_slot_q;
  reg [           2:0] reg_log_row_q;
  reg [           7:0] reg_log_tag_q;
  reg [           3:0] reg_log_stage_q;
  reg [           3:0] reg_log_lane_q;
  reg [     CNT_W-1:0] reg_cnt_corr_q;
  reg [     CNT_W-1:0] reg_cnt_uncorr_q;
  reg [     CNT_W-1:0] reg_cnt_retired_q;
  reg                  reg_irq_q;

  // Out-of-reset flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_live_q <= 1'b0;
    end else begin
      reg_live_q <= 1'b1;
    end
  end

  assign pready = reg_live_q;

  // Address decode
  wire reg_access = psel & penable & reg_live_q;
  wire reg_wr = reg_access & pwrite;

  wire reg_sel_id = (paddr == ERM_REG_ID);
  wire reg_sel_version = (paddr == ERM_REG_VERSION);
  wire reg_sel_config = (paddr == ERM_REG_CONFIG);
  wire reg_sel_ctrl = (paddr == ERM_REG_CTRL);
  wire reg_sel_status = (paddr == ERM_REG_STATUS);
  wire reg_sel_int_status = (paddr == ERM_REG_INT_STATUS);
  wire reg_sel_int_enable = (paddr == ERM_REG_INT_ENABLE);
  wire reg_sel_proto_status = (paddr == ERM_REG_PROTO_STATUS);
  wire reg_sel_flags = (paddr == ERM_REG_FLAGS);
  wire reg_sel_errlog0 = (paddr == ERM_REG_ERRLOG0);
  wire reg_sel_errlog1 = (paddr == ERM_REG_ERRLOG1);
  wire reg_sel_cnt_corr = (paddr == ERM_REG_CNT_CORR);
  wire reg_sel_cnt_uncorr = (paddr == ERM_REG_CNT_UNCORR);
  wire reg_sel_cnt_retired = (paddr == ERM_REG_CNT_RETIRED);

  wire reg_sel_mapped = reg_sel_id | reg_sel_version | reg_sel_config | reg_sel_ctrl | reg_sel_status |
      reg_sel_int_status | reg_sel_int_enable | reg_sel_proto_status | reg_sel_flags |
      reg_sel_errlog0 | reg_sel_errlog1 | reg_sel_cnt_corr | reg_sel_cnt_uncorr | reg_sel_cnt_retired;

  assign pslverr = reg_access & ~reg_sel_mapped;

  wire reg_wr_ctrl = reg_wr & reg_sel_ctrl;
  wire reg_wr_int_status = reg_wr & reg_sel_int_status;
  wire reg_wr_int_enable = reg_wr & reg_sel_int_enable;
  wire reg_wr_proto_status = reg_wr & reg_sel_proto_status;
  wire reg_wr_flags = reg_wr & reg_sel_flags;
  wire reg_wr_errlog0 = reg_wr & reg_sel_errlog0;
  wire reg_wr_cnt_corr = reg_wr & reg_sel_cnt_corr;
  wire reg_wr_cnt_uncorr = reg_wr & reg_sel_cnt_uncorr;
  wire reg_wr_cnt_retired = reg_wr & reg_sel_cnt_retired;

  // Hardware events
  wire [15:0] reg_replayed_ext = {{(16 - ERM_SLOTS) {1'b0}}, chk_replayed};
  wire reg_replay_corr = drn_retire_valid & reg_replayed_ext[drn_retire_slot] & ~drn_retire_poison;
  wire reg_corr_evt = reg_replay_corr | ctl_vote_fix;
  wire reg_proto_evt = |pe_evt;

  wire [ERM_INT_W-1:0] reg_int_set;
  assign reg_int_set[ERM_INT_UNCORR] = chk_uncorr_evt;
  assign reg_int_set[ERM_INT_PROTO]  = reg_proto_evt;
  assign reg_int_set[ERM_INT_CORR]   = reg_corr_evt;

  wire [ERM_FLAG_W-1:0] reg_flags_set = drn_retire_valid ? drn_retire_flags : {ERM_FLAG_W{1'b0}};

  // W1C merge, set wins
  wire [ ERM_INT_W-1:0] reg_int_clear = reg_wr_int_status ? pwdata[ERM_INT_W-1:0] : {ERM_INT_W{1'b0}};
  wire [  ERM_PE_W-1:0] reg_proto_clear = reg_wr_proto_status ? pwdata[ERM_PE_W-1:0] : {ERM_PE_W{1'b0}};
  wire [ERM_FLAG_W-1:0] reg_flags_clear = reg_wr_flags ? pwdata[ERM_FLAG_W-1:0] : {ERM_FLAG_W{1'b0}};

  wire [ERM_INT_W-1:0] reg_int_status_d = (reg_int_status_q & ~reg_int_clear) | reg_int_set;
  wire [ ERM_INT_W-1:0] reg_int_enable_d = reg_wr_int_enable ? pwdata[ERM_INT_W-1:0] : reg_int_enable_q;
  wire [ERM_PE_W-1:0] reg_proto_status_d = (reg_proto_status_q & ~reg_proto_clear) | pe_evt;
  wire [ERM_FLAG_W-1:0] reg_flags_d = (reg_flags_q & ~reg_flags_clear) | reg_flags_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ctrl_enable_q <= 1'b1;
      reg_int_status_q <= {ERM_INT_W{1'b0}};
      reg_int_enable_q <= {ERM_INT_W{1'b0}};
      reg_proto_status_q <= {ERM_PE_W{1'b0}};
      reg_flags_q <= {ERM_FLAG_W{1'b0}};
    end else begin
      if (reg_wr_ctrl) begin
        reg_ctrl_enable_q <= pwdata[CTRL_ENABLE];
      end
      reg_int_status_q <= reg_int_status_d;
      reg_int_enable_q <= reg_int_enable_d;
      reg_proto_status_q <= reg_proto_status_d;
      reg_flags_q <= reg_flags_d;
    end
  end

  assign reg_enable = reg_ctrl_enable_q;

  // Interrupt, registered from the next state so it matches the registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_q <= 1'b0;
    end else begin
      reg_irq_q <= |(reg_int_status_d & reg_int_enable_d);
    end
  end

  assign irq = reg_irq_q;

  // Error log. A clear meeting a new event empties the log first, so the new
  // event is captured with overflow clear unless the checker saw several at
  // once.
  wire reg_log_clear = reg_wr_errlog0 & pwdata[ERRLOG0_VALID];
  wire reg_log_held = reg_log_valid_q & ~reg_log_clear;
  wire reg_log_capture = chk_log_valid & ~reg_log_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_log_valid_q <= 1'b0;
      reg_log_overflow_q <= 1'b0;
      reg_log_type_q <= 5'd0;
      reg_log_slot_q <= 4'd0;
      reg_log_row_q <= 3'd0;
      reg_log_tag_q <= 8'd0;
      reg_log_stage_q <= 4'd0;
      reg_log_lane_q <= 4'd0;
    end else begin
      reg_log_valid_q <= reg_log_held | chk_log_valid;
      reg_log_overflow_q <= (chk_log_valid & chk_log_multi) |
          (reg_log_held & (reg_log_overflow_q | chk_log_valid));
      if (reg_log_capture) begin
        reg_log_type_q  <= chk_log_type;
        reg_log_slot_q  <= chk_log_slot;
        reg_log_row_q   <= chk_log_row;
        reg_log_tag_q   <= chk_log_tag;
        reg_log_stage_q <= chk_log_stage;
        reg_log_lane_q  <= chk_log_lane;
      end
    end
  end

  // Saturating counters, a write clears
  function automatic [CNT_W-1:0] reg_cnt_next;
    input [CNT_W-1:0] value;
    input [1:0] count;
    input clear;
    reg [CNT_W:0] sum;
    begin
      sum = {1'b0, value} + {{(CNT_W - 1) {1'b0}}, count};
      if (clear) begin
        reg_cnt_next = {{(CNT_W - 2) {1'b0}}, count};
      end else if (sum[CNT_W]) begin
        reg_cnt_next = CNT_MAX;
      end else begin
        reg_cnt_next = sum[CNT_W-1:0];
      end
    end
  endfunction

  // A vote repair and a replay-corrected retire in one cycle count two
  wire [1:0] reg_corr_count = {1'b0, reg_replay_corr} + {1'b0, ctl_vote_fix};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_cnt_corr_q <= {CNT_W{1'b0}};
      reg_cnt_uncorr_q <= {CNT_W{1'b0}};
      reg_cnt_retired_q <= {CNT_W{1'b0}};
    end else begin
      reg_cnt_corr_q <= reg_cnt_next(reg_cnt_corr_q, reg_corr_count, reg_wr_cnt_corr);
      reg_cnt_uncorr_q <= reg_cnt_next(reg_cnt_uncorr_q, {1'b0, chk_uncorr_evt}, reg_wr_cnt_uncorr);
      reg_cnt_retired_q <= reg_cnt_next(
          reg_cnt_retired_q, {1'b0, drn_retire_valid}, reg_wr_cnt_retired
      );
    end
  end

  // Read data
  reg [31:0] reg_rd_config;
  reg [31:0] reg_rd_ctrl;
  reg [31:0] reg_rd_status;
  reg [31:0] reg_rd_errlog0;
  reg [31:0] reg_rd_errlog1;

  always @* begin
    reg_rd_config = 32'd0;
    reg_rd_config[ERM_CONFIG_VARIANT_LSB+:2] = CONFIG_VARIANT;
    reg_rd_config[ERM_CONFIG_LANES_LSB+:5] = CONFIG_LANES;
    reg_rd_config[ERM_CONFIG_STAGES_LSB+:4] = CONFIG_STAGES;
    reg_rd_config[ERM_CONFIG_SLOTS_LSB+:4] = CONFIG_SLOTS;
    reg_rd_config[ERM_CONFIG_SR_BIT] = CONFIG_SR;
    reg_rd_config[ERM_CONFIG_INT4_BIT] = CONFIG_INT4;
    reg_rd_config[ERM_CONFIG_BT_BIT] = CONFIG_BT;
    reg_rd_config[ERM_CONFIG_MX_BIT] = CONFIG_MX;

    reg_rd_ctrl = 32'd0;
    reg_rd_ctrl[CTRL_ENABLE] = reg_ctrl_enable_q;

    reg_rd_status = 32'd0;
    reg_rd_status[STATUS_IDLE] = seq_idle & drn_empty;
    reg_rd_status[STATUS_SLOTS_LSB+:4] = seq_slots_used;

    reg_rd_errlog0 = 32'd0;
    reg_rd_errlog0[ERRLOG0_VALID] = reg_log_valid_q;
    reg_rd_errlog0[ERRLOG0_OVERFLOW] = reg_log_overflow_q;
    reg_rd_errlog0[ERRLOG0_TYPE_LSB+:5] = reg_log_type_q;
    reg_rd_errlog0[ERRLOG0_SLOT_LSB+:4] = reg_log_slot_q;
    reg_rd_errlog0[ERRLOG0_ROW_LSB+:3] = reg_log_row_q;
    reg_rd_errlog0[ERRLOG0_TAG_LSB+:8] = reg_log_tag_q;

    reg_rd_errlog1 = 32'd0;
    reg_rd_errlog1[ERRLOG1_STAGE_LSB+:4] = reg_log_stage_q;
    reg_rd_errlog1[ERRLOG1_LANE_LSB+:4] = reg_log_lane_q;
  end

  // One-hot AND-OR read mux
  wire reg_rd_sel = psel & ~pwrite;
  wire [31:0] reg_rd_data =
      ({32{reg_sel_id}} & ERM_ID_VALUE) |
      ({32{reg_sel_version}} & ERM_VERSION_VALUE) |
      ({32{reg_sel_config}} & reg_rd_config) |
      ({32{reg_sel_ctrl}} & reg_rd_ctrl) |
      ({32{reg_sel_status}} & reg_rd_status) |
      ({32{reg_sel_int_status}} & {{(32 - ERM_INT_W) {1'b0}}, reg_int_status_q}) |
      ({32{reg_sel_int_enable}} & {{(32 - ERM_INT_W) {1'b0}}, reg_int_enable_q}) |
      ({32{reg_sel_proto_status}} & {{(32 - ERM_PE_W) {1'b0}}, reg_proto_status_q}) |
      ({32{reg_sel_flags}} & {{(32 - ERM_FLAG_W) {1'b0}}, reg_flags_q}) |
      ({32{reg_sel_errlog0}} & reg_rd_errlog0) |
      ({32{reg_sel_errlog1}} & reg_rd_errlog1) |
      ({32{reg_sel_cnt_corr}} & reg_cnt_corr_q) |
      ({32{reg_sel_cnt_uncorr}} & reg_cnt_uncorr_q) |
      ({32{reg_sel_cnt_retired}} & reg_cnt_retired_q);

  assign prdata = reg_rd_sel ? reg_rd_data : 32'd0;

endmodule
