// LP stage unit testbench, 2 lanes at stage 2, driven from the ports

module tb_stage_lp;

  `include "erm_dpas_defs.vh"

stage_bench #(
      .VARIANT      (ERM_VARIANT_LP),
      .LANES        (2),
      .LANE_W       (32),
      .A_W          (ERM_A_W_LP),
      .M_LAT        (ERM_M_LAT_LP),
      .STAGE        (2),
      .COUNT_DEFAULT(3000),
      .BENCH        ("stage_lp"),
      .FILE_LIST    ("rtl/erm_dpas_lp.f")
  ) bench ();

endmodule
