`timescale 1ns / 10ps
`include "arx_defs.vh"

module arx_gate_reset_tb;

  parameter integer LANES = 36;
  parameter integer RESET_CYCLES = 16;
  parameter integer RUN_CYCLES = 64;

  localparam integer TRIM_BITS = `ARX_SLICES * `ARX_TRIM_W;
  localparam real RX_HALF = 1.355;
  localparam real P_HALF = 5.0;

  reg rx_clk;
  reg rx_rst_n;
  reg pclk;
  reg presetn;

  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire [`ARX_CODE_W-1:0] m_pi_code;
  wire [TRIM_BITS-1:0] m_skew_trim;
  wire [LANES*`ARX_SYM_W-1:0] m_rx_data;
  wire [LANES*`ARX_REL_W-1:0] m_rx_rel;
  wire m_rx_valid;
  wire irq;

  // inputs held at known idle values, flops and RAM words left unknown
  arx_top u_dut (
      .rx_clk       (rx_clk),
      .rx_rst_n     (rx_rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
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

  initial rx_clk = 1'b0;
  always #(RX_HALF) rx_clk = ~rx_clk;

  initial pclk = 1'b0;
  always #(P_HALF) pclk = ~pclk;

  integer unknown_total;

  task check_known;
    input [8*16-1:0] name;
    input [TRIM_BITS-1:0] value;
    input integer width;
    integer bit_index;
    integer unknown;
    begin
      unknown = 0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] === 1'bx || value[bit_index] === 1'bz) begin
          unknown = unknown + 1;
        end
      end
      if (unknown != 0) begin
        $display("FAIL %0s: %0d of %0d bits unknown, %b", name, unknown, width, value);
      end else begin
        $display("known %0s: %0d bits, %h", name, width, value);
      end
      unknown_total = unknown_total + unknown;
    end
  endtask

  // pclk is the slower clock, so counting its edges covers both domains
  initial begin
    unknown_total = 0;
    rx_rst_n = 1'b0;
    presetn = 1'b0;
    repeat (RESET_CYCLES) @(posedge pclk);
    @(negedge rx_clk);
    rx_rst_n = 1'b1;
    @(negedge pclk);
    presetn = 1'b1;
    repeat (RUN_CYCLES) @(posedge pclk);
    @(negedge rx_clk);

    check_known("m_rx_valid", {{TRIM_BITS - 1{1'b0}}, m_rx_valid}, 1);
    check_known("irq", {{TRIM_BITS - 1{1'b0}}, irq}, 1);
    check_known("m_pi_code", {{TRIM_BITS - `ARX_CODE_W{1'b0}}, m_pi_code}, `ARX_CODE_W);
    check_known("m_skew_trim", m_skew_trim, TRIM_BITS);
    check_known("s_apb_pready", {{TRIM_BITS - 1{1'b0}}, s_apb_pready}, 1);
    check_known("s_apb_pslverr", {{TRIM_BITS - 1{1'b0}}, s_apb_pslverr}, 1);

    if (unknown_total == 0) begin
      $display("RESULT PASS");
    end else begin
      $display("RESULT FAIL, %0d unknown bits", unknown_total);
    end
    $finish;
  end

  // a run that stalls before the check has no verdict line
  initial begin
    #((RESET_CYCLES + RUN_CYCLES + 16) * 4.0 * P_HALF);
    $display("RESULT FAIL, the check point was not reached");
    $finish;
  end

endmodule
