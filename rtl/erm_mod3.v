// Residue modulo 3 of a wide vector, where even bits weigh 1 and odd bits 2.
// Each level compresses every 6-bit chunk to 4 bits of the same alternating
// weights with one full adder per weight. A carry out of the weight-2 bits
// weighs 4, which is 1 again. From 8 bits down a tree of 2-bit adders folds the
// digits to 0, 1 or 2.
module erm_mod3 #(
    parameter integer WIDTH = 32
) (
    input  wire [WIDTH-1:0] mod3_in,
    output wire [      1:0] mod3_out
);

  `include "erm_mod3.vh"

  localparam integer CHUNK_W = 6;
  localparam integer TAIL_W = 8;

  // Width after several levels
  function automatic integer level_width;
    input integer in_width;
    input integer levels;
    integer width;
    integer pass;
    begin
      width = in_width;
      for (pass = 0; pass < levels; pass = pass + 1) begin
        width = 4 * ((width + CHUNK_W - 1) / CHUNK_W);
      end
      level_width = width;
    end
  endfunction

  function automatic integer level_count;
    input integer in_width;
    integer width;
    integer levels;
    begin
      width  = in_width;
      levels = 0;
      while (width > TAIL_W) begin
        width  = 4 * ((width + CHUNK_W - 1) / CHUNK_W);
        levels = levels + 1;
      end
      level_count = levels;
    end
  endfunction

  localparam integer LEVELS = level_count(WIDTH);
  localparam integer REST_W = level_width(WIDTH, LEVELS);

  genvar level;
  genvar idx;
  generate
    // Compressor levels
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_csa
      localparam integer IN_W = level_width(WIDTH, level);
      wire [IN_W-1:0] mod3_bits;

      if (level == 0) begin : g_input
        assign mod3_bits = mod3_in;
      end else begin : g_compress
        localparam integer PREV_W = level_width(WIDTH, level - 1);
        localparam integer CHUNKS = IN_W / 4;
        wire [CHUNKS*CHUNK_W-1:0] mod3_prev = {
          {(CHUNKS * CHUNK_W - PREV_W) {1'b0}}, g_csa[level-1].mod3_bits
        };

        for (idx = 0; idx < CHUNKS; idx = idx + 1) begin : g_chunk
          wire [5:0] mod3_chunk = mod3_prev[CHUNK_W*idx+:CHUNK_W];
          wire [2:0] mod3_one = {mod3_chunk[4], mod3_chunk[2], mod3_chunk[0]};
          wire [2:0] mod3_two = {mod3_chunk[5], mod3_chunk[3], mod3_chunk[1]};
          wire mod3_one_sum = ^mod3_one;
          wire mod3_one_carry = (mod3_one[0] & mod3_one[1]) | (mod3_one[0] & mod3_one[2])
              | (mod3_one[1] & mod3_one[2]);
          wire mod3_two_sum = ^mod3_two;
          wire mod3_two_carry = (mod3_two[0] & mod3_two[1]) | (mod3_two[0] & mod3_two[2])
              | (mod3_two[1] & mod3_two[2]);

          // Weights 1, 2, 1, 2
          assign mod3_bits[4*idx+:4] = {mod3_one_carry, mod3_two_carry, mod3_two_sum, mod3_one_sum};
        end
      end
    end
  endgenerate

  // Digit tree over the rest
  localparam integer DIGITS = (REST_W + 1) / 2;
  localparam integer TREE_LEVELS = (DIGITS <= 1) ? 0 : $clog2(DIGITS);
  localparam integer LEAVES = 1 << TREE_LEVELS;

  wire [2*LEAVES-1:0] mod3_padded = {{(2 * LEAVES - REST_W) {1'b0}}, g_csa[LEVELS].mod3_bits};

  generate
    // Level 0 holds the digits with 3 folded to 0, level l has LEAVES >> l
    for (level = 0; level <= TREE_LEVELS; level = level + 1) begin : g_level
      wire [2*(LEAVES>>level)-1:0] mod3_sum;

      for (idx = 0; idx < (LEAVES >> level); idx = idx + 1) begin : g_digit
        if (level == 0) begin : g_leaf
          wire [1:0] mod3_digit = mod3_padded[2*idx+:2];
          assign mod3_sum[2*idx+:2] = (mod3_digit == 2'd3) ? 2'd0 : mod3_digit;
        end else begin : g_add
          assign mod3_sum[2*idx+:2] = erm_mod3_add(
              g_level[level-1].mod3_sum[4*idx+:2], g_level[level-1].mod3_sum[4*idx+2+:2]
          );
        end
      end
    end
  endgenerate

  assign mod3_out = g_level[TREE_LEVELS].mod3_sum[1:0];

endmodule
