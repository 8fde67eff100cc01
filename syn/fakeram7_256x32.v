// port list of the platform's one-port RAM macro, so that elaboration sees it as a black box
(* blackbox *)
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);
endmodule
