# settings shared with synthesis
include $(ARX_ROOT)/syn/common.mk

# top parameters from the calling make, and a flat netlist whatever the caller's environment says
export VERILOG_TOP_PARAMS = $(ARX_PARAMS)
export SYNTH_HIERARCHICAL = 0
