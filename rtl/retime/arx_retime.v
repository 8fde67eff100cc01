`include "arx_defs.vh"

module arx_retime #(
    parameter integer LANES = 144
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [            LANES*`ARX_Y_W-1:0]  s_data,
    input  wire                                  s_valid,
    input  wire [          LANES*`ARX_SYM_W-1:0]  s_dec,
    input  wire [                `ARX_TED_W-1:0]  s_ted,
    input  wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0]     level,
    input  wire                                  enable,
    input  wire [        `ARX_RETIME_GAIN_W-1:0]  cfg_gain,
    input  wire [              `ARX_SHIFT_W-1:0]  cfg_shift,
    output wire [            LANES*`ARX_Y_W-1:0]  m_data,
    output wire                                  m_valid
);

endmodule
