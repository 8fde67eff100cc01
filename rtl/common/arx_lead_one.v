module arx_lead_one #(
    parameter integer WIDTH   = 8,
    parameter integer INDEX_W = 3
) (
    input  wire [  WIDTH-1:0] s_value,
    output reg  [INDEX_W-1:0] m_index
);

  // position of the highest set bit, 0 for a value of 0
  always @(*) begin : p_search
    integer b;
    m_index = {INDEX_W{1'b0}};
    for (b = 0; b < WIDTH; b = b + 1) begin
      if (s_value[b]) begin
        m_index = b[INDEX_W-1:0];
      end
    end
  end

endmodule
