# OpenROAD flow configuration of one synthesis part, named by ERM_PART
ERM_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
ERM_PART ?= lp_stage

export PLATFORM = asap7
export DESIGN_NICKNAME = erm_$(ERM_PART)

ifeq ($(ERM_PART),lp_stage)
  ERM_LANES ?= 4
  export DESIGN_NAME = erm_syn_stage
  export VERILOG_TOP_PARAMS = VARIANT 0 LANES $(ERM_LANES)
  ERM_FILE_LIST = $(ERM_ROOT)/rtl/erm_dpas_lp.f
  ERM_WRAPPER = $(ERM_ROOT)/syn/erm_syn_stage.v
else ifeq ($(ERM_PART),dp_stage)
  ERM_LANES ?= 1
  export DESIGN_NAME = erm_syn_stage
  export VERILOG_TOP_PARAMS = VARIANT 1 LANES $(ERM_LANES)
  ERM_FILE_LIST = $(ERM_ROOT)/rtl/erm_dpas_dp.f
  ERM_WRAPPER = $(ERM_ROOT)/syn/erm_syn_stage.v
  export ERM_STA_THROUGH = u_triple
  # The path from the cut input stg_p_in into the aligner of the lane cell
  # loses slack in routing, so the repair after placement, clock tree and
  # global routing aims at 20 ps
  export SETUP_SLACK_MARGIN = 20
  # Keeps the 3B adder as its own module so that its cells can be counted
  export SYNTH_MINIMUM_KEEP_SIZE = 100
else ifeq ($(ERM_PART),ctl)
  # The layout part is the LP build, the DP one is synthesized for the gate-level test
  ERM_VARIANT ?= 0
  ERM_LANES ?= 16
  export DESIGN_NAME = erm_ctl
  export VERILOG_TOP_PARAMS = VARIANT $(ERM_VARIANT) LANES $(ERM_LANES)
  ERM_FILE_LIST = $(ERM_ROOT)/rtl/erm_dpas_$(if $(filter 1,$(ERM_VARIANT)),dp,lp).f
  ERM_WRAPPER =
  # The framing's done and bad pulses move the fill pointers in the cycle a
  # beat is taken, so the operand inputs reach the sequencer's voted state
  export ERM_STA_PORTS = s_a_t*:sbuf_adone s_a_t*:sbuf_abad s_b_t*:sbuf_bdone \
    s_b_t*:sbuf_bbad s_c_t*:sbuf_cdone s_c_t*:sbuf_cbad
  # About 4,600 port bits. At 35% the die edge held six pins a micron on one
  # layer a side and global routing overflowed at the edges, so the pins
  # take two layers a side and the die is larger.
  export CORE_UTILIZATION = 25
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
  # The register files have about 100 M4 pins on each side edge. With 2 um
  # halos the channel between two of them overflowed M5 in global routing,
  # so the channels are wider. A last overflow is left to the detailed
  # router, and the check after routing fails on any unrouted net or DRC.
  export MACRO_PLACE_HALO = 6 4
  export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 -allow_congestion
  export SKIP_INCREMENTAL_REPAIR = 1
  # Without the repair after global routing, the routed wires left 1 ps of
  # hold violation at BC on register-file data pins, so hold is fixed with
  # margin at clock tree synthesis
  export HOLD_SLACK_MARGIN = 10
else ifeq ($(ERM_PART),cell_lp)
  export DESIGN_NAME = erm_cell_lp
  ERM_FILE_LIST = $(ERM_ROOT)/rtl/erm_dpas_lp.f
else ifeq ($(ERM_PART),cell_dp)
  export DESIGN_NAME = erm_cell_dp
  ERM_FILE_LIST = $(ERM_ROOT)/rtl/erm_dpas_dp.f
else ifeq ($(ERM_PART),lp_top)
  # Full-size tops keep the lane cell as a black box, timed by its model
  export DESIGN_NAME = erm_dpas
  export VERILOG_TOP_PARAMS = VARIANT 0 LANES 16
  ERM_FILE_LIST = $(ERM_ROOT)/rtl/erm_dpas_lp.f
  ERM_WRAPPER = $(ERM_ROOT)/rtl/erm_dpas.v
  export SYNTH_BLACKBOXES = erm_cell_lp
  export SYNTH_CANONICALIZE_TCL = $(ERM_ROOT)/syn/blackbox_cost.tcl
else ifeq ($(ERM_PART),dp_top)
  export DESIGN_NAME = erm_dpas
  export VERILOG_TOP_PARAMS = VARIANT 1 LANES 4
  ERM_FILE_LIST = $(ERM_ROOT)/rtl/erm_dpas_dp.f
  ERM_WRAPPER = $(ERM_ROOT)/rtl/erm_dpas.v
  export SYNTH_BLACKBOXES = erm_cell_dp
  export SYNTH_CANONICALIZE_TCL = $(ERM_ROOT)/syn/blackbox_cost.tcl
else
  $(error Unknown ERM_PART $(ERM_PART))
endif

# RTL of the build without its top, plus the part's wrapper if it has one
export VERILOG_FILES = $(addprefix $(ERM_ROOT)/,$(filter-out +% %/erm_dpas.v,$(shell cat $(ERM_FILE_LIST)))) \
	$(ERM_WRAPPER)
export VERILOG_INCLUDE_DIRS = $(ERM_ROOT)/rtl
export VERILOG_DEFINES = -D ERM_RAM_MACRO
export SDC_FILE = $(ERM_ROOT)/syn/erm_syn.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =

# Register-file macros for the arrays over 4,096 bits
ERM_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(ERM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ERM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO ?= 2 2

# Slow corner for synthesis and timing, fast corner kept for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement of the layout runs
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export TNS_END_PERCENT = 100

# The DP stage part is at the memory limit of a 24 GB machine, so its
# placement is neither routability- nor timing-driven
ifeq ($(ERM_PART),dp_stage)
  export GPL_ROUTABILITY_DRIVEN ?= 0
  export GPL_TIMING_DRIVEN ?= 0
endif
