// INT4 dot unit against the plain sum of its eight products
module fv_dot4 (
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

  // Plain dot sum of the 5-bit extended elements
  function automatic signed [PAIR_W-1:0] fv_dot;
    input [31:0] a;
    input [31:0] b;
    input a_signed;
    input b_signed;
    reg signed [4:0] a_elem;
    reg signed [4:0] b_elem;
    reg signed [PAIR_W-1:0] a_wide;
    reg signed [PAIR_W-1:0] b_wide;
    integer elem;
    begin
      fv_dot = '0;
      for (elem = 0; elem < ELEMS; elem = elem + 1) begin
        a_elem = {a_signed & a[4*elem+3], a[4*elem+:4]};
        b_elem = {b_signed & b[4*elem+3], b[4*elem+:4]};
        a_wide = a_elem;
        b_wide = b_elem;
        fv_dot = fv_dot + a_wide * b_wide;
      end
    end
  endfunction

  // Residue of a signed sum, 0 to 2
  function automatic [1:0] fv_mod3;
    input signed [PAIR_W-1:0] value;
    reg signed [PAIR_W-1:0] remainder;
    begin
      remainder = value % 3;
      fv_mod3   = 2'(remainder < 0 ? remainder + 3 : remainder);
    end
  endfunction

  // Expected sums in step with the unit's registers
  reg fv_valid_m1 = 1'b0;
  reg fv_valid_p0 = 1'b0;
  reg signed [PAIR_W-1:0] fv_sum_m1;
  reg signed [PAIR_W-1:0] fv_sum_p0;
  reg [1:0] fv_mode_m1;
  reg [1:0] fv_mode_p0;
  reg [1:0] fv_held = 2'd0;

  always @(posedge clk) begin
    if (fv_en_m0) begin
      fv_valid_m1 <= 1'b1;
      fv_sum_m1   <= fv_dot(fv_a_m0, fv_b_m0, fv_a_signed_m0, fv_b_signed_m0);
      fv_mode_m1  <= {fv_a_signed_m0, fv_b_signed_m0};
    end
    if (fv_en_m1) begin
      fv_valid_p0 <= fv_valid_m1;
      fv_sum_p0   <= fv_sum_m1;
      fv_mode_p0  <= fv_mode_m1;
    end
    if (fv_en_m1) fv_held <= 2'd0;
    else if (fv_held != 2'd3) fv_held <= fv_held + 2'd1;
  end

  wire [PAIR_W-1:0] fv_pair_p0 = fv_s_p0 + fv_c_p0;
  wire [1:0] fv_res_expect_p0 = fv_mod3(fv_sum_p0);

  // Pair, residue and a quiet check at P0
  always @* begin
    if (fv_valid_p0) begin
      assert (fv_pair_p0 == fv_sum_p0);
      assert (fv_res_p0 == fv_res_expect_p0);
      assert (!fv_res_err_p0);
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
