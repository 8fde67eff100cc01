`include "arx_defs.vh"

module arx_slicer #(
    parameter integer LANES = 144
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire [                 LANES*`ARX_Y_W-1:0]     s_data,
    input  wire                                        s_valid,
    input  wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0]            level,
    input  wire [                  `ARX_RHO_W-1:0]        rho,
    output wire [`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_expected,
    output wire [               LANES*`ARX_SYM_W-1:0]     m_dec,
    output wire [               LANES*`ARX_ERR_W-1:0]     m_err,
    output wire                                        m_valid,
    output wire [                  `ARX_COUNT_W-1:0]     m_trans,
    output wire [                 `ARX_ERRSUM_W-1:0]     m_err_sum
);

endmodule
