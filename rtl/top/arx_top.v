`include "arx_defs.vh"

module arx_top #(
    parameter integer LANES = 144
) (
    input  wire                                  rx_clk,
    input  wire                                  rx_rst_n,
    input  wire                                  pclk,
    input  wire                                  presetn,
    input  wire [     LANES*`ARX_SAMPLE_W-1:0]    s_adc_data,
    input  wire                                  sig_det,
    input  wire                                  s_apb_psel,
    input  wire                                  s_apb_penable,
    input  wire                                  s_apb_pwrite,
    input  wire [                        11:0]    s_apb_paddr,
    input  wire [                        31:0]    s_apb_pwdata,
    input  wire [                         3:0]    s_apb_pstrb,
    input  wire [                         2:0]    s_apb_pprot,
    output wire [                        31:0]    s_apb_prdata,
    output wire                                  s_apb_pready,
    output wire                                  s_apb_pslverr,
    output wire [              `ARX_CODE_W-1:0]    m_pi_code,
    output wire [`ARX_SLICES*`ARX_TRIM_W-1:0]      m_skew_trim,
    output wire [        LANES*`ARX_SYM_W-1:0]    m_rx_data,
    output wire [        LANES*`ARX_REL_W-1:0]    m_rx_rel,
    output wire                                  m_rx_valid,
    output wire                                  irq
);

endmodule
