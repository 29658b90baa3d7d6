// Leading-zero count, log-depth tree
module erm_lzc #(
    parameter integer WIDTH = 51,
    parameter integer CNT_W = 6
) (
    input  wire [WIDTH-1:0] lzc_in,
    output wire [CNT_W-1:0] lzc_count,
    output wire             lzc_zero
);

  localparam integer PAD_W = 1 << CNT_W;

  // Pad with ones below the input, so an all-zero input counts WIDTH
  wire [PAD_W-1:0] lzc_padded = {lzc_in, {(PAD_W - WIDTH) {1'b1}}};

  // Level l holds PAD_W >> l nodes of l count bits each, packed at CNT_W per node
  wire [PAD_W-1:0] lzc_found[0:CNT_W];
  wire [PAD_W*CNT_W-1:0] lzc_cnt[0:CNT_W];

  genvar level;
  genvar node;
  generate
    for (node = 0; node < PAD_W; node = node + 1) begin : g_leaf
      assign lzc_found[0][node] = lzc_padded[node];
      assign lzc_cnt[0][node*CNT_W+:CNT_W] = {CNT_W{1'b0}};
    end

    for (level = 1; level <= CNT_W; level = level + 1) begin : g_level
      for (node = 0; node < (PAD_W >> level); node = node + 1) begin : g_node
        wire             node_hi_found = lzc_found[level-1][2*node+1];
        wire             node_lo_found = lzc_found[level-1][2*node];
        wire [CNT_W-1:0] node_hi_cnt = lzc_cnt[level-1][(2*node+1)*CNT_W+:CNT_W];
        wire [CNT_W-1:0] node_lo_cnt = lzc_cnt[level-1][(2*node)*CNT_W+:CNT_W];
        wire [CNT_W-1:0] node_lo_add = node_lo_cnt | ({{(CNT_W - 1) {1'b0}}, 1'b1} << (level - 1));

        assign lzc_found[level][node] = node_hi_found | node_lo_found;
        assign lzc_cnt[level][node*CNT_W+:CNT_W] = node_hi_found ? node_hi_cnt : node_lo_add;
      end
      for (node = (PAD_W >> level); node < PAD_W; node = node + 1) begin : g_unused
        assign lzc_found[level][node] = 1'b0;
        assign lzc_cnt[level][node*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      end
    end
  endgenerate

  assign lzc_count = lzc_cnt[CNT_W][CNT_W-1:0];
  assign lzc_zero  = ~|lzc_in;

endmodule
