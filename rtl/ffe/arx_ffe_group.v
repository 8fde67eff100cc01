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
  localparam integer ROWS = `ARX_TAPS * DIGITS + 1;
  localparam integer ROW_W = `ARX_SAMPLE_W + 2;
  localparam integer SUM_W = ACC_W - `ARX_COEF_FRAC;
  localparam integer COUNT_W = 32;
  localparam integer MAX_LEVELS = 16;

  // digit fields
  localparam integer DIGIT_ONE = 0;
  localparam integer DIGIT_TWO = 1;
  localparam integer DIGIT_NEG = 2;

  localparam [ROW_W-1:0] SIGN_FLIP = {1'b1, {(ROW_W - 1) {1'b0}}};
  localparam [ROW_W-1:0] NEGATE_FLIP = {1'b0, {(ROW_W - 1) {1'b1}}};
  localparam [`ARX_Y_W-1:0] Y_MIN = {1'b1, {(`ARX_Y_W - 1) {1'b0}}};
  localparam [`ARX_Y_W-1:0] Y_MAX = {1'b0, {(`ARX_Y_W - 1) {1'b1}}};

  // coverage is off here, because these functions only compute parameters during elaboration
  /* verilator coverage_off */
  // row counts of a 3:2 tree, one count per level
  function automatic [MAX_LEVELS*COUNT_W-1:0] level_rows;
    input integer rows_in;
    integer remaining;
    integer depth;
    begin
      level_rows = {(MAX_LEVELS * COUNT_W) {1'b0}};
      remaining  = rows_in;
      for (depth = 0; depth < MAX_LEVELS; depth = depth + 1) begin
        level_rows[depth*COUNT_W+:COUNT_W] = $unsigned(remaining);
        remaining = 2 * (remaining / 3) + remaining % 3;
      end
    end
  endfunction

  function automatic integer tree_levels;
    input integer rows_in;
    input integer rows_out;
    integer remaining;
    begin
      tree_levels = 0;
      remaining   = rows_in;
      while (remaining > rows_out) begin
        remaining   = 2 * (remaining / 3) + remaining % 3;
        tree_levels = tree_levels + 1;
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam integer FIRST_LEVELS = tree_levels(ROWS, SPLIT_ROWS);
  localparam integer SECOND_LEVELS = tree_levels(SPLIT_ROWS, 2);
  localparam [MAX_LEVELS*COUNT_W-1:0] FIRST_ROWS = level_rows(ROWS);
  localparam [MAX_LEVELS*COUNT_W-1:0] SECOND_ROWS = level_rows(SPLIT_ROWS);

  // two banks of rows, read and written on alternate levels
  reg     [               ACC_W-1:0] rows        [                0:2*ROWS-1];
  reg     [               ACC_W-1:0] tail        [          0:2*SPLIT_ROWS-1];
  reg     [               ACC_W-1:0] split_next  [0:GROUP_LANES*SPLIT_ROWS-1];
  reg     [               ACC_W-1:0] split_reg   [0:GROUP_LANES*SPLIT_ROWS-1];
  reg     [GROUP_LANES*`ARX_Y_W-1:0] y_next;
  reg     [GROUP_LANES*`ARX_Y_W-1:0] y_reg;

  reg     [       `ARX_SAMPLE_W-1:0] sample;
  reg     [               ROW_W-1:0] magnitude;
  reg     [               ROW_W-1:0] term;
  reg     [               ACC_W-1:0] a;
  reg     [               ACC_W-1:0] b;
  reg     [               ACC_W-1:0] c;
  reg     [               ACC_W-1:0] tail_a;
  reg     [               ACC_W-1:0] tail_b;
  reg     [               ACC_W-1:0] tail_c;
  // the fraction bits of the sum only carry into the rounded result
  // verilator lint_off UNUSEDSIGNAL
  reg     [               ACC_W-1:0] sum;
  // verilator lint_on UNUSEDSIGNAL
  reg     [               SUM_W-1:0] rounded;

  integer                            lane;
  integer                            tap;
  integer                            digit;
  integer                            base;
  integer                            level;
  integer                            count;
  integer                            source;
  integer                            target;
  integer                            triple;
  integer                            row;
  integer                            split;
  integer                            tail_lane;
  integer                            tail_level;
  integer                            tail_count;
  integer                            tail_source;
  integer                            tail_target;
  integer                            tail_triple;
  integer                            tail_row;

  // booth partial products and stage 1 compressor levels
  always @* begin
    for (lane = 0; lane < GROUP_LANES; lane = lane + 1) begin
      for (tap = 0; tap < `ARX_TAPS; tap = tap + 1) begin
        // tap element j multiplies sample n - j, which is element n + 15 - j of the samples
        sample = samples[(lane+HISTORY-tap)*`ARX_SAMPLE_W+:`ARX_SAMPLE_W];

        for (digit = 0; digit < DIGITS; digit = digit + 1) begin
          base = (tap * DIGITS + digit) * DIGIT_W;

          if (digits[base+DIGIT_TWO]) begin
            magnitude = {sample[`ARX_SAMPLE_W-1], sample, 1'b0};
          end else if (digits[base+DIGIT_ONE]) begin
            magnitude = {{2{sample[`ARX_SAMPLE_W-1]}}, sample};
          end else begin
            magnitude = {ROW_W{1'b0}};
          end

          // the sign bit goes in inverted, and the correction row adds back the bias and the negate ones
          term = magnitude ^ (digits[base+DIGIT_NEG] ? NEGATE_FLIP : SIGN_FLIP);
          rows[tap*DIGITS+digit] = {{(ACC_W - ROW_W) {1'b0}}, term} << (2 * digit);
        end
      end

      rows[ROWS-1] = correction;

      for (level = 0; level < FIRST_LEVELS; level = level + 1) begin
        count  = $signed(FIRST_ROWS[level*COUNT_W+:COUNT_W]);
        source = (level % 2) * ROWS;
        target = ROWS - source;

        for (triple = 0; triple < count / 3; triple = triple + 1) begin
          a = rows[source+3*triple];
          b = rows[source+3*triple+1];
          c = rows[source+3*triple+2];
          rows[target+triple] = a ^ b ^ c;
          rows[target+count/3+triple] = ((a & b) | (a & c) | (b & c)) << 1;
        end

        for (row = 3 * (count / 3); row < count; row = row + 1) begin
          rows[target+row-count/3] = rows[source+row];
        end
      end

      for (row = 0; row < SPLIT_ROWS; row = row + 1) begin
        split_next[lane*SPLIT_ROWS+row] = rows[(FIRST_LEVELS%2)*ROWS+row];
      end
    end
  end

  always @(posedge clk) begin
    for (split = 0; split < GROUP_LANES * SPLIT_ROWS; split = split + 1) begin
      split_reg[split] <= split_next[split];
    end
  end

  // stage 2 compressor levels, carry-propagate add, round and saturate
  always @* begin
    for (tail_lane = 0; tail_lane < GROUP_LANES; tail_lane = tail_lane + 1) begin
      for (tail_row = 0; tail_row < SPLIT_ROWS; tail_row = tail_row + 1) begin
        tail[tail_row] = split_reg[tail_lane*SPLIT_ROWS+tail_row];
      end

      for (tail_level = 0; tail_level < SECOND_LEVELS; tail_level = tail_level + 1) begin
        tail_count  = $signed(SECOND_ROWS[tail_level*COUNT_W+:COUNT_W]);
        tail_source = (tail_level % 2) * SPLIT_ROWS;
        tail_target = SPLIT_ROWS - tail_source;

        for (tail_triple = 0; tail_triple < tail_count / 3; tail_triple = tail_triple + 1) begin
          tail_a = tail[tail_source+3*tail_triple];
          tail_b = tail[tail_source+3*tail_triple+1];
          tail_c = tail[tail_source+3*tail_triple+2];
          tail[tail_target+tail_triple] = tail_a ^ tail_b ^ tail_c;
          tail[tail_target+tail_count/3+tail_triple] =
              ((tail_a & tail_b) | (tail_a & tail_c) | (tail_b & tail_c)) << 1;
        end

        for (tail_row = 3 * (tail_count / 3); tail_row < tail_count; tail_row = tail_row + 1) begin
          tail[tail_target+tail_row-tail_count/3] = tail[tail_source+tail_row];
        end
      end

      sum = tail[(SECOND_LEVELS%2)*SPLIT_ROWS] + tail[(SECOND_LEVELS%2)*SPLIT_ROWS+1];
      rounded = sum[ACC_W-1:`ARX_COEF_FRAC];

      if (rounded[SUM_W-1:`ARX_Y_W-1] == {(SUM_W - `ARX_Y_W + 1) {1'b0}} ||
          rounded[SUM_W-1:`ARX_Y_W-1] == {(SUM_W - `ARX_Y_W + 1) {1'b1}}) begin
        y_next[tail_lane*`ARX_Y_W+:`ARX_Y_W] = rounded[`ARX_Y_W-1:0];
      end else begin
        y_next[tail_lane*`ARX_Y_W+:`ARX_Y_W] = rounded[SUM_W-1] ? Y_MIN : Y_MAX;
      end
    end
  end

  always @(posedge clk) begin
    y_reg <= y_next;
  end

  assign y = y_reg;

endmodule
