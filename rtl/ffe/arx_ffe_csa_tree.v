module arx_ffe_csa_tree #(
    parameter integer                       COLUMNS    = 22,
    parameter integer                       WIDTH      = 1,
    parameter integer                       BITS       = 44,
    parameter integer                       COUNT_W    = 32,
    parameter         [COLUMNS*COUNT_W-1:0] HEIGHTS    = {COLUMNS{32'd2}},
    parameter integer                       SPLIT_ROWS = 0
) (
    // a tree without a split leaves the clock unused
    // verilator lint_off UNUSEDSIGNAL
    input  wire                       clk,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [     BITS*WIDTH-1:0] in_bits,
    output wire [2*COLUMNS*WIDTH-1:0] out_rows
);

  // table kinds
  localparam integer PLAN_HEIGHT = 0;
  localparam integer PLAN_FULL = 1;
  localparam integer PLAN_HALF = 2;

  // coverage is off here, because these functions only compute parameters during elaboration
  /* verilator coverage_off */
  // dadda row limits 2, 3, 4, 6, 9, 13, 19, 28, 42, 63, 94
  function automatic integer row_limit;
    input integer step;
    integer count;
    begin
      row_limit = 2;
      for (count = 0; count < step; count = count + 1) begin
        row_limit = row_limit + row_limit / 2;
      end
    end
  endfunction

  function automatic integer tallest;
    input integer least;
    integer place;
    begin
      tallest = least;
      for (place = 0; place < COLUMNS; place = place + 1) begin
        if ($signed(HEIGHTS[place*COUNT_W+:COUNT_W]) > tallest) begin
          tallest = $signed(HEIGHTS[place*COUNT_W+:COUNT_W]);
        end
      end
    end
  endfunction

  function automatic integer level_count;
    input integer height;
    begin
      level_count = 0;
      while (row_limit(
          level_count
      ) < height) begin
        level_count = level_count + 1;
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam integer LEVELS = level_count(tallest(0));
  localparam integer TABLE_W = (LEVELS + 1) * COLUMNS * COUNT_W;

  /* verilator coverage_off */
  // Every level brings each column down to its row limit with as few adders as it can, counting
  // the carries that come in from the column below at the same level.
  function automatic [TABLE_W-1:0] plan;
    input integer kind;
    input integer levels;
    reg     [TABLE_W-1:0] heights;
    integer               step;
    integer               place;
    integer               height;
    integer               carry;
    integer               excess;
    integer               full;
    integer               half;
    begin
      plan = {TABLE_W{1'b0}};
      heights = {TABLE_W{1'b0}};
      heights[0+:COLUMNS*COUNT_W] = HEIGHTS;
      for (step = 1; step <= levels; step = step + 1) begin
        carry = 0;
        for (place = 0; place < COLUMNS; place = place + 1) begin
          height = $signed(heights[((step-1)*COLUMNS+place)*COUNT_W+:COUNT_W]);
          excess = height + carry - row_limit(levels - step);
          full = excess > 0 ? excess / 2 : 0;
          half = excess > 0 ? excess % 2 : 0;
          heights[(step*COLUMNS+place)*COUNT_W+:COUNT_W] =
              $unsigned(height + carry - 2 * full - half);
          if (kind == PLAN_FULL) plan[(step*COLUMNS+place)*COUNT_W+:COUNT_W] = $unsigned(full);
          if (kind == PLAN_HALF) plan[(step*COLUMNS+place)*COUNT_W+:COUNT_W] = $unsigned(half);
          carry = full + half;
        end
      end
      if (kind == PLAN_HEIGHT) plan = heights;
    end
  endfunction
  /* verilator coverage_on */

  localparam [TABLE_W-1:0] HEIGHT_PLAN = plan(PLAN_HEIGHT, LEVELS);
  localparam [TABLE_W-1:0] FULL_PLAN = plan(PLAN_FULL, LEVELS);
  localparam [TABLE_W-1:0] HALF_PLAN = plan(PLAN_HALF, LEVELS);
  localparam integer SPLIT_LEVEL = SPLIT_ROWS > 0 ? LEVELS - level_count(SPLIT_ROWS) : -1;

  /* verilator coverage_off */
  function automatic integer height_of;
    input integer step;
    input integer place;
    begin
      height_of = place < COLUMNS ? $signed(HEIGHT_PLAN[(step*COLUMNS+place)*COUNT_W+:COUNT_W]) : 0;
    end
  endfunction

  function automatic integer full_of;
    input integer step;
    input integer place;
    begin
      full_of = place < COLUMNS ? $signed(FULL_PLAN[(step*COLUMNS+place)*COUNT_W+:COUNT_W]) : 0;
    end
  endfunction

  function automatic integer half_of;
    input integer step;
    input integer place;
    begin
      half_of = place < COLUMNS ? $signed(HALF_PLAN[(step*COLUMNS+place)*COUNT_W+:COUNT_W]) : 0;
    end
  endfunction

  // first entry of a column, columns packed from column 0 up
  function automatic integer offset_of;
    input integer step;
    input integer place;
    integer below;
    begin
      offset_of = 0;
      for (below = 0; below < place; below = below + 1) begin
        offset_of = offset_of + height_of(step, below);
      end
    end
  endfunction
  /* verilator coverage_on */

  genvar level;
  genvar column;
  genvar entry;

  // A column of a level holds the sums of its full and half adders, the entries passed down and
  // then the carries from the column below, in that order.
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer LEVEL_BITS = offset_of(level, COLUMNS);

      wire [LEVEL_BITS*WIDTH-1:0] heap;
      wire [LEVEL_BITS*WIDTH-1:0] stored;

      if (level == 0) begin : g_input
        assign heap = in_bits;
      end else begin : g_compress
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam integer FULL = full_of(level, column);
          localparam integer HALF = half_of(level, column);
          localparam integer FROM = offset_of(level - 1, column);
          localparam integer PASS = height_of(level - 1, column) - 3 * FULL - 2 * HALF;
          localparam integer BASE = offset_of(level, column);
          // carries land after the sums and passed entries of the column above
          localparam integer ABOVE_BASE = offset_of(level, column + 1);
          localparam integer ABOVE_HEIGHT = height_of(level - 1, column + 1);
          localparam integer ABOVE_FULL = full_of(level, column + 1);
          localparam integer ABOVE_HALF = half_of(level, column + 1);
          localparam integer NEXT_BASE = ABOVE_BASE + ABOVE_HEIGHT - 2 * ABOVE_FULL - ABOVE_HALF;

          for (entry = 0; entry < FULL; entry = entry + 1) begin : g_full
            wire [WIDTH-1:0] a = g_level[level-1].stored[(FROM+3*entry)*WIDTH+:WIDTH];
            wire [WIDTH-1:0] b = g_level[level-1].stored[(FROM+3*entry+1)*WIDTH+:WIDTH];
            wire [WIDTH-1:0] c = g_level[level-1].stored[(FROM+3*entry+2)*WIDTH+:WIDTH];

            assign heap[(BASE+entry)*WIDTH+:WIDTH] = a ^ b ^ c;

            // the carry out of the top column is dropped, so the sum wraps
            if (column < COLUMNS - 1) begin : g_carry
              assign heap[(NEXT_BASE+entry)*WIDTH+:WIDTH] = (a & b) | (a & c) | (b & c);
            end
          end

          for (entry = 0; entry < HALF; entry = entry + 1) begin : g_half
            wire [WIDTH-1:0] a = g_level[level-1].stored[(FROM+3*FULL+2*entry)*WIDTH+:WIDTH];
            wire [WIDTH-1:0] b = g_level[level-1].stored[(FROM+3*FULL+2*entry+1)*WIDTH+:WIDTH];

            assign heap[(BASE+FULL+entry)*WIDTH+:WIDTH] = a ^ b;

            if (column < COLUMNS - 1) begin : g_carry
              assign heap[(NEXT_BASE+FULL+entry)*WIDTH+:WIDTH] = a & b;
            end
          end

          if (PASS > 0) begin : g_pass
            assign heap[(BASE+FULL+HALF)*WIDTH+:PASS*WIDTH] =
                g_level[level-1].stored[(FROM+3*FULL+2*HALF)*WIDTH+:PASS*WIDTH];
          end
        end
      end

      // pipeline register between the two stages of a split tree
      if (level == SPLIT_LEVEL) begin : g_split
        reg [LEVEL_BITS*WIDTH-1:0] heap_reg;

        always @(posedge clk) begin
          heap_reg <= heap;
        end

        assign stored = heap_reg;
      end else begin : g_direct
        assign stored = heap;
      end
    end

    for (column = 0; column < COLUMNS; column = column + 1) begin : g_output
      localparam integer HEIGHT = height_of(LEVELS, column);
      localparam integer BASE = offset_of(LEVELS, column);

      if (HEIGHT > 0) begin : g_first
        assign out_rows[column*WIDTH+:WIDTH] = g_level[LEVELS].stored[BASE*WIDTH+:WIDTH];
      end else begin : g_first_zero
        assign out_rows[column*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end

      if (HEIGHT > 1) begin : g_second
        assign out_rows[(COLUMNS+column)*WIDTH+:WIDTH] = g_level[LEVELS].stored[(BASE+1)*WIDTH+:WIDTH];
      end else begin : g_second_zero
        assign out_rows[(COLUMNS+column)*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end
    end
  endgenerate

endmodule
