module arx_handshake_dst (
    input  wire clk,
    input  wire flush,
    input  wire refuse,
    input  wire req_toggle,
    input  wire respond,
    input  wire respond_ok,
    output wire request,
    output wire ack_toggle,
    output wire ack_ok
);

  reg  ack_reg;
  reg  ok_reg;
  wire req_sync;

  arx_sync u_req_sync (
      .clk(clk),
      .d  (req_toggle),
      .q  (req_sync)
  );

  assign request = req_sync != ack_reg;

  // Refuse answers a waiting request with ok low. The ok flag changes only with the acknowledge
  // toggle, so it is never sampled while moving. Flush is asserted only while the far end is in
  // its own reset and listens to nothing, so there it is cleared unconditionally.
  always @(posedge clk) begin
    if (flush) begin
      ack_reg <= req_sync;
      ok_reg  <= 1'b0;
    end else if (refuse) begin
      if (request) begin
        ack_reg <= req_sync;
        ok_reg  <= 1'b0;
      end
    end else if (respond) begin
      ack_reg <= req_sync;
      ok_reg  <= respond_ok;
    end
  end

  assign ack_toggle = ack_reg;
  assign ack_ok = ok_reg;

endmodule
