// INT4 dot unit against the plain sum of its eight products
module fv_dot4 #(
    // Properties checked: 1 the pair, 2 the residue, 4 the residue check quiet
    parameter integer CHECK = 7,
    // Element positions left free, the others held at zero
    parameter [7:0] FREE_ELEMS = 8'hFF
) (
    input wire clk,

    input wire fv_en_m0,
    input wire fv_en_m1,
    input wire [31:0] fv_a_m0,
    input wire [31:0] fv_b_m0,
    input wire fv_a_signed_m0,
    input wire fv_b_signed_m0
);

  localparam integer ELEMS = 8;
  localparam integer PAIR_W = 24;

  wire [PAIR_W-1:0] fv_s_p0;
  wire [PAIR_W-1:0] fv_c_p0;
  wire [1:0] fv_res_p0;
  wire fv_res_err_p0;

  erm_dot4_lp u_dut (
      .clk            (clk),
      .dot_en_m0      (fv_en_m0),
      .dot_en_m1      (fv_en_m1),
      .dot_a_m0       (fv_a_m0),
      .dot_b_m0       (fv_b_m0),
      .dot_a_signed_m0(fv_a_signed_m0),
      .dot_b_signed_m0(fv_b_signed_m0),
      .dot_s_p0       (fv_s_p0),
      .dot_c_p0       (fv_c_p0),
      .dot_res_p0     (fv_res_p0),
      .dot_res_err_p0 (fv_res_err_p0)
  );

  // Plain dot sum of the 5-bit extended elements, kept at 12 bits (the sum
  // lies between -960 and 1,800) so that the solver sees small adders. Each
  // product is the shifted sum of A over the bits of B, the sign bit of B
  // weighing -16.
  localparam integer SUM_W = 12;

  function automatic [SUM_W-1:0] fv_dot;
    input [31:0] a;
    input [31:0] b;
    input a_signed;
    input b_signed;
    reg [SUM_W-1:0] a_wide;
    reg [4:0] b_elem;
    integer elem;
    integer bit_index;
    begin
      fv_dot = '0;
      for (elem = 0; elem < ELEMS; elem = elem + 1) begin
        a_wide = {{(SUM_W - 4) {a_signed & a[4*elem+3]}}, a[4*elem+:4]};
        b_elem = {b_signed & b[4*elem+3], b[4*elem+:4]};
        for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
          if (b_elem[bit_index]) fv_dot = fv_dot + (a_wide << bit_index);
        end
        if (b_elem[4]) fv_dot = fv_dot - (a_wide << 4);
      end
    end
  endfunction

  // Residue of the dot sum from the elements alone, because the sum of
  // products mod 3 equals the sum of the products of the residues mod 3. An
  // element is its 4-bit value less 16 when its sign is set, and 16 is 1 mod 3.
  function automatic [1:0] fv_elem_mod3;
    input [3:0] elem;
    input elem_signed;
    reg [2:0] remainder;
    begin
      remainder = 3'(elem % 4'd3) + ((elem_signed & elem[3]) ? 3'd2 : 3'd0);
      fv_elem_mod3 = 2'(remainder % 3'd3);
    end
  endfunction

  function automatic [1:0] fv_dot_mod3;
    input [31:0] a;
    input [31:0] b;
    input a_signed;
    input b_signed;
    reg [5:0] remainder;
    integer elem;
    begin
      remainder = 6'd0;
      for (elem = 0; elem < ELEMS; elem = elem + 1) begin
        remainder = remainder +
            6'(fv_elem_mod3(a[4*elem+:4], a_signed) * fv_elem_mod3(b[4*elem+:4], b_signed));
      end
      fv_dot_mod3 = 2'(remainder % 6'd3);
    end
  endfunction

  // Expected sums in step with the unit's registers
  reg fv_valid_m1 = 1'b0;
  reg fv_valid_p0 = 1'b0;
  reg signed [PAIR_W-1:0] fv_sum_m1;
  reg signed [PAIR_W-1:0] fv_sum_p0;
  reg [1:0] fv_mode_m1;
  reg [1:0] fv_mode_p0;
  reg [1:0] fv_res_m1;
  reg [1:0] fv_res_p0_expect;
  reg [1:0] fv_held = 2'd0;

  wire [SUM_W-1:0] fv_dot_m0 = fv_dot(fv_a_m0, fv_b_m0, fv_a_signed_m0, fv_b_signed_m0);

  always @(posedge clk) begin
    if (fv_en_m0) begin
      fv_valid_m1 <= 1'b1;
      fv_sum_m1   <= {{(PAIR_W - SUM_W) {fv_dot_m0[SUM_W-1]}}, fv_dot_m0};
      fv_mode_m1  <= {fv_a_signed_m0, fv_b_signed_m0};
      fv_res_m1   <= fv_dot_mod3(fv_a_m0, fv_b_m0, fv_a_signed_m0, fv_b_signed_m0);
    end
    if (fv_en_m1) begin
      fv_valid_p0 <= fv_valid_m1;
      fv_sum_p0 <= fv_sum_m1;
      fv_mode_p0 <= fv_mode_m1;
      fv_res_p0_expect <= fv_res_m1;
    end
    if (fv_en_m1) fv_held <= 2'd0;
    else if (fv_held != 2'd3) fv_held <= fv_held + 2'd1;
  end

  wire [PAIR_W-1:0] fv_pair_p0 = fv_s_p0 + fv_c_p0;

  // The pair also sums to the dot sum plus 2^24 with no carry lost, as a
  // slice's does, which the residue check relies on
  wire [PAIR_W:0] fv_exact_p0 = {1'b0, fv_s_p0} + {1'b0, fv_c_p0};
  wire [PAIR_W:0] fv_offset_sum_p0 = {fv_sum_p0[PAIR_W-1], fv_sum_p0} + {1'b1, {PAIR_W{1'b0}}};

  // Restricted tasks, because the solver does not finish on the whole pair
  // in useful time
  reg [31:0] fv_free;
  integer elem;

  always @* begin
    for (elem = 0; elem < ELEMS; elem = elem + 1) begin
      fv_free[4*elem+:4] = {4{FREE_ELEMS[elem]}};
    end
    assume ((fv_a_m0 & ~fv_free) == 32'd0 && (fv_b_m0 & ~fv_free) == 32'd0);
  end

  // Pair, residue and a quiet check at P0
  always @* begin
    if (fv_valid_p0) begin
      if (CHECK & 1) begin
        assert (fv_pair_p0 == fv_sum_p0);
        assert (fv_exact_p0 == fv_offset_sum_p0);
      end
      if (CHECK & 2) assert (fv_res_p0 == fv_res_p0_expect);
      if (CHECK & 4) assert (!fv_res_err_p0);
    end
  end

  // Both ends of the sum in each signedness mode, a P0 held behind a newer
  // M1, and a negative sum with a residue of each value
  always @* begin
    cover (fv_valid_p0 && fv_mode_p0 == 2'b00 && fv_sum_p0 == 1800);
    cover (fv_valid_p0 && fv_mode_p0 == 2'b10 && fv_sum_p0 == -960);
    cover (fv_valid_p0 && fv_mode_p0 == 2'b01 && fv_sum_p0 == -960);
    cover (fv_valid_p0 && fv_mode_p0 == 2'b11 && fv_sum_p0 == 512);
    cover (fv_valid_p0 && fv_mode_p0 == 2'b11 && fv_sum_p0 == -448);
    cover (fv_valid_p0 && fv_held == 2'd2 && fv_valid_m1 && fv_sum_m1 != fv_sum_p0);
    cover (fv_valid_p0 && fv_sum_p0 < 0 && fv_res_p0 == 2'd0);
    cover (fv_valid_p0 && fv_sum_p0 < 0 && fv_res_p0 == 2'd1);
    cover (fv_valid_p0 && fv_sum_p0 < 0 && fv_res_p0 == 2'd2);
  end

endmodule
