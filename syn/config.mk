# settings shared with layout
include $(ARX_ROOT)/syn/common.mk

# lane count from the calling make, hierarchy from the caller's environment
export VERILOG_TOP_PARAMS = LANES $(ARX_LANES)
export SYNTH_HIERARCHICAL ?= 0
