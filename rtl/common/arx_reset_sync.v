module arx_reset_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg [STAGES-1:0] stage_reg;

  always @(posedge clk) begin
    stage_reg <= {stage_reg[STAGES-2:0], rst_in_n};
  end

  assign rst_out_n = stage_reg[STAGES-1];

endmodule
