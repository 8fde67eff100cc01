`include "arx_defs.vh"

module arx_tical_reduce #(
    parameter integer ITEMS = 6,
    parameter integer ABS_W = 13,
    parameter integer ABS_SUM_W = 16,
    parameter integer MATCH_W = 9,
    parameter integer MATCH_SUM_W = 12
) (
    input  wire                           clk,
    input  wire [        ITEMS*ABS_W-1:0] s_abs,
    input  wire [ITEMS*`ARX_SAMPLE_W-1:0] s_peak,
    input  wire [      ITEMS*MATCH_W-1:0] s_match,
    output wire [          ABS_SUM_W-1:0] m_abs,
    output wire [      `ARX_SAMPLE_W-1:0] m_peak,
    output wire [        MATCH_SUM_W-1:0] m_match
);

  localparam integer SAMPLE_W = `ARX_SAMPLE_W;

  reg [ABS_SUM_W-1:0] abs_sum_reg;
  reg [SAMPLE_W-1:0] peak_max_reg;
  reg [MATCH_SUM_W-1:0] match_sum_reg;

  // sum of magnitudes, peak and signed sum of matches
  reg [ABS_SUM_W-1:0] abs_sum_next;
  reg [SAMPLE_W-1:0] peak_max_next;
  reg [MATCH_SUM_W-1:0] match_sum_next;

  always @(*) begin : reduce
    integer index;
    reg [MATCH_W-1:0] value;

    abs_sum_next   = {ABS_SUM_W{1'b0}};
    peak_max_next  = {SAMPLE_W{1'b0}};
    match_sum_next = {MATCH_SUM_W{1'b0}};
    for (index = 0; index < ITEMS; index = index + 1) begin
      abs_sum_next = abs_sum_next + {{(ABS_SUM_W - ABS_W) {1'b0}}, s_abs[index*ABS_W+:ABS_W]};
      if (s_peak[index*SAMPLE_W+:SAMPLE_W] > peak_max_next) begin
        peak_max_next = s_peak[index*SAMPLE_W+:SAMPLE_W];
      end
      value = s_match[index*MATCH_W+:MATCH_W];
      match_sum_next = match_sum_next + {{(MATCH_SUM_W - MATCH_W) {value[MATCH_W-1]}}, value};
    end
  end

  always @(posedge clk) begin
    abs_sum_reg   <= abs_sum_next;
    peak_max_reg  <= peak_max_next;
    match_sum_reg <= match_sum_next;
  end

  assign m_abs   = abs_sum_reg;
  assign m_peak  = peak_max_reg;
  assign m_match = match_sum_reg;

endmodule
