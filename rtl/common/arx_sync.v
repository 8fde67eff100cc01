module arx_sync #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 2
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] d,
    output wire [WIDTH-1:0] q
);

  // synchronizer flops carry no reset so that a reset of this domain never fakes an edge
  reg [WIDTH-1:0] stage_reg[0:STAGES-1];

  integer index;

  always @(posedge clk) begin
    stage_reg[0] <= d;
    for (index = 1; index < STAGES; index = index + 1) begin
      stage_reg[index] <= stage_reg[index-1];
    end
  end

  assign q = stage_reg[STAGES-1];

endmodule
