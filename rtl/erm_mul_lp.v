module erm_mul_lp (
    input wire clk,
    input wire rst_n,

    // Per-slice register enables
    input wire [3:0] mul_en_m0,
    input wire [3:0] mul_en_m1,

    // Four signed 12-bit slices, x is Booth-encoded, cycle M0
    input wire [47:0] mul_x_m0,
    input wire [47:0] mul_y_m0,

    // Carry-save products, (s + c) mod 2^24 = x * y, cycle P0
    output wire [95:0] mul_s_p0,
    output wire [95:0] mul_c_p0
);

endmodule
