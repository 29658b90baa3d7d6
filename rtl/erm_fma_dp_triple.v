// Triple of the Booth multiplicand, 3y = y + 2y
module erm_fma_dp_triple #(
    parameter integer WIDTH = 53
) (
    input  wire [WIDTH-1:0] tri_y,
    output wire [WIDTH+1:0] tri_y3
);

  assign tri_y3 = {2'b00, tri_y} + {1'b0, tri_y, 1'b0};

endmodule
