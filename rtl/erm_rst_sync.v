// Reset synchronizer, asserted asynchronously and released at the second edge
module erm_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg rst_a_meta;
  reg rst_a_sync;
  reg rst_b_meta;
  reg rst_b_sync;
  reg rst_c_meta;
  reg rst_c_sync;

  // One block per chain with keep, because synthesis merges identical chains
  // that share a block
  (* keep *)
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_a_meta <= 1'b0;
      rst_a_sync <= 1'b0;
    end else begin
      rst_a_meta <= 1'b1;
      rst_a_sync <= rst_a_meta;
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_b_meta <= 1'b0;
      rst_b_sync <= 1'b0;
    end else begin
      rst_b_meta <= 1'b1;
      rst_b_sync <= rst_b_meta;
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_c_meta <= 1'b0;
      rst_c_sync <= 1'b0;
    end else begin
      rst_c_meta <= 1'b1;
      rst_c_sync <= rst_c_meta;
    end
  end

  // Majority of three chains, so one upset flop neither asserts nor holds the
  // reset. It does not glitch when one chain changes alone or when all three
  // rise together at release.
  assign rst_n_out = (rst_a_sync & rst_b_sync) | (rst_a_sync & rst_c_sync) |
      (rst_b_sync & rst_c_sync);

endmodule
