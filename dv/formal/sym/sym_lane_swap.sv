// Exchange of two lane fields of a beat, the other bits passed through
module sym_lane_swap #(
    parameter integer WIDTH  = 512,
    parameter integer LANES  = 2,
    parameter integer LANE_W = 32,
    parameter integer IDX_W  = 4
) (
    input  wire [WIDTH-1:0] swap_in,
    input  wire [IDX_W-1:0] swap_lane1,
    input  wire [IDX_W-1:0] swap_lane2,
    output reg  [WIDTH-1:0] swap_out
);

  integer lane;
  always @* begin
    swap_out = swap_in;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane[IDX_W-1:0] == swap_lane1) begin
        swap_out[lane*LANE_W+:LANE_W] = swap_in[swap_lane2*LANE_W+:LANE_W];
      end else if (lane[IDX_W-1:0] == swap_lane2) begin
        swap_out[lane*LANE_W+:LANE_W] = swap_in[swap_lane1*LANE_W+:LANE_W];
      end
    end
  end

endmodule
