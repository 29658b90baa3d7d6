// Random value r of stochastic rounding for one lane of one stage. The seed
// XOR the lane's position goes through four rounds of a constant add and a
// rotate-XOR mix, two in P1 and two in P2, so r is registered for P3. Each
// step register holds sr beside its word under one parity bit, and the parity
// is checked in the step that reads it.
module erm_sr_lp (
    input wire clk,

    // Step valids
    input wire sr_valid_p1,
    input wire sr_valid_p2,
    input wire sr_valid_p3,

    // Position, tied off by the stage
    input wire [2:0] sr_stage,
    input wire [3:0] sr_lane,

    // Row fields, P1
    input wire        sr_en_p1,
    input wire [15:0] sr_seed_p1,
    input wire [ 2:0] sr_row_p1,

    // Random value for the rounding
    output reg        sr_en_p3,
    output reg [15:0] sr_rand_p3,

    // Parity checks
    output wire sr_chk_p2,
    output wire sr_chk_p3
);

  `include "erm_dpas_defs.vh"

  localparam integer POS_W = 10;

  function automatic [ERM_SR_W-1:0] mix_round;
    input [ERM_SR_W-1:0] word;
    input [ERM_SR_W-1:0] key;
    reg [ERM_SR_W-1:0] sum;
    begin
      sum = word + key;
      mix_round = sum
          ^ {sum[ERM_SR_W-1-ERM_SR_ROT_A:0], sum[ERM_SR_W-1-:ERM_SR_ROT_A]}
          ^ {sum[ERM_SR_W-1-ERM_SR_ROT_B:0], sum[ERM_SR_W-1-:ERM_SR_ROT_B]};
    end
  endfunction

  // Rounds 0 and 1
  wire [POS_W-1:0] sr_pos = {sr_lane, sr_stage, sr_row_p1};
  wire [ERM_SR_W-1:0] sr_start_p1 = sr_seed_p1 ^ {{(ERM_SR_W - POS_W) {1'b0}}, sr_pos};
  wire [ERM_SR_W-1:0] sr_mix_p1 = mix_round(mix_round(sr_start_p1, ERM_SR_K0), ERM_SR_K1);

  reg sr_en_p2;
  reg [ERM_SR_W-1:0] sr_mix_p2;
  reg sr_par_p2;

  always @(posedge clk) begin
    if (sr_valid_p1) begin
      sr_en_p2  <= sr_en_p1;
      sr_mix_p2 <= sr_mix_p1;
      sr_par_p2 <= ^{sr_en_p1, sr_mix_p1};
    end
  end

  assign sr_chk_p2 = sr_valid_p2 & ^{sr_en_p2, sr_mix_p2, sr_par_p2};

  // Rounds 2 and 3
  wire [ERM_SR_W-1:0] sr_rand_p2 = mix_round(mix_round(sr_mix_p2, ERM_SR_K2), ERM_SR_K3);

  reg sr_par_p3;

  always @(posedge clk) begin
    if (sr_valid_p2) begin
      sr_en_p3   <= sr_en_p2;
      sr_rand_p3 <= sr_rand_p2;
      sr_par_p3  <= ^{sr_en_p2, sr_rand_p2};
    end
  end

  assign sr_chk_p3 = sr_valid_p3 & ^{sr_en_p3, sr_rand_p3, sr_par_p3};

endmodule
