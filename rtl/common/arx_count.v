module arx_count #(
    parameter integer WIDTH   = 144,
    parameter integer COUNT_W = 9
) (
    input  wire [  WIDTH-1:0] flags,
    output wire [COUNT_W-1:0] count
);

  // coverage is off here, because these functions only compute parameters during elaboration
  /* verilator coverage_off */
  function automatic integer tree_levels;
    input integer width;
    integer depth;
    begin
      depth = 0;
      while ((1 << depth) < width) begin
        depth = depth + 1;
      end
      tree_levels = depth;
    end
  endfunction
  /* verilator coverage_on */

  localparam integer LEVELS = tree_levels(WIDTH);

  genvar level;
  genvar node;

  // binary adder tree, padded with zeros to a power of two
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer NODES = 1 << (LEVELS - level);

      wire [level:0] sums[0:NODES-1];

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 0 && node < WIDTH) begin : g_flag
          assign sums[node] = flags[node];
        end else if (level == 0) begin : g_pad
          assign sums[node] = 1'b0;
        end else begin : g_add
          assign sums[node] = g_level[level-1].sums[2*node] + g_level[level-1].sums[2*node+1];
        end
      end
    end

    if (COUNT_W > LEVELS + 1) begin : g_extend
      assign count = {{(COUNT_W - LEVELS - 1) {1'b0}}, g_level[LEVELS].sums[0]};
    end else if (COUNT_W == LEVELS + 1) begin : g_exact
      assign count = g_level[LEVELS].sums[0];
    end else begin : g_narrow
      // The root holds the padded width, 2^LEVELS, but the count never exceeds WIDTH, so the bits
      // above COUNT_W stay zero as long as WIDTH fits COUNT_W (288 flags in 9 bits).
      wire unused_ok;

      assign count = g_level[LEVELS].sums[0][COUNT_W-1:0];
      assign unused_ok = &{1'b0, g_level[LEVELS].sums[0][LEVELS:COUNT_W]};
    end
  endgenerate

endmodule
