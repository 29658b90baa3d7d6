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
    input logic [WIDTH-1:0] skid_out_data,

    // Internal state
    input logic skid_hold_valid_q
);

  logic             sva_in_fire;
  logic             sva_out_fire;
  logic [      1:0] sva_count;
  logic [WIDTH-1:0] sva_entry0;
  logic [WIDTH-1:0] sva_entry1;

  assign sva_in_fire  = skid_in_valid && skid_in_ready;
  assign sva_out_fire = skid_out_valid && skid_out_ready;

  // Reference FIFO of two entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_count <= 2'd0;
    end else begin
      sva_count <= sva_count + 2'(sva_in_fire) - 2'(sva_out_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (sva_out_fire) begin
      sva_entry0 <= (sva_count == 2'd2) ? sva_entry1 : skid_in_data;
      if (sva_in_fire && sva_count == 2'd2) begin
        sva_entry1 <= skid_in_data;
      end
    end else if (sva_in_fire) begin
      if (sva_count == 2'd0) begin
        sva_entry0 <= skid_in_data;
      end else begin
        sva_entry1 <= skid_in_data;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Capacity
  a_no_overflow :
  assert property (sva_in_fire |-> sva_count < 2'd2);

  a_count :
  assert property (sva_count == 2'(skid_out_valid) + 2'(skid_hold_valid_q));

  a_ready_room :
  assert property (skid_in_ready == (sva_count < 2'd2));

  a_hold_behind_out :
  assert property (skid_hold_valid_q |-> skid_out_valid);

  // Order and content
  a_out_data :
  assert property (skid_out_valid |-> skid_out_data == sva_entry0);

  a_out_stable :
  assert property (skid_out_valid && !skid_out_ready |=> skid_out_valid && $stable(skid_out_data));

  c_full :
  cover property (skid_hold_valid_q);

  c_full_drain :
  cover property (skid_hold_valid_q && skid_out_ready);

  c_pass_through :
  cover property (sva_in_fire && sva_out_fire);

endmodule

bind erm_skid erm_skid_sva #(
    .WIDTH(WIDTH)
) u_erm_skid_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .skid_in_valid    (skid_in_valid),
    .skid_in_ready    (skid_in_ready),
    .skid_in_data     (skid_in_data),
    .skid_out_valid   (skid_out_valid),
    .skid_out_ready   (skid_out_ready),
    .skid_out_data    (skid_out_data),
    .skid_hold_valid_q(skid_hold_valid_q)
);
