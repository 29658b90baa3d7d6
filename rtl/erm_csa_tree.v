// Carry-save reduction of ROWS_IN rows to ROWS_OUT rows with 3:2 counter rows.
// Every level compresses only as many groups of three as it needs to reach
// ROWS_OUT, so a tree can be split across a register at any row count. Rows
// that skipped a level are taken first by the next one to keep the depth even.
module erm_csa_tree #(
    parameter integer WIDTH    = 25,
    parameter integer ROWS_IN  = 7,
    parameter integer ROWS_OUT = 2
) (
    input  wire [ ROWS_IN*WIDTH-1:0] csa_rows_in,
    output wire [ROWS_OUT*WIDTH-1:0] csa_rows_out
);

  // Rows after one level
  function automatic integer csa_next;
    input integer rows;
    integer groups;
    begin
      groups = rows / 3;
      if (groups > rows - ROWS_OUT) groups = rows - ROWS_OUT;
      if (groups < 0) groups = 0;
      csa_next = rows - groups;
    end
  endfunction

  // Rows after several levels
  function automatic integer csa_rows_at;
    input integer levels;
    integer index;
    begin
      csa_rows_at = ROWS_IN;
      for (index = 0; index < levels; index = index + 1) begin
        csa_rows_at = csa_next(csa_rows_at);
      end
    end
  endfunction

  function automatic integer csa_depth;
    input integer rows;
    integer remaining;
    begin
      csa_depth = 0;
      remaining = rows;
      while (remaining > ROWS_OUT) begin
        remaining = csa_next(remaining);
        csa_depth = csa_depth + 1;
      end
    end
  endfunction

  localparam integer LEVELS = csa_depth(ROWS_IN);

  genvar level;
  genvar group;
  generate
    if (ROWS_IN < ROWS_OUT) begin : g_pad
      assign csa_rows_out = {{((ROWS_OUT - ROWS_IN) * WIDTH) {1'b0}}, csa_rows_in};
    end else if (LEVELS == 0) begin : g_pass
      assign csa_rows_out = csa_rows_in;
    end else begin : g_tree
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam integer IN_ROWS = csa_rows_at(level);
        localparam integer OUT_ROWS = csa_rows_at(level + 1);
        localparam integer GROUPS = IN_ROWS - OUT_ROWS;
        localparam integer SKIP_ROWS = IN_ROWS - 3 * GROUPS;

        wire [ IN_ROWS*WIDTH-1:0] csa_level_in;
        wire [OUT_ROWS*WIDTH-1:0] csa_level_out;

        if (level == 0) begin : g_first
          assign csa_level_in = csa_rows_in;
        end else begin : g_next
          assign csa_level_in = g_level[level-1].csa_level_out;
        end

        // Skipped rows go first
        if (SKIP_ROWS > 0) begin : g_skip
          assign csa_level_out[SKIP_ROWS*WIDTH-1:0] = csa_level_in[IN_ROWS*WIDTH-1:3*GROUPS*WIDTH];
        end

        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          erm_csa_32 #(
              .WIDTH(WIDTH)
          ) u_csa (
              .csa_a    (csa_level_in[(3*group)*WIDTH+:WIDTH]),
              .csa_b    (csa_level_in[(3*group+1)*WIDTH+:WIDTH]),
              .csa_c    (csa_level_in[(3*group+2)*WIDTH+:WIDTH]),
              .csa_sum  (csa_level_out[(SKIP_ROWS+2*group)*WIDTH+:WIDTH]),
              .csa_carry(csa_level_out[(SKIP_ROWS+2*group+1)*WIDTH+:WIDTH])
          );
        end
      end

      assign csa_rows_out = g_level[LEVELS-1].csa_level_out;
    end
  endgenerate

endmodule
