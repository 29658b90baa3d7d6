// DP stage unit testbench, 3 lanes at stage 5, driven from the ports

module tb_stage;

  `include "erm_dpas_defs.vh"

stage_bench #(
      .VARIANT      (ERM_VARIANT_DP),
      .LANES        (3),
      .LANE_W       (64),
      .A_W          (ERM_A_W_DP),
      .M_LAT        (ERM_M_LAT_DP),
      .STAGE        (5),
      .COUNT_DEFAULT(3000),
      .BENCH        ("stage"),
      .FILE_LIST    ("rtl/erm_dpas_dp.f")
  ) bench ();

endmodule
