// Row of 3:2 counters, sum preserved modulo 2^WIDTH
module erm_csa_32 #(
    parameter integer WIDTH = 25
) (
    input wire [WIDTH-1:0] csa_a,
    input wire [WIDTH-1:0] csa_b,
    input wire [WIDTH-1:0] csa_c,

    output wire [WIDTH-1:0] csa_sum,
    output wire [WIDTH-1:0] csa_carry
);

  assign csa_sum = csa_a ^ csa_b ^ csa_c;

  // Top carry leaves the row
  assign csa_carry = {
    (csa_a[WIDTH-2:0] & csa_b[WIDTH-2:0])
        | (csa_a[WIDTH-2:0] & csa_c[WIDTH-2:0])
        | (csa_b[WIDTH-2:0] & csa_c[WIDTH-2:0]),
    1'b0
  };

endmodule
