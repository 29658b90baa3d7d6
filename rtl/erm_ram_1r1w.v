// One-read one-write RAM with a registered read
module erm_ram_1r1w #(
    parameter integer DEPTH = 80,
    parameter integer WIDTH = 288,
    parameter integer AW = 7
) (
    input wire clk,

    input wire             ram_we,
    input wire [   AW-1:0] ram_waddr,
    input wire [WIDTH-1:0] ram_wdata,

    input  wire             ram_re,
    input  wire [   AW-1:0] ram_raddr,
    output wire [WIDTH-1:0] ram_rdata
);

  // Array state at module scope, so testbenches can reach it in simulation
  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
  reg [WIDTH-1:0] ram_q;

  // Synthesis defines ERM_RAM_MACRO. Arrays over 4,096 bits then go to the
  // PDK register-file macros, and smaller ones stay in flops.
`ifdef ERM_RAM_MACRO
  localparam integer MACRO_MIN_BITS = 4097;
  localparam integer USE_MACRO = (DEPTH * WIDTH >= MACRO_MIN_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
`ifdef ERM_RAM_MACRO
      // Smallest macro deep enough, tiled across the width
      localparam integer MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
      localparam integer MACRO_W = (MACRO_DEPTH == 32) ? 46 : 64;
      localparam integer MACRO_AW = (MACRO_DEPTH == 32) ? 5 : (MACRO_DEPTH == 64) ? 6 : 7;
      localparam integer TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam integer PAD_W = TILES * MACRO_W;

      wire [PAD_W-1:0] ram_wdata_pad;
      wire [PAD_W-1:0] ram_rdata_pad;
      wire [MACRO_AW-1:0] ram_waddr_ext;
      wire [MACRO_AW-1:0] ram_raddr_ext;

      assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
      assign ram_waddr_ext = {{(MACRO_AW - AW) {1'b0}}, ram_waddr};
      assign ram_raddr_ext = {{(MACRO_AW - AW) {1'b0}}, ram_raddr};
      assign ram_rdata = ram_rdata_pad[WIDTH-1:0];

      genvar tile_idx;
      for (tile_idx = 0; tile_idx < TILES; tile_idx = tile_idx + 1) begin : g_tile
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (ram_re),
              .raddr_in (ram_raddr_ext),
              .rdata_out(ram_rdata_pad[tile_idx*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (ram_we),
              .waddr_in (ram_waddr_ext),
              .wdata_in (ram_wdata_pad[tile_idx*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (ram_re),
              .raddr_in (ram_raddr_ext),
              .rdata_out(ram_rdata_pad[tile_idx*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (ram_we),
              .waddr_in (ram_waddr_ext),
              .wdata_in (ram_wdata_pad[tile_idx*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (ram_re),
              .raddr_in (ram_raddr_ext),
              .rdata_out(ram_rdata_pad[tile_idx*MACRO_W+:MACRO_W]),
              .wclk     (clk),
              .wen_in   (ram_we),
              .waddr_in (ram_waddr_ext),
              .wdata_in (ram_wdata_pad[tile_idx*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end
`endif
    end else begin : g_array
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
    end
  endgenerate

endmodule
