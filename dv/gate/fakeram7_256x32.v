// Simulation model of the platform's one-port RAM macro for netlist runs. An enabled cycle reads the
// addressed word, the old one on a write. A cycle without the enable leaves the read data unknown,
// because the macro does not promise to hold it.
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  reg [31:0] memory_reg[0:255];
  reg [31:0] rd_out_reg;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory_reg[addr_in] <= wd_in;
      end
      rd_out_reg <= memory_reg[addr_in];
    end else begin
      rd_out_reg <= 32'bx;
    end
  end

  assign rd_out = rd_out_reg;

endmodule
