`include "arx_defs.vh"

module arx_slicer_table (
    input  wire                                                    clk,
    input  wire [                    `ARX_LEVELS*`ARX_LEVEL_W-1:0] level,
    input  wire [                                  `ARX_RHO_W-1:0] rho,
    output wire [        `ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_expected,
    output wire [`ARX_LEVELS*(`ARX_LEVELS-1)*(`ARX_LEVEL_W+1)-1:0] m_threshold
);

  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer BOUNDS = `ARX_LEVELS - 1;
  localparam integer LEVEL_W = `ARX_LEVEL_W;
  localparam integer SHIFT_W = `ARX_LEVEL_W + 1;
  localparam integer THRESH_W = `ARX_LEVEL_W + 1;
  localparam integer PRODUCT_W = `ARX_LEVEL_W + `ARX_RHO_W;
  localparam integer RHO_FRAC = `ARX_RHO_FRAC;
  localparam integer TABLE_W = LEVELS * LEVELS * LEVEL_W;
  localparam integer THRESH_TABLE_W = LEVELS * BOUNDS * THRESH_W;
  localparam signed [PRODUCT_W-1:0] ROUND = 1 << (RHO_FRAC - 1);

  reg  [       TABLE_W-1:0] expected_reg;
  reg  [THRESH_TABLE_W-1:0] threshold_reg;
  wire [       TABLE_W-1:0] expected_next;
  wire [THRESH_TABLE_W-1:0] threshold_next;

  genvar i;
  genvar j;
  genvar k;

  generate
    // threshold midpoints
    for (k = 0; k < BOUNDS; k = k + 1) begin : g_bound
      // the dropped bit is the arithmetic shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [  LEVEL_W:0] pair;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [LEVEL_W-1:0] theta;

      assign pair  = $signed(level[k*LEVEL_W+:LEVEL_W]) + $signed(level[(k+1)*LEVEL_W+:LEVEL_W]);
      assign theta = pair[LEVEL_W:1];
    end

    for (i = 0; i < LEVELS; i = i + 1) begin : g_row
      wire signed [PRODUCT_W-1:0] product;
      // the dropped bits are the arithmetic shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PRODUCT_W-1:0] rounded;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [  SHIFT_W-1:0] shift;

      // postcursor shift of row i
      assign product = $signed(rho) * $signed(level[i*LEVEL_W+:LEVEL_W]);
      assign rounded = product + ROUND;
      assign shift   = rounded[PRODUCT_W-1:RHO_FRAC];

      // expected values, saturated
      for (j = 0; j < LEVELS; j = j + 1) begin : g_column
        wire signed [SHIFT_W-1:0] sum;

        assign sum = $signed(level[j*LEVEL_W+:LEVEL_W]) + shift;
        assign expected_next[(i*LEVELS+j)*LEVEL_W+:LEVEL_W] =
            (sum[SHIFT_W-1] == sum[SHIFT_W-2]) ? sum[LEVEL_W-1:0] :
            {sum[SHIFT_W-1], {(LEVEL_W - 1) {~sum[SHIFT_W-1]}}};
      end

      // shifted thresholds, full width
      for (k = 0; k < BOUNDS; k = k + 1) begin : g_threshold
        assign threshold_next[(i*BOUNDS+k)*THRESH_W+:THRESH_W] = g_bound[k].theta + shift;
      end
    end
  endgenerate

  always @(posedge clk) begin
    expected_reg  <= expected_next;
    threshold_reg <= threshold_next;
  end

  assign m_expected  = expected_reg;
  assign m_threshold = threshold_reg;

endmodule
