# ORFS configuration of one Lawndale-BF layout run on IHP SG13G2. UNIT names the top module
# and NUM_CHANNELS its size (empty for a unit without the parameter). syn/pnr/run.sh adds
# the die and core areas that syn/pnr/floorplan.py plans after synthesis.
export LBF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

ifeq ($(strip $(UNIT)),)
$(error UNIT is not set, name the top module of the run (UNIT=lbf_packer))
endif

export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME ?= $(patsubst lbf_%,%,$(UNIT))$(NUM_CHANNELS)
export WORK_HOME       ?= $(LBF_ROOT)/build/pnr/$(DESIGN_NICKNAME)

# SOURCES
LBF_SOURCES := $(filter-out +incdir%,$(shell cat $(LBF_ROOT)/rtl/lbf.f))
export VERILOG_FILES        = $(addprefix $(LBF_ROOT)/,$(LBF_SOURCES))
export VERILOG_INCLUDE_DIRS = $(LBF_ROOT)/rtl
export VERILOG_DEFINES      = -D LBF_SG13G2_MACROS
ifneq ($(strip $(NUM_CHANNELS)),)
export VERILOG_TOP_PARAMS   = NUM_CHANNELS $(NUM_CHANNELS)
endif
export SDC_FILE             = $(LBF_ROOT)/syn/pnr/layout.sdc
export LBF_TOP              = $(UNIT)

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1

# SRAM MACROS
# Every macro that lbf_sram_1p and lbf_sram_2p can instantiate. The 64-row two-port macros
# have no BIST ports and so no _bm_bist suffix. A missing view of any corner stops the run
# when this file is read, before synthesis starts.
LBF_SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
LBF_SRAM_NAMES := RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x8_c3_bm_bist \
                  RM_IHPSG13_1P_256x16_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist \
                  RM_IHPSG13_1P_256x48_c2_bm_bist RM_IHPSG13_1P_256x64_c2_bm_bist \
                  RM_IHPSG13_1P_1024x8_c2_bm_bist RM_IHPSG13_1P_1024x16_c2_bm_bist \
                  RM_IHPSG13_1P_1024x32_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
                  RM_IHPSG13_2P_64x22_c2 RM_IHPSG13_2P_64x32_c2 \
                  RM_IHPSG13_2P_256x8_c2_bm_bist RM_IHPSG13_2P_256x16_c2_bm_bist \
                  RM_IHPSG13_2P_256x32_c2_bm_bist
export ADDITIONAL_LEFS      = $(foreach m,$(LBF_SRAM_NAMES),$(LBF_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(LBF_SRAM_NAMES),$(LBF_SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(LBF_SRAM_NAMES),$(LBF_SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(LBF_SRAM_NAMES),$(LBF_SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(LBF_SRAM_NAMES),$(LBF_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
LBF_SRAM_FILES := $(ADDITIONAL_LEFS) $(ADDITIONAL_GDS) $(ADDITIONAL_SLOW_LIBS) \
                  $(ADDITIONAL_FAST_LIBS) $(ADDITIONAL_TYP_LIBS)
$(foreach f,$(LBF_SRAM_FILES),$(if $(wildcard $(f)),,$(error SRAM macro view $(f) not found)))
export CORNERS              = slow fast

# FLOORPLAN
export PDN_TCL             = $(LBF_ROOT)/syn/pnr/pdn.tcl
export MACRO_PLACE_HALO    = 20 20
export MACRO_PLACEMENT_TCL = $(LBF_ROOT)/syn/pnr/macro_place.tcl
export PLACE_DENSITY       = 0.60
export PRE_FLOORPLAN_TCL   = $(LBF_ROOT)/syn/pnr/pre_floorplan.tcl
export PRE_IO_PLACEMENT_TCL = $(LBF_ROOT)/syn/pnr/io_placement.tcl

# REPAIR AND ROUTE
export HOLD_SLACK_MARGIN           ?= 0.2
export LBF_MACRO_HOLD_MARGIN       ?= 0.5
export SKIP_CTS_REPAIR_TIMING       = 1
export POST_CTS_TCL                 = $(LBF_ROOT)/syn/pnr/post_cts.tcl
export MAX_REPAIR_ANTENNAS_ITER_GRT =
export POST_GLOBAL_ROUTE_TCL        = $(LBF_ROOT)/syn/pnr/post_global_route.tcl
# No repair after global routing. Its incremental routing stops with GRT-0183 in the
# installed OpenROAD.
export SKIP_INCREMENTAL_REPAIR     ?= 1
export NUM_CORES                   ?= $(shell nproc)
