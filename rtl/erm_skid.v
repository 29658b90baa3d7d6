// Two-entry skid buffer for an AXI-Stream slave port. The output entry is a
// register that the consumer reads directly, and the skid entry catches the
// beat that arrives while the output is stalled. The input ready is a
// register, so it never depends on the consumer in the same cycle.
module erm_skid #(
    parameter integer WIDTH = 64
) (
    input wire clk,
    input wire rst_n,

    input  wire             skid_in_valid,
    output wire             skid_in_ready,
    input  wire [WIDTH-1:0] skid_in_data,

    output wire             skid_out_valid,
    input  wire             skid_out_ready,
    output wire [WIDTH-1:0] skid_out_data
);

  reg              skid_out_valid_q;
  reg  [WIDTH-1:0] skid_out_data_q;
  reg              skid_hold_valid_q;
  reg  [WIDTH-1:0] skid_hold_data_q;

  wire             skid_in_fire;
  wire             skid_out_free;

  assign skid_in_ready = ~skid_hold_valid_q;
  assign skid_in_fire  = skid_in_valid & skid_in_ready;
  assign skid_out_free = ~skid_out_valid_q | skid_out_ready;

  // Occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_out_valid_q  <= 1'b0;
      skid_hold_valid_q <= 1'b0;
    end else if (skid_out_free) begin
      skid_out_valid_q  <= skid_hold_valid_q | skid_in_fire;
      skid_hold_valid_q <= 1'b0;
    end else if (skid_in_fire) begin
      skid_hold_valid_q <= 1'b1;
    end
  end

  // Data
  always @(posedge clk) begin
    if (skid_out_free) begin
      if (skid_hold_valid_q) begin
        skid_out_data_q <= skid_hold_data_q;
      end else if (skid_in_fire) begin
        skid_out_data_q <= skid_in_data;
      end
    end else if (skid_in_fire) begin
      skid_hold_data_q <= skid_in_data;
    end
  end

  assign skid_out_valid = skid_out_valid_q;
  assign skid_out_data  = skid_out_data_q;

endmodule
