// Triple-voted control register of the operand staging
module erm_stage_buf_vote #(
    parameter integer WIDTH = 1
) (
    input wire clk,
    input wire rst_n,

    input  wire [WIDTH-1:0] vote_d,
    output wire [WIDTH-1:0] vote_q,
    output wire             vote_err
);

  reg [WIDTH-1:0] vote_a_q;
  reg [WIDTH-1:0] vote_b_q;
  reg [WIDTH-1:0] vote_c_q;

  // Without keep, synthesis merges the three copies, which have the same input
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_a_q <= {WIDTH{1'b0}};
      vote_b_q <= {WIDTH{1'b0}};
      vote_c_q <= {WIDTH{1'b0}};
    end else begin
      vote_a_q <= vote_d;
      vote_b_q <= vote_d;
      vote_c_q <= vote_d;
    end
  end

  assign vote_q   = (vote_a_q & vote_b_q) | (vote_a_q & vote_c_q) | (vote_b_q & vote_c_q);
  assign vote_err = |((vote_a_q ^ vote_b_q) | (vote_a_q ^ vote_c_q));

endmodule
