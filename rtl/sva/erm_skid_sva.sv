// Bound checker for erm_skid

// The checker samples rst_n for disable iff, the design uses it as an
// asynchronous reset.
// verilator lint_off SYNCASYNCNET
module erm_skid_sva #(
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 7
) (
    input logic clk,
    input logic rst_n,

    input logic              skid_in_load,
    input logic              skid_in_write,
    input logic [ADDR_W-1:0] skid_in_addr,
    input logic [ WIDTH-1:0] skid_in_data,

    input logic              skid_out_write,
    input logic [ADDR_W-1:0] skid_out_addr,
    input logic [ WIDTH-1:0] skid_out_data
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Edges since reset
  int warm;

  erm_sva_warm u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .warm (warm)
  );

  // Writes only with a load
  a_write_load :
  assert property (skid_in_write |-> skid_in_load);

  // One cycle through the slice
  a_out_write :
  assert property (warm >= 1 |-> skid_out_write == $past(skid_in_write));

  a_out_entry :
  assert property (warm >= 1 && skid_out_write |-> skid_out_addr == $past(
      skid_in_addr
  ) && skid_out_data == $past(
      skid_in_data
  ));

  c_write_every_cycle :
  cover property (skid_out_write ##1 skid_out_write && warm >= 1);

  c_load_without_write :
  cover property (skid_in_load && !skid_in_write);

endmodule

bind erm_skid erm_skid_sva #(
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_erm_skid_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .skid_in_load  (skid_in_load),
    .skid_in_write (skid_in_write),
    .skid_in_addr  (skid_in_addr),
    .skid_in_data  (skid_in_data),
    .skid_out_write(skid_out_write),
    .skid_out_addr (skid_out_addr),
    .skid_out_data (skid_out_data)
);
