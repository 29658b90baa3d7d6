// Unpack of one binary64 or binary32 operand onto the binary64 datapath
module erm_fma_dp_unpack (
    input wire        unp_fp32,
    input wire        unp_in_flush,
    input wire [63:0] unp_x,

    // Value is sig * 2^exp, exp as a 13-bit two's complement number
    output wire        unp_sign,
    output wire [12:0] unp_exp,
    output wire [52:0] unp_sig,
    output wire        unp_zero,
    output wire        unp_inf,
    output wire        unp_nan,
    output wire        unp_snan
);

  // A binary32 significand sits 29 bits up, so its exponent offset is
  // 150 + 29 instead of the binary64 offset of 1075.
  localparam [12:0] OFS_FP64 = 13'd1075;
  localparam [12:0] OFS_FP32 = 13'd179;

  // Fields
  wire [10:0] unp_exp_field = unp_fp32 ? {3'b000, unp_x[30:23]} : unp_x[62:52];
  wire [51:0] unp_frac = unp_fp32 ? {unp_x[22:0], 29'd0} : unp_x[51:0];
  wire unp_exp_zero = ~|unp_exp_field;
  wire unp_exp_max = unp_fp32 ? (&unp_x[30:23]) : (&unp_x[62:52]);
  wire unp_frac_zero = ~|unp_frac;

  assign unp_sign = unp_fp32 ? unp_x[31] : unp_x[63];

  // Classes, a flushed denormal counts as zero
  assign unp_zero = unp_exp_zero & (unp_frac_zero | unp_in_flush);
  assign unp_inf = unp_exp_max & unp_frac_zero;
  assign unp_nan = unp_exp_max & ~unp_frac_zero;
  assign unp_snan = unp_nan & ~unp_frac[51];

  // Significand and exponent, a denormal reads its exponent as 1
  assign unp_sig = unp_zero ? 53'd0 : {~unp_exp_zero, unp_frac};
  assign unp_exp = {2'b00, unp_exp_field[10:1], unp_exp_field[0] | unp_exp_zero}
      - (unp_fp32 ? OFS_FP32 : OFS_FP64);

endmodule
