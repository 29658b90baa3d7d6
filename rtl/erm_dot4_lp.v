// INT4 or E2M1 dot product of the A and B dwords over M0 and M1. An E2M1
// element enters as the 5-bit signed integer 2v, an INT4 one as itself
// extended by its signedness. M0 sorts the
// Baugh-Wooley bits of the eight 5-bit products into columns, biased so that
// they sum to the dot product plus 2^12, and a Dadda tree of full and half
// adders brings every column down to three bits. M1 finishes a 12-bit
// carry-save pair, which P0 widens to 24 bits with the bias turned into 2^24,
// so the pair stands in for a multiplier slice's pair and is checked against
// the residue of the element products in the same way.
module erm_dot4_lp (
    input wire clk,

    input wire dot_en_m0,
    input wire dot_en_m1,

    input wire [31:0] dot_a_m0,
    input wire [31:0] dot_b_m0,
    input wire        dot_a_signed_m0,
    input wire        dot_b_signed_m0,
    input wire        dot_e2m1_m0,
    input wire        dot_in_flush_m0,

    // (s + c) = dot product + 2^24, exactly
    output wire [23:0] dot_s_p0,
    output wire [23:0] dot_c_p0,

    output wire [1:0] dot_res_p0,
    output wire       dot_res_err_p0
);

  `include "erm_dpas_defs.vh"
  `include "erm_mod3.vh"

  localparam integer ELEMS = ERM_INT4_ELEMS;
  localparam integer ELEM_W = 4;
  localparam integer OUT_W = 24;
  localparam integer RES_W = 2;

  // The dot product lies in -960 to 1,800 for INT4 and within +-1,152 for
  // E2M1, so with 2^12 added the columns sum to 2,944 to 5,896, which a pair
  // of 12-bit vectors holds
  localparam integer COLS = 12;
  localparam integer BIAS_COL = 8;
  localparam integer CUT_ROWS = 3;

  // The pair carries 2^12 on top of the product, 1 modulo 3
  localparam [RES_W-1:0] OFFSET_RES = erm_mod3_pow2(1'b0);

  // Tree shape

  // Bits of one product in a column: the AND terms, the two inverted cross
  // terms in columns 4 to 7 and the product of the sign bits in column 8
  function automatic integer and_bits;
    input integer column;
    begin
      and_bits = (column <= 3) ? column + 1 : (column <= 6) ? 7 - column : 0;
    end
  endfunction

  function automatic integer elem_bits;
    input integer column;
    begin
      elem_bits = and_bits(column) + ((column >= 4 && column <= 7) ? 2 : 0) +
          ((column == 8) ? 1 : 0);
    end
  endfunction

  // Dadda heights 2, 3, 4, 6, 9, 13, 19, 28 and so on
  function automatic integer dadda_height;
    input integer index;
    integer step;
    begin
      dadda_height = 2;
      for (step = 0; step < index; step = step + 1) dadda_height = (3 * dadda_height) / 2;
    end
  endfunction

  function automatic integer dadda_index;
    input integer height;
    begin
      dadda_index = 0;
      while (dadda_height(dadda_index) < height) dadda_index = dadda_index + 1;
    end
  endfunction

  localparam integer BASE_MAX = ELEMS * elem_bits(4);
  localparam integer LEVELS = dadda_index(BASE_MAX);
  localparam integer CUT_LEVEL = LEVELS - dadda_index(CUT_ROWS);

  // Shape of a level: the height of a column at its input, the full and half
  // adders in that column, or the position of the column in the packed bits.
  // Carries out of the top column would be lost, and these heights never
  // make one.
  localparam integer SHAPE_HEIGHT = 0;
  localparam integer SHAPE_FULLS = 1;
  localparam integer SHAPE_HALVES = 2;
  localparam integer SHAPE_OFFSET = 3;

  function automatic integer level_shape;
    input integer depth;
    input integer column;
    input integer kind;
    integer heights[0:COLS-1];
    integer fulls  [0:COLS-1];
    integer halves [0:COLS-1];
    integer step;
    integer index;
    integer target;
    integer carry;
    integer height;
    begin
      for (index = 0; index < COLS; index = index + 1) begin
        heights[index] = ELEMS * elem_bits(index) + ((index == BIAS_COL) ? 1 : 0);
      end
      for (step = 0; step <= depth; step = step + 1) begin
        target = dadda_height(LEVELS - 1 - step);
        carry  = 0;
        for (index = 0; index < COLS; index = index + 1) begin
          height = heights[index] + carry;
          fulls[index] = (height > target) ? (height - target) / 2 : 0;
          halves[index] = (height > target) ? (height - target) % 2 : 0;
          if (step < depth) heights[index] = height - 2 * fulls[index] - halves[index];
          carry = fulls[index] + halves[index];
        end
      end
      case (kind)
        SHAPE_HEIGHT: level_shape = heights[column];
        SHAPE_FULLS:  level_shape = fulls[column];
        SHAPE_HALVES: level_shape = halves[column];
        default: begin
          level_shape = 0;
          for (index = 0; index < column; index = index + 1) begin
            level_shape = level_shape + heights[index];
          end
        end
      endcase
    end
  endfunction

  localparam integer CUT_W = level_shape(CUT_LEVEL, COLS, SHAPE_OFFSET);

  // Other rows see zero operands, so the tree does not toggle for them
  wire [31:0] dot_a_in_m0 = dot_a_m0 & {32{dot_en_m0}};
  wire [31:0] dot_b_in_m0 = dot_b_m0 & {32{dot_en_m0}};

  // E2M1 code s.ee.m to 2v, whose magnitude is 0, 1, 2, 3, 4, 6, 8 or 12
  function automatic [ELEM_W:0] e2m1_double;
    input [ELEM_W-1:0] code;
    input in_flush;
    reg [ELEM_W-1:0] magnitude;
    begin
      case (code[2:1])
        2'd0: magnitude = {3'd0, code[0] & ~in_flush};
        2'd1: magnitude = {3'd1, code[0]};
        2'd2: magnitude = {2'd1, code[0], 1'b0};
        default: magnitude = {1'b1, code[0], 2'd0};
      endcase
      e2m1_double = code[3] ? -{1'b0, magnitude} : {1'b0, magnitude};
    end
  endfunction

  // M0 elements as a low nibble and a bit 4 of weight -16, and residues
  wire [31:0] dot_a_low_m0;
  wire [31:0] dot_b_low_m0;
  wire [ELEMS-1:0] dot_a_neg_m0;
  wire [ELEMS-1:0] dot_b_neg_m0;
  wire [ELEMS*RES_W-1:0] dot_prod_res_m0;

  genvar elem;
  generate
    for (elem = 0; elem < ELEMS; elem = elem + 1) begin : g_elem
      wire [ELEM_W-1:0] dot_a_code_m0 = dot_a_in_m0[ELEM_W*elem+:ELEM_W];
      wire [ELEM_W-1:0] dot_b_code_m0 = dot_b_in_m0[ELEM_W*elem+:ELEM_W];
      wire [  ELEM_W:0] dot_a_double_m0 = e2m1_double(dot_a_code_m0, dot_in_flush_m0);
      wire [  ELEM_W:0] dot_b_double_m0 = e2m1_double(dot_b_code_m0, dot_in_flush_m0);
      wire [ELEM_W-1:0] dot_a_elem_m0 = dot_e2m1_m0 ? dot_a_double_m0[ELEM_W-1:0] : dot_a_code_m0;
      wire [ELEM_W-1:0] dot_b_elem_m0 = dot_e2m1_m0 ? dot_b_double_m0[ELEM_W-1:0] : dot_b_code_m0;

      assign dot_a_low_m0[ELEM_W*elem+:ELEM_W] = dot_a_elem_m0;
      assign dot_b_low_m0[ELEM_W*elem+:ELEM_W] = dot_b_elem_m0;
      assign dot_a_neg_m0[elem] = dot_e2m1_m0 ? dot_a_double_m0[ELEM_W]
          : dot_a_signed_m0 & dot_a_code_m0[ELEM_W-1];
      assign dot_b_neg_m0[elem] = dot_e2m1_m0 ? dot_b_double_m0[ELEM_W]
          : dot_b_signed_m0 & dot_b_code_m0[ELEM_W-1];

      // A set bit 4 takes 16 off the unsigned element, 1 modulo 3
      wire [RES_W-1:0] dot_a_raw_res_m0;
      wire [RES_W-1:0] dot_b_raw_res_m0;

      erm_mod3 #(
          .WIDTH(ELEM_W)
      ) u_a_res (
          .mod3_in (dot_a_elem_m0),
          .mod3_out(dot_a_raw_res_m0)
      );

      erm_mod3 #(
          .WIDTH(ELEM_W)
      ) u_b_res (
          .mod3_in (dot_b_elem_m0),
          .mod3_out(dot_b_raw_res_m0)
      );

      wire [RES_W-1:0] dot_a_res_m0 = erm_mod3_sub(dot_a_raw_res_m0, {1'b0, dot_a_neg_m0[elem]});
      wire [RES_W-1:0] dot_b_res_m0 = erm_mod3_sub(dot_b_raw_res_m0, {1'b0, dot_b_neg_m0[elem]});

      assign dot_prod_res_m0[RES_W*elem+:RES_W] = erm_mod3_mul(dot_a_res_m0, dot_b_res_m0);
    end
  endgenerate

  // Sum of the product residues. Every residue starts at an even bit, where
  // the weights of the tree are 1 and 2 again.
  wire [RES_W-1:0] dot_res_m0;

  erm_mod3 #(
      .WIDTH(ELEMS * RES_W)
  ) u_sum_res (
      .mod3_in (dot_prod_res_m0),
      .mod3_out(dot_res_m0)
  );

  // M0 product bits by column. Each product keeps its two negative cross
  // terms inverted, which adds 2^8 - 2^4 twice and 2^12 - 2^8 over the eight
  // products, so one more bit in column 8 brings the bias to 2^12.
  wire [level_shape(0, COLS, SHAPE_OFFSET)-1:0] dot_bits_m0;

  genvar col;
  genvar idx;
  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_base
      localparam integer OFS = level_shape(0, col, SHAPE_OFFSET);
      localparam integer ANDS = and_bits(col);
      localparam integer A_LOW = (col > 3) ? col - 3 : 0;

      for (elem = 0; elem < ELEMS; elem = elem + 1) begin : g_prod
        localparam integer BASE = OFS + elem * elem_bits(col);

        for (idx = 0; idx < ANDS; idx = idx + 1) begin : g_and
          assign dot_bits_m0[BASE+idx] = dot_a_low_m0[ELEM_W*elem+A_LOW+idx]
              & dot_b_low_m0[ELEM_W*elem+col-A_LOW-idx];
        end

        if (col >= 4 && col <= 7) begin : g_cross
          assign dot_bits_m0[BASE+ANDS] = ~(dot_a_neg_m0[elem] & dot_b_low_m0[ELEM_W*elem+col-4]);
          assign dot_bits_m0[BASE+ANDS+1] = ~(dot_b_neg_m0[elem] & dot_a_low_m0[ELEM_W*elem+col-4]);
        end

        if (col == 8) begin : g_sign
          assign dot_bits_m0[BASE] = dot_a_neg_m0[elem] & dot_b_neg_m0[elem];
        end
      end

      if (col == BIAS_COL) begin : g_bias
        assign dot_bits_m0[OFS+ELEMS*elem_bits(col)] = 1'b1;
      end
    end
  endgenerate

  // Dadda levels. Each column of the next level holds the bits no adder
  // took, then the sums, then the carries from the column below.
  wire [CUT_W-1:0] dot_cut_m0;
  reg  [CUT_W-1:0] dot_cut_m1;

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      wire [  level_shape(level, COLS, SHAPE_OFFSET)-1:0] dot_in;
      wire [level_shape(level+1, COLS, SHAPE_OFFSET)-1:0] dot_out;

      if (level == 0) begin : g_first
        assign dot_in = dot_bits_m0;
      end else if (level == CUT_LEVEL) begin : g_cut
        assign dot_in = dot_cut_m1;
      end else begin : g_next
        assign dot_in = g_level[level-1].dot_out;
      end

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam integer IN_OFS = level_shape(level, col, SHAPE_OFFSET);
        localparam integer OUT_OFS = level_shape(level + 1, col, SHAPE_OFFSET);
        localparam integer FULLS = level_shape(level, col, SHAPE_FULLS);
        localparam integer HALVES = level_shape(level, col, SHAPE_HALVES);
        localparam integer KEPT = level_shape(level, col, SHAPE_HEIGHT) - 3 * FULLS - 2 * HALVES;
        localparam integer NEXT_HEIGHT = level_shape(level + 1, col, SHAPE_HEIGHT);
        localparam integer ABOVE_HEIGHT = (col + 1 < COLS) ? level_shape(
            level + 1, col + 1, SHAPE_HEIGHT
        ) : 0;

        // Carries go to the end of the column above
        localparam integer CARRY_OFS = OUT_OFS + NEXT_HEIGHT + ABOVE_HEIGHT - FULLS - HALVES;

        for (idx = 0; idx < KEPT; idx = idx + 1) begin : g_kept
          assign dot_out[OUT_OFS+idx] = dot_in[IN_OFS+3*FULLS+2*HALVES+idx];
        end

        for (idx = 0; idx < FULLS; idx = idx + 1) begin : g_full
          wire [2:0] dot_fa_in = dot_in[IN_OFS+3*idx+:3];

          assign dot_out[OUT_OFS+KEPT+idx] = ^dot_fa_in;
          assign dot_out[CARRY_OFS+idx] = (dot_fa_in[0] & dot_fa_in[1])
              | (dot_fa_in[0] & dot_fa_in[2]) | (dot_fa_in[1] & dot_fa_in[2]);
        end

        for (idx = 0; idx < HALVES; idx = idx + 1) begin : g_half
          wire [1:0] dot_ha_in = dot_in[IN_OFS+3*FULLS+2*idx+:2];

          assign dot_out[OUT_OFS+KEPT+FULLS+idx] = ^dot_ha_in;
          assign dot_out[CARRY_OFS+FULLS+idx] = &dot_ha_in;
        end
      end
    end
  endgenerate

  assign dot_cut_m0 = g_level[CUT_LEVEL-1].dot_out;

  reg [RES_W-1:0] dot_res_m1;

  always @(posedge clk) begin
    if (dot_en_m0) begin
      dot_cut_m1 <= dot_cut_m0;
      dot_res_m1 <= dot_res_m0;
    end
  end

  // M1 pair, the first bit of each column in s and the second in c
  wire [COLS-1:0] dot_s_m1;
  wire [COLS-1:0] dot_c_m1;

  generate
    for (col = 0; col < COLS; col = col + 1) begin : g_pair
      localparam integer OFS = level_shape(LEVELS, col, SHAPE_OFFSET);
      localparam integer HEIGHT = level_shape(LEVELS, col, SHAPE_HEIGHT);

      if (HEIGHT > 0) begin : g_sum
        assign dot_s_m1[col] = g_level[LEVELS-1].dot_out[OFS];
      end else begin : g_no_sum
        assign dot_s_m1[col] = 1'b0;
      end

      if (HEIGHT > 1) begin : g_carry
        assign dot_c_m1[col] = g_level[LEVELS-1].dot_out[OFS+1];
      end else begin : g_no_carry
        assign dot_c_m1[col] = 1'b0;
      end
    end
  endgenerate

  reg [ COLS-1:0] dot_s_q;
  reg [ COLS-1:0] dot_c_q;
  reg [RES_W-1:0] dot_res_q;

  always @(posedge clk) begin
    if (dot_en_m1) begin
      dot_s_q   <= dot_s_m1;
      dot_c_q   <= dot_c_m1;
      dot_res_q <= dot_res_m1;
    end
  end

  // P0 widening. Ones in bits 23 to 12 of s add 2^24 - 2^12, which turns the
  // bias into 2^24 and keeps the residue.
  assign dot_s_p0   = {{(OUT_W - COLS) {1'b1}}, dot_s_q};
  assign dot_c_p0   = {{(OUT_W - COLS) {1'b0}}, dot_c_q};
  assign dot_res_p0 = dot_res_q;

  // P0 pair residue
  wire [RES_W-1:0] dot_s_res_p0;
  wire [RES_W-1:0] dot_c_res_p0;

  erm_mod3 #(
      .WIDTH(COLS)
  ) u_s_res (
      .mod3_in (dot_s_q),
      .mod3_out(dot_s_res_p0)
  );

  erm_mod3 #(
      .WIDTH(COLS)
  ) u_c_res (
      .mod3_in (dot_c_q),
      .mod3_out(dot_c_res_p0)
  );

  // The code 3 is never written, so it flags a flipped residue register
  wire [RES_W-1:0] dot_pair_res_p0 = erm_mod3_add(dot_s_res_p0, dot_c_res_p0);
  wire [RES_W-1:0] dot_expect_res_p0 = erm_mod3_add(dot_res_q, OFFSET_RES);

  assign dot_res_err_p0 = (dot_pair_res_p0 != dot_expect_res_p0) | (dot_res_q == 2'd3);

endmodule
