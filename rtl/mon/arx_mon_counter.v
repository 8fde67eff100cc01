module arx_mon_counter #(
    parameter integer STEP_W = 9,
    parameter integer WIDTH  = 32
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              add,
    input  wire [STEP_W-1:0] step,
    output wire [ WIDTH-1:0] count
);

  localparam [WIDTH-1:0] COUNT_MAX = {WIDTH{1'b1}};

  reg  [WIDTH-1:0] count_reg;
  wire [  WIDTH:0] sum;

  assign sum = {1'b0, count_reg} + {{(WIDTH + 1 - STEP_W) {1'b0}}, step};

  // a clear wins over an increment at the same edge
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg <= {WIDTH{1'b0}};
    end else if (add) begin
      count_reg <= sum[WIDTH] ? COUNT_MAX : sum[WIDTH-1:0];
    end
  end

  assign count = count_reg;

endmodule
