`include "arx_defs.vh"

module arx_mon_prbs #(
    parameter integer LANES = 144
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [LANES*`ARX_SYM_W-1:0] s_data,
    input  wire                        s_valid,
    input  wire                        cfg_bit_swap,
    input  wire [                 1:0] cfg_prbs_sel,
    input  wire                        clear,
    output wire                        m_lock,
    output wire                        m_word_enable,
    output wire [                31:0] m_word_count,
    output wire [                31:0] m_err_count
);

  localparam integer BITS = LANES * `ARX_SYM_W;
  localparam integer HISTORY = 31;
  localparam integer FLAG_COUNT_W = $clog2(BITS) + 1;
  localparam integer RUN_W = 4;
  localparam [RUN_W-1:0] RUN_LAST = 4'd15;

  // stream order of the word, earliest bit first
  wire [BITS-1:0] stream;

  genvar symbol;
  genvar bit_index;

  generate
    for (symbol = 0; symbol < LANES; symbol = symbol + 1) begin : g_symbol
      assign stream[2*symbol]   = cfg_bit_swap ? s_data[2*symbol] : s_data[2*symbol+1];
      assign stream[2*symbol+1] = cfg_bit_swap ? s_data[2*symbol+1] : s_data[2*symbol];
    end
  endgenerate

  // self-synchronizing flags, the earlier bits from the previous valid word
  reg  [     HISTORY-1:0] history_reg;
  reg  [        BITS-1:0] flag_reg;
  reg                     flag_valid_reg;
  wire [HISTORY+BITS-1:0] extended;
  wire [        BITS-1:0] flag_next;

  assign extended = {stream, history_reg};

  generate
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_flag
      localparam integer AT = HISTORY + bit_index;

      wire prbs7 = extended[AT] ^ extended[AT-7] ^ extended[AT-6];
      wire prbs15 = extended[AT] ^ extended[AT-15] ^ extended[AT-14];
      wire prbs31 = extended[AT] ^ extended[AT-31] ^ extended[AT-28];

      // the reserved selection 3 checks PRBS31
      assign flag_next[bit_index] = cfg_prbs_sel == 2'd0 ? prbs7 :
          cfg_prbs_sel == 2'd1 ? prbs15 : prbs31;
    end
  endgenerate

  always @(posedge clk) begin
    flag_reg <= flag_next;
    if (s_valid) begin
      history_reg <= extended[HISTORY+BITS-1:BITS];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      flag_valid_reg <= 1'b0;
    end else begin
      flag_valid_reg <= s_valid;
    end
  end

  // flags of the word and lock
  wire [FLAG_COUNT_W-1:0] flag_count_next;
  reg  [FLAG_COUNT_W-1:0] flag_count_reg;
  reg                     counted_reg;
  reg                     lock_reg;
  reg  [       RUN_W-1:0] run_reg;
  wire                    any_flag;

  arx_count #(
      .WIDTH  (BITS),
      .COUNT_W(FLAG_COUNT_W)
  ) u_count (
      .flags(flag_reg),
      .count(flag_count_next)
  );

  assign any_flag = |flag_reg;

  always @(posedge clk) begin
    flag_count_reg <= flag_count_next;
  end

  // A run is a series of clean words while unlocked or of flagged words while locked, and 16 of
  // them in a row toggle the lock.
  always @(posedge clk) begin
    if (!rst_n || !flag_valid_reg) begin
      lock_reg <= 1'b0;
      run_reg  <= {RUN_W{1'b0}};
    end else if (lock_reg != any_flag) begin
      run_reg <= {RUN_W{1'b0}};
    end else if (run_reg == RUN_LAST) begin
      lock_reg <= !lock_reg;
      run_reg  <= {RUN_W{1'b0}};
    end else begin
      run_reg <= run_reg + 1'b1;
    end
  end

  // the word count waits for the flag count, so both counters hold the same words at every edge
  reg word_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      counted_reg    <= 1'b0;
      word_valid_reg <= 1'b0;
    end else begin
      counted_reg    <= flag_valid_reg & lock_reg;
      word_valid_reg <= flag_valid_reg;
    end
  end

  // counters
  arx_mon_counter #(
      .STEP_W(1)
  ) u_word_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .add  (word_valid_reg),
      .step (1'b1),
      .count(m_word_count)
  );

  arx_mon_counter #(
      .STEP_W(FLAG_COUNT_W)
  ) u_err_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .add  (counted_reg),
      .step (flag_count_reg),
      .count(m_err_count)
  );

  assign m_lock        = lock_reg;
  assign m_word_enable = word_valid_reg;

endmodule
