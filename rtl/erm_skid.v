// One-entry register slice for an operand port. The entry is the head that
// the framing logic reads directly. The input is ready when the entry is
// empty or is taken in the same cycle, so a beat per cycle passes.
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

  wire             skid_in_fire;

  assign skid_in_ready = ~skid_out_valid_q | skid_out_ready;
  assign skid_in_fire  = skid_in_valid & skid_in_ready;

  // Occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_out_valid_q <= 1'b0;
    end else if (skid_in_ready) begin
      skid_out_valid_q <= skid_in_fire;
    end
  end

  // Data
  always @(posedge clk) begin
    if (skid_in_fire) begin
      skid_out_data_q <= skid_in_data;
    end
  end

  assign skid_out_valid = skid_out_valid_q;
  assign skid_out_data  = skid_out_data_q;

endmodule
