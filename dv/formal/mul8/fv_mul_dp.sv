// DP multiplier at full width around its registers: the P0 pair sums to the
// M2 rows it was formed from, the wrap is its carry out, the residue follows
// the operands, and without an upset no parity or triple check fires
module fv_mul_dp (
    input wire clk,

    input wire         fv_en_m0,
    input wire         fv_en_m1,
    input wire         fv_en_m2,
    input wire [ 52:0] fv_x_m0,
    input wire [ 52:0] fv_y_m0,
    input wire [ 54:0] fv_y3_m0
);

  `include "erm_mod3.vh"

  localparam integer WIDTH = 53;
  localparam integer PROD_W = 2 * WIDTH;
  localparam integer CUT_ROWS = 4;

  wire [PROD_W-1:0] fv_s_p0;
  wire [PROD_W-1:0] fv_c_p0;
  wire fv_wrap_p0;
  wire [1:0] fv_res_p0;
  wire fv_res_err_p0;
  wire fv_y3_err_m1;

  erm_mul_dp u_dut (
      .clk           (clk),
      .rst_n         (1'b1),
      .mul_en_m0     (fv_en_m0),
      .mul_en_m1     (fv_en_m1),
      .mul_en_m2     (fv_en_m2),
      .mul_x_m0      (fv_x_m0),
      .mul_y_m0      (fv_y_m0),
      .mul_y3_m0     (fv_y3_m0),
      .mul_s_p0      (fv_s_p0),
      .mul_c_p0      (fv_c_p0),
      .mul_wrap_p0   (fv_wrap_p0),
      .mul_res_p0    (fv_res_p0),
      .mul_res_err_p0(fv_res_err_p0),
      .mul_y3_err_m1 (fv_y3_err_m1)
  );

  // Bitwise residue, kept apart from erm_mod3
  function automatic [1:0] fv_mod3;
    input [2*PROD_W-1:0] value;
    reg [2:0] remainder;
    integer index;
    begin
      remainder = 3'd0;
      for (index = 2 * PROD_W - 1; index >= 0; index = index - 1) begin
        remainder = {remainder[1:0], 1'b0} + {2'd0, value[index]};
        if (remainder >= 3'd3) remainder = remainder - 3'd3;
      end
      fv_mod3 = remainder[1:0];
    end
  endfunction

  wire [2*PROD_W-1:0] fv_x_wide = {{(2 * PROD_W - WIDTH) {1'b0}}, fv_x_m0};
  wire [2*PROD_W-1:0] fv_y_wide = {{(2 * PROD_W - WIDTH) {1'b0}}, fv_y_m0};
  wire [1:0] fv_res_m0 = erm_mod3_mul(fv_mod3(fv_x_wide), fv_mod3(fv_y_wide));

  // Sum of the M2 rows, kept with the P0 register
  reg [PROD_W-1:0] fv_cut_sum_m2;
  integer index;

  always @* begin
    fv_cut_sum_m2 = {PROD_W{1'b0}};
    for (index = 0; index < CUT_ROWS; index = index + 1) begin
      fv_cut_sum_m2 = fv_cut_sum_m2 + u_dut.mul_cut_m2[index*PROD_W+:PROD_W];
    end
  end

  // Registers loaded in order since the start, and the expected values
  reg fv_valid_m1 = 1'b0;
  reg fv_valid_m2 = 1'b0;
  reg fv_valid_p0 = 1'b0;
  reg fv_loaded_p0 = 1'b0;
  reg fv_triple_m1;
  reg [1:0] fv_res_m1;
  reg [1:0] fv_res_m2;
  reg [1:0] fv_res_exp_p0;
  reg [PROD_W-1:0] fv_sum_p0;

  always @(posedge clk) begin
    if (fv_en_m0) begin
      fv_valid_m1  <= 1'b1;
      fv_triple_m1 <= {2'b00, fv_y_m0} + {1'b0, fv_y_m0, 1'b0} == fv_y3_m0;
      fv_res_m1    <= fv_res_m0;
    end
    if (fv_en_m1) begin
      fv_valid_m2 <= fv_valid_m1;
      fv_res_m2   <= fv_res_m1;
    end
    if (fv_en_m2) begin
      fv_valid_p0   <= fv_valid_m2;
      fv_loaded_p0  <= 1'b1;
      fv_res_exp_p0 <= fv_res_m2;
      fv_sum_p0     <= fv_cut_sum_m2;
    end
  end

  wire [PROD_W:0] fv_total_p0 = {1'b0, fv_s_p0} + {1'b0, fv_c_p0};

  // Pair, wrap and residue at P0
  always @* begin
    if (fv_loaded_p0) begin
      assert (fv_total_p0[PROD_W-1:0] == fv_sum_p0);
      assert (fv_wrap_p0 == fv_total_p0[PROD_W]);
    end
    if (fv_valid_p0) begin
      assert (fv_res_p0 == fv_res_exp_p0);
      assert (!u_dut.mul_reg_err_p0);
    end
  end

  // Inductive steps through M1 and M2
  always @* begin
    if (fv_valid_m1) begin
      assert (u_dut.mul_res_m1 == fv_res_m1);
      assert (!u_dut.mul_reg_err_m1);
    end
    if (fv_valid_m2) begin
      assert (u_dut.mul_res_m2 == fv_res_m2);
      assert (!u_dut.mul_reg_err_m2);
      assert (!u_dut.mul_cut_err_m2);
    end
    if (fv_valid_m1 && fv_triple_m1) begin
      assert (!fv_y3_err_m1);
    end
  end

  // A row set held in M2 for a cycle, and a triple error. The carry out is
  // covered at reduced width by the pair task, as at full width its cover
  // ran past five minutes.
  reg fv_held_m2 = 1'b0;

  always @(posedge clk) begin
    fv_held_m2 <= fv_valid_m2 && !fv_en_m2;
  end

  always @* begin
    cover (fv_valid_p0 && fv_held_m2 && fv_en_m1);
    cover (fv_valid_m1 && fv_y3_err_m1);
  end

endmodule
