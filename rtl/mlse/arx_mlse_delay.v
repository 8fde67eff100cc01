module arx_mlse_delay #(
    parameter integer WIDTH = 1,
    parameter integer DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  reg [DEPTH*WIDTH-1:0] line_reg;

  generate
    if (DEPTH == 1) begin : single
      always @(posedge clk) begin
        line_reg <= d;
      end
    end else begin : chain
      always @(posedge clk) begin
        line_reg <= {line_reg[(DEPTH-1)*WIDTH-1:0], d};
      end
    end
  endgenerate

  assign q = line_reg[(DEPTH-1)*WIDTH+:WIDTH];

endmodule
