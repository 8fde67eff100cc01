export PLATFORM = asap7
export CORNER = WC
# The slow corner is read first, because STA builds its timing graph from the first corner's cells.
# The platform's fast SIMPLE library adds an unconditional arc to each input of XOR2, XNOR2 and
# HAxp5, which the slow library lacks (STA-1111). Read in this order those arcs stay out of the
# graph, and the conditional arcs that both libraries share time every transition at both corners.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# unit and repository root come from the calling make
export DESIGN_NAME = $(ARX_UNIT)
export DESIGN_NICKNAME = $(ARX_NAME)
# Every run reads the whole design list and the frontend elaborates only what the top instantiates,
# so a unit can use modules from other folders.
ARX_SOURCES = $(filter %.v %.sv,$(shell cat $(ARX_ROOT)/rtl/arx_rx.f))
export VERILOG_FILES = $(addprefix $(ARX_ROOT)/,$(ARX_SOURCES))
export VERILOG_INCLUDE_DIRS = $(ARX_ROOT)/rtl/include
export SDC_FILE = $(ARX_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# the equalizer unrolls its partial products in procedural loops, and at 288 lanes the detector's
# constant tap functions take more steps, both past the frontend's default limits
export SYNTH_SLANG_ARGS = --unroll-limit=1000000 --max-constexpr-steps 10000000
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
# instances of one module and parameter set share one synthesized body
export SYNTH_CANONICALIZE_TCL = $(ARX_ROOT)/syn/merge_copies.tcl

# histogram RAMs, one-port macros of the platform
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
