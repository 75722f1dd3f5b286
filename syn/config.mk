# OpenROAD flow configuration

# Block to build
# full is the whole controller, synthesized and timed after floorplan (make synth). The
# layout (make pnr) runs on the guardian, on the message handler with 32 buffers and on each
# unit of the protocol engine, and reduced is the whole controller with 32 buffers, see the
# README.
export STG_BLOCK ?= full

export DESIGN_NICKNAME = stg_ttcc
export PLATFORM = ihp-sg13g2

# Units of the protocol engine, each laid out alone at full size with its submodules
STG_ENGINE_UNITS = time_base clock_sync media_access poc membership frame_proc chan_dec \
  chan_enc host_if

# The flow passes VERILOG_TOP_PARAMS to read_slang as -G, which sets the buffer count of the
# top module.
ifeq ($(STG_BLOCK),guardian)
  export DESIGN_NAME = stg_guardian
else ifeq ($(STG_BLOCK),msg_handler)
  export DESIGN_NAME = stg_msg_handler
  export VERILOG_TOP_PARAMS = Buffers 32
  # Seven SRAM macros along the top and bottom edges of a wide core, ports on the sides
  export MACRO_PLACEMENT_TCL = $(STG_ROOT)/syn/msg_handler_macros.tcl
  export CORE_ASPECT_RATIO = 0.6
  export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
else ifneq ($(filter $(STG_BLOCK),$(STG_ENGINE_UNITS)),)
  export DESIGN_NAME = stg_$(STG_BLOCK)
else ifeq ($(STG_BLOCK),reduced)
  export DESIGN_NAME = stg_ttcc
  export VERILOG_TOP_PARAMS = MsgBuffers 32
else
  export DESIGN_NAME = stg_ttcc
endif

# Sources
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(shell sed -e '/^+incdir/d' -e 's#$${STG_ROOT}#$(STG_ROOT)#' $(STG_ROOT)/rtl/stg_ttcc.f)
export VERILOG_INCLUDE_DIRS = $(STG_ROOT)/rtl
export VERILOG_DEFINES = -D SYNTHESIS -D STG_SRAM_MACRO
export SDC_FILE = $(STG_ROOT)/syn/constraints.sdc

# Synthesis
# Keep the hierarchy so that cells and paths can be counted per unit.
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export NUM_CORES ?= 2

# Message RAM data and check bit, transient and host buffer macros
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_1024x32_c2_bm_bist RM_IHPSG13_1P_1024x8_c2_bm_bist \
  RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_256x32_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)

# Floorplan
# Keep the utilization low because placement must leave a halo around each SRAM macro.
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO ?= 1

# Power grid
export PDN_TCL = $(STG_ROOT)/syn/pdn.tcl

# Sign-off figures per corner and clock, read by scripts/timing_report.sh
export POST_FINAL_REPORT_TCL = $(STG_ROOT)/syn/signoff_report.tcl
