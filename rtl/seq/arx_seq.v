`include "arx_defs.vh"

module arx_seq (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      sig_det,
    input  wire                      cal_done,
    input  wire                      freq_lock,
    input  wire [`ARX_ERRSUM_W-1:0]   err_sum,
    input  wire [`ARX_TIMER_W-1:0]    cfg_sigdet_min,
    input  wire [`ARX_TIMER_W-1:0]    cfg_cal_min,
    input  wire [`ARX_TIMER_W-1:0]    cfg_adapt_min,
    input  wire [`ARX_TIMER_W-1:0]    cfg_det_min,
    input  wire [`ARX_TIMER_W-1:0]    cfg_timeout_cal,
    input  wire [`ARX_TIMER_W-1:0]    cfg_timeout_facq,
    input  wire [`ARX_TIMER_W-1:0]    cfg_timeout_plock,
    input  wire [`ARX_TIMER_W-1:0]    cfg_timeout_adapt,
    input  wire [`ARX_TIMER_W-1:0]    cfg_timeout_det,
    input  wire [                3:0] cfg_lock_win,
    input  wire [`ARX_ERRSUM_W-1:0]   cfg_lock_thr,
    input  wire [`ARX_ERRSUM_W-1:0]   cfg_unlock_thr,
    output wire [  `ARX_STATE_W-1:0]   m_state,
    output wire                      en_cal,
    output wire                      en_cdr,
    output wire                      cdr_track,
    output wire                      en_adapt,
    output wire                      en_det,
    output wire                      hold,
    output wire                      restart,
    output wire                      link_up,
    output wire                      lock_loss,
    output wire [  `ARX_EVENT_W-1:0]   timeout_count,
    output wire [  `ARX_EVENT_W-1:0]   relock_count
);

endmodule
