// Register slice keeps every beat, in order, exactly once
module fv_skid #(
    parameter integer WIDTH = 8
) (
    input wire clk,
    input wire rst_n,

    input wire             fv_in_valid,
    input wire [WIDTH-1:0] fv_in_data,
    input wire             fv_out_ready,
    input wire             fv_watch
);

  localparam integer COUNT_W = 4;

  wire             fv_in_ready;
  wire             fv_out_valid;
  wire [WIDTH-1:0] fv_out_data;

  erm_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_in_valid (fv_in_valid),
      .skid_in_ready (fv_in_ready),
      .skid_in_data  (fv_in_data),
      .skid_out_valid(fv_out_valid),
      .skid_out_ready(fv_out_ready),
      .skid_out_data (fv_out_data)
  );

  // Reset in the first cycle only
  reg fv_first = 1'b1;

  always @(posedge clk) begin
    fv_first <= 1'b0;
  end

  always @* begin
    assume (rst_n == !fv_first);
  end

  // Beats in and out, and one watched beat chosen by the solver
  wire fv_in_fire = fv_in_valid & fv_in_ready;
  wire fv_out_fire = fv_out_valid & fv_out_ready;

  reg [COUNT_W-1:0] fv_in_count;
  reg [COUNT_W-1:0] fv_out_count;
  reg fv_armed;
  reg fv_watched;
  reg [COUNT_W-1:0] fv_watch_count;
  reg [WIDTH-1:0] fv_watch_data;
  reg fv_past_valid;
  reg fv_past_held;
  reg [WIDTH-1:0] fv_past_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_in_count <= {COUNT_W{1'b0}};
      fv_out_count <= {COUNT_W{1'b0}};
      fv_armed <= 1'b1;
      fv_watched <= 1'b0;
      fv_past_valid <= 1'b0;
    end else begin
      fv_in_count  <= fv_in_count + {{(COUNT_W - 1) {1'b0}}, fv_in_fire};
      fv_out_count <= fv_out_count + {{(COUNT_W - 1) {1'b0}}, fv_out_fire};
      if (fv_armed && fv_watch && fv_in_fire) begin
        fv_armed <= 1'b0;
        fv_watched <= 1'b1;
        fv_watch_count <= fv_in_count;
        fv_watch_data <= fv_in_data;
      end
      if (fv_watched && fv_out_fire && fv_out_count == fv_watch_count) begin
        fv_watched <= 1'b0;
      end
      fv_past_valid <= 1'b1;
    end
    fv_past_held <= fv_out_valid & ~fv_out_ready;
    fv_past_data <= fv_out_data;
  end

  wire [COUNT_W-1:0] fv_inside = fv_in_count - fv_out_count;
  wire [COUNT_W-1:0] fv_watch_ahead = fv_watch_count - fv_out_count;

  // Nothing lost or duplicated, and the entry is the only storage
  always @* begin
    if (rst_n) begin
      assert (fv_inside == {{(COUNT_W - 1) {1'b0}}, fv_out_valid});
    end
  end

  // The watched beat leaves in its own place with its own data
  always @* begin
    if (rst_n && fv_watched) begin
      assert (fv_watch_ahead <= {{(COUNT_W - 1) {1'b0}}, fv_out_valid});
      if (fv_out_valid && fv_out_count == fv_watch_count) begin
        assert (fv_out_data == fv_watch_data);
      end
    end
  end

  // A held beat stays on the output, and ready is low only while it is held
  always @* begin
    if (rst_n && fv_past_valid && fv_past_held) begin
      assert (fv_out_valid);
      assert (fv_out_data == fv_past_data);
    end
    if (rst_n) begin
      assert (fv_in_ready == (!fv_out_valid || fv_out_ready));
    end
  end

  // Stall, pass-through, and the watched beat leaving after a stall
  always @* begin
    if (rst_n) begin
      cover (fv_past_held && fv_in_valid && !fv_in_ready);
      cover (fv_in_fire && fv_out_fire);
      cover (fv_past_held && fv_out_fire && fv_watched && fv_out_count == fv_watch_count);
    end
  end

endmodule
