`include "arx_defs.vh"

module arx_ingress #(
    parameter integer LANES = 144
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [      LANES*`ARX_SAMPLE_W-1:0] s_data,
    input  wire                                 s_valid,
    input  wire [`ARX_SLICES*`ARX_OFFSET_W-1:0] offset,
    input  wire [  `ARX_SLICES*`ARX_GAIN_W-1:0] gain,
    input  wire [`ARX_TAIL_LANES*`ARX_GAIN_W-1:0] gain_tail,
    output wire [      LANES*`ARX_SAMPLE_W-1:0] m_data,
    output wire                                 m_valid,
    output wire [                    LANES-1:0] m_sat,
    output wire [             `ARX_COUNT_W-1:0] m_sat_count
);

  localparam integer SHIFTED_W = `ARX_OFFSET_W + 1;
  localparam integer TAIL = `ARX_TAIL_LANES;
  localparam integer TAIL_FIRST = LANES - TAIL;
  localparam integer PRODUCT_W = SHIFTED_W + `ARX_GAIN_W + 1;
  localparam integer ROUND_SHIFT = `ARX_OFFSET_FRAC + `ARX_GAIN_FRAC;
  localparam integer ROUNDED_W = PRODUCT_W - ROUND_SHIFT;

  localparam [`ARX_SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(`ARX_SAMPLE_W - 1) {1'b0}}};
  localparam [`ARX_SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(`ARX_SAMPLE_W - 1) {1'b1}}};
  localparam [PRODUCT_W-1:0] ROUND_HALF = {
    {(PRODUCT_W - ROUND_SHIFT) {1'b0}}, 1'b1, {(ROUND_SHIFT - 1) {1'b0}}
  };

  reg  [LANES*`ARX_SAMPLE_W-1:0] sample_reg;
  reg                            valid_stage_reg;
  reg  [LANES*`ARX_SAMPLE_W-1:0] data_reg;
  reg  [              LANES-1:0] sat_reg;
  reg                            valid_reg;
  reg  [       `ARX_COUNT_W-1:0] count_reg;

  wire [LANES*`ARX_SAMPLE_W-1:0] data_next;
  wire [              LANES-1:0] sat_next;
  wire [       `ARX_COUNT_W-1:0] count_next;

  genvar lane;

  // adc input register
  always @(posedge clk) begin
    sample_reg <= s_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_stage_reg <= 1'b0;
    end else begin
      valid_stage_reg <= s_valid;
    end
  end

  // offset, gain, round and saturate
  //
  // The last TAIL lanes are the main-tap samples of the first lanes of the next equalized word, and
  // they take the tail gains, which lead the slice gains by one edge at a gain write. With LANES a
  // multiple of the 36 slices, as in arx_top, they are the lanes of slices 32 to 35.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer SLICE = lane % `ARX_SLICES;
      localparam integer TAIL_INDEX = lane - TAIL_FIRST;

      wire [`ARX_SAMPLE_W-1:0] sample = sample_reg[lane*`ARX_SAMPLE_W+:`ARX_SAMPLE_W];
      wire [`ARX_OFFSET_W-1:0] lane_offset = offset[SLICE*`ARX_OFFSET_W+:`ARX_OFFSET_W];
      wire [`ARX_GAIN_W-1:0] lane_gain;

      if (lane >= TAIL_FIRST) begin : g_tail
        assign lane_gain = gain_tail[TAIL_INDEX*`ARX_GAIN_W+:`ARX_GAIN_W];
      end else begin : g_slice
        assign lane_gain = gain[SLICE*`ARX_GAIN_W+:`ARX_GAIN_W];
      end

      wire signed [SHIFTED_W-1:0] scaled = $signed(
          {sample[`ARX_SAMPLE_W-1], sample, {`ARX_OFFSET_FRAC{1'b0}}}
      );
      wire signed [SHIFTED_W-1:0] shifted = scaled - $signed(
          {lane_offset[`ARX_OFFSET_W-1], lane_offset}
      );
      wire signed [PRODUCT_W-1:0] product = shifted * $signed({1'b0, lane_gain});
      // the fraction bits of the biased product only carry into the rounded result
      // verilator lint_off UNUSEDSIGNAL
      wire signed [PRODUCT_W-1:0] biased = product + $signed(ROUND_HALF);
      // verilator lint_on UNUSEDSIGNAL
      wire [ROUNDED_W-1:0] rounded = biased[PRODUCT_W-1:ROUND_SHIFT];

      wire clamp = (rounded[ROUNDED_W-1:`ARX_SAMPLE_W-1] != {(ROUNDED_W - `ARX_SAMPLE_W + 1) {1'b0}}) &&
          (rounded[ROUNDED_W-1:`ARX_SAMPLE_W-1] != {(ROUNDED_W - `ARX_SAMPLE_W + 1) {1'b1}});
      wire rail = (sample == SAMPLE_MIN) || (sample == SAMPLE_MAX);

      assign data_next[lane*`ARX_SAMPLE_W+:`ARX_SAMPLE_W] = !clamp ? rounded[`ARX_SAMPLE_W-1:0] :
          rounded[ROUNDED_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
      assign sat_next[lane] = rail || clamp;
    end
  endgenerate

  // output register
  always @(posedge clk) begin
    data_reg <= data_next;
    sat_reg  <= sat_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= valid_stage_reg;
    end
  end

  // saturation count, one cycle behind m_sat
  arx_count #(
      .WIDTH  (LANES),
      .COUNT_W(`ARX_COUNT_W)
  ) u_count (
      .flags(sat_reg),
      .count(count_next)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {`ARX_COUNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  assign m_data = data_reg;
  assign m_valid = valid_reg;
  assign m_sat = sat_reg;
  assign m_sat_count = count_reg;

endmodule
