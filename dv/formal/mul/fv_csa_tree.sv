// Compressor tree keeps the row sum modulo 2^WIDTH, and exactly when it fits
module fv_csa_tree #(
    parameter integer WIDTH    = 13,
    parameter integer ROWS_IN  = 4,
    parameter integer ROWS_OUT = 2
) (
    input wire [ROWS_IN*WIDTH-1:0] fv_rows_in
);

  localparam integer SUM_W = WIDTH + 5;

  wire [ROWS_OUT*WIDTH-1:0] fv_rows_out;

  erm_csa_tree #(
      .WIDTH   (WIDTH),
      .ROWS_IN (ROWS_IN),
      .ROWS_OUT(ROWS_OUT)
  ) u_dut (
      .csa_rows_in (fv_rows_in),
      .csa_rows_out(fv_rows_out)
  );

  reg [SUM_W-1:0] fv_sum_in;
  reg [SUM_W-1:0] fv_sum_out;
  integer index;

  always @* begin
    fv_sum_in = {SUM_W{1'b0}};
    for (index = 0; index < ROWS_IN; index = index + 1) begin
      fv_sum_in = fv_sum_in + {{(SUM_W - WIDTH) {1'b0}}, fv_rows_in[index*WIDTH+:WIDTH]};
    end
    fv_sum_out = {SUM_W{1'b0}};
    for (index = 0; index < ROWS_OUT; index = index + 1) begin
      fv_sum_out = fv_sum_out + {{(SUM_W - WIDTH) {1'b0}}, fv_rows_out[index*WIDTH+:WIDTH]};
    end
  end

  wire fv_fits = fv_sum_in[SUM_W-1:WIDTH] == {(SUM_W - WIDTH) {1'b0}};

  always @* begin
    assert (fv_sum_out[WIDTH-1:0] == fv_sum_in[WIDTH-1:0]);
    if (fv_fits) assert (fv_sum_out == fv_sum_in);
  end

  // Wrapped and fitting sums, a carry into the top column
  always @* begin
    cover (!fv_fits);
    cover (fv_fits && fv_rows_out[WIDTH-1]);
    cover (fv_fits && fv_sum_in[WIDTH-1]);
  end

endmodule
