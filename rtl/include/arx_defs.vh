`ifndef ARX_DEFS_VH
`define ARX_DEFS_VH

// word geometry
`define ARX_SLICES 36
`define ARX_LEVELS 4
`define ARX_TAPS 16
`define ARX_PRE_TAPS 4
`define ARX_MAIN_TAP 4
// ingress lanes whose samples are the main taps of the first lanes of the next equalized word, which
// a gain write corrects with the new common gain one word early
`define ARX_TAIL_LANES `ARX_MAIN_TAP

// equalizer latency in rx_clk cycles
`define ARX_FFE_LATENCY 2

// datapath formats
`define ARX_SAMPLE_W 8
`define ARX_COEF_W 10
`define ARX_COEF_FRAC 8
`define ARX_Y_W 10
`define ARX_LEVEL_W 10
`define ARX_RHO_W 8
`define ARX_RHO_FRAC 7
`define ARX_ERR_W 8
`define ARX_SYM_W 2
`define ARX_REL_W 2
`define ARX_CODE_W 6
`define ARX_TRIM_W 6

// ingress corrections, offset LSB 1/4 and gain LSB 1/512
`define ARX_OFFSET_W 10
`define ARX_OFFSET_FRAC 2
`define ARX_GAIN_W 10
`define ARX_GAIN_FRAC 9

// per-word statistics
`define ARX_COUNT_W 9
`define ARX_ERRSUM_W 16
`define ARX_TED_W 18
`define ARX_SLICE_TED_W 13

// clock loop configuration
`define ARX_SHIFT_W 5
`define ARX_FREQ_W 28
`define ARX_LOOP_FRAC 24
`define ARX_CDR_HOLD_SHIFT_W 4

// checks of the held rate: fit step 2^3 codes per block from blocks of 2^9 words, F gap 2^-2 code
// per cycle per 72 lanes
`define ARX_CDR_RATE_STEP_LOG 3
`define ARX_CDR_RATE_CHECK_LOG 9
`define ARX_CDR_RATE_GAP_LOG 2

// sequencer configuration
`define ARX_STATE_W 3
`define ARX_TIMER_W 16
`define ARX_EVENT_W 16

// sequencer stages
`define ARX_ST_SIGDET 3'd0
`define ARX_ST_CAL 3'd1
`define ARX_ST_FACQ 3'd2
`define ARX_ST_PLOCK 3'd3
`define ARX_ST_ADAPT 3'd4
`define ARX_ST_DET 3'd5
`define ARX_ST_VALID 3'd6

// reset values
`define ARX_COEF_MAIN_RST 10'sd256
`define ARX_LEVEL0_RST -10'sd96
`define ARX_LEVEL1_RST -10'sd32
`define ARX_LEVEL2_RST 10'sd32
`define ARX_LEVEL3_RST 10'sd96
`define ARX_RHO_RST 8'sd0
`define ARX_GAIN_RST 10'd512

// clock loop and sequencer reset values
`define ARX_CDR_KF_ACQ_RST 5'd0
`define ARX_CDR_MIN_TRANS_RST 9'd8
`define ARX_CDR_FLOCK_WIN_RST 4'd7
`define ARX_CDR_FLOCK_THR_BASE 128
`define ARX_CDR_HOLD_SHIFT_RST 4'd12
`define ARX_SEQ_SIGDET_MIN_RST 16'd256
`define ARX_SEQ_CAL_MIN_RST 16'd256
`define ARX_SEQ_ADAPT_MIN_RST 16'd12288
`define ARX_SEQ_DET_MIN_RST 16'd64
`define ARX_SEQ_TIMEOUT_CAL_RST 16'd6000
`define ARX_SEQ_TIMEOUT_FACQ_RST 16'd16384
`define ARX_SEQ_TIMEOUT_PLOCK_RST 16'd4000
`define ARX_SEQ_TIMEOUT_ADAPT_RST 16'd28000
`define ARX_SEQ_TIMEOUT_DET_RST 16'd2000
`define ARX_SEQ_LOCK_WIN_RST 4'd9
`define ARX_SEQ_LOCK_THR_RST 16'd256
`define ARX_SEQ_UNLOCK_THR_RST 16'd320

// timing correction
`define ARX_RETIME_GAIN_W 10
`define ARX_RETIME_SHIFT_RST 5'd15

// slope of the timing correction over 2 x reach + 1 decisions, seven weights in the 200G build
`define ARX_SLOPE_REACH_WIDE 3
`define ARX_SLOPE_WIDE_LANES 288
`define ARX_SLOPE_WEIGHTS 7
`define ARX_SLOPE_WEIGHT_W 8
`define ARX_SLOPE_WEIGHT_FRAC 6
`define ARX_SLOPE_ENTRY_W 10
`define ARX_SLOPE_ENTRY_FRAC 2

// shared table stage, both banks of level targets and derived tables
`define ARX_THRESH_W 11
`define ARX_BANKS 2
`define ARX_TABLE_DRAIN 64

// detector formats
`define ARX_BLOCK 18
`define ARX_ACQ 12
`define ARX_TRUNC 12
`define ARX_DIFF_LIMIT 63
`define ARX_BM_W 8
`define ARX_PM_W 10
`define ARX_MARGIN_W 8
`define ARX_MLSE_LATENCY 24

// rx_clk cycles from the saturation count at the monitor's input and from the final slicer register
// to the word they become on m_rx_data. The top delays the ingress count by one cycle in the 200G
// build, whose timing correction is one cycle longer.
`define ARX_INGRESS_TO_DATA 35
`define ARX_FINAL_TO_DATA 24

// detector reliability thresholds, metric margin and slicer error magnitude, relative to the
// signal scale
`define ARX_REL_THR0_RST 8'd28
`define ARX_REL_THR1_RST 8'd71
`define ARX_REL_THR2_RST 8'd128
`define ARX_SREL_THR0_RST 8'd19
`define ARX_SREL_THR1_RST 8'd29
`define ARX_SREL_THR2_RST 8'd37

// pseudo-error threshold, relative to the signal scale
`define ARX_MON_PE_THR_RST 8'd32

// adaptation settings
`define ARX_ADAPT_FRAC 12
`define ARX_ADAPT_SEED 31'h2545f491
`define ARX_PRE_MIN_RST 10'sd0
`define ARX_PRE_MAX_RST 10'sd0
`define ARX_POST_MIN_RST 10'sd0
`define ARX_POST_MAX_RST 10'sd0
`define ARX_RHO_MAX_RST 8'd96
`define ARX_TAP_SHIFT_ACQ_RST 5'd5
`define ARX_TAP_SHIFT_TRK_RST 5'd8
`define ARX_LEVEL_SHIFT_ACQ_RST 5'd5
`define ARX_LEVEL_SHIFT_TRK_RST 5'd8
`define ARX_RHO_SHIFT_ACQ_RST 5'd6
`define ARX_RHO_SHIFT_TRK_RST 5'd9
`define ARX_ADAPT_WINDOW_RST 16'd512
`define ARX_ADAPT_LEVEL_MIN_RST 16'd32
`define ARX_ADAPT_SAT_MAX_BASE 16384
`define ARX_BLIND_W 8
`define ARX_BLIND_SHIFT_RST 5'd5
`define ARX_BLIND_WINDOWS_RST 8'd8

// calibration settings
`define ARX_SEQ_TED_THR_RST 16'd43
`define ARX_TICAL_WINDOW_BASE 4
`define ARX_TICAL_WINDOW_RST 4'd5
`define ARX_TICAL_LEVEL_MIN_BASE 96
`define ARX_TICAL_SAT_MAX_BASE 8192
`define ARX_TICAL_OFFSET_SHIFT_RST 5'd1
`define ARX_TICAL_GAIN_SHIFT_RST 5'd1
`define ARX_TICAL_SETTLE_STEP_RST 8'd16
`define ARX_TICAL_SETTLE_WINDOWS 4
`define ARX_TICAL_SETTLE_LOG 10
`define ARX_TICAL_SETTLE_SHIFT 1
`define ARX_TICAL_ROOT_TWO 8'd181
`define ARX_TICAL_SKEW_INTERVAL_RST 16'd1
`define ARX_TICAL_SKEW_SHIFT_RST 5'd14
`define ARX_TICAL_DELTA_W 12
`define ARX_TICAL_STEP_MAX 16
`define ARX_TICAL_TRACK_SHIFT 5'd2
`define ARX_TRIM_MAX 30
`define ARX_TRIM_MIN -31

// signal scale, half the span of the outer targets, and its reciprocal against the reference span
`define ARX_OUTER_W 9
`define ARX_OUTER_MIN 9'd16
`define ARX_OUTER_REF 96
`define ARX_RECIP_W 8
`define ARX_RECIP_FRAC 6
`define ARX_RELATIVE_FRAC 7
`define ARX_MAG_W 8
`define ARX_TICAL_PEAK_TARGET_RST 8'd124
`define ARX_TICAL_SCALE_RST 10'd256

// background gain step
`define ARX_GAIN_STEP_FACTOR 10'd208
`define ARX_GAIN_STEP_ENABLE_RST 1'b1
`define ARX_GAIN_STEP_WINDOWS_RST 4'd2
`define ARX_GAIN_STEP_LIMIT_RST 8'd127
`define ARX_GAIN_STEP_HYSTERESIS_RST 4'd8
`define ARX_GAIN_STEP_INTERVAL_RST 4'd2

// common gain and mean magnitude of the interleave calibration
`define ARX_TICAL_GROUPS 6
`define ARX_TICAL_PEAK_SHIFT 7
`define ARX_TICAL_PEAK_SKIP 8
`define ARX_TICAL_MAG_RST 8'd64
`define ARX_TICAL_MAG_FRAC 3
`define ARX_TICAL_RECIP_SLICES 13'd7282
`define ARX_TICAL_RECIP_SHIFT 18

`endif
