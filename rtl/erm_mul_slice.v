// One signed WIDTH x WIDTH multiplier slice in two steps. M0 encodes x,
// builds the Booth rows and compresses them to CUT_ROWS rows, and M1 finishes
// the tree and registers the carry-save pair. The pair is one bit wider than
// the product and sums to exactly x * y + 2^(2*WIDTH), so a residue of it can
// be compared with residues of x and y without tracking lost carries.
module erm_mul_slice #(
    parameter integer WIDTH    = 12,
    parameter integer CUT_ROWS = 4
) (
    input wire clk,

    input wire slice_en_m0,
    input wire slice_en_m1,

    input wire [WIDTH-1:0] slice_x_m0,
    input wire [WIDTH-1:0] slice_y_m0,

    output wire [2*WIDTH:0] slice_s_p0,
    output wire [2*WIDTH:0] slice_c_p0
);

  localparam integer DIGITS = (WIDTH + 1) / 2;
  localparam integer ROWS = DIGITS + 1;
  localparam integer SUM_W = 2 * WIDTH + 1;

  // M0 Booth digits
  wire [DIGITS-1:0] slice_neg_m0;
  wire [DIGITS-1:0] slice_one_m0;
  wire [DIGITS-1:0] slice_two_m0;

  erm_booth_enc #(
      .WIDTH (WIDTH),
      .DIGITS(DIGITS)
  ) u_booth_enc (
      .booth_x  (slice_x_m0),
      .booth_neg(slice_neg_m0),
      .booth_one(slice_one_m0),
      .booth_two(slice_two_m0)
  );

  // M0 partial-product rows
  wire [ROWS*SUM_W-1:0] slice_rows_m0;

  erm_booth_pp #(
      .WIDTH (WIDTH),
      .DIGITS(DIGITS),
      .ROWS  (ROWS),
      .ROW_W (SUM_W)
  ) u_booth_pp (
      .pp_neg (slice_neg_m0),
      .pp_one (slice_one_m0),
      .pp_two (slice_two_m0),
      .pp_y   (slice_y_m0),
      .pp_rows(slice_rows_m0)
  );

  // M0 first compressor levels
  wire [CUT_ROWS*SUM_W-1:0] slice_cut_m0;

  erm_csa_tree #(
      .WIDTH   (SUM_W),
      .ROWS_IN (ROWS),
      .ROWS_OUT(CUT_ROWS)
  ) u_tree_m0 (
      .csa_rows_in (slice_rows_m0),
      .csa_rows_out(slice_cut_m0)
  );

  reg [CUT_ROWS*SUM_W-1:0] slice_cut_m1;

  always @(posedge clk) begin
    if (slice_en_m0) begin
      slice_cut_m1 <= slice_cut_m0;
    end
  end

  // M1 remaining levels
  wire [2*SUM_W-1:0] slice_pair_m1;

  erm_csa_tree #(
      .WIDTH   (SUM_W),
      .ROWS_IN (CUT_ROWS),
      .ROWS_OUT(2)
  ) u_tree_m1 (
      .csa_rows_in (slice_cut_m1),
      .csa_rows_out(slice_pair_m1)
  );

  reg [SUM_W-1:0] slice_s_q;
  reg [SUM_W-1:0] slice_c_q;

  always @(posedge clk) begin
    if (slice_en_m1) begin
      slice_s_q <= slice_pair_m1[SUM_W-1:0];
      slice_c_q <= slice_pair_m1[2*SUM_W-1:SUM_W];
    end
  end

  assign slice_s_p0 = slice_s_q;
  assign slice_c_p0 = slice_c_q;

endmodule
