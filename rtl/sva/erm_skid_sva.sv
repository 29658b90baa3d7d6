// Bound checker for erm_skid

// The checker samples rst_n for disable iff, the design uses it as an
// asynchronous reset.
// verilator lint_off SYNCASYNCNET
module erm_skid_sva #(
    parameter integer WIDTH = 64
) (
    input logic clk,
    input logic rst_n,

    input logic             skid_in_valid,
    input logic             skid_in_ready,
    input logic [WIDTH-1:0] skid_in_data,
    input logic             skid_out_valid,
    input logic             skid_out_ready,
    input logic [WIDTH-1:0] skid_out_data
);

  logic             sva_in_fire;
  logic             sva_out_fire;
  logic             sva_full;
  logic [WIDTH-1:0] sva_entry;

  assign sva_in_fire  = skid_in_valid && skid_in_ready;
  assign sva_out_fire = skid_out_valid && skid_out_ready;

  // Reference register of one entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_full <= 1'b0;
    end else begin
      sva_full <= sva_in_fire || (sva_full && !sva_out_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (sva_in_fire) begin
      sva_entry <= skid_in_data;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Capacity
  a_no_overflow :
  assert property (sva_in_fire |-> !sva_full || sva_out_fire);

  a_occupancy :
  assert property (skid_out_valid == sva_full);

  a_ready_room :
  assert property (skid_in_ready == (!sva_full || skid_out_ready));

  // Order and content
  a_out_data :
  assert property (skid_out_valid |-> skid_out_data == sva_entry);

  a_out_stable :
  assert property (skid_out_valid && !skid_out_ready |=> skid_out_valid && $stable(skid_out_data));

  c_stalled :
  cover property (skid_out_valid && !skid_out_ready);

  c_pass_through :
  cover property (sva_in_fire && sva_out_fire);

endmodule

bind erm_skid erm_skid_sva #(
    .WIDTH(WIDTH)
) u_erm_skid_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .skid_in_valid (skid_in_valid),
    .skid_in_ready (skid_in_ready),
    .skid_in_data  (skid_in_data),
    .skid_out_valid(skid_out_valid),
    .skid_out_ready(skid_out_ready),
    .skid_out_data (skid_out_data)
);
