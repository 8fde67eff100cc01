`include "arx_defs.vh"

module arx_cdr #(
    parameter integer LANES = 144
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire [            LANES*`ARX_SYM_W-1:0]        s_dec,
    input  wire [            LANES*`ARX_ERR_W-1:0]        s_err,
    input  wire [               `ARX_COUNT_W-1:0]        s_trans,
    input  wire                                         enable,
    input  wire                                         track,
    input  wire                                         restart,
    input  wire [                `ARX_SHIFT_W-1:0]        cfg_kp_acq,
    input  wire [                `ARX_SHIFT_W-1:0]        cfg_ki_acq,
    input  wire [                `ARX_SHIFT_W-1:0]        cfg_kp_trk,
    input  wire [                `ARX_SHIFT_W-1:0]        cfg_ki_trk,
    input  wire [               `ARX_COUNT_W-1:0]        cfg_min_trans,
    input  wire [                             3:0]        cfg_flock_win,
    input  wire [                `ARX_TIMER_W-1:0]        cfg_flock_thr,
    output wire [                 `ARX_CODE_W-1:0]        m_pi_code,
    output wire [`ARX_SLICES*`ARX_SLICE_TED_W-1:0]        m_slice_ted,
    output wire [                  `ARX_TED_W-1:0]        m_ted,
    output wire [                 `ARX_FREQ_W-1:0]        m_freq,
    output wire                                         m_freq_lock
);

endmodule
