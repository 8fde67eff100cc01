`include "arx_defs.vh"

module arx_ffe #(
    parameter integer LANES = 144
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [         LANES*`ARX_SAMPLE_W-1:0] s_data,
    input  wire                                   s_valid,
    input  wire [`ARX_TAPS*`ARX_COEF_W-1:0]          coef_shadow,
    input  wire                                   coef_commit,
    output wire [`ARX_TAPS*`ARX_COEF_W-1:0]          coef_active,
    output wire [              LANES*`ARX_Y_W-1:0] m_data,
    output wire                                   m_valid
);

endmodule
