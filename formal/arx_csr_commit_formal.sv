`include "arx_defs.vh"
`include "arx_regs.vh"

module arx_csr_commit_formal (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    link_down,
    input wire [                      4*32-1:0]   shadow,
    input wire                                    cmd_req_toggle,
    input wire [                `ARX_SETS+2:0]    cmd_payload,
    input wire [                      2*32-1:0]   status,
    input wire                                    ind_req_toggle,
    input wire [                          11:0]   ind_address,
    input wire [`ARX_SLICES*`ARX_OFFSET_W-1:0]    st_offset,
    input wire [  `ARX_SLICES*`ARX_GAIN_W-1:0]    st_gain,
    input wire [  `ARX_SLICES*`ARX_TRIM_W-1:0]    st_trim,
    input wire                                    hist_rd_valid,
    input wire [                          31:0]   hist_rd_data,
    input wire                                    ev_req_toggle,
    input wire                                    ev_lock_loss,
    input wire                                    ev_saturation,
    input wire                                    sig_det,
    input wire [              `ARX_EVENT_W-1:0]   st_timeout_count
);

  // four settings words: two in set 0, one in set 3, one in set 6
  localparam integer SHADOWS = 4;
  localparam integer STATUS_WORDS = 2;
  localparam integer SETS = `ARX_SETS;
  localparam integer PAYLOAD_W = SETS + 4;
  localparam [SHADOWS*3-1:0] SHADOW_SET = {3'd6, 3'd3, 3'd0, 3'd0};
  localparam [SHADOWS*32-1:0] SHADOW_MASK = {
    32'hffff_ffff, 32'h8000_0001, 32'hffff_03ff, 32'h0000_000f
  };
  localparam [SHADOWS*32-1:0] SHADOW_RESET = {
    32'hdead_beef, 32'h0000_0001, 32'h1234_0155, 32'h0000_0005
  };

  wire                         link_down_ack;
  wire                         rx_ready;
  wire [       SHADOWS*32-1:0] active;
  wire [       SHADOWS*32-1:0] active_next;
  wire                         cmd_ack_toggle;
  wire                         cmd_ack_ok;
  wire                         cmd_clear_counters;
  wire                         cmd_clear_hist;
  wire                         cmd_gain_write;
  wire [  STATUS_WORDS*32-1:0] snapshot;
  wire                         ind_ack_toggle;
  wire                         ind_ack_ok;
  wire [                 31:0] ind_data;
  wire                         hist_rd_req;
  wire [                  1:0] hist_rd_level;
  wire [                  7:0] hist_rd_bin;
  wire                         ev_ack_toggle;
  wire                         ev_ack_ok;
  wire [                  4:0] ev_data;

  arx_csr_rx #(
      .SHADOWS     (SHADOWS),
      .STATUS_WORDS(STATUS_WORDS),
      .SHADOW_SET  (SHADOW_SET),
      .SHADOW_MASK (SHADOW_MASK),
      .SHADOW_RESET(SHADOW_RESET),
      .PAYLOAD_W   (PAYLOAD_W)
  ) u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_down         (link_down),
      .link_down_ack     (link_down_ack),
      .rx_ready          (rx_ready),
      .shadow            (shadow),
      .active            (active),
      .active_next       (active_next),
      .cmd_req_toggle    (cmd_req_toggle),
      .cmd_payload       (cmd_payload),
      .cmd_ack_toggle    (cmd_ack_toggle),
      .cmd_ack_ok        (cmd_ack_ok),
      .cmd_clear_counters(cmd_clear_counters),
      .cmd_clear_hist    (cmd_clear_hist),
      .cmd_gain_write    (cmd_gain_write),
      .status            (status),
      .snapshot          (snapshot),
      .ind_req_toggle    (ind_req_toggle),
      .ind_address       (ind_address),
      .ind_ack_toggle    (ind_ack_toggle),
      .ind_ack_ok        (ind_ack_ok),
      .ind_data          (ind_data),
      .st_offset         (st_offset),
      .st_gain           (st_gain),
      .st_trim           (st_trim),
      .hist_rd_req       (hist_rd_req),
      .hist_rd_level     (hist_rd_level),
      .hist_rd_bin       (hist_rd_bin),
      .hist_rd_valid     (hist_rd_valid),
      .hist_rd_data      (hist_rd_data),
      .ev_req_toggle     (ev_req_toggle),
      .ev_ack_toggle     (ev_ack_toggle),
      .ev_ack_ok         (ev_ack_ok),
      .ev_data           (ev_data),
      .ev_lock_loss      (ev_lock_loss),
      .ev_saturation     (ev_saturation),
      .sig_det           (sig_det),
      .st_timeout_count  (st_timeout_count)
  );

  // history
  reg                  seen_reg = 1'b0;
  reg                  prev_rst_n_reg;
  reg                  prev_req_reg;
  reg                  prev_ack_reg;
  reg [PAYLOAD_W-1:0]  prev_payload_reg;
  reg [SHADOWS*32-1:0] prev_shadow_reg;
  reg [SHADOWS*32-1:0] prev_active_reg;
  reg [SHADOWS*32-1:0] copy_reg;
  reg                  landed_reg;
  reg [           2:0] reset_cycles_reg = 3'd0;
  reg                  powered_reg = 1'b0;
  reg [           3:0] link_down_history_reg;
  reg [           2:0] history_cycles_reg = 3'd0;

  wire                 checked;
  wire                 pending;
  wire                 prev_pending;
  wire                 moved;
  wire                 answered;
  wire                 landed;
  wire [  SHADOWS-1:0] word_whole;
  wire [  SHADOWS-1:0] word_sent;
  wire [  SHADOWS-1:0] word_reset;

  assign checked = seen_reg && prev_rst_n_reg;
  assign pending = cmd_req_toggle != cmd_ack_toggle;
  assign prev_pending = prev_req_reg != prev_ack_reg;
  assign moved = ((active ^ prev_active_reg) & SHADOW_MASK) != {(SHADOWS * 32) {1'b0}};
  assign answered = cmd_ack_toggle != prev_ack_reg;

  genvar word;

  generate
    for (word = 0; word < SHADOWS; word = word + 1) begin : settings
      wire [31:0] mask = SHADOW_MASK[word*32+:32];
      wire [31:0] value = active[word*32+:32] & mask;
      wire        named = prev_payload_reg[SHADOW_SET[word*3+:3]];

      assign word_sent[word] = !named || value == (prev_shadow_reg[word*32+:32] & mask);
      assign word_whole[word] = named ? word_sent[word] :
          value == (prev_active_reg[word*32+:32] & mask);
      assign word_reset[word] = value == (SHADOW_RESET[word*32+:32] & mask);
    end
  endgenerate

  // a move of the settings in force during the request, cleared by a reset or a link-down
  assign landed = checked && prev_pending && !link_down && (landed_reg || moved);

  always @(posedge clk) begin
    seen_reg         <= seen_reg || !rst_n;
    prev_rst_n_reg   <= rst_n;
    prev_req_reg     <= cmd_req_toggle;
    prev_ack_reg     <= cmd_ack_toggle;
    prev_payload_reg <= cmd_payload;
    prev_shadow_reg  <= shadow;
    prev_active_reg  <= active;
    copy_reg         <= active_next;
    landed_reg       <= landed;
    reset_cycles_reg <= rst_n ? 3'd0 : reset_cycles_reg + {2'd0, reset_cycles_reg != 3'd4};
    powered_reg      <= powered_reg || (seen_reg && rst_n);
    link_down_history_reg <= {link_down_history_reg[2:0], link_down};
    history_cycles_reg <= history_cycles_reg + {2'd0, history_cycles_reg != 3'd4};
  end

  // Bits 2 and 3 of the history are the synchronized link-down level before the edge of the last
  // answer and one edge earlier. The rx_clk end takes no request while either is high.
  wire taken_in_flush;

  assign taken_in_flush = answered && cmd_ack_ok &&
      (link_down_history_reg[2] || link_down_history_reg[3]);

  // The synchronized reset lasts at least four cycles, as the reset input does. The pclk end starts
  // no request before the first rx_clk reset ends, because the synchronizer flops hold power-up
  // values until then. It toggles a request only once the last one is answered, and holds the
  // shadows and the set mask while it waits.
  always @* begin
    if (reset_cycles_reg != 3'd0 && reset_cycles_reg != 3'd4) begin
      assume (!rst_n);
    end
    if (!powered_reg) begin
      assume (cmd_req_toggle == prev_req_reg);
    end
    if (seen_reg) begin
      assume (cmd_req_toggle == prev_req_reg || !prev_pending);
      assume (!prev_pending || !pending ||
          (shadow == prev_shadow_reg && cmd_payload == prev_payload_reg));
    end
  end

  // settings in force
  always @(posedge clk) begin
    commit_reset : assert (!seen_reg || prev_rst_n_reg || &word_reset);
    commit_whole : assert (!checked || !moved || (prev_pending && &word_whole));
    commit_answered : assert (!checked || !answered || !cmd_ack_ok || &word_sent);
    commit_refused : assert (!checked || !answered || cmd_ack_ok || !landed);
    // a copy made from active_next, as the units make theirs, takes a commit at its own edge
    copy_whole : assert (!seen_reg || copy_reg == active);
    // a cleared toggle that arrives with the fall of the link-down level is never taken
    flush_refuses : assert (history_cycles_reg != 3'd4 || !taken_in_flush);
  end

`ifdef REACH
  always @(posedge clk) begin
    if (checked) begin
      cover (moved && prev_payload_reg[0] && prev_payload_reg[6]);
      cover (answered && cmd_ack_ok && moved);
      cover (answered && !cmd_ack_ok);
    end
  end
`endif

endmodule
