`include "arx_defs.vh"

module arx_ffe #(
    parameter integer LANES = 144
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [  LANES*`ARX_SAMPLE_W-1:0] s_data,
    input  wire                             s_valid,
    input  wire [`ARX_TAPS*`ARX_COEF_W-1:0] coef_shadow,
    input  wire                             coef_commit,
    output wire [`ARX_TAPS*`ARX_COEF_W-1:0] coef_active,
    output wire [       LANES*`ARX_Y_W-1:0] m_data,
    output wire                             m_valid,
    output wire                             m_version
);

  localparam integer HISTORY = `ARX_TAPS - 1;
  localparam integer DIGITS = (`ARX_COEF_W + 1) / 2;
  localparam integer DIGIT_W = 3;
  localparam integer ACC_W = `ARX_SAMPLE_W + `ARX_COEF_W + 4;
  localparam integer DIGIT_SET_W = `ARX_TAPS * DIGITS * DIGIT_W;

  // coverage is off here, because this function only computes parameters during elaboration
  /* verilator coverage_off */
  // largest lane group of at most 9 lanes that divides the word
  //
  // Groups stay small so that the loops of one group unroll within the default limit of the slang
  // front end. Verilator keeps the lane loop of a group as a loop, which keeps the model small.
  function automatic integer group_size;
    input integer lanes;
    integer size;
    begin
      group_size = 1;
      for (size = 1; size <= 9; size = size + 1) begin
        if (lanes % size == 0) group_size = size;
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam integer GROUP_LANES = group_size(LANES);
  localparam integer GROUPS = LANES / GROUP_LANES;

  wire [          DIGIT_SET_W-1:0] digits;
  wire [         GROUPS*ACC_W-1:0] correction;
  wire [HISTORY*`ARX_SAMPLE_W-1:0] history;

  genvar group;

  // active set, sample history, valid flag and version
  arx_ffe_word #(
      .LANES      (LANES),
      .GROUP_LANES(GROUP_LANES),
      .DIGITS     (DIGITS),
      .DIGIT_W    (DIGIT_W),
      .ACC_W      (ACC_W)
  ) u_word (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tail     (s_data[LANES*`ARX_SAMPLE_W-1-:HISTORY*`ARX_SAMPLE_W]),
      .s_valid    (s_valid),
      .coef_shadow(coef_shadow),
      .coef_commit(coef_commit),
      .coef_active(coef_active),
      .digits     (digits),
      .correction (correction),
      .history    (history),
      .m_valid    (m_valid),
      .m_version  (m_version)
  );

  wire [(LANES+HISTORY)*`ARX_SAMPLE_W-1:0] samples = {s_data, history};

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      arx_ffe_group #(
          .GROUP_LANES(GROUP_LANES),
          .DIGITS     (DIGITS),
          .DIGIT_W    (DIGIT_W),
          .ACC_W      (ACC_W)
      ) u_group (
          .clk(clk),
          .samples(samples[group*GROUP_LANES*`ARX_SAMPLE_W+:(GROUP_LANES+HISTORY)*`ARX_SAMPLE_W]),
          .digits(digits),
          .correction(correction[group*ACC_W+:ACC_W]),
          .y(m_data[group*GROUP_LANES*`ARX_Y_W+:GROUP_LANES*`ARX_Y_W])
      );
    end
  endgenerate

endmodule
