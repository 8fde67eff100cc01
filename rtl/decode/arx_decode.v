`include "arx_defs.vh"

module arx_decode #(
    parameter integer LANES = 144
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [LANES*`ARX_SYM_W-1:0]          s_dec,
    input  wire [LANES*`ARX_REL_W-1:0]          s_rel,
    input  wire                                s_valid,
    input  wire                                link_up,
    input  wire                                cfg_precode,
    input  wire                                cfg_bit_swap,
    output wire [LANES*`ARX_SYM_W-1:0]          m_data,
    output wire [LANES*`ARX_REL_W-1:0]          m_rel,
    output wire                                m_valid
);

endmodule
