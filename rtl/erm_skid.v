// One-beat register slice of an operand port, which never stalls
module erm_skid #(
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire              skid_in_load,
    input wire              skid_in_write,
    input wire [ADDR_W-1:0] skid_in_addr,
    input wire [ WIDTH-1:0] skid_in_data,

    output wire              skid_out_write,
    output wire [ADDR_W-1:0] skid_out_addr,
    output wire [ WIDTH-1:0] skid_out_data,
    output wire              skid_vote_err
);

  localparam integer CTL_W = 1 + ADDR_W;

  wire [CTL_W-1:0] skid_ctl_q;
  reg  [WIDTH-1:0] skid_data_q;

  // The write bit and hold address are voted, because a flip there would put
  // good data in the wrong place
  erm_stage_buf_vote #(
      .WIDTH(CTL_W)
  ) u_vote (
      .clk     (clk),
      .rst_n   (rst_n),
      .vote_d  ({skid_in_write, skid_in_addr}),
      .vote_q  (skid_ctl_q),
      .vote_err(skid_vote_err)
  );

  // Data
  always @(posedge clk) begin
    if (skid_in_load) begin
      skid_data_q <= skid_in_data;
    end
  end

  assign skid_out_write = skid_ctl_q[ADDR_W];
  assign skid_out_addr  = skid_ctl_q[ADDR_W-1:0];
  assign skid_out_data  = skid_data_q;

endmodule
