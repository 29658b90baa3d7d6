// Residues modulo 3 of every low part of a vector. Bit pairs form digits of
// weight 1 modulo 3, and a Kogge-Stone scan adds the digits in one-hot form,
// where a modulo-3 add is three AND-OR terms per output. A lone even bit is
// added for the odd part widths. Entry n of the output is the residue of the
// n lowest bits, for n = 0 to WIDTH.
module erm_mod3_prefix_dp #(
    parameter integer WIDTH = 53
) (
    input  wire [      WIDTH-1:0] pre_in,
    output wire [2*(WIDTH+1)-1:0] pre_out
);

  localparam integer DIGITS = WIDTH / 2;
  localparam integer LEVELS = (DIGITS <= 1) ? 0 : $clog2(DIGITS);

  // One-hot residues {2, 1, 0}
  function automatic [2:0] hot_add;
    input [2:0] lhs;
    input [2:0] rhs;
    begin
      hot_add[0] = (lhs[0] & rhs[0]) | (lhs[1] & rhs[2]) | (lhs[2] & rhs[1]);
      hot_add[1] = (lhs[0] & rhs[1]) | (lhs[1] & rhs[0]) | (lhs[2] & rhs[2]);
      hot_add[2] = (lhs[0] & rhs[2]) | (lhs[2] & rhs[0]) | (lhs[1] & rhs[1]);
    end
  endfunction

  genvar level;
  genvar idx;
  generate
    // Level l holds the residue of digits idx - 2^l + 1 to idx
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [3*DIGITS-1:0] pre_sum;

      for (idx = 0; idx < DIGITS; idx = idx + 1) begin : g_digit
        if (level == 0) begin : g_leaf
          wire [1:0] pre_digit = pre_in[2*idx+:2];
          assign pre_sum[3*idx+:3] = {
            pre_digit[1] & ~pre_digit[0], pre_digit[0] & ~pre_digit[1], ~^pre_digit
          };
        end else if (idx >= ((1 << level) >> 1)) begin : g_add
          assign pre_sum[3*idx+:3] = hot_add(
              g_level[level-1].pre_sum[3*idx+:3],
              g_level[level-1].pre_sum[3*(idx-((1<<level)>>1))+:3]
          );
        end else begin : g_pass
          assign pre_sum[3*idx+:3] = g_level[level-1].pre_sum[3*idx+:3];
        end
      end
    end

    // Low parts in binary: whole digits, plus one even bit for odd widths
    for (idx = 0; idx <= WIDTH; idx = idx + 1) begin : g_part
      if (idx == 0) begin : g_none
        assign pre_out[1:0] = 2'd0;
      end else if (idx == 1) begin : g_first
        assign pre_out[3:2] = {1'b0, pre_in[0]};
      end else if (idx % 2 == 0) begin : g_even
        assign pre_out[2*idx+:2] = g_level[LEVELS].pre_sum[3*(idx/2-1)+1+:2];
      end else begin : g_odd
        // The lone bit weighs 1 modulo 3, which rotates the one-hot residue
        wire [2:0] pre_hot = g_level[LEVELS].pre_sum[3*(idx/2-1)+:3];
        assign pre_out[2*idx+:2] = pre_in[idx-1] ? pre_hot[1:0] : pre_hot[2:1];
      end
    end
  endgenerate

endmodule
