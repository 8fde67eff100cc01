module arx_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              enable,
    input  wire              write,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef SYNTHESIS

  // only the 256 x 32 macro exists in the platform
  generate
    if (DEPTH == 256 && WIDTH == 32 && ADDR_W == 8) begin : g_macro
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_no_macro
      $error("arx_ram_sp: no macro of this size");
    end
  endgenerate

`else

  // Simulation model of the macro. An enabled cycle reads the addressed word, the old one on a
  // write, and the read data is only meaningful in the cycle after an enabled cycle.
  reg [WIDTH-1:0] memory_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (enable) begin
      if (write) begin
        memory_reg[addr] <= wdata;
      end
      rdata_reg <= memory_reg[addr];
    end
  end

  assign rdata = rdata_reg;

`endif

endmodule
