export PLATFORM = asap7
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# unit, lane count and repository root come from the calling make
export DESIGN_NAME = $(ARX_UNIT)
export DESIGN_NICKNAME = $(ARX_NAME)
export VERILOG_TOP_PARAMS = LANES $(ARX_LANES)
# a unit reads its own folder and the common cells, the top reads the whole list
ARX_LIST = $(shell grep -v '^+' $(ARX_ROOT)/rtl/arx_rx.f)
ARX_UNIT_DIR = rtl/$(patsubst arx_%,%,$(ARX_UNIT))
ARX_SOURCES = $(if $(filter arx_top,$(ARX_UNIT)),$(ARX_LIST),$(filter rtl/common/% $(ARX_UNIT_DIR)/%,$(ARX_LIST)))
export VERILOG_FILES = $(addprefix $(ARX_ROOT)/,$(ARX_SOURCES))
export VERILOG_INCLUDE_DIRS = $(ARX_ROOT)/rtl/include
export SDC_FILE = $(ARX_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# the equalizer unrolls its partial products in procedural loops, past the frontend's default limit
export SYNTH_SLANG_ARGS = --unroll-limit=1000000
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL ?= 0

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
