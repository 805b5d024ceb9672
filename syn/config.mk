# Eufaula-CT on ASAP7: design settings for synthesis and the layout flow.

EUF_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7

export DESIGN_NAME = euf_top
export PLATFORM = asap7

# SOURCES
# The synthesis views in syn/asap7 take the place of the simulation models of the same name.
EUF_SYN_VIEWS = $(sort $(wildcard $(EUF_HOME)/syn/asap7/*.v))
EUF_RTL_FILES = $(addprefix $(EUF_HOME)/,$(filter %.v,$(shell cat $(EUF_HOME)/rtl/euf_top.f)))
export VERILOG_FILES = $(filter-out $(addprefix %/,$(notdir $(EUF_SYN_VIEWS))),$(EUF_RTL_FILES)) \
    $(EUF_SYN_VIEWS)
export VERILOG_INCLUDE_DIRS = $(EUF_HOME)/rtl/include
export SDC_FILE = $(EUF_HOME)/syn/euf_top.sdc
export VERILOG_TOP_PARAMS = MESH_X 4 MESH_Y 4 STG_BYTES 65536

# LAYOUT SIZE
# The layout flow takes the 2x2 array with 8 KB of staging per port, with the parameters of
# its file list.
EUF_PNR_PARAMS = $(shell sed -n 's/^-G\([A-Z_]*\)=\([0-9]*\)$$/\1 \2/p' $(EUF_HOME)/rtl/euf_top_2x2.f)

# MACROS
EUF_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(EUF_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(EUF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros come with one Liberty view, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SYNTHESIS
# The slow-corner cell libraries of the platform, in its own order, and its barred cells. The
# clock gate wrapper places its integrated gate by name, so the bar on ICG cells stays.
EUF_WC_CELL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_, \
    AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
    SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
EUF_TECH_LEF = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
EUF_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
