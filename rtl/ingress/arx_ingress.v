`include "arx_defs.vh"

module arx_ingress #(
    parameter integer LANES = 144
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [              LANES*`ARX_SAMPLE_W-1:0] s_data,
    input  wire                                      s_valid,
    input  wire [`ARX_SLICES*`ARX_OFFSET_W-1:0]         offset,
    input  wire [  `ARX_SLICES*`ARX_GAIN_W-1:0]         gain,
    output wire [              LANES*`ARX_SAMPLE_W-1:0] m_data,
    output wire                                      m_valid,
    output wire [                            LANES-1:0] m_sat,
    output wire [                   `ARX_COUNT_W-1:0] m_sat_count
);

endmodule
