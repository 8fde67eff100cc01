`include "arx_defs.vh"
`include "arx_regs.vh"

module arx_csr_sva #(
    parameter int                        SHADOWS      = 50,
    parameter int                        STATUS_WORDS = 34,
    parameter int                        PAYLOAD_W    = 10,
    parameter logic [   SHADOWS*3-1:0]   SHADOW_SET   = '0,
    parameter logic [  SHADOWS*32-1:0]   SHADOW_MASK  = '0,
    parameter logic [  SHADOWS*32-1:0]   SHADOW_RESET = '0
) (
    input logic                       pclk,
    input logic                       p_rst_n,
    input logic                       rx_clk,
    input logic                       rx_rst_n,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic [               31:0] s_apb_prdata,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr,
    input logic                       irq,
    input logic                       link_up,
    input logic                       link_down,
    input logic                       clear,
    input logic [                4:0] int_status,
    input logic [                4:0] int_enable,
    input logic                       write_int_status,
    input logic [                4:0] write_bits,
    input logic                       cmd_idle,
    input logic                       ind_idle,
    input logic                       ev_idle,
    input logic                       cmd_req_toggle,
    input logic [      PAYLOAD_W-1:0] cmd_payload,
    input logic                       ind_req_toggle,
    input logic [               11:0] ind_address,
    input logic                       ev_req_toggle,
    input logic [     SHADOWS*32-1:0] shadow,
    input logic                       link_down_sync,
    input logic                       flush,
    input logic                       cmd_request,
    input logic                       ind_request,
    input logic                       ev_request,
    input logic                       cmd_take,
    input logic                       ind_take,
    input logic                       ev_take,
    input logic                       cmd_ack_toggle,
    input logic                       cmd_ack_ok,
    input logic                       ind_ack_toggle,
    input logic                       ind_ack_ok,
    input logic [               31:0] ind_data,
    input logic                       ev_ack_toggle,
    input logic                       ev_ack_ok,
    input logic [                4:0] ev_data,
    input logic [STATUS_WORDS*32-1:0] snapshot,
    input logic [     SHADOWS*32-1:0] active,
    input logic [     SHADOWS*32-1:0] active_next,
    input logic                       cmd_clear_counters,
    input logic                       cmd_clear_hist,
    input logic                       cmd_gain_write,
    input logic                       hist_rd_req
);

  localparam int COMMAND_BASE = `ARX_SETS;

  // Checks start at the first reset of each domain, because the state before it is arbitrary. A
  // reset counts once it has been seen at two edges, because a synchronizer that powers up at
  // random can pulse its output low for one edge before the reset input reaches it.
  /* verilator lint_off PROCASSINIT */
  logic p_seen_reg = 1'b0;
  logic rx_seen_reg = 1'b0;
  logic rx_settled_reg = 1'b0;
  logic p_low_reg = 1'b0;
  logic rx_low_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge pclk) begin
    p_low_reg <= !p_rst_n;
    if (!p_rst_n && p_low_reg) begin
      p_seen_reg <= 1'b1;
    end
  end

  always_ff @(posedge rx_clk) begin
    rx_low_reg <= !rx_rst_n;
    if (!rx_rst_n && rx_low_reg) begin
      rx_seen_reg <= 1'b1;
    end
  end

  // the first reset edge itself can still move registers from their arbitrary state
  always_ff @(posedge rx_clk) begin
    rx_settled_reg <= rx_seen_reg;
  end

  // pclk history
  logic                  prev_p_rst_n_reg;
  logic                  prev_clear_reg;
  logic                  prev_link_down_reg;
  logic                  prev_cmd_idle_reg;
  logic                  prev_ind_idle_reg;
  logic                  prev_ev_idle_reg;
  logic                  prev_cmd_req_reg;
  logic                  prev_ind_req_reg;
  logic                  prev_ev_req_reg;
  logic [           2:0] ack_p_reg;
  logic [           2:0] ack_seen;
  logic [PAYLOAD_W-1:0]  prev_cmd_payload_reg;
  logic [          11:0] prev_ind_address_reg;
  logic [SHADOWS*32-1:0] prev_p_shadow_reg;
  logic [           4:0] prev_int_status_reg;
  logic                  prev_irq_source_reg;
  logic [           4:0] prev_cleared_reg;

  always_ff @(posedge pclk) begin
    prev_p_rst_n_reg     <= p_rst_n;
    prev_clear_reg       <= clear;
    prev_link_down_reg   <= link_down;
    prev_cmd_idle_reg    <= cmd_idle;
    prev_ind_idle_reg    <= ind_idle;
    prev_ev_idle_reg     <= ev_idle;
    prev_cmd_req_reg     <= cmd_req_toggle;
    prev_ind_req_reg     <= ind_req_toggle;
    prev_ev_req_reg      <= ev_req_toggle;
    ack_p_reg            <= {ev_ack_toggle, ind_ack_toggle, cmd_ack_toggle};
    ack_seen             <= ack_p_reg;
    prev_cmd_payload_reg <= cmd_payload;
    prev_ind_address_reg <= ind_address;
    prev_p_shadow_reg    <= shadow;
    prev_int_status_reg  <= int_status;
    prev_irq_source_reg  <= |(int_status & int_enable);
    prev_cleared_reg     <= write_int_status ? write_bits : 5'd0;
  end

  logic p_checked;

  assign p_checked = p_seen_reg && prev_p_rst_n_reg;

  // APB response
  apb_error_ready :
  assert property (@(posedge pclk) p_seen_reg && s_apb_pslverr |-> s_apb_pready);

  apb_error_data :
  assert property (@(posedge pclk) p_seen_reg && s_apb_pslverr |-> s_apb_prdata == 32'd0);

  apb_ready_access :
  assert property (@(posedge pclk) p_seen_reg && s_apb_pready |-> s_apb_psel && s_apb_penable);

  apb_reset_refuses :
  assert property (@(posedge pclk) p_seen_reg && !prev_p_rst_n_reg |-> !s_apb_pready);

  apb_link_down_refuses :
  assert property (@(posedge pclk) p_seen_reg && !link_up |-> !s_apb_pready);

  // transfer time, measured on both clocks
  /* verilator lint_off PROCASSINIT */
  realtime p_edge_time = 0.0;
  realtime p_period = 0.0;
  realtime rx_edge_time = 0.0;
  realtime rx_period = 0.0;
  realtime access_time = 0.0;
  /* verilator lint_on PROCASSINIT */
  logic    timed_reg;

  always_ff @(posedge pclk) begin
    p_period    <= $realtime - p_edge_time;
    p_edge_time <= $realtime;
  end

  always_ff @(posedge rx_clk) begin
    rx_period    <= $realtime - rx_edge_time;
    rx_edge_time <= $realtime;
  end

  // A transfer is timed from its first access cycle, or from the link coming up if it waited for
  // that. A transfer cut by the requester or by a reset is not timed.
  always_ff @(posedge pclk) begin
    if (!p_rst_n || !link_up || !s_apb_psel || (s_apb_penable && s_apb_pready)) begin
      timed_reg <= 1'b0;
    end else if (!timed_reg) begin
      timed_reg   <= 1'b1;
      access_time <= s_apb_penable ? $realtime : $realtime + p_period;
    end
  end

  realtime transfer_limit;

  assign transfer_limit = 12.0 * p_period + 12.0 * rx_period;

  apb_bound :
  assert property (@(posedge pclk) p_seen_reg && timed_reg && s_apb_penable && s_apb_pready |->
      $realtime - access_time <= transfer_limit);

  // a wait state at the limit means the ready can only come late, or never
  apb_wait_bound :
  assert property (@(posedge pclk) p_seen_reg && timed_reg && s_apb_psel && s_apb_penable &&
      !s_apb_pready |-> $realtime - access_time < transfer_limit);

  // A request toggle moves only once the acknowledge has been through the two synchronizer stages,
  // or on clear, and what it carries holds while it waits. The acknowledge is sampled here
  // unsynchronized, which is exact in simulation.
  request_rules :
  assert property (@(posedge pclk) p_checked |->
      (cmd_req_toggle == prev_cmd_req_reg || ack_seen[0] == prev_cmd_req_reg || prev_clear_reg) &&
      (ind_req_toggle == prev_ind_req_reg || ack_seen[1] == prev_ind_req_reg || prev_clear_reg) &&
      (ev_req_toggle == prev_ev_req_reg || ack_seen[2] == prev_ev_req_reg || prev_clear_reg));

  // The link-down level falls only in the cleared state, at an edge before which every request
  // toggle is at its cleared value 0 and every handshake is idle, its synchronized acknowledge equal
  // to that toggle. A toggle that the clear takes to 0 at the same edge does not count.
  link_exit_cleared :
  assert property (@(posedge pclk) p_seen_reg && prev_link_down_reg && !link_down |->
      prev_clear_reg && !prev_cmd_req_reg && !prev_ind_req_reg && !prev_ev_req_reg &&
      prev_cmd_idle_reg && prev_ind_idle_reg && prev_ev_idle_reg);

  // no request toggle moves between the clear and the link being up
  link_toggles_rest :
  assert property (@(posedge pclk) p_checked && !link_up && !link_down |->
      !cmd_req_toggle && !ind_req_toggle && !ev_req_toggle);

  // The request registers take their first defined state at the first clear, not at the reset, so
  // a request that is arbitrary from power-up is not held.
  /* verilator lint_off PROCASSINIT */
  logic p_cleared_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge pclk) begin
    if (p_seen_reg && prev_clear_reg) begin
      p_cleared_reg <= 1'b1;
    end
  end

  commit_holds_shadows :
  assert property (@(posedge pclk) p_checked && p_cleared_reg && !prev_cmd_idle_reg && !cmd_idle |->
      shadow == prev_p_shadow_reg && cmd_payload == prev_cmd_payload_reg);

  indirect_holds_address :
  assert property (@(posedge pclk) p_checked && p_cleared_reg && !prev_ind_idle_reg && !ind_idle |->
      ind_address == prev_ind_address_reg);

  // interrupts
  int_status_sticky :
  assert property (@(posedge pclk) p_checked && !prev_clear_reg |->
      (prev_int_status_reg & ~int_status & ~prev_cleared_reg) == 5'd0);

  irq_follows :
  assert property (@(posedge pclk) p_checked |->
      irq == (prev_clear_reg ? 1'b0 : prev_irq_source_reg));

  // the pclk reset clears the interrupt registers and irq at once, without the rx_clk end
  interrupts_reset :
  assert property (@(posedge pclk) p_seen_reg && !prev_p_rst_n_reg |->
      int_status == 5'd0 && int_enable == 5'd0 && !irq);

  // rx_clk history
  logic                  prev_rx_rst_n_reg;
  logic                  prev_link_down_sync_reg;
  logic                  prev_flush_reg;
  logic                  prev_take_reg;
  logic [PAYLOAD_W-1:0]  prev_rx_payload_reg;
  logic [SHADOWS*32-1:0] prev_rx_shadow_reg;
  logic [SHADOWS*32-1:0] prev_active_reg;
  logic [SHADOWS*32-1:0] prev_active_next_reg;
  logic                  prev_cmd_request_reg;
  logic                  prev_ind_request_reg;
  logic                  prev_ev_request_reg;
  logic                  prev_cmd_ack_reg;
  logic                  prev_ind_ack_reg;
  logic                  prev_ev_ack_reg;
  logic                  prev_cmd_ok_reg;
  logic                  prev_ind_ok_reg;
  logic                  prev_ev_ok_reg;
  logic [          31:0] prev_ind_data_reg;
  logic [           4:0] prev_ev_data_reg;
  logic [STATUS_WORDS*32-1:0] prev_snapshot_reg;
  logic                  prev_hist_rd_req_reg;

  always_ff @(posedge rx_clk) begin
    prev_rx_rst_n_reg       <= rx_rst_n;
    prev_link_down_sync_reg <= link_down_sync;
    prev_flush_reg          <= flush;
    prev_take_reg           <= cmd_take;
    prev_rx_payload_reg     <= cmd_payload;
    prev_rx_shadow_reg      <= shadow;
    prev_active_reg         <= active;
    prev_active_next_reg    <= active_next;
    prev_cmd_request_reg    <= cmd_request;
    prev_ind_request_reg    <= ind_request;
    prev_ev_request_reg     <= ev_request;
    prev_cmd_ack_reg        <= cmd_ack_toggle;
    prev_ind_ack_reg        <= ind_ack_toggle;
    prev_ev_ack_reg         <= ev_ack_toggle;
    prev_cmd_ok_reg         <= cmd_ack_ok;
    prev_ind_ok_reg         <= ind_ack_ok;
    prev_ev_ok_reg          <= ev_ack_ok;
    prev_ind_data_reg       <= ind_data;
    prev_ev_data_reg        <= ev_data;
    prev_snapshot_reg       <= snapshot;
    prev_hist_rd_req_reg    <= hist_rd_req;
  end

  logic rx_checked;

  assign rx_checked = rx_seen_reg && prev_rx_rst_n_reg;

  // every named set lands whole at the edge that takes the commit, and nothing else moves
  logic [SHADOWS-1:0] settings_ok;
  logic [`ARX_SETS-1:0] prev_sets;

  assign prev_sets = prev_rx_payload_reg[`ARX_SETS-1:0];

  always_comb begin
    for (int entry = 0; entry < SHADOWS; entry++) begin
      logic [31:0] mask;
      logic [31:0] now_value;
      logic [31:0] old_value;
      logic [31:0] sent_value;
      logic        named;
      mask = SHADOW_MASK[entry*32+:32];
      now_value = active[entry*32+:32];
      old_value = prev_active_reg[entry*32+:32];
      sent_value = prev_rx_shadow_reg[entry*32+:32] & mask;
      named = prev_take_reg && prev_sets[SHADOW_SET[entry*3+:3]];
      if (!prev_rx_rst_n_reg) begin
        settings_ok[entry] = now_value == (SHADOW_RESET[entry*32+:32] & mask);
      end else if (named) begin
        settings_ok[entry] = now_value == sent_value;
      end else begin
        settings_ok[entry] = now_value == old_value;
      end
    end
  end

  commit_atomic :
  assert property (@(posedge rx_clk) rx_seen_reg |-> &settings_ok);

  // copies and products in other units register active_next, so it must be the value that the
  // settings take at the coming edge
  commit_next_in_step :
  assert property (@(posedge rx_clk) rx_seen_reg |-> (active & SHADOW_MASK) ==
      (prev_active_next_reg & SHADOW_MASK));

  commit_next_known :
  assert property (@(posedge rx_clk) rx_seen_reg |-> !$isunknown(active_next));

  // the same rule seen from the handshake: a move of the settings is a whole commit of a pending
  // request, an answer with ok has every named set in force, and a refusal leaves none of it
  logic                  prev_rx_req_reg;
  logic                  landed_reg;
  logic                  rx_pending;
  logic                  moved;
  logic                  answered;
  logic                  landed;
  logic [SHADOWS-1:0]    word_whole;
  logic [SHADOWS-1:0]    word_sent;

  always_comb begin
    for (int entry = 0; entry < SHADOWS; entry++) begin
      logic [31:0] mask;
      logic [31:0] now_value;
      logic        named;
      mask = SHADOW_MASK[entry*32+:32];
      now_value = active[entry*32+:32] & mask;
      named = prev_sets[SHADOW_SET[entry*3+:3]];
      word_sent[entry] = !named || now_value == (prev_rx_shadow_reg[entry*32+:32] & mask);
      word_whole[entry] = named ? word_sent[entry] :
          now_value == (prev_active_reg[entry*32+:32] & mask);
    end
  end

  assign rx_pending = prev_rx_req_reg != prev_cmd_ack_reg;
  assign moved = ((active ^ prev_active_reg) & SHADOW_MASK) != '0;
  assign answered = cmd_ack_toggle != prev_cmd_ack_reg;
  assign landed = rx_checked && rx_pending && !flush && (landed_reg || moved);

  always_ff @(posedge rx_clk) begin
    prev_rx_req_reg <= cmd_req_toggle;
    landed_reg      <= landed;
  end

  commit_whole :
  assert property (@(posedge rx_clk) rx_checked && moved |-> rx_pending && &word_whole);

  commit_answered :
  assert property (@(posedge rx_clk) rx_checked && answered && cmd_ack_ok |-> &word_sent);

  commit_refused :
  assert property (@(posedge rx_clk) rx_checked && answered && !cmd_ack_ok |-> !landed);

  command_pulses :
  assert property (@(posedge rx_clk) rx_checked |->
      cmd_clear_counters == (prev_take_reg &&
                             prev_rx_payload_reg[COMMAND_BASE+`ARX_F_COMMAND_CLEAR_COUNTERS_LSB]) &&
      cmd_clear_hist == (prev_take_reg &&
                         prev_rx_payload_reg[COMMAND_BASE+`ARX_F_COMMAND_CLEAR_HIST_LSB]) &&
      cmd_gain_write == (prev_take_reg &&
                         prev_rx_payload_reg[COMMAND_BASE+`ARX_F_COMMAND_GAIN_WRITE_LSB]));

  command_reset :
  assert property (@(posedge rx_clk) rx_seen_reg && !prev_rx_rst_n_reg |->
      !cmd_clear_counters && !cmd_clear_hist && !cmd_gain_write && !hist_rd_req);

  // an acknowledge moves only to answer a request, and its answer holds until the next one
  acknowledge_rules :
  assert property (@(posedge rx_clk) rx_seen_reg |->
      (cmd_ack_toggle == prev_cmd_ack_reg || prev_cmd_request_reg) &&
      (ind_ack_toggle == prev_ind_ack_reg || prev_ind_request_reg) &&
      (ev_ack_toggle == prev_ev_ack_reg || prev_ev_request_reg));

  answer_holds :
  assert property (@(posedge rx_clk) rx_seen_reg && !prev_flush_reg |->
      (cmd_ack_ok == prev_cmd_ok_reg || cmd_ack_toggle != prev_cmd_ack_reg) &&
      (ind_ack_ok == prev_ind_ok_reg || ind_ack_toggle != prev_ind_ack_reg) &&
      (ev_ack_ok == prev_ev_ok_reg || ev_ack_toggle != prev_ev_ack_reg));

  data_holds :
  assert property (@(posedge rx_clk) rx_settled_reg |->
      (ind_data == prev_ind_data_reg || ind_ack_toggle != prev_ind_ack_reg) &&
      (ev_data == prev_ev_data_reg || ev_ack_toggle != prev_ev_ack_reg) &&
      (snapshot == prev_snapshot_reg || cmd_ack_toggle != prev_cmd_ack_reg));

  // The rx_clk end takes no request at the edge that first sees the synchronized link-down level
  // low, so a cleared toggle that arrives at that edge is aligned to and not taken.
  take_after_link_down :
  assert property (@(posedge rx_clk) rx_seen_reg && (link_down_sync || prev_link_down_sync_reg) |->
      !cmd_take && !ind_take && !ev_take);

  hist_read_pulse :
  assert property (@(posedge rx_clk) rx_seen_reg && prev_hist_rd_req_reg |-> !hist_rd_req);

  settings_known :
  assert property (@(posedge rx_clk) rx_checked |-> !$isunknown(active));

endmodule

bind arx_csr arx_csr_sva #(
    .SHADOWS     (SHADOWS),
    .STATUS_WORDS(STATUS_WORDS),
    .PAYLOAD_W   (PAYLOAD_W),
    .SHADOW_SET  (SHADOW_SET),
    .SHADOW_MASK (SHADOW_MASK),
    .SHADOW_RESET(SHADOW_RESET)
) u_arx_csr_sva (
    .pclk              (pclk),
    .p_rst_n           (p_rst_n),
    .rx_clk            (rx_clk),
    .rx_rst_n          (rx_rst_n),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_prdata      (s_apb_prdata),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .irq               (irq),
    .link_up           (u_apb.link_up),
    .link_down         (link_down),
    .clear             (u_apb.clear),
    .int_status        (u_apb.int_status_reg),
    .int_enable        (u_apb.int_enable_reg),
    .write_int_status  (u_apb.write_int_status),
    .write_bits        (u_apb.write_bits[4:0]),
    .cmd_idle          (u_apb.cmd_idle),
    .ind_idle          (u_apb.ind_idle),
    .ev_idle           (u_apb.ev_idle),
    .cmd_req_toggle    (cmd_req_toggle),
    .cmd_payload       (cmd_payload),
    .ind_req_toggle    (ind_req_toggle),
    .ind_address       (ind_address),
    .ev_req_toggle     (ev_req_toggle),
    .shadow            (shadow),
    .link_down_sync    (u_rx.link_down_sync),
    .flush             (u_rx.flush),
    .cmd_request       (u_rx.cmd_request),
    .ind_request       (u_rx.ind_request),
    .ev_request        (u_rx.ev_request),
    .cmd_take          (u_rx.cmd_take),
    .ind_take          (u_rx.ind_take),
    .ev_take           (u_rx.ev_take),
    .cmd_ack_toggle    (cmd_ack_toggle),
    .cmd_ack_ok        (cmd_ack_ok),
    .ind_ack_toggle    (ind_ack_toggle),
    .ind_ack_ok        (ind_ack_ok),
    .ind_data          (ind_data),
    .ev_ack_toggle     (ev_ack_toggle),
    .ev_ack_ok         (ev_ack_ok),
    .ev_data           (ev_data),
    .snapshot          (snapshot),
    .active            (active),
    .active_next       (active_next),
    .cmd_clear_counters(cmd_clear_counters),
    .cmd_clear_hist    (cmd_clear_hist),
    .cmd_gain_write    (cmd_gain_write),
    .hist_rd_req       (hist_rd_req)
);
