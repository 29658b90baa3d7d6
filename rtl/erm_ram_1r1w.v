// Behavioral array in simulation, register-file macros in synthesis
module erm_ram_1r1w #(
    parameter integer DEPTH = 80,
    parameter integer WIDTH = 288,
    parameter integer AW = 7
) (
    input wire clk,

    input wire             ram_we,
    input wire [AW-1:0]    ram_waddr,
    input wire [WIDTH-1:0] ram_wdata,

    input  wire             ram_re,
    input  wire [AW-1:0]    ram_raddr,
    output wire [WIDTH-1:0] ram_rdata
);

  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
  reg [WIDTH-1:0] ram_q;

  always @(posedge clk) begin
    if (ram_we) begin
      ram_mem[ram_waddr] <= ram_wdata;
    end
  end

  // Read before write on a same-address collision
  always @(posedge clk) begin
    if (ram_re) begin
      ram_q <= ram_mem[ram_raddr];
    end
  end

  assign ram_rdata = ram_q;

endmodule
