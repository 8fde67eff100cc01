`include "arx_defs.vh"

module arx_ffe_group #(
    parameter integer GROUP_LANES = 9,
    parameter integer DIGITS      = 5,
    parameter integer DIGIT_W     = 3,
    parameter integer ACC_W       = 22,
    parameter integer SPLIT_ROWS  = 4
) (
    input  wire                                               clk,
    input  wire [(GROUP_LANES+`ARX_TAPS-1)*`ARX_SAMPLE_W-1:0] samples,
    input  wire [               `ARX_TAPS*DIGITS*DIGIT_W-1:0] digits,
    input  wire [                                  ACC_W-1:0] correction,
    output wire [                   GROUP_LANES*`ARX_Y_W-1:0] y
);

  localparam integer HISTORY = `ARX_TAPS - 1;
  localparam integer SPAN = GROUP_LANES + HISTORY;
  localparam integer ROW_W = `ARX_SAMPLE_W + 1;
  localparam integer SUM_W = ACC_W - `ARX_COEF_FRAC;
  localparam integer COUNT_W = 32;

  // digit fields
  localparam integer DIGIT_ONE = 0;
  localparam integer DIGIT_TWO = 1;
  localparam integer DIGIT_NEG = 2;

  localparam [`ARX_Y_W-1:0] Y_MIN = {1'b1, {(`ARX_Y_W - 1) {1'b0}}};
  localparam [`ARX_Y_W-1:0] Y_MAX = {1'b0, {(`ARX_Y_W - 1) {1'b1}}};

  // coverage is off here, because these functions only compute parameters during elaboration
  /* verilator coverage_off */
  // lowest digit whose row reaches a column
  function automatic integer first_digit;
    input integer place;
    begin
      first_digit = 0;
      while (2 * first_digit + ROW_W <= place) begin
        first_digit = first_digit + 1;
      end
    end
  endfunction

  function automatic integer digits_at;
    input integer place;
    integer digit;
    begin
      digits_at = 0;
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        if (place >= 2 * digit && place < 2 * digit + ROW_W) digits_at = digits_at + 1;
      end
    end
  endfunction

  // every tap and digit that reaches a column, and the correction bit on top
  function automatic [ACC_W*COUNT_W-1:0] column_heights;
    input integer taps;
    integer place;
    begin
      column_heights = {(ACC_W * COUNT_W) {1'b0}};
      for (place = 0; place < ACC_W; place = place + 1) begin
        column_heights[place*COUNT_W+:COUNT_W] = $unsigned(taps * digits_at(place) + 1);
      end
    end
  endfunction

  function automatic integer column_offset;
    input integer place;
    integer below;
    begin
      column_offset = 0;
      for (below = 0; below < place; below = below + 1) begin
        column_offset = column_offset + `ARX_TAPS * digits_at(below) + 1;
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam [ACC_W*COUNT_W-1:0] HEIGHTS = column_heights(`ARX_TAPS);
  localparam integer BITS = column_offset(ACC_W);

  wire [                SPAN-1:0] planes   [0:`ARX_SAMPLE_W-1];
  wire [    BITS*GROUP_LANES-1:0] heap;
  wire [ 2*ACC_W*GROUP_LANES-1:0] sum_rows;
  reg  [GROUP_LANES*`ARX_Y_W-1:0] y_reg;
  wire [GROUP_LANES*`ARX_Y_W-1:0] y_next;

  genvar bit_index;
  genvar column;
  genvar entry;
  genvar lane;

  // one plane per sample bit, indexed by sample
  generate
    for (bit_index = 0; bit_index < `ARX_SAMPLE_W; bit_index = bit_index + 1) begin : g_plane
      for (entry = 0; entry < SPAN; entry = entry + 1) begin : g_sample
        assign planes[bit_index][entry] = samples[entry*`ARX_SAMPLE_W+bit_index];
      end
    end
  endgenerate

  // booth partial products, one lane per bit of an entry
  //
  // A row selects 0, x or 2x as a 9-bit number and inverts it for a negative digit. Its sign bit
  // goes in inverted, and the correction word adds back the bias and the negate ones.
  generate
    for (column = 0; column < ACC_W; column = column + 1) begin : g_column
      localparam integer PRODUCTS = `ARX_TAPS * digits_at(column);
      localparam integer BASE = column_offset(column);

      for (entry = 0; entry < PRODUCTS; entry = entry + 1) begin : g_product
        localparam integer TAP = entry % `ARX_TAPS;
        localparam integer DIGIT = first_digit(column) + entry / `ARX_TAPS;
        localparam integer ROW_BIT = column - 2 * DIGIT;
        localparam integer FIELD = (TAP * DIGITS + DIGIT) * DIGIT_W;
        // tap element j multiplies sample n - j, which is element n + 15 - j of the samples
        localparam integer FIRST = HISTORY - TAP;
        localparam integer SINGLE_BIT = ROW_BIT < `ARX_SAMPLE_W ? ROW_BIT : `ARX_SAMPLE_W - 1;
        localparam integer DOUBLE_BIT = ROW_BIT > 0 ? ROW_BIT - 1 : 0;

        wire [GROUP_LANES-1:0] once = planes[SINGLE_BIT][FIRST+:GROUP_LANES];
        wire [GROUP_LANES-1:0] twice = ROW_BIT > 0 ? planes[DOUBLE_BIT][FIRST+:GROUP_LANES] :
            {GROUP_LANES{1'b0}};
        wire flip = digits[FIELD+DIGIT_NEG] ^ (ROW_BIT == ROW_W - 1);

        assign heap[(BASE+entry)*GROUP_LANES+:GROUP_LANES] =
            (({GROUP_LANES{digits[FIELD+DIGIT_ONE]}} & once) |
             ({GROUP_LANES{digits[FIELD+DIGIT_TWO]}} & twice)) ^ {GROUP_LANES{flip}};
      end

      assign heap[(BASE+PRODUCTS)*GROUP_LANES+:GROUP_LANES] = {GROUP_LANES{correction[column]}};
    end
  endgenerate

  // dadda tree of every lane, registered where four rows are left
  arx_ffe_csa_tree #(
      .COLUMNS   (ACC_W),
      .WIDTH     (GROUP_LANES),
      .BITS      (BITS),
      .COUNT_W   (COUNT_W),
      .HEIGHTS   (HEIGHTS),
      .SPLIT_ROWS(SPLIT_ROWS)
  ) u_tree (
      .clk     (clk),
      .in_bits (heap),
      .out_rows(sum_rows)
  );

  // carry-propagate add, round and saturate
  generate
    for (lane = 0; lane < GROUP_LANES; lane = lane + 1) begin : g_lane
      wire [ACC_W-1:0] first;
      wire [ACC_W-1:0] second;
      // the fraction bits of the sum only carry into the rounded result
      // verilator lint_off UNUSEDSIGNAL
      wire [ACC_W-1:0] sum;
      // verilator lint_on UNUSEDSIGNAL
      wire [SUM_W-1:0] rounded;
      wire             in_range;

      for (column = 0; column < ACC_W; column = column + 1) begin : g_bit
        assign first[column]  = sum_rows[column*GROUP_LANES+lane];
        assign second[column] = sum_rows[(ACC_W+column)*GROUP_LANES+lane];
      end

      assign sum = first + second;
      assign rounded = sum[ACC_W-1:`ARX_COEF_FRAC];
      assign in_range = rounded[SUM_W-1:`ARX_Y_W-1] == {(SUM_W - `ARX_Y_W + 1) {1'b0}} ||
          rounded[SUM_W-1:`ARX_Y_W-1] == {(SUM_W - `ARX_Y_W + 1) {1'b1}};
      assign y_next[lane*`ARX_Y_W+:`ARX_Y_W] = in_range ? rounded[`ARX_Y_W-1:0] :
          rounded[SUM_W-1] ? Y_MIN : Y_MAX;
    end
  endgenerate

  always @(posedge clk) begin
    y_reg <= y_next;
  end

  assign y = y_reg;

endmodule
