// LP element unpack for step M0. The A and B dwords are split into elements
// by format, significands (or the INT8 bytes) go to the multiplier slices, and
// the product exponent, sign and special-value summary go on beside it. The
// block scales of an mx row become one scale sum and a NaN-scale bit.
module erm_unpack_lp (
    // Step control fields
    input wire [3:0] unp_fmt,
    input wire       unp_in_flush,
    input wire       unp_a_signed,
    input wire       unp_b_signed,
    input wire       unp_mx,

    // A and B dwords
    input wire [31:0] unp_a,
    input wire [31:0] unp_b,

    // Block scales
    input wire [7:0] unp_ascale,
    input wire [7:0] unp_bscale,

    // Multiplier operands and slice enables
    output wire [47:0] unp_mul_x,
    output wire [47:0] unp_mul_y,
    output wire [ 3:0] unp_slice_en,

    // Product field tops (biased, zero for a zero product) and signs
    output wire [39:0] unp_prod_exp,
    output wire [ 3:0] unp_prod_sign,

    // XA + XB - 254 in two's complement, and a scale of 255
    output wire [9:0] unp_scale_sum,
    output wire       unp_scale_nan,

    // Special-value summary
    output wire unp_nan,
    output wire unp_snan,
    output wire unp_inv,
    output wire unp_inf_pos,
    output wire unp_inf_neg,
    output wire unp_zero_neg
);

  `include "erm_dpas_defs.vh"

  localparam integer ELEMS = 4;
  localparam integer SLICE_W = 12;
  localparam integer SIG_W = 11;
  localparam integer EXP_W = 8;
  localparam integer TOP_W = 10;

  // Field tops travel as T + 512, so that they stay unsigned over the scaled
  // range of about -300 to +300 and a zero product can carry 0, below every
  // real top. T + 512 = ea + eb + offset.
  localparam [TOP_W-1:0] TOP_OFS_BF16 = 10'd260;
  localparam [TOP_W-1:0] TOP_OFS_FP16 = 10'd484;
  localparam [TOP_W-1:0] TOP_OFS_E4M3 = 10'd500;
  localparam [TOP_W-1:0] TOP_OFS_E5M2 = 10'd484;
  localparam [TOP_W-1:0] TOP_OFS_E2M3 = 10'd512;
  localparam [TOP_W-1:0] TOP_OFS_E3M2 = 10'd508;

  // -2 * ERM_SCALE_BIAS modulo 2^10
  localparam [TOP_W-1:0] SCALE_OFS = 10'd770;

  // Format decode
  wire fmt_bf16 = (unp_fmt == ERM_FMT_BF16);
  wire fmt_fp16 = (unp_fmt == ERM_FMT_FP16);
  wire fmt_e4m3 = (unp_fmt == ERM_FMT_E4M3);
  wire fmt_e5m2 = (unp_fmt == ERM_FMT_E5M2);
  wire fmt_e2m3 = (unp_fmt == ERM_FMT_E2M3);
  wire fmt_e3m2 = (unp_fmt == ERM_FMT_E3M2);
  wire fmt_e2m1 = (unp_fmt == ERM_FMT_E2M1);
  wire fmt_int8 = (unp_fmt == ERM_FMT_INT8);
  wire fmt_half = fmt_bf16 | fmt_fp16;
  wire fmt_byte = fmt_e4m3 | fmt_e5m2;
  wire fmt_six = fmt_e2m3 | fmt_e3m2;

  wire [TOP_W-1:0] top_ofs = ({TOP_W{fmt_bf16}} & TOP_OFS_BF16)
      | ({TOP_W{fmt_fp16}} & TOP_OFS_FP16)
      | ({TOP_W{fmt_e4m3}} & TOP_OFS_E4M3)
      | ({TOP_W{fmt_e5m2}} & TOP_OFS_E5M2)
      | ({TOP_W{fmt_e2m3}} & TOP_OFS_E2M3)
      | ({TOP_W{fmt_e3m2}} & TOP_OFS_E3M2);

  wire fmt_quad = fmt_byte | fmt_six | fmt_int8;

  assign unp_slice_en = {{2{fmt_quad}}, {2{fmt_half | fmt_quad}}};

  // Scale sum
  assign unp_scale_sum = unp_mx ? {2'd0, unp_ascale} + {2'd0, unp_bscale} + SCALE_OFS
      : {TOP_W{1'b0}};
  assign unp_scale_nan = unp_mx & ((unp_ascale == ERM_SCALE_NAN) | (unp_bscale == ERM_SCALE_NAN));

  // Element fields of one floating-point element
  // {sign, zero, inf, nan, snan, exp[7:0], sig[10:0]}
  localparam integer ELEM_W = 5 + EXP_W + SIG_W;

  function automatic [ELEM_W-1:0] elem_fields;
    input [15:0] raw_half;
    input [7:0] raw_byte;
    input bf16;
    input fp16;
    input e4m3;
    input e5m2;
    input e2m3;
    input e3m2;
    input in_flush;
    reg             elem_sign;
    reg [EXP_W-1:0] elem_exp;
    reg [      9:0] elem_frac;
    reg             elem_exp_max;
    reg             elem_quiet;
    reg [SIG_W-1:0] elem_lead;
    reg             elem_denorm;
    reg             elem_zero;
    reg             elem_inf;
    reg             elem_nan;
    reg [SIG_W-1:0] elem_sig;
    begin
      elem_sign = 1'b0;
      elem_exp = {EXP_W{1'b0}};
      elem_frac = 10'd0;
      elem_exp_max = 1'b0;
      elem_quiet = 1'b0;
      elem_lead = {SIG_W{1'b0}};
      elem_sig = {SIG_W{1'b0}};
      if (bf16) begin
        elem_sign = raw_half[15];
        elem_exp = raw_half[14:7];
        elem_frac = {3'd0, raw_half[6:0]};
        elem_exp_max = &raw_half[14:7];
        elem_quiet = raw_half[6];
        elem_lead = 11'h080;
      end else if (fp16) begin
        elem_sign = raw_half[15];
        elem_exp = {3'd0, raw_half[14:10]};
        elem_frac = raw_half[9:0];
        elem_exp_max = &raw_half[14:10];
        elem_quiet = raw_half[9];
        elem_lead = 11'h400;
      end else if (e4m3) begin
        elem_sign  = raw_byte[7];
        elem_exp   = {4'd0, raw_byte[6:3]};
        elem_frac  = {7'd0, raw_byte[2:0]};
        elem_quiet = 1'b1;
        elem_lead  = 11'h008;
      end else if (e5m2) begin
        elem_sign = raw_byte[7];
        elem_exp = {3'd0, raw_byte[6:2]};
        elem_frac = {8'd0, raw_byte[1:0]};
        elem_exp_max = &raw_byte[6:2];
        elem_quiet = raw_byte[1];
        elem_lead = 11'h004;
      end else if (e2m3) begin
        elem_sign = raw_byte[5];
        elem_exp  = {6'd0, raw_byte[4:3]};
        elem_frac = {7'd0, raw_byte[2:0]};
        elem_lead = 11'h008;
      end else if (e3m2) begin
        elem_sign = raw_byte[5];
        elem_exp  = {5'd0, raw_byte[4:2]};
        elem_frac = {8'd0, raw_byte[1:0]};
        elem_lead = 11'h004;
      end
      elem_denorm = ~|elem_exp;
      elem_zero = elem_denorm & (in_flush | ~|elem_frac);

      // E4M3 has no infinity and only S.1111.111 is NaN
      elem_inf = elem_exp_max & ~|elem_frac;
      elem_nan = (elem_exp_max & |elem_frac) | (e4m3 & (&raw_byte[6:0]));

      if (!elem_zero) begin
        elem_sig = {1'b0, elem_frac} | (elem_denorm ? {SIG_W{1'b0}} : elem_lead);
      end
      elem_fields = {
        elem_sign,
        elem_zero,
        elem_inf,
        elem_nan,
        elem_nan & ~elem_quiet,
        (elem_denorm ? 8'd1 : elem_exp),
        elem_sig
      };
    end
  endfunction

  // Per element
  wire [ELEMS-1:0] elem_used = unp_slice_en;
  wire [ELEMS-1:0] prod_nan;
  wire [ELEMS-1:0] prod_snan;
  wire [ELEMS-1:0] prod_inv;
  wire [ELEMS-1:0] prod_inf_pos;
  wire [ELEMS-1:0] prod_inf_neg;
  wire [ELEMS-1:0] prod_zero_neg;

  genvar elem;
  generate
    for (elem = 0; elem < ELEMS; elem = elem + 1) begin : g_elem
      wire [15:0] unp_a_half = (elem < 2) ? unp_a[16*(elem%2)+:16] : 16'd0;
      wire [15:0] unp_b_half = (elem < 2) ? unp_b[16*(elem%2)+:16] : 16'd0;
      wire [7:0] unp_a_byte = unp_a[8*elem+:8];
      wire [7:0] unp_b_byte = unp_b[8*elem+:8];

      wire [ELEM_W-1:0] unp_a_fields = elem_fields(
          unp_a_half,
          unp_a_byte,
          fmt_bf16,
          fmt_fp16,
          fmt_e4m3,
          fmt_e5m2,
          fmt_e2m3,
          fmt_e3m2,
          unp_in_flush
      );
      wire [ELEM_W-1:0] unp_b_fields = elem_fields(
          unp_b_half,
          unp_b_byte,
          fmt_bf16,
          fmt_fp16,
          fmt_e4m3,
          fmt_e5m2,
          fmt_e2m3,
          fmt_e3m2,
          unp_in_flush
      );

      wire unp_a_sign = unp_a_fields[ELEM_W-1];
      wire unp_a_zero = unp_a_fields[ELEM_W-2];
      wire unp_a_inf = unp_a_fields[ELEM_W-3];
      wire unp_a_nan = unp_a_fields[ELEM_W-4];
      wire unp_a_snan = unp_a_fields[ELEM_W-5];
      wire [EXP_W-1:0] unp_a_exp = unp_a_fields[SIG_W+:EXP_W];
      wire [SIG_W-1:0] unp_a_sig = unp_a_fields[SIG_W-1:0];
      wire unp_b_sign = unp_b_fields[ELEM_W-1];
      wire unp_b_zero = unp_b_fields[ELEM_W-2];
      wire unp_b_inf = unp_b_fields[ELEM_W-3];
      wire unp_b_nan = unp_b_fields[ELEM_W-4];
      wire unp_b_snan = unp_b_fields[ELEM_W-5];
      wire [EXP_W-1:0] unp_b_exp = unp_b_fields[SIG_W+:EXP_W];
      wire [SIG_W-1:0] unp_b_sig = unp_b_fields[SIG_W-1:0];

      // Multiplier operands. MXINT8 elements are always signed.
      wire unp_a_ext = (unp_a_signed | unp_mx) & unp_a_byte[7];
      wire unp_b_ext = (unp_b_signed | unp_mx) & unp_b_byte[7];
      wire [SLICE_W-1:0] unp_x_int = {{(SLICE_W - 8) {unp_a_ext}}, unp_a_byte};
      wire [SLICE_W-1:0] unp_y_int = {{(SLICE_W - 8) {unp_b_ext}}, unp_b_byte};

      assign unp_mul_x[SLICE_W*elem+:SLICE_W] = fmt_int8 ? unp_x_int : {1'b0, unp_a_sig};
      assign unp_mul_y[SLICE_W*elem+:SLICE_W] = fmt_int8 ? unp_y_int : {1'b0, unp_b_sig};

      // Product field top and sign
      wire unp_prod_zero = unp_a_zero | unp_b_zero;
      wire unp_psign = unp_a_sign ^ unp_b_sign;
      wire [TOP_W-1:0] unp_prod_top = {2'd0, unp_a_exp} + {2'd0, unp_b_exp} + top_ofs;

      assign unp_prod_exp[TOP_W*elem+:TOP_W] = unp_prod_zero ? {TOP_W{1'b0}} : unp_prod_top;
      assign unp_prod_sign[elem] = unp_psign;

      // Special values
      wire unp_used = elem_used[elem] & ~fmt_int8;
      wire unp_prod_inf = (unp_a_inf | unp_b_inf) & ~unp_prod_zero;

      assign prod_nan[elem] = unp_used & (unp_a_nan | unp_b_nan);
      assign prod_snan[elem] = unp_used & (unp_a_snan | unp_b_snan);
      assign prod_inv[elem] = unp_used & (unp_a_inf | unp_b_inf) & unp_prod_zero;
      assign prod_inf_pos[elem] = unp_used & unp_prod_inf & ~unp_psign;
      assign prod_inf_neg[elem] = unp_used & unp_prod_inf & unp_psign;
      assign prod_zero_neg[elem] = ~unp_used | (unp_prod_zero & unp_psign);
    end
  endgenerate

  // E2M1 products, negative zero only. An element is zero when its exponent
  // and fraction are, or its exponent is and input flush reads 0.5 as zero.
  wire [2*ELEMS-1:0] e2m1_zero_neg;

  generate
    for (elem = 0; elem < 2 * ELEMS; elem = elem + 1) begin : g_e2m1
      wire [3:0] unp_a_code = unp_a[4*elem+:4];
      wire [3:0] unp_b_code = unp_b[4*elem+:4];
      wire unp_a_code_zero = ~|unp_a_code[2:1] & (unp_in_flush | ~unp_a_code[0]);
      wire unp_b_code_zero = ~|unp_b_code[2:1] & (unp_in_flush | ~unp_b_code[0]);

      assign e2m1_zero_neg[elem] = (unp_a_code_zero | unp_b_code_zero)
          & (unp_a_code[3] ^ unp_b_code[3]);
    end
  endgenerate

  // An MXINT8 zero product is +0
  assign unp_nan = |prod_nan;
  assign unp_snan = |prod_snan;
  assign unp_inv = |prod_inv;
  assign unp_inf_pos = |prod_inf_pos;
  assign unp_inf_neg = |prod_inf_neg;
  assign unp_zero_neg = fmt_e2m1 ? &e2m1_zero_neg : ~(fmt_int8 & unp_mx) & (&prod_zero_neg);

endmodule
