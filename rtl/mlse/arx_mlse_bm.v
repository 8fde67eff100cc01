`include "arx_defs.vh"

module arx_mlse_bm (
    input  wire [                        `ARX_Y_W-1:0] sample,
    input  wire                                        sat_high,
    input  wire                                        sat_low,
    input  wire [`ARX_LEVELS*`ARX_LEVELS*`ARX_Y_W-1:0] table_in,
    output wire [`ARX_LEVELS*`ARX_LEVELS*`ARX_BM_W-1:0] bm
);

  localparam integer Y_W = `ARX_Y_W;
  localparam integer BM_W = `ARX_BM_W;
  localparam integer BRANCHES = `ARX_LEVELS * `ARX_LEVELS;
  localparam integer DIFF_W = Y_W + 1;
  localparam integer MAG_W = 6;
  localparam integer SQUARE_W = 2 * MAG_W;
  localparam integer SCALE_SHIFT = 4;
  localparam [MAG_W-1:0] LIMIT = `ARX_DIFF_LIMIT;
  localparam [SQUARE_W-1:0] ROUND = 8;

  genvar branch;

  generate
    for (branch = 0; branch < BRANCHES; branch = branch + 1) begin : metric
      wire [Y_W-1:0] expected;
      wire [DIFF_W-1:0] diff;
      wire [DIFF_W-1:0] magnitude;
      wire beyond_rail;
      wire [MAG_W-1:0] clipped;
      wire [SQUARE_W-1:0] square;
      wire [SQUARE_W-1:0] rounded;

      assign expected = table_in[branch*Y_W+:Y_W];
      assign diff = {sample[Y_W-1], sample} - {expected[Y_W-1], expected};
      assign magnitude = diff[DIFF_W-1] ? -diff : diff;

      // a clipped sample is not charged for expected values beyond its rail
      assign beyond_rail = (sat_high & diff[DIFF_W-1]) | (sat_low & ~diff[DIFF_W-1]);

      // clamp(D, -63, 63) squared equals min(|D|, 63) squared
      assign clipped = beyond_rail ? {MAG_W{1'b0}} :
          |magnitude[DIFF_W-1:MAG_W] ? LIMIT : magnitude[MAG_W-1:0];
      assign square = clipped * clipped;
      assign rounded = square + ROUND;

      assign bm[branch*BM_W+:BM_W] = rounded[SCALE_SHIFT+:BM_W];

      wire unused_ok;

      assign unused_ok = &{1'b0, rounded[SCALE_SHIFT-1:0]};
    end
  endgenerate

endmodule
