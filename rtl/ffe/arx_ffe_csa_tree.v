module arx_ffe_csa_tree #(
    parameter integer ROWS_IN  = 81,
    parameter integer ROWS_OUT = 4,
    parameter integer WIDTH    = 22,
    parameter integer FIELD    = 22
) (
    input  wire [ ROWS_IN*WIDTH-1:0] in_rows,
    output wire [ROWS_OUT*WIDTH-1:0] out_rows
);

  // coverage is off here, because these functions only compute parameters during elaboration
  /* verilator coverage_off */
  // row count after a given number of 3:2 levels
  function automatic integer level_rows;
    input integer depth;
    integer rows;
    integer step;
    begin
      rows = ROWS_IN;
      for (step = 0; step < depth; step = step + 1) begin
        rows = 2 * (rows / 3) + rows % 3;
      end
      level_rows = rows;
    end
  endfunction

  function automatic integer tree_levels;
    input integer rows_out;
    integer depth;
    begin
      depth = 0;
      while (level_rows(
          depth
      ) > rows_out) begin
        depth = depth + 1;
      end
      tree_levels = depth;
    end
  endfunction

  // the carry out of each field is dropped, so every field sums modulo 2**FIELD
  function automatic [WIDTH-1:0] carry_mask;
    input integer field;
    integer position;
    begin
      carry_mask = {WIDTH{1'b0}};
      for (position = 0; position < WIDTH; position = position + 1) begin
        carry_mask[position] = (position % field) != 0;
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam integer LEVELS = tree_levels(ROWS_OUT);
  localparam [WIDTH-1:0] CARRY_MASK = carry_mask(FIELD);

  genvar level;
  genvar row;

  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer ROWS = level_rows(level);
      localparam integer TRIPLES = level_rows(level - 1) / 3;

      wire [WIDTH-1:0] rows[0:ROWS-1];

      if (level == 0) begin : g_input
        for (row = 0; row < ROWS; row = row + 1) begin : g_row
          assign rows[row] = in_rows[row*WIDTH+:WIDTH];
        end
      end else begin : g_compress
        // sum rows first, then shifted carry rows, then the rows left over
        for (row = 0; row < TRIPLES; row = row + 1) begin : g_triple
          wire [WIDTH-1:0] a = g_level[level-1].rows[3*row];
          wire [WIDTH-1:0] b = g_level[level-1].rows[3*row+1];
          wire [WIDTH-1:0] c = g_level[level-1].rows[3*row+2];
          wire [WIDTH-2:0] majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
              (b[WIDTH-2:0] & c[WIDTH-2:0]);

          assign rows[row] = a ^ b ^ c;
          assign rows[TRIPLES+row] = {majority, 1'b0} & CARRY_MASK;
        end

        for (row = 3 * TRIPLES; row < level_rows(level - 1); row = row + 1) begin : g_pass
          assign rows[2*TRIPLES+row-3*TRIPLES] = g_level[level-1].rows[row];
        end
      end
    end

    for (row = 0; row < ROWS_OUT; row = row + 1) begin : g_output
      if (row < level_rows(LEVELS)) begin : g_used
        assign out_rows[row*WIDTH+:WIDTH] = g_level[LEVELS].rows[row];
      end else begin : g_zero
        assign out_rows[row*WIDTH+:WIDTH] = {WIDTH{1'b0}};
      end
    end
  endgenerate

endmodule
