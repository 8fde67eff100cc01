`include "arx_defs.vh"

module arx_mon_sva #(
    parameter int LANES = 144
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_valid,
    input logic [ LANES*`ARX_ERR_W-1:0] s_err,
    input logic [    `ARX_COUNT_W-1:0] s_sat_count,
    input logic [    `ARX_COUNT_W-1:0] s_disagree,
    input logic [    `ARX_OUTER_W-1:0] s_outer,
    input logic [               1:0] cfg_prbs_sel,
    input logic                      cfg_hist_freeze,
    input logic [               4:0] cfg_snr_window,
    input logic [               7:0] cfg_pe_thr,
    input logic [    `ARX_COUNT_W-1:0] cfg_sat_thr,
    input logic [               1:0] applied_prbs_sel,
    input logic                      applied_hist_freeze,
    input logic [               4:0] applied_snr_window,
    input logic [    `ARX_COUNT_W-1:0] applied_sat_thr,
    input logic [     `ARX_ERR_W-1:0] applied_pe_limit,
    input logic                      clear_counters,
    input logic                      hist_rd_req,
    input logic                      hist_rd_valid,
    input logic [              31:0] hist_rd_data,
    input logic                      m_prbs_lock,
    input logic [              31:0] m_word_count,
    input logic [              31:0] m_prbs_err_count,
    input logic [              31:0] m_sat_count,
    input logic [              31:0] m_disagree_count,
    input logic [              31:0] m_pe_count,
    input logic                      m_hist_busy,
    input logic [   `ARX_LEVELS-1:0] ram_enable,
    input logic [   `ARX_LEVELS-1:0] ram_write,
    input logic [               7:0] ram_addr,
    input logic [              31:0] ram_wdata,
    input logic [`ARX_LEVELS*32-1:0] ram_rdata,
    input logic                      take_read,
    input logic                      take_update,
    input logic                      write_back,
    input logic                      clear_write,
    input logic [    `ARX_SYM_W-1:0] answer_level
);

  localparam int LEVELS = `ARX_LEVELS;
  localparam int COUNTERS = 5;
  localparam int HISTORY = 3;
  localparam int RUN_LOCK = 16;
  localparam int ANSWER_LIMIT = 8;
  localparam logic [31:0] COUNT_MAX = '1;
  localparam int ERR_W = `ARX_ERR_W;
  // A word on m_rx_data in cycle c is taken by every counter at edge c + 3. Seen from the check at
  // edge t, history index i holds cycle t - 2 - i, so that word sits at index 2, its ingress
  // saturation count at index 2 + ARX_INGRESS_TO_DATA and its final-slicer pseudo-error count at
  // index 2 + ARX_FINAL_TO_DATA.
  localparam int WORD_INDEX = 2;
  localparam int SAT_INDEX = WORD_INDEX + `ARX_INGRESS_TO_DATA;
  localparam int DISAGREE_INDEX = WORD_INDEX;
  localparam int PE_INDEX = WORD_INDEX + `ARX_FINAL_TO_DATA;
  localparam int PE_DELAY = PE_INDEX + 1;
  localparam int COUNT_LIMIT = (1 << `ARX_COUNT_W) - 1;

  // checks start at the first reset, because the state before it is arbitrary
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  // history, bit i sampled i + 1 edges before the current one
  logic [HISTORY-1:0] rst_history_reg;
  logic [WORD_INDEX:0] valid_history_reg;
  logic               armed;

  always_ff @(posedge clk) begin
    rst_history_reg   <= {rst_history_reg[HISTORY-2:0], rst_n};
    valid_history_reg <= {valid_history_reg[WORD_INDEX-1:0], s_valid};
  end

  assign armed = rst_n & reset_seen_reg & (&rst_history_reg);

  // the counter step checks need a history as deep as the saturation line out of reset
  logic [SAT_INDEX+1:0] count_rst_history_reg;
  logic                 armed_counts;

  always_ff @(posedge clk) begin
    count_rst_history_reg <= {count_rst_history_reg[SAT_INDEX:0], rst_n};
  end

  assign armed_counts = armed & (&count_rst_history_reg);

  // histogram ram, one access source per cycle
  a_one_access :
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      {take_read, take_update, write_back, clear_write}
  ));

  a_no_update_in_clear :
  assert property (@(posedge clk) disable iff (!armed) m_hist_busy |-> !take_update && !write_back);

  // an update writes the word read in the cycle before, incremented and saturated
  logic [LEVELS-1:0] enable_past_reg;
  logic [LEVELS-1:0] write_past_reg;
  logic [       7:0] addr_past_reg;
  logic [       1:0] take_read_history_reg;
  logic [      31:0] answer_expected_reg;
  logic              write_ok;

  always_ff @(posedge clk) begin
    enable_past_reg <= ram_enable;
    write_past_reg <= ram_write;
    addr_past_reg <= ram_addr;
    take_read_history_reg <= {take_read_history_reg[0], take_read};
    answer_expected_reg <= ram_rdata[answer_level*32+:32];
  end

  always_comb begin
    logic [31:0] current;
    write_ok = 1'b1;
    for (int level = 0; level < LEVELS; level++) begin
      current = ram_rdata[level*32+:32];
      if (ram_write[level] && !clear_write) begin
        if (!enable_past_reg[level] || write_past_reg[level] || addr_past_reg != ram_addr) begin
          write_ok = 1'b0;
        end
        if (ram_wdata != (current == COUNT_MAX ? COUNT_MAX : current + 32'd1)) write_ok = 1'b0;
      end
    end
  end

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!armed) write_ok);

  a_clear_writes_zero :
  assert property (@(posedge clk) disable iff (!armed)
      clear_write |-> (&ram_write) && (&ram_enable) && ram_wdata == '0);

  // host reads
  a_answer_source :
  assert property (@(posedge clk) disable iff (!armed) hist_rd_valid == take_read_history_reg[1]);

  a_answer_data :
  assert property (@(posedge clk) disable iff (!armed) hist_rd_valid |-> hist_rd_data == answer_expected_reg);

  int answer_wait_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || hist_rd_valid) begin
      answer_wait_reg <= 0;
    end else if (hist_rd_req || answer_wait_reg != 0) begin
      answer_wait_reg <= answer_wait_reg + 1;
    end
  end

  a_answer_time :
  assert property (@(posedge clk) disable iff (!armed) answer_wait_reg <= ANSWER_LIMIT);

  // counters step up, stop at the maximum and clear
  logic [31:0] count_past_reg [COUNTERS];
  logic        clear_past_reg;
  logic        counters_ok;

  always_ff @(posedge clk) begin
    count_past_reg <= '{m_word_count, m_prbs_err_count, m_sat_count, m_disagree_count, m_pe_count};
    clear_past_reg <= clear_counters;
  end

  always_comb begin
    logic [31:0] now[COUNTERS];
    int step_max[COUNTERS];
    now = '{m_word_count, m_prbs_err_count, m_sat_count, m_disagree_count, m_pe_count};
    step_max = '{1, 2 * LANES, COUNT_LIMIT, COUNT_LIMIT, LANES};
    counters_ok = 1'b1;
    for (int i = 0; i < COUNTERS; i++) begin
      if (clear_past_reg) begin
        if (now[i] != '0) counters_ok = 1'b0;
      end else begin
        if (now[i] < count_past_reg[i]) counters_ok = 1'b0;
        if (count_past_reg[i] == COUNT_MAX && now[i] != COUNT_MAX) counters_ok = 1'b0;
        if (longint'(now[i]) - longint'(count_past_reg[i]) > longint'(step_max[i]))
          counters_ok = 1'b0;
      end
    end
  end

  a_counters :
  assert property (@(posedge clk) disable iff (!armed) counters_ok);

  // Each word's pseudo-errors are the lanes whose error magnitude reaches (R * outer) >> 7, with R
  // and outer as they were one edge before the word reached the final slicer.
  logic [               7:0] pe_thr_past_reg;
  logic [`ARX_OUTER_W-1:0] outer_past_reg;
  int                        pe_expected_reg [PE_DELAY];
  logic [`ARX_COUNT_W-1:0] sat_history_reg [SAT_INDEX+1];
  logic [`ARX_COUNT_W-1:0] disagree_history_reg [DISAGREE_INDEX+1];
  int                        pe_expected;
  logic                      word_step;
  logic                      words_ok;
  logic                      steps_ok;

  always_comb begin
    int limit;
    int magnitude;
    limit = (int'(pe_thr_past_reg) * int'(outer_past_reg)) >>> `ARX_RELATIVE_FRAC;
    pe_expected = 0;
    for (int n = 0; n < LANES; n++) begin
      magnitude = int'($signed(s_err[n*ERR_W+:ERR_W]));
      magnitude = magnitude < 0 ? -magnitude : magnitude;
      if (magnitude >= limit) pe_expected++;
    end
  end

  always_ff @(posedge clk) begin
    pe_thr_past_reg <= cfg_pe_thr;
    outer_past_reg  <= s_outer;
    pe_expected_reg <= {pe_expected, pe_expected_reg[0:PE_DELAY-2]};
    sat_history_reg <= {s_sat_count, sat_history_reg[0:SAT_INDEX-1]};
    disagree_history_reg <= {s_disagree, disagree_history_reg[0:DISAGREE_INDEX-1]};
  end

  // every counter takes a word at the edge at which CNT_WORDS counts it, and only then
  always_comb begin
    logic [31:0] now[COUNTERS];
    longint expected[COUNTERS];
    now = '{m_word_count, m_prbs_err_count, m_sat_count, m_disagree_count, m_pe_count};
    word_step = m_word_count != count_past_reg[0];
    expected[2] = longint'(sat_history_reg[SAT_INDEX]);
    expected[3] = longint'(disagree_history_reg[DISAGREE_INDEX]);
    expected[4] = longint'(pe_expected_reg[PE_INDEX]);
    words_ok = 1'b1;
    steps_ok = 1'b1;
    if (!clear_past_reg && count_past_reg[0] != COUNT_MAX) begin
      if (word_step != valid_history_reg[WORD_INDEX]) words_ok = 1'b0;
      for (int i = 1; i < COUNTERS; i++) begin
        if (now[i] != count_past_reg[i] && !word_step) steps_ok = 1'b0;
        if (i >= 2 && count_past_reg[i] != COUNT_MAX && now[i] != COUNT_MAX &&
            longint'(now[i]) - longint'(count_past_reg[i]) != (word_step ? expected[i] : 0))
          steps_ok = 1'b0;
      end
    end
  end

  a_words_counted :
  assert property (@(posedge clk) disable iff (!armed_counts) words_ok);

  a_counters_with_words :
  assert property (@(posedge clk) disable iff (!armed_counts) steps_ok);

  // Every field of the MON set applies one edge after it is in force. PE_THR goes through the
  // registered limit, the other fields through their own copies, so a commit reaches all at once.
  logic [               1:0] prbs_sel_past_reg;
  logic                      hist_freeze_past_reg;
  logic [               4:0] snr_window_past_reg;
  logic [`ARX_COUNT_W-1:0] sat_thr_past_reg;
  logic [      ERR_W-1:0] pe_limit_expected;

  always_ff @(posedge clk) begin
    prbs_sel_past_reg    <= cfg_prbs_sel;
    hist_freeze_past_reg <= cfg_hist_freeze;
    snr_window_past_reg  <= cfg_snr_window;
    sat_thr_past_reg     <= cfg_sat_thr;
  end

  always_comb begin
    int limit;
    limit = (int'(pe_thr_past_reg) * int'(outer_past_reg)) >>> `ARX_RELATIVE_FRAC;
    pe_limit_expected = limit > (1 << ERR_W) - 1 ? '1 : ERR_W'(limit);
  end

  a_mon_set_edge :
  assert property (@(posedge clk) disable iff (!armed)
      applied_prbs_sel == prbs_sel_past_reg && applied_hist_freeze == hist_freeze_past_reg &&
      applied_snr_window == snr_window_past_reg && applied_sat_thr == sat_thr_past_reg &&
      applied_pe_limit == pe_limit_expected);

  a_counters_reset :
  assert property (@(posedge clk) !rst_n |=> m_word_count == '0 && m_prbs_err_count == '0 &&
      m_sat_count == '0 && m_disagree_count == '0 && m_pe_count == '0);

  // lock follows the words two cycles late
  int   valid_run_reg;
  int   valid_run_past_reg;
  int   lock_age_reg;
  logic lock_past_reg;

  always_ff @(posedge clk) begin
    valid_run_reg <= !s_valid ? 0 : (valid_run_reg < RUN_LOCK ? valid_run_reg + 1 : RUN_LOCK);
    valid_run_past_reg <= valid_run_reg;
    lock_past_reg <= m_prbs_lock;
    lock_age_reg <= m_prbs_lock != lock_past_reg ? 0 : (lock_age_reg < RUN_LOCK ? lock_age_reg + 1 : RUN_LOCK);
  end

  a_lock_after_run :
  assert property (@(posedge clk) disable iff (!armed)
      m_prbs_lock && !lock_past_reg |-> valid_run_past_reg >= RUN_LOCK);

  a_unlock_without_valid :
  assert property (@(posedge clk) disable iff (!armed) !valid_history_reg[1] |-> !m_prbs_lock);

  a_unlock_after_run :
  assert property (@(posedge clk) disable iff (!armed)
      !m_prbs_lock && lock_past_reg && lock_age_reg < RUN_LOCK - 1 |-> !valid_history_reg[1]);

  a_count_while_locked :
  assert property (@(posedge clk) disable iff (!armed)
      m_prbs_err_count != count_past_reg[1] && !clear_past_reg |-> $past(
      m_prbs_lock, 2
  ));

endmodule

bind arx_mon arx_mon_sva #(
    .LANES(LANES)
) u_arx_mon_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_valid         (s_valid),
    .s_err           (s_err),
    .s_sat_count     (s_sat_count),
    .s_disagree      (s_disagree),
    .s_outer         (s_outer),
    .cfg_prbs_sel    (cfg_prbs_sel),
    .cfg_hist_freeze (cfg_hist_freeze),
    .cfg_snr_window  (cfg_snr_window),
    .cfg_pe_thr      (cfg_pe_thr),
    .cfg_sat_thr     (cfg_sat_thr),
    .applied_prbs_sel(prbs_sel_reg),
    .applied_hist_freeze(hist_freeze_reg),
    .applied_snr_window(snr_window_reg),
    .applied_sat_thr (sat_thr_reg),
    .applied_pe_limit(u_stats.pe_limit_reg),
    .clear_counters  (clear_counters),
    .hist_rd_req     (hist_rd_req),
    .hist_rd_valid   (hist_rd_valid),
    .hist_rd_data    (hist_rd_data),
    .m_prbs_lock     (m_prbs_lock),
    .m_word_count    (m_word_count),
    .m_prbs_err_count(m_prbs_err_count),
    .m_sat_count     (m_sat_count),
    .m_disagree_count(m_disagree_count),
    .m_pe_count      (m_pe_count),
    .m_hist_busy     (m_hist_busy),
    .ram_enable      (ram_enable),
    .ram_write       (ram_write),
    .ram_addr        (ram_addr),
    .ram_wdata       (ram_wdata),
    .ram_rdata       (ram_rdata),
    .take_read       (u_hist.take_read),
    .take_update     (u_hist.take_update),
    .write_back      (u_hist.write_back),
    .clear_write     (u_hist.clear_write),
    .answer_level    (u_hist.answer_level_reg)
);
