`include "arx_defs.vh"

module arx_mon #(
    parameter integer LANES = 144
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [LANES*`ARX_SYM_W-1:0] s_data,
    input  wire                        s_valid,
    input  wire [  LANES*`ARX_Y_W-1:0] s_y,
    input  wire                        s_y_valid,
    input  wire [LANES*`ARX_SYM_W-1:0] s_dec,
    input  wire [LANES*`ARX_ERR_W-1:0] s_err,
    input  wire                        s_dec_valid,
    input  wire [    `ARX_COUNT_W-1:0] s_sat_count,
    input  wire [    `ARX_COUNT_W-1:0] s_disagree,
    input  wire [    `ARX_OUTER_W-1:0] s_outer,
    input  wire                        cfg_bit_swap,
    input  wire [                 1:0] cfg_prbs_sel,
    input  wire                        cfg_hist_freeze,
    input  wire [                 4:0] cfg_snr_window,
    input  wire [                 7:0] cfg_pe_thr,
    input  wire [    `ARX_COUNT_W-1:0] cfg_sat_thr,
    input  wire                        clear_counters,
    input  wire                        clear_hist,
    input  wire                        hist_rd_req,
    input  wire [                 1:0] hist_rd_level,
    input  wire [                 7:0] hist_rd_bin,
    output wire                        hist_rd_valid,
    output wire [                31:0] hist_rd_data,
    output wire                        m_prbs_lock,
    output wire [                31:0] m_word_count,
    output wire [                31:0] m_prbs_err_count,
    output wire [                31:0] m_sat_count,
    output wire [                31:0] m_disagree_count,
    output wire [                31:0] m_pe_count,
    output wire [                31:0] m_snr_sum,
    output wire                        m_sat_event,
    output wire                        m_hist_busy
);

  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer Y_W = `ARX_Y_W;
  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer ERR_W = `ARX_ERR_W;
  localparam integer BIN_W = 8;
  localparam integer BIN_DATA_W = 32;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer LFSR_W = 16;
  // An 8-bit draw reaches every lane only up to 256 lanes. The draw is widened only above that, so
  // the small and large builds keep the lanes they sample.
  localparam integer DRAW_W = LANES > 256 ? LFSR_W : 8;
  localparam [LFSR_W-1:0] LFSR_TAPS = 16'hb400;
  localparam [LFSR_W-1:0] LFSR_SEED = 16'hace1;
  localparam [DRAW_W+LANE_W-1:0] LANES_CONST = LANES[DRAW_W+LANE_W-1:0];

  // MON set one edge behind the commit
  //
  // The pseudo-error limit is a product registered from PE_THR, so the other fields of the set
  // take the same edge to keep the set atomic.
  reg [             1:0] prbs_sel_reg;
  reg                    hist_freeze_reg;
  reg [             4:0] snr_window_reg;
  reg [`ARX_COUNT_W-1:0] sat_thr_reg;

  always @(posedge clk) begin
    prbs_sel_reg    <= cfg_prbs_sel;
    hist_freeze_reg <= cfg_hist_freeze;
    snr_window_reg  <= cfg_snr_window;
    sat_thr_reg     <= cfg_sat_thr;
  end

  // lane draw scaled to the lane count
  reg  [       LFSR_W-1:0] lfsr_reg;
  reg  [       LANE_W-1:0] lane_reg;
  wire [       LFSR_W-1:0] lfsr_next;
  // the fraction bits of the scaled draw are dropped
  // verilator lint_off UNUSEDSIGNAL
  wire [DRAW_W+LANE_W-1:0] lane_scaled;
  // verilator lint_on UNUSEDSIGNAL

  assign lfsr_next   = {1'b0, lfsr_reg[LFSR_W-1:1]} ^ (lfsr_reg[0] ? LFSR_TAPS : {LFSR_W{1'b0}});
  assign lane_scaled = {{LANE_W{1'b0}}, lfsr_reg[LFSR_W-1-:DRAW_W]} * LANES_CONST;

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= LFSR_SEED;
    end else begin
      lfsr_reg <= lfsr_next;
    end
  end

  always @(posedge clk) begin
    lane_reg <= lane_scaled[DRAW_W+LANE_W-1:DRAW_W];
  end

  // one lane of the corrected word, held until its decision arrives
  reg [   Y_W-1:0] y_pick_reg;
  reg [   Y_W-1:0] y_hold_reg;
  reg [LANE_W-1:0] y_lane_reg;
  reg [LANE_W-1:0] dec_lane_reg;
  reg [ BIN_W-1:0] sample_bin_reg;
  reg [ SYM_W-1:0] sample_level_reg;
  reg [ ERR_W-1:0] sample_err_reg;
  reg              sample_valid_reg;

  always @(posedge clk) begin
    y_pick_reg       <= s_y[lane_reg*Y_W+:Y_W];
    y_lane_reg       <= lane_reg;
    y_hold_reg       <= y_pick_reg;
    dec_lane_reg     <= y_lane_reg;
    sample_bin_reg   <= {~y_hold_reg[Y_W-1], y_hold_reg[Y_W-2:Y_W-BIN_W]};
    sample_level_reg <= s_dec[dec_lane_reg*SYM_W+:SYM_W];
    sample_err_reg   <= s_err[dec_lane_reg*ERR_W+:ERR_W];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_valid_reg <= 1'b0;
    end else begin
      sample_valid_reg <= s_dec_valid;
    end
  end

  // prbs checker
  wire word_enable;

  arx_mon_prbs #(
      .LANES(LANES)
  ) u_prbs (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_data       (s_data),
      .s_valid      (s_valid),
      .cfg_bit_swap (cfg_bit_swap),
      .cfg_prbs_sel (prbs_sel_reg),
      .clear        (clear_counters),
      .m_lock       (m_prbs_lock),
      .m_word_enable(word_enable),
      .m_word_count (m_word_count),
      .m_err_count  (m_prbs_err_count)
  );

  // histograms
  wire [           LEVELS-1:0] ram_enable;
  wire [           LEVELS-1:0] ram_write;
  wire [            BIN_W-1:0] ram_addr;
  wire [       BIN_DATA_W-1:0] ram_wdata;
  wire [LEVELS*BIN_DATA_W-1:0] ram_rdata;

  arx_mon_hist #(
      .BIN_W (BIN_W),
      .DATA_W(BIN_DATA_W)
  ) u_hist (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_bin     (sample_bin_reg),
      .s_level   (sample_level_reg),
      .s_valid   (sample_valid_reg),
      .cfg_freeze(hist_freeze_reg),
      .clear     (clear_hist),
      .rd_req    (hist_rd_req),
      .rd_level  (hist_rd_level),
      .rd_bin    (hist_rd_bin),
      .rd_valid  (hist_rd_valid),
      .rd_data   (hist_rd_data),
      .m_busy    (m_hist_busy),
      .ram_enable(ram_enable),
      .ram_write (ram_write),
      .ram_addr  (ram_addr),
      .ram_wdata (ram_wdata),
      .ram_rdata (ram_rdata)
  );

  genvar level;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_ram
      arx_ram_sp #(
          .DEPTH (1 << BIN_W),
          .WIDTH (BIN_DATA_W),
          .ADDR_W(BIN_W)
      ) u_ram (
          .clk   (clk),
          .enable(ram_enable[level]),
          .write (ram_write[level]),
          .addr  (ram_addr),
          .wdata (ram_wdata),
          .rdata (ram_rdata[level*BIN_DATA_W+:BIN_DATA_W])
      );
    end
  endgenerate

  // counters and snr window
  arx_mon_stats #(
      .LANES(LANES)
  ) u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_sat_count     (s_sat_count),
      .s_disagree      (s_disagree),
      .s_err           (s_err),
      .s_word_enable   (word_enable),
      .s_snr_err       (sample_err_reg),
      .s_snr_valid     (sample_valid_reg),
      .cfg_snr_window  (snr_window_reg),
      .s_outer         (s_outer),
      .cfg_pe_thr      (cfg_pe_thr),
      .cfg_sat_thr     (sat_thr_reg),
      .clear           (clear_counters),
      .m_sat_count     (m_sat_count),
      .m_sat_event     (m_sat_event),
      .m_disagree_count(m_disagree_count),
      .m_pe_count      (m_pe_count),
      .m_snr_sum       (m_snr_sum)
  );

  // the final slicer's valid flag is the corrected word's, two cycles later
  wire unused_ok;

  assign unused_ok = &{1'b0, s_y_valid};

endmodule
