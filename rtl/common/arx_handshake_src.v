module arx_handshake_src (
    input  wire clk,
    input  wire clear,
    input  wire start,
    input  wire ack_toggle,
    output wire req_toggle,
    output wire idle,
    output wire done
);

  reg  req_reg;
  reg  wait_reg;
  wire ack_sync;

  arx_sync u_ack_sync (
      .clk(clk),
      .d  (ack_toggle),
      .q  (ack_sync)
  );

  // the answer is in once the acknowledge toggle has caught up with the request
  assign done = wait_reg && (ack_sync == req_reg);
  assign idle = !wait_reg && (ack_sync == req_reg);

  // the toggle resets only on clear, which the owner asserts after the far end has aligned to it
  always @(posedge clk) begin
    if (clear) begin
      req_reg  <= 1'b0;
      wait_reg <= 1'b0;
    end else if (start) begin
      req_reg  <= !req_reg;
      wait_reg <= 1'b1;
    end else if (done) begin
      wait_reg <= 1'b0;
    end
  end

  assign req_toggle = req_reg;

endmodule
