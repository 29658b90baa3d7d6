// Clock edges since the end of reset, saturating, for the bound checkers. A
// property that looks N edges back is judged only once the count reaches N,
// because a reset shorter than that leaves $past and sequence history from
// before it. The count also starts at zero for a reset released before the
// first clock edge.
module erm_sva_warm (
    input  wire clk,
    input  wire rst_n,
    output int  warm
);

  initial warm = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= 0;
    else if (warm < 15) warm <= warm + 1;
  end

endmodule
