// Dot unit against the plain sum of its eight INT4 or E2M1 products
module fv_dot4 #(
    // Properties checked: 1 the pair, 2 the residue, 4 the residue check quiet
    parameter integer CHECK = 7,
    // Element positions left free, the others held at zero
    parameter [7:0] FREE_ELEMS = 8'hFF,
    // Rows of E2M1 (1) or INT4 (0)
    parameter integer E2M1 = 0
) (
    input wire clk,

    input wire fv_en_m0,
    input wire fv_en_m1,
    input wire [31:0] fv_a_m0,
    input wire [31:0] fv_b_m0,
    input wire fv_a_signed_m0,
    input wire fv_b_signed_m0,
    input wire fv_e2m1_m0,
    input wire fv_in_flush_m0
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
      .dot_e2m1_m0    (fv_e2m1_m0),
      .dot_in_flush_m0(fv_in_flush_m0),
      .dot_s_p0       (fv_s_p0),
      .dot_c_p0       (fv_c_p0),
      .dot_res_p0     (fv_res_p0),
      .dot_res_err_p0 (fv_res_err_p0)
  );

  // E2M1 element times two by table, -12 to 12 as a 5-bit pattern. Code 1
  // is 0.5, read as zero under input flush.
  function automatic [4:0] fv_e2m1_double;
    input [3:0] code;
    input in_flush;
    reg [4:0] magnitude;
    begin
      case (code[2:0])
        3'd0: magnitude = 5'd0;
        3'd1: magnitude = in_flush ? 5'd0 : 5'd1;
        3'd2: magnitude = 5'd2;
        3'd3: magnitude = 5'd3;
        3'd4: magnitude = 5'd4;
        3'd5: magnitude = 5'd6;
        3'd6: magnitude = 5'd8;
        default: magnitude = 5'd12;
      endcase
      fv_e2m1_double = code[3] ? 5'd0 - magnitude : magnitude;
    end
  endfunction

  // An element as the unit sees it, 5 bits with bit 4 weighing -16
  function automatic [4:0] fv_elem;
    input [3:0] code;
    input elem_signed;
    input e2m1;
    input in_flush;
    begin
      fv_elem = e2m1 ? fv_e2m1_double(code, in_flush) : {elem_signed & code[3], code};
    end
  endfunction

  // Plain dot sum of the 5-bit elements, kept at 12 bits (the sum lies
  // between -960 and 1,800 for INT4 and within +-1,152 for E2M1) so that the
  // solver sees small adders. Each product is the shifted sum of A over the
  // bits of B, the sign bit of B weighing -16.
  localparam integer SUM_W = 12;

  function automatic [SUM_W-1:0] fv_dot;
    input [31:0] a;
    input [31:0] b;
    input a_signed;
    input b_signed;
    input e2m1;
    input in_flush;
    reg [4:0] a_elem;
    reg [SUM_W-1:0] a_wide;
    reg [4:0] b_elem;
    integer elem;
    integer bit_index;
    begin
      fv_dot = '0;
      for (elem = 0; elem < ELEMS; elem = elem + 1) begin
        a_elem = fv_elem(a[4*elem+:4], a_signed, e2m1, in_flush);
        a_wide = {{(SUM_W - 5) {a_elem[4]}}, a_elem};
        b_elem = fv_elem(b[4*elem+:4], b_signed, e2m1, in_flush);
        for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
          if (b_elem[bit_index]) fv_dot = fv_dot + (a_wide << bit_index);
        end
        if (b_elem[4]) fv_dot = fv_dot - (a_wide << 4);
      end
    end
  endfunction

  // Residue of the dot sum from the elements alone, because the sum of
  // products mod 3 equals the sum of the products of the residues mod 3. An
  // element is its low 4 bits less 16 when bit 4 is set, and 16 is 1 mod 3.
  function automatic [1:0] fv_elem_mod3;
    input [4:0] elem;
    reg [2:0] remainder;
    begin
      remainder = 3'(elem[3:0] % 4'd3) + (elem[4] ? 3'd2 : 3'd0);
      fv_elem_mod3 = 2'(remainder % 3'd3);
    end
  endfunction

  function automatic [1:0] fv_dot_mod3;
    input [31:0] a;
    input [31:0] b;
    input a_signed;
    input b_signed;
    input e2m1;
    input in_flush;
    reg [5:0] remainder;
    integer elem;
    begin
      remainder = 6'd0;
      for (elem = 0; elem < ELEMS; elem = elem + 1) begin
        remainder = remainder + 6'(fv_elem_mod3(fv_elem(a[4*elem+:4], a_signed, e2m1, in_flush)) *
                                   fv_elem_mod3(fv_elem(b[4*elem+:4], b_signed, e2m1, in_flush)));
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

  wire [SUM_W-1:0] fv_dot_m0 = fv_dot(
      fv_a_m0, fv_b_m0, fv_a_signed_m0, fv_b_signed_m0, fv_e2m1_m0, fv_in_flush_m0
  );

  always @(posedge clk) begin
    if (fv_en_m0) begin
      fv_valid_m1 <= 1'b1;
      fv_sum_m1 <= {{(PAIR_W - SUM_W) {fv_dot_m0[SUM_W-1]}}, fv_dot_m0};
      fv_mode_m1 <= {fv_a_signed_m0, fv_b_signed_m0};
      fv_res_m1 <= fv_dot_mod3(
          fv_a_m0, fv_b_m0, fv_a_signed_m0, fv_b_signed_m0, fv_e2m1_m0, fv_in_flush_m0
      );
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
    assume (fv_e2m1_m0 == (E2M1 != 0));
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

  // INT4: both ends of the sum in each signedness mode, a P0 held behind a
  // newer M1, and a negative sum with a residue of each value. E2M1: both
  // ends of its sum and a negative zero element under input flush.
  always @* begin
    if (E2M1 == 0) begin
      cover (fv_valid_p0 && fv_mode_p0 == 2'b00 && fv_sum_p0 == 1800);
      cover (fv_valid_p0 && fv_mode_p0 == 2'b10 && fv_sum_p0 == -960);
      cover (fv_valid_p0 && fv_mode_p0 == 2'b01 && fv_sum_p0 == -960);
      cover (fv_valid_p0 && fv_mode_p0 == 2'b11 && fv_sum_p0 == 512);
      cover (fv_valid_p0 && fv_mode_p0 == 2'b11 && fv_sum_p0 == -448);
      cover (fv_valid_p0 && fv_held == 2'd2 && fv_valid_m1 && fv_sum_m1 != fv_sum_p0);
      cover (fv_valid_p0 && fv_sum_p0 < 0 && fv_res_p0 == 2'd0);
      cover (fv_valid_p0 && fv_sum_p0 < 0 && fv_res_p0 == 2'd1);
      cover (fv_valid_p0 && fv_sum_p0 < 0 && fv_res_p0 == 2'd2);
    end else begin
      cover (fv_valid_p0 && fv_sum_p0 == 1152);
      cover (fv_valid_p0 && fv_sum_p0 == -1152);
      cover (fv_valid_p0 && fv_sum_p0 == -1);
      cover (fv_en_m0 && fv_in_flush_m0 && fv_a_m0[3:0] == 4'h9 && fv_b_m0[3:0] == 4'h7
             && fv_dot_m0 == '0);
    end
  end

endmodule
