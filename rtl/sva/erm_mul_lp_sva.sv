// Bound checker of the LP multiplier

// The checker samples rst_n for disable iff and resets its own load flags
// asynchronously with it.
// verilator lint_off SYNCASYNCNET
module erm_mul_lp_sva (
    input wire clk,
    input wire rst_n,

    input wire [ 3:0] mul_en_m0,
    input wire [ 3:0] mul_en_m1,
    input wire [47:0] mul_x_m0,
    input wire [47:0] mul_y_m0,
    input wire [95:0] mul_s_p0,
    input wire [95:0] mul_c_p0,
    input wire [ 7:0] mul_res_p0,
    input wire [ 3:0] mul_res_err_p0,

    input wire        mul_dot_en_m0,
    input wire        mul_dot_en_m1,
    input wire        mul_dot_sel_p0,
    input wire [31:0] mul_a_m0,
    input wire [31:0] mul_b_m0,
    input wire        mul_a_signed_m0,
    input wire        mul_b_signed_m0,
    input wire        mul_e2m1_m0,
    input wire        mul_in_flush_m0,

    // Slice outputs ahead of the dot unit select, and the dot unit outputs
    input wire [95:0] mul_slice_s_p0,
    input wire [95:0] mul_slice_c_p0,
    input wire [ 7:0] mul_slice_res_p0,
    input wire [ 3:0] mul_slice_res_err_p0,
    input wire [23:0] mul_dot_s_p0,
    input wire [23:0] mul_dot_c_p0,
    input wire [ 1:0] mul_dot_res_p0,
    input wire        mul_dot_res_err_p0,

    // Dot unit pair ahead of its P0 register
    input wire [11:0] mul_dot_s_m1,
    input wire [11:0] mul_dot_c_m1,

    // Slice internals, slice 0 in the low bits
    input wire [ 23:0] mul_neg_m0,
    input wire [ 23:0] mul_one_m0,
    input wire [ 23:0] mul_two_m0,
    input wire [699:0] mul_rows_m0,
    input wire [399:0] mul_cut_m0,
    input wire [399:0] mul_cut_m1,
    input wire [199:0] mul_pair_m1,
    input wire [ 99:0] mul_s_wide_p0,
    input wire [ 99:0] mul_c_wide_p0
);

  localparam integer SLICES = 4;
  localparam integer SLICE_W = 12;
  localparam integer PROD_W = 2 * SLICE_W;
  localparam integer RES_W = 2;
  localparam integer DIGITS = SLICE_W / 2;
  localparam integer ROWS = DIGITS + 1;
  localparam integer ROW_W = PROD_W + 1;
  localparam integer CUT_ROWS = 4;
  localparam integer WIDE_W = PROD_W + 8;
  localparam integer ELEMS = 8;
  localparam [WIDE_W-1:0] DOT_BIAS = WIDE_W'(1) << 12;

  // Shift-and-add product, kept apart from the Booth datapath
  function automatic [PROD_W-1:0] sva_product;
    input [SLICE_W-1:0] x;
    input [SLICE_W-1:0] y;
    reg [PROD_W-1:0] y_wide;
    integer index;
    begin
      y_wide = {{SLICE_W{y[SLICE_W-1]}}, y};
      sva_product = {PROD_W{1'b0}};
      for (index = 0; index < SLICE_W - 1; index = index + 1) begin
        if (x[index]) sva_product = sva_product + (y_wide << index);
      end
      if (x[SLICE_W-1]) sva_product = sva_product - (y_wide << (SLICE_W - 1));
    end
  endfunction

  // Residue of a signed product, bit by bit from the top. The sign bit
  // weighs -2^(PROD_W-1), which is 2 * 2^(PROD_W-1) mod 3.
  function automatic [RES_W-1:0] sva_mod3;
    input [PROD_W-1:0] value;
    reg [RES_W:0] remainder;
    integer index;
    begin
      remainder = value[PROD_W-1] ? 3'd2 : 3'd0;
      for (index = PROD_W - 2; index >= 0; index = index - 1) begin
        remainder = {remainder[RES_W-1:0], 1'b0} + {{RES_W{1'b0}}, value[index]};
        if (remainder >= 3'd3) remainder = remainder - 3'd3;
      end
      sva_mod3 = remainder[RES_W-1:0];
    end
  endfunction

  // Value of the radix-4 digits, the row sum, and x and y sign-extended
  function automatic [WIDE_W-1:0] sva_digits;
    input [DIGITS-1:0] neg;
    input [DIGITS-1:0] one;
    input [DIGITS-1:0] two;
    integer index;
    reg [WIDE_W-1:0] digit;
    begin
      sva_digits = {WIDE_W{1'b0}};
      for (index = 0; index < DIGITS; index = index + 1) begin
        digit = two[index] ? WIDE_W'(2) : WIDE_W'(one[index]);
        if (neg[index]) digit = -digit;
        sva_digits = sva_digits + (digit << (2 * index));
      end
    end
  endfunction

  function automatic [WIDE_W-1:0] sva_row_sum;
    input [ROWS*ROW_W-1:0] rows;
    input integer count;
    integer index;
    begin
      sva_row_sum = {WIDE_W{1'b0}};
      for (index = 0; index < count; index = index + 1) begin
        sva_row_sum = sva_row_sum + WIDE_W'(rows[index*ROW_W+:ROW_W]);
      end
    end
  endfunction

  function automatic [WIDE_W-1:0] sva_signed;
    input [SLICE_W-1:0] value;
    begin
      sva_signed = {{(WIDE_W - SLICE_W) {value[SLICE_W-1]}}, value};
    end
  endfunction

  localparam [WIDE_W-1:0] OFFSET = WIDE_W'(1) << PROD_W;

  // E2M1 element times two, by table
  function automatic integer sva_e2m1_double;
    input [3:0] code;
    input in_flush;
    integer magnitude;
    begin
      case (code[2:0])
        3'd0: magnitude = 0;
        3'd1: magnitude = in_flush ? 0 : 1;
        3'd2: magnitude = 2;
        3'd3: magnitude = 3;
        3'd4: magnitude = 4;
        3'd5: magnitude = 6;
        3'd6: magnitude = 8;
        default: magnitude = 12;
      endcase
      sva_e2m1_double = code[3] ? -magnitude : magnitude;
    end
  endfunction

  // INT4 or E2M1 dot product as a plain sum of the elements
  function automatic [PROD_W-1:0] sva_dot;
    input [31:0] a;
    input [31:0] b;
    input a_signed;
    input b_signed;
    input e2m1;
    input in_flush;
    integer index;
    integer a_elem;
    integer b_elem;
    integer sum;
    begin
      sum = 0;
      for (index = 0; index < ELEMS; index = index + 1) begin
        a_elem = int'(a[4*index+:4]);
        b_elem = int'(b[4*index+:4]);
        if (e2m1) begin
          a_elem = sva_e2m1_double(a[4*index+:4], in_flush);
          b_elem = sva_e2m1_double(b[4*index+:4], in_flush);
        end else begin
          if (a_signed && a_elem >= 8) a_elem = a_elem - 16;
          if (b_signed && b_elem >= 8) b_elem = b_elem - 16;
        end
        sum = sum + a_elem * b_elem;
      end
      sva_dot = PROD_W'(sum);
    end
  endfunction

  a_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {mul_en_m0, mul_en_m1, mul_dot_en_m0, mul_dot_en_m1, mul_dot_sel_p0}
  ));

  c_half_rate :
  cover property (@(posedge clk) disable iff (!rst_n) mul_en_m1 == 4'b0011);

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  // Expected products and previous outputs. Explicit registers stand in for
  // $past and $stable, which Verilator 5.052 samples wrongly inside a
  // generate loop.
  reg [SLICES*PROD_W-1:0] sva_prod_m1;
  reg [SLICES*PROD_W-1:0] sva_prod_p0;
  reg [SLICES*RES_W-1:0] sva_res_expect_p0;
  reg [SLICES*PROD_W-1:0] sva_s_last;
  reg [SLICES*PROD_W-1:0] sva_c_last;
  reg [SLICES*RES_W-1:0] sva_res_last;
  integer slice_index;

  // The product and its residue are read only after a load in M0 and M1, so
  // they are computed in those cycles alone. A wire would be evaluated every
  // cycle in all 512 slices of the LP top level.
  always @(posedge clk) begin
    for (slice_index = 0; slice_index < SLICES; slice_index = slice_index + 1) begin
      if (mul_en_m0[slice_index]) begin
        sva_prod_m1[slice_index*PROD_W+:PROD_W] <= sva_product(
            mul_x_m0[slice_index*SLICE_W+:SLICE_W], mul_y_m0[slice_index*SLICE_W+:SLICE_W]);
      end
      if (mul_en_m1[slice_index]) begin
        sva_res_expect_p0[slice_index*RES_W+:RES_W] <=
            sva_mod3(sva_prod_m1[slice_index*PROD_W+:PROD_W]);
      end
    end
    sva_prod_p0  <= sva_prod_m1;
    sva_s_last   <= mul_slice_s_p0;
    sva_c_last   <= mul_slice_c_p0;
    sva_res_last <= mul_slice_res_p0;
  end

  // Slices whose M1 and P0 registers have been loaded since reset. The pair
  // registers have no reset, so the residue check is only known from then on.
  // The M0 load is also kept for one cycle, so that a load in M0 and then M1
  // is a one-cycle antecedent. Verilator runs a two-cycle sequence as a state
  // machine of its own in every property.
  reg [SLICES-1:0] sva_loaded_m1;
  reg [SLICES-1:0] sva_loaded_p0;
  reg [SLICES-1:0] sva_en_m0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_loaded_m1 <= {SLICES{1'b0}};
      sva_loaded_p0 <= {SLICES{1'b0}};
      sva_en_m0_q   <= {SLICES{1'b0}};
    end else begin
      sva_loaded_m1 <= sva_loaded_m1 | mul_en_m0;
      sva_loaded_p0 <= sva_loaded_p0 | (mul_en_m1 & sva_loaded_m1);
      sva_en_m0_q   <= mul_en_m0;
    end
  end

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [  PROD_W-1:0] sva_s_p0 = mul_slice_s_p0[slice*PROD_W+:PROD_W];
      wire [  PROD_W-1:0] sva_c_p0 = mul_slice_c_p0[slice*PROD_W+:PROD_W];
      wire [  PROD_W-1:0] sva_sum_p0 = sva_s_p0 + sva_c_p0;
      wire [2*PROD_W-1:0] sva_pair_p0 = {sva_s_p0, sva_c_p0};
      wire [ SLICE_W-1:0] sva_x_m0 = mul_x_m0[slice*SLICE_W+:SLICE_W];
      wire [ SLICE_W-1:0] sva_y_m0 = mul_y_m0[slice*SLICE_W+:SLICE_W];
      wire [   RES_W-1:0] sva_res_p0 = mul_slice_res_p0[slice*RES_W+:RES_W];

      wire [DIGITS-1:0] sva_neg_m0 = mul_neg_m0[slice*DIGITS+:DIGITS];
      wire [DIGITS-1:0] sva_one_m0 = mul_one_m0[slice*DIGITS+:DIGITS];
      wire [DIGITS-1:0] sva_two_m0 = mul_two_m0[slice*DIGITS+:DIGITS];
      wire [WIDE_W-1:0] sva_rows_sum_m0 = sva_row_sum(mul_rows_m0[slice*ROWS*ROW_W+:ROWS*ROW_W], ROWS);
      wire [WIDE_W-1:0] sva_cut_sum_m0 = sva_row_sum(
          {{((ROWS - CUT_ROWS) * ROW_W) {1'b0}}, mul_cut_m0[slice*CUT_ROWS*ROW_W+:CUT_ROWS*ROW_W]},
          CUT_ROWS
      );
      wire [WIDE_W-1:0] sva_cut_sum_m1 = sva_row_sum(
          {{((ROWS - CUT_ROWS) * ROW_W) {1'b0}}, mul_cut_m1[slice*CUT_ROWS*ROW_W+:CUT_ROWS*ROW_W]},
          CUT_ROWS
      );
      wire [WIDE_W-1:0] sva_pair_sum_m1 = WIDE_W'(mul_pair_m1[slice*2*ROW_W+:ROW_W])
          + WIDE_W'(mul_pair_m1[slice*2*ROW_W+ROW_W+:ROW_W]);
      wire [WIDE_W-1:0] sva_pair_sum_p0 = WIDE_W'(mul_s_wide_p0[slice*ROW_W+:ROW_W])
          + WIDE_W'(mul_c_wide_p0[slice*ROW_W+:ROW_W]);
      wire [WIDE_W-1:0] sva_digits_m0 = sva_digits(sva_neg_m0, sva_one_m0, sva_two_m0);

      // Booth digits recombine to x, and one and two never both select.
      // The row proof takes the second as given.
      a_digits :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_digits_m0 == sva_signed(sva_x_m0) && (sva_one_m0 & sva_two_m0) == '0);

      // Row and tree sums
      a_rows :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_rows_sum_m0 == sva_signed(sva_x_m0) * sva_signed(sva_y_m0) + OFFSET);

      a_cut :
      assert property (@(posedge clk) disable iff (!rst_n) sva_cut_sum_m0 == sva_rows_sum_m0);

      a_pair :
      assert property (@(posedge clk) disable iff (!rst_n) sva_loaded_m1[slice] |->
          sva_pair_sum_m1 == sva_cut_sum_m1);

      // The 25-bit pair holds the offset as well
      wire [PROD_W-1:0] sva_prod_slice_p0 = sva_prod_p0[slice*PROD_W+:PROD_W];
      wire [WIDE_W-1:0] sva_pair_expect_p0 = {
        {(WIDE_W - PROD_W) {sva_prod_slice_p0[PROD_W-1]}}, sva_prod_slice_p0
      } + OFFSET;

      a_pair_offset :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_en_m0_q[slice] && mul_en_m1[slice] |=> (warm >= 1 |->
              sva_pair_sum_p0 == sva_pair_expect_p0));

      c_negative_zero :
      cover property (@(posedge clk) disable iff (!rst_n) mul_en_m0[slice] && (sva_neg_m0 & ~(
          sva_one_m0 | sva_two_m0)) != '0 && sva_y_m0 != '0);

      // Product two cycles after M0
      a_product :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_en_m0_q[slice] && mul_en_m1[slice]
          |=> (warm >= 1 |-> sva_sum_p0 == sva_prod_p0[slice*PROD_W+:PROD_W]));

      a_known :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_en_m0_q[slice] && mul_en_m1[slice] |=> (warm >= 1 |-> !$isunknown(
          sva_pair_p0
      )));

      a_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          !mul_en_m1[slice]
          |=> (warm >= 1 |-> sva_s_p0 == sva_s_last[slice*PROD_W+:PROD_W]
              && sva_c_p0 == sva_c_last[slice*PROD_W+:PROD_W]));

      // Product residue check
      a_residue :
      assert property (@(posedge clk) disable iff (!rst_n)
          sva_en_m0_q[slice] && mul_en_m1[slice]
          |=> (warm >= 1 |-> sva_res_p0 == sva_res_expect_p0[slice*RES_W+:RES_W]
              && !mul_slice_res_err_p0[slice]));

      a_residue_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          !mul_en_m1[slice] |=> (warm >= 1 |-> sva_res_p0 == sva_res_last[slice*RES_W+:RES_W]));

      a_residue_known :
      assert property (@(posedge clk) disable iff (!rst_n) sva_loaded_p0[slice] |-> !$isunknown(
          {mul_slice_res_err_p0[slice], sva_res_p0}
      ));

      // Interesting cases
      c_back_to_back :
      cover property (@(posedge clk) disable iff (!rst_n)
          mul_en_m0[slice] ##1 mul_en_m0[slice] && mul_en_m1[slice] ##1 mul_en_m1[slice]
          && warm >= 2);

      c_bubble :
      cover property (@(posedge clk) disable iff (!rst_n)
          mul_en_m0[slice] ##1 mul_en_m1[slice] && !mul_en_m0[slice] ##1 !mul_en_m1[slice]
          && warm >= 2);

      c_most_negative :
      cover property (@(posedge clk) disable iff (!rst_n)
          mul_en_m0[slice] && sva_x_m0 == 12'h800 && sva_y_m0 == 12'h800);

      c_held_load :
      cover property (@(posedge clk) disable iff (!rst_n)
          mul_en_m0[slice] ##1 !mul_en_m1[slice] ##1 mul_en_m1[slice] && warm >= 2);
    end
  endgenerate

  // Outputs, slice 0 replaced by the dot unit on an INT4 row
  a_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_s_p0 == {mul_slice_s_p0[95:24], mul_dot_sel_p0 ? mul_dot_s_p0 : mul_slice_s_p0[23:0]}
      && mul_c_p0 == {mul_slice_c_p0[95:24], mul_dot_sel_p0 ? mul_dot_c_p0 : mul_slice_c_p0[23:0]}
      && mul_res_p0 == {mul_slice_res_p0[7:2], mul_dot_sel_p0 ? mul_dot_res_p0 : mul_slice_res_p0[1:0]}
      && mul_res_err_p0 == {
        mul_slice_res_err_p0[3:1], mul_dot_sel_p0 ? mul_dot_res_err_p0 : mul_slice_res_err_p0[0]
      });

  // Dot unit, expected sum and previous outputs
  reg [PROD_W-1:0] sva_dot_m0;
  reg [PROD_W-1:0] sva_dot_m1;
  reg [PROD_W-1:0] sva_dot_p0;
  reg [RES_W-1:0] sva_dot_res_expect_p0;
  reg [PROD_W-1:0] sva_dot_s_last;
  reg [PROD_W-1:0] sva_dot_c_last;
  reg [RES_W-1:0] sva_dot_res_last;
  reg sva_dot_loaded_m1;
  reg sva_dot_loaded_p0;
  reg sva_dot_en_m0_q;

  // Every property and cover of the dot product reads it after an INT4 or E2M1 row
  // only, so other rows skip the element loop
  always @(*) begin
    sva_dot_m0 = {PROD_W{1'b0}};
    if (mul_dot_en_m0)
      sva_dot_m0 = sva_dot(
          mul_a_m0, mul_b_m0, mul_a_signed_m0, mul_b_signed_m0, mul_e2m1_m0, mul_in_flush_m0
      );
  end

  always @(posedge clk) begin
    sva_dot_m1 <= sva_dot_m0;
    sva_dot_p0 <= sva_dot_m1;
    if (mul_dot_en_m1) sva_dot_res_expect_p0 <= sva_mod3(sva_dot_m1);
    sva_dot_s_last <= mul_dot_s_p0;
    sva_dot_c_last <= mul_dot_c_p0;
    sva_dot_res_last <= mul_dot_res_p0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_dot_loaded_m1 <= 1'b0;
      sva_dot_loaded_p0 <= 1'b0;
      sva_dot_en_m0_q   <= 1'b0;
    end else begin
      sva_dot_loaded_m1 <= sva_dot_loaded_m1 | mul_dot_en_m0;
      sva_dot_loaded_p0 <= sva_dot_loaded_p0 | (mul_dot_en_m1 & sva_dot_loaded_m1);
      sva_dot_en_m0_q   <= mul_dot_en_m0;
    end
  end

  // The M1 pair sums to the dot product plus 2^12
  wire [WIDE_W-1:0] sva_dot_pair_m1 = WIDE_W'(mul_dot_s_m1) + WIDE_W'(mul_dot_c_m1);
  wire [WIDE_W-1:0] sva_dot_biased_m1 = {{(WIDE_W - PROD_W) {sva_dot_m1[PROD_W-1]}}, sva_dot_m1}
      + DOT_BIAS;

  a_dot_pair_m1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_dot_en_m0 |=> (warm >= 1 |-> sva_dot_pair_m1 == sva_dot_biased_m1));

  // The pair sums to the dot product plus 2^24 with no carry lost, so its
  // low 24 bits are the product's pattern
  wire [WIDE_W-1:0] sva_dot_pair_p0 = WIDE_W'(mul_dot_s_p0) + WIDE_W'(mul_dot_c_p0);
  wire [WIDE_W-1:0] sva_dot_expect_p0 = {{(WIDE_W - PROD_W) {sva_dot_p0[PROD_W-1]}}, sva_dot_p0}
      + OFFSET;

  a_dot_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_dot_en_m0_q && mul_dot_en_m1 |=> (warm >= 1 |-> sva_dot_pair_p0 == sva_dot_expect_p0));

  a_dot_residue :
  assert property (@(posedge clk) disable iff (!rst_n)
      sva_dot_en_m0_q && mul_dot_en_m1
      |=> (warm >= 1 |-> mul_dot_res_p0 == sva_dot_res_expect_p0 && !mul_dot_res_err_p0));

  a_dot_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mul_dot_en_m1
      |=> (warm >= 1 |-> mul_dot_s_p0 == sva_dot_s_last && mul_dot_c_p0 == sva_dot_c_last
          && mul_dot_res_p0 == sva_dot_res_last));

  a_dot_known :
  assert property (@(posedge clk) disable iff (!rst_n) sva_dot_loaded_p0 |-> !$isunknown(
      {mul_dot_s_p0, mul_dot_c_p0, mul_dot_res_p0, mul_dot_res_err_p0}
  ));

  c_dot_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      mul_dot_en_m0 ##1 mul_dot_en_m1 ##1 mul_dot_sel_p0 && warm >= 2);

  c_dot_lowest :
  cover property (@(posedge clk) disable iff (!rst_n) mul_dot_en_m0 && sva_dot_m0 == PROD_W'(-960));

  c_dot_highest :
  cover property (@(posedge clk) disable iff (!rst_n) mul_dot_en_m0 && sva_dot_m0 == PROD_W'(1800));

  c_e2m1_lowest :
  cover property (@(posedge clk) disable iff (!rst_n)
      mul_dot_en_m0 && mul_e2m1_m0 && sva_dot_m0 == PROD_W'(-1152));

  c_e2m1_highest :
  cover property (@(posedge clk) disable iff (!rst_n)
      mul_dot_en_m0 && mul_e2m1_m0 && sva_dot_m0 == PROD_W'(1152));

endmodule

bind erm_mul_lp erm_mul_lp_sva u_mul_lp_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mul_en_m0           (mul_en_m0),
    .mul_en_m1           (mul_en_m1),
    .mul_x_m0            (mul_x_m0),
    .mul_y_m0            (mul_y_m0),
    .mul_s_p0            (mul_s_p0),
    .mul_c_p0            (mul_c_p0),
    .mul_res_p0          (mul_res_p0),
    .mul_res_err_p0      (mul_res_err_p0),
    .mul_dot_en_m0       (mul_dot_en_m0),
    .mul_dot_en_m1       (mul_dot_en_m1),
    .mul_dot_sel_p0      (mul_dot_sel_p0),
    .mul_a_m0            (mul_a_m0),
    .mul_b_m0            (mul_b_m0),
    .mul_a_signed_m0     (mul_a_signed_m0),
    .mul_b_signed_m0     (mul_b_signed_m0),
    .mul_e2m1_m0         (mul_e2m1_m0),
    .mul_in_flush_m0     (mul_in_flush_m0),
    .mul_slice_s_p0      (mul_slice_s_p0),
    .mul_slice_c_p0      (mul_slice_c_p0),
    .mul_slice_res_p0    (mul_slice_res_p0),
    .mul_slice_res_err_p0(mul_slice_res_err_p0),
    .mul_dot_s_p0        (mul_dot_s_p0),
    .mul_dot_c_p0        (mul_dot_c_p0),
    .mul_dot_res_p0      (mul_dot_res_p0),
    .mul_dot_res_err_p0  (mul_dot_res_err_p0),
    .mul_dot_s_m1        (u_dot.dot_s_m1),
    .mul_dot_c_m1        (u_dot.dot_c_m1),
    .mul_neg_m0          ({
      g_slice[3].u_slice.slice_neg_m0,
      g_slice[2].u_slice.slice_neg_m0,
      g_slice[1].u_slice.slice_neg_m0,
      g_slice[0].u_slice.slice_neg_m0
    }),
    .mul_one_m0          ({
      g_slice[3].u_slice.slice_one_m0,
      g_slice[2].u_slice.slice_one_m0,
      g_slice[1].u_slice.slice_one_m0,
      g_slice[0].u_slice.slice_one_m0
    }),
    .mul_two_m0          ({
      g_slice[3].u_slice.slice_two_m0,
      g_slice[2].u_slice.slice_two_m0,
      g_slice[1].u_slice.slice_two_m0,
      g_slice[0].u_slice.slice_two_m0
    }),
    .mul_rows_m0         ({
      g_slice[3].u_slice.slice_rows_m0,
      g_slice[2].u_slice.slice_rows_m0,
      g_slice[1].u_slice.slice_rows_m0,
      g_slice[0].u_slice.slice_rows_m0
    }),
    .mul_cut_m0          ({
      g_slice[3].u_slice.slice_cut_m0,
      g_slice[2].u_slice.slice_cut_m0,
      g_slice[1].u_slice.slice_cut_m0,
      g_slice[0].u_slice.slice_cut_m0
    }),
    .mul_cut_m1          ({
      g_slice[3].u_slice.slice_cut_m1,
      g_slice[2].u_slice.slice_cut_m1,
      g_slice[1].u_slice.slice_cut_m1,
      g_slice[0].u_slice.slice_cut_m1
    }),
    .mul_pair_m1         ({
      g_slice[3].u_slice.slice_pair_m1,
      g_slice[2].u_slice.slice_pair_m1,
      g_slice[1].u_slice.slice_pair_m1,
      g_slice[0].u_slice.slice_pair_m1
    }),
    .mul_s_wide_p0       ({
      g_slice[3].mul_s_slice_p0,
      g_slice[2].mul_s_slice_p0,
      g_slice[1].mul_s_slice_p0,
      g_slice[0].mul_s_slice_p0
    }),
    .mul_c_wide_p0       ({
      g_slice[3].mul_c_slice_p0,
      g_slice[2].mul_c_slice_p0,
      g_slice[1].mul_c_slice_p0,
      g_slice[0].mul_c_slice_p0
    })
);
