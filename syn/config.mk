DORL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DORL_MACROS := $(shell cat $(DORL_ROOT)/syn/ram_macros.list)

export PLATFORM = asap7
export DESIGN_NAME = dorl_top
export DESIGN_NICKNAME = dorl_ring_pnr

# ring build at the pnr size
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES := $(addprefix $(DORL_ROOT)/,$(shell cd $(DORL_ROOT) && \
	awk '/^-f /{while ((getline line < $$2) > 0) print line; next} {print}' rtl/ring.f))
export VERILOG_INCLUDE_DIRS = $(DORL_ROOT)/rtl/lib
export VERILOG_DEFINES = -DDORL_PNR -DDORL_MACROS
export SDC_FILE = $(DORL_ROOT)/syn/dorl.sdc
export PRE_FLOORPLAN_TCL = $(DORL_ROOT)/syn/pre_place.tcl
export PRE_GLOBAL_PLACE_TCL = $(DORL_ROOT)/syn/pre_place.tcl

# The GF(2^9) inverse table in dorl_ecc_cor is a 512 x 9 constant ROM that becomes logic.
# Every RAM above 4096 bits is a macro, and the limit is raised only to admit that table.
export SYNTH_MEMORY_MAX_BITS = 4608

# RAM macros
export ADDITIONAL_LEFS = $(foreach m,$(DORL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(DORL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE =

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export MACRO_PLACE_HALO = 2 2

# Rows stop 3 um from a macro. Macros placed 5.3 um apart otherwise leave a 1.3 um strip of rows
# between their 2 um halos that the power grid cannot reach.
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3
export PLACE_DENSITY = 0.55

export NUM_CORES ?= 4
