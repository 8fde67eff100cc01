module arx_cdr_adder_tree #(
    parameter integer OPERANDS = 8,
    parameter integer WIDTH    = 18
) (
    input  wire [OPERANDS*WIDTH-1:0] operands,
    output wire [         WIDTH-1:0] sum,
    output wire [         WIDTH-1:0] carry
);

  // coverage is off here, because these functions only compute parameters during elaboration
  /* verilator coverage_off */
  // operands left after a number of 3:2 levels
  function automatic integer level_count;
    input integer count;
    input integer depth;
    integer remaining;
    integer step;
    begin
      remaining = count;
      for (step = 0; step < depth; step = step + 1) begin
        if (remaining > 2) begin
          remaining = 2 * (remaining / 3) + remaining % 3;
        end
      end
      level_count = remaining;
    end
  endfunction

  function automatic integer tree_depth;
    input integer count;
    integer remaining;
    integer depth;
    begin
      remaining = count;
      depth = 0;
      while (remaining > 2) begin
        remaining = 2 * (remaining / 3) + remaining % 3;
        depth = depth + 1;
      end
      tree_depth = depth;
    end
  endfunction
  /* verilator coverage_on */

  localparam integer DEPTH = tree_depth(OPERANDS);
  localparam integer LAST = level_count(OPERANDS, DEPTH);

  genvar level;
  genvar group;
  genvar rest;

  generate
    for (level = 0; level <= DEPTH; level = level + 1) begin : stage
      localparam integer COUNT = level_count(OPERANDS, level);

      wire [COUNT*WIDTH-1:0] vector;

      if (level == 0) begin : first
        assign vector = operands;
      end else begin : reduce
        localparam integer PREVIOUS = level_count(OPERANDS, level - 1);
        localparam integer GROUPS = PREVIOUS / 3;

        for (group = 0; group < GROUPS; group = group + 1) begin : compress
          wire [WIDTH-1:0] a = stage[level-1].vector[(3*group)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] b = stage[level-1].vector[(3*group+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] c = stage[level-1].vector[(3*group+2)*WIDTH+:WIDTH];
          wire [WIDTH-2:0] majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) |
              (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]);

          assign vector[(2*group)*WIDTH+:WIDTH]   = a ^ b ^ c;
          assign vector[(2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
        end

        for (rest = 0; rest < PREVIOUS % 3; rest = rest + 1) begin : pass
          assign vector[(2*GROUPS+rest)*WIDTH+:WIDTH] =
              stage[level-1].vector[(3*GROUPS+rest)*WIDTH+:WIDTH];
        end
      end
    end

    if (LAST == 2) begin : two
      assign sum   = stage[DEPTH].vector[WIDTH-1:0];
      assign carry = stage[DEPTH].vector[2*WIDTH-1:WIDTH];
    end else begin : one
      assign sum   = stage[DEPTH].vector[WIDTH-1:0];
      assign carry = {WIDTH{1'b0}};
    end
  endgenerate

endmodule
