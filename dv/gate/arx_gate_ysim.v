`include "arx_defs.vh"

module arx_gate_ysim #(
    parameter integer LANES = 72
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    output reg                                    seen_valid,
    output reg                                    seen_irq,
    output reg  [                `ARX_CODE_W-1:0] seen_code,
    output reg  [`ARX_SLICES*`ARX_TRIM_W-1:0] seen_trim,
    output reg                                    seen_ready,
    output reg                                    seen_slverr
);

  wire m_rx_valid;
  wire irq;
  wire [`ARX_CODE_W-1:0] m_pi_code;
  wire [`ARX_SLICES*`ARX_TRIM_W-1:0] m_skew_trim;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire [31:0] s_apb_prdata;
  wire [LANES*`ARX_SYM_W-1:0] m_rx_data;
  wire [LANES*`ARX_REL_W-1:0] m_rx_rel;

  // both clocks and both resets from one pin, the other inputs idle
  arx_top u_dut (
      .rx_clk       (clk),
      .rx_rst_n     (rst_n),
      .pclk         (clk),
      .presetn      (rst_n),
      .s_adc_data   ({LANES * `ARX_SAMPLE_W{1'b0}}),
      .sig_det      (1'b0),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  (12'd0),
      .s_apb_pwdata (32'd0),
      .s_apb_pstrb  (4'd0),
      .s_apb_pprot  (3'd0),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_pi_code    (m_pi_code),
      .m_skew_trim  (m_skew_trim),
      .m_rx_data    (m_rx_data),
      .m_rx_rel     (m_rx_rel),
      .m_rx_valid   (m_rx_valid),
      .irq          (irq)
  );

  always @(posedge clk) begin
    seen_valid  <= m_rx_valid;
    seen_irq    <= irq;
    seen_code   <= m_pi_code;
    seen_trim   <= m_skew_trim;
    seen_ready  <= s_apb_pready;
    seen_slverr <= s_apb_pslverr;
  end

endmodule
