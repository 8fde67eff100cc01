// read inside the body of arx_csr, whose LANES sets the scaled reset values

// reset values with no shared define
localparam integer CTRL_PRECODE_RST = 0;
localparam integer CTRL_BIT_SWAP_RST = 0;
localparam integer CTRL_DET_ENABLE_RST = 1;
localparam integer CTRL_RETIME_ENABLE_RST = 1;
localparam integer MON_PRBS_SEL_RST = 2;
localparam integer MON_SNR_WINDOW_RST = 16;

// coverage is off here, because this function only computes parameters during elaboration
/* verilator coverage_off */
// reset that the register map gives per build, picked by LANES
function integer build_reset;
  input integer reset_200g;
  input integer reset_large;
  input integer reset_small;
  begin
    if (LANES >= `ARX_F_BUILD_LANES_RST_200G) begin
      build_reset = reset_200g;
    end else if (LANES >= `ARX_F_BUILD_LANES_RST_LARGE) begin
      build_reset = reset_large;
    end else begin
      build_reset = reset_small;
    end
  end
endfunction
/* verilator coverage_on */

// loop-gain shifts
localparam integer CDR_KP_ACQ_RST = build_reset(
    `ARX_F_CDR_GAIN_KP_ACQ_RST_200G,
    `ARX_F_CDR_GAIN_KP_ACQ_RST_LARGE,
    `ARX_F_CDR_GAIN_KP_ACQ_RST_SMALL
);
localparam integer CDR_KI_ACQ_RST = build_reset(
    `ARX_F_CDR_GAIN_KI_ACQ_RST_200G,
    `ARX_F_CDR_GAIN_KI_ACQ_RST_LARGE,
    `ARX_F_CDR_GAIN_KI_ACQ_RST_SMALL
);
localparam integer CDR_KP_TRK_RST = build_reset(
    `ARX_F_CDR_GAIN_KP_TRK_RST_200G,
    `ARX_F_CDR_GAIN_KP_TRK_RST_LARGE,
    `ARX_F_CDR_GAIN_KP_TRK_RST_SMALL
);
localparam integer CDR_KI_TRK_RST = build_reset(
    `ARX_F_CDR_GAIN_KI_TRK_RST_200G,
    `ARX_F_CDR_GAIN_KI_TRK_RST_LARGE,
    `ARX_F_CDR_GAIN_KI_TRK_RST_SMALL
);

localparam integer RETIME_GAIN_SCALED = (133 * 144 + LANES / 2) / LANES;
localparam integer RETIME_GAIN_MAX = (1 << `ARX_RETIME_GAIN_W) - 1;
localparam integer RETIME_GAIN_RST =
    (RETIME_GAIN_SCALED > RETIME_GAIN_MAX) ? RETIME_GAIN_MAX : RETIME_GAIN_SCALED;

// the calibration saturation limit scales with LANES to stay at 22 percent of a window's
// samples, because the strong-postcursor channel clips about 11 percent of them before the gain
// loop has run
localparam integer CAL_SAT_MAX_SCALED = (`ARX_TICAL_SAT_MAX_BASE * LANES + 36) / 72;
localparam integer CAL_SAT_MAX_MAX = (1 << `ARX_F_CAL_LEVEL_SAT_MAX_W) - 1;
localparam integer CAL_SAT_MAX_RST =
    (CAL_SAT_MAX_SCALED > CAL_SAT_MAX_MAX) ? CAL_SAT_MAX_MAX : CAL_SAT_MAX_SCALED;

// the level minimum is a count of a slice's samples in one window, so it follows LANES too
localparam integer CAL_LEVEL_MIN_SCALED = (`ARX_TICAL_LEVEL_MIN_BASE * LANES + 36) / 72;
localparam integer CAL_LEVEL_MIN_MAX = (1 << `ARX_F_CAL_LEVEL_LEVEL_MIN_W) - 1;
localparam integer CAL_LEVEL_MIN_RST =
    (CAL_LEVEL_MIN_SCALED > CAL_LEVEL_MIN_MAX) ? CAL_LEVEL_MIN_MAX : CAL_LEVEL_MIN_SCALED;

// the frequency-lock threshold scales with LANES, because the code rate and its wander in
// acquisition follow the symbols per word while the threshold is in code per cycle squared
localparam integer FLOCK_THR_SCALED = (`ARX_CDR_FLOCK_THR_BASE * LANES + 36) / 72;
localparam integer FLOCK_THR_MAX = (1 << `ARX_F_CDR_FREQ_FLOCK_THR_W) - 1;
localparam integer FLOCK_THR_RST =
    (FLOCK_THR_SCALED > FLOCK_THR_MAX) ? FLOCK_THR_MAX : FLOCK_THR_SCALED;

// The adaptation saturation limit follows LANES from the large build up and keeps the large
// build's value below it, so the small build keeps its reset.
localparam integer ADAPT_SAT_MAX_SCALED = (`ARX_ADAPT_SAT_MAX_BASE * LANES + 72) / 144;
localparam integer ADAPT_SAT_MAX_MAX = (1 << `ARX_F_ADAPT_SAT_SAT_MAX_W) - 1;
localparam integer ADAPT_SAT_MAX_RST =
    (LANES < 144) ? `ARX_ADAPT_SAT_MAX_BASE :
    (ADAPT_SAT_MAX_SCALED > ADAPT_SAT_MAX_MAX) ? ADAPT_SAT_MAX_MAX : ADAPT_SAT_MAX_SCALED;

// shadow register order, grouped by set
localparam integer CTRL = 0;
localparam integer RETIME = 1;
localparam integer REL_THR = 2;
localparam integer SREL_THR = 3;
localparam integer CDR_GAIN = 4;
localparam integer CDR_FREQ = 5;
localparam integer CDR_TRANS = 6;
localparam integer SEQ_MIN0 = 7;
localparam integer SEQ_MIN1 = 8;
localparam integer SEQ_TIMEOUT0 = 9;
localparam integer SEQ_TIMEOUT1 = 10;
localparam integer SEQ_TIMEOUT2 = 11;
localparam integer SEQ_LOCK = 12;
localparam integer SEQ_THR = 13;
localparam integer ADAPT_CTRL = 14;
localparam integer ADAPT_MAIN = 15;
localparam integer ADAPT_PRE = 16;
localparam integer ADAPT_POST = 17;
localparam integer ADAPT_RHO = 18;
localparam integer ADAPT_SHIFT0 = 19;
localparam integer ADAPT_SHIFT1 = 20;
localparam integer ADAPT_WINDOW = 21;
localparam integer ADAPT_SAT = 22;
localparam integer FORCE_TAP = 23;
localparam integer FORCE_LEVEL = FORCE_TAP + `ARX_REG_FORCE_TAP_COUNT;
localparam integer FORCE_RHO = FORCE_LEVEL + `ARX_REG_FORCE_LEVEL_COUNT;
localparam integer CAL_CTRL = FORCE_RHO + 1;
localparam integer CAL_LEVEL = CAL_CTRL + 1;
localparam integer CAL_GAIN = CAL_CTRL + 2;
localparam integer CAL_SKEW = CAL_CTRL + 3;
localparam integer CAL_SCALE = CAL_CTRL + 4;
localparam integer MON_CTRL = CAL_CTRL + 5;
localparam integer MON_THR = CAL_CTRL + 6;

// The slope weights come last, so every other register keeps its place in the small and large
// builds, which have no slope registers.
localparam integer SLOPE_SHADOWS = (LANES >= `ARX_SLOPE_WIDE_LANES) ? 2 : 0;
localparam integer RETIME_SLOPE0 = MON_THR + 1;
localparam integer RETIME_SLOPE1 = MON_THR + 2;
localparam integer SHADOWS = MON_THR + 1 + SLOPE_SHADOWS;

// coverage is off here, because these functions only compute parameters during elaboration
/* verilator coverage_off */
// mask of a field in the upper half, its value in the lower half
function [63:0] field;
  input [31:0] value;
  input integer lsb;
  input integer width;
  reg [31:0] ones;
  begin
    ones  = (width >= 32) ? 32'hffff_ffff : ((32'd1 << width) - 32'd1);
    field = {ones << lsb, (value & ones) << lsb};
  end
endfunction

// address, set, mask and reset value of one shadow register
//
// The reset defines are sized to their fields and widen into the 32-bit image here, so the width
// rule is off for the table alone.
/* verilator lint_off WIDTHEXPAND */
function [78:0] shadow_entry;
  input integer index;
  reg [11:0] address;
  reg [ 2:0] set;
  reg [63:0] bits;
  integer step;
  begin
    address = 12'h000;
    set = 3'd0;
    bits = 64'd0;
    if (index >= FORCE_TAP && index < FORCE_LEVEL) begin
      address = `ARX_REG_FORCE_TAP;
      for (step = FORCE_TAP; step < index; step = step + 1) begin
        address = address + 12'd4;
      end
      set = `ARX_SET_FORCE;
      bits = field(0, `ARX_F_FORCE_TAP_VALUE_LSB, `ARX_F_FORCE_TAP_VALUE_W);
    end else if (index >= FORCE_LEVEL && index < FORCE_RHO) begin
      address = `ARX_REG_FORCE_LEVEL;
      for (step = FORCE_LEVEL; step < index; step = step + 1) begin
        address = address + 12'd4;
      end
      set = `ARX_SET_FORCE;
      case (index - FORCE_LEVEL)
        0: bits = field(`ARX_LEVEL0_RST, `ARX_F_FORCE_LEVEL_VALUE_LSB, `ARX_F_FORCE_LEVEL_VALUE_W);
        1: bits = field(`ARX_LEVEL1_RST, `ARX_F_FORCE_LEVEL_VALUE_LSB, `ARX_F_FORCE_LEVEL_VALUE_W);
        2: bits = field(`ARX_LEVEL2_RST, `ARX_F_FORCE_LEVEL_VALUE_LSB, `ARX_F_FORCE_LEVEL_VALUE_W);
        default:
        bits = field(`ARX_LEVEL3_RST, `ARX_F_FORCE_LEVEL_VALUE_LSB, `ARX_F_FORCE_LEVEL_VALUE_W);
      endcase
    end else begin
      case (index)
        CTRL: begin
          address = `ARX_REG_CTRL;
          set = `ARX_SET_CTRL;
          bits = field(CTRL_PRECODE_RST, `ARX_F_CTRL_PRECODE_LSB, `ARX_F_CTRL_PRECODE_W) |
              field(CTRL_BIT_SWAP_RST, `ARX_F_CTRL_BIT_SWAP_LSB, `ARX_F_CTRL_BIT_SWAP_W) |
              field(CTRL_DET_ENABLE_RST, `ARX_F_CTRL_DET_ENABLE_LSB, `ARX_F_CTRL_DET_ENABLE_W) |
              field(CTRL_RETIME_ENABLE_RST, `ARX_F_CTRL_RETIME_ENABLE_LSB,
                    `ARX_F_CTRL_RETIME_ENABLE_W);
        end
        RETIME: begin
          address = `ARX_REG_RETIME;
          set = `ARX_SET_CTRL;
          bits = field(RETIME_GAIN_RST, `ARX_F_RETIME_GAIN_LSB, `ARX_F_RETIME_GAIN_W) |
              field(`ARX_RETIME_SHIFT_RST, `ARX_F_RETIME_SHIFT_LSB, `ARX_F_RETIME_SHIFT_W);
        end
        REL_THR: begin
          address = `ARX_REG_REL_THR;
          set = `ARX_SET_CTRL;
          bits = field(`ARX_REL_THR0_RST, `ARX_F_REL_THR_THR0_LSB, `ARX_F_REL_THR_THR0_W) |
              field(`ARX_REL_THR1_RST, `ARX_F_REL_THR_THR1_LSB, `ARX_F_REL_THR_THR1_W) |
              field(`ARX_REL_THR2_RST, `ARX_F_REL_THR_THR2_LSB, `ARX_F_REL_THR_THR2_W);
        end
        SREL_THR: begin
          address = `ARX_REG_SREL_THR;
          set = `ARX_SET_CTRL;
          bits = field(`ARX_SREL_THR0_RST, `ARX_F_SREL_THR_THR0_LSB, `ARX_F_SREL_THR_THR0_W) |
              field(`ARX_SREL_THR1_RST, `ARX_F_SREL_THR_THR1_LSB, `ARX_F_SREL_THR_THR1_W) |
              field(`ARX_SREL_THR2_RST, `ARX_F_SREL_THR_THR2_LSB, `ARX_F_SREL_THR_THR2_W);
        end
        CDR_GAIN: begin
          address = `ARX_REG_CDR_GAIN;
          set = `ARX_SET_CDR;
          bits = field(CDR_KP_ACQ_RST, `ARX_F_CDR_GAIN_KP_ACQ_LSB, `ARX_F_CDR_GAIN_KP_ACQ_W) |
              field(CDR_KI_ACQ_RST, `ARX_F_CDR_GAIN_KI_ACQ_LSB, `ARX_F_CDR_GAIN_KI_ACQ_W) |
              field(CDR_KP_TRK_RST, `ARX_F_CDR_GAIN_KP_TRK_LSB, `ARX_F_CDR_GAIN_KP_TRK_W) |
              field(CDR_KI_TRK_RST, `ARX_F_CDR_GAIN_KI_TRK_LSB, `ARX_F_CDR_GAIN_KI_TRK_W);
        end
        CDR_FREQ: begin
          address = `ARX_REG_CDR_FREQ;
          set = `ARX_SET_CDR;
          bits = field(`ARX_CDR_KF_ACQ_RST, `ARX_F_CDR_FREQ_KF_ACQ_LSB, `ARX_F_CDR_FREQ_KF_ACQ_W) |
              field(`ARX_CDR_FLOCK_WIN_RST, `ARX_F_CDR_FREQ_FLOCK_WIN_LSB,
                    `ARX_F_CDR_FREQ_FLOCK_WIN_W) |
              field(FLOCK_THR_RST, `ARX_F_CDR_FREQ_FLOCK_THR_LSB,
                    `ARX_F_CDR_FREQ_FLOCK_THR_W);
        end
        CDR_TRANS: begin
          address = `ARX_REG_CDR_TRANS;
          set = `ARX_SET_CDR;
          bits = field(`ARX_CDR_MIN_TRANS_RST, `ARX_F_CDR_TRANS_MIN_TRANS_LSB,
                       `ARX_F_CDR_TRANS_MIN_TRANS_W) |
              field(`ARX_CDR_HOLD_SHIFT_RST, `ARX_F_CDR_TRANS_HOLD_SHIFT_LSB,
                    `ARX_F_CDR_TRANS_HOLD_SHIFT_W);
        end
        SEQ_MIN0: begin
          address = `ARX_REG_SEQ_MIN0;
          set = `ARX_SET_SEQ;
          bits = field(`ARX_SEQ_SIGDET_MIN_RST, `ARX_F_SEQ_MIN0_SIGDET_MIN_LSB,
                       `ARX_F_SEQ_MIN0_SIGDET_MIN_W) |
              field(`ARX_SEQ_CAL_MIN_RST, `ARX_F_SEQ_MIN0_CAL_MIN_LSB, `ARX_F_SEQ_MIN0_CAL_MIN_W);
        end
        SEQ_MIN1: begin
          address = `ARX_REG_SEQ_MIN1;
          set = `ARX_SET_SEQ;
          bits = field(`ARX_SEQ_ADAPT_MIN_RST, `ARX_F_SEQ_MIN1_ADAPT_MIN_LSB,
                       `ARX_F_SEQ_MIN1_ADAPT_MIN_W) |
              field(`ARX_SEQ_DET_MIN_RST, `ARX_F_SEQ_MIN1_DET_MIN_LSB, `ARX_F_SEQ_MIN1_DET_MIN_W);
        end
        SEQ_TIMEOUT0: begin
          address = `ARX_REG_SEQ_TIMEOUT0;
          set = `ARX_SET_SEQ;
          bits = field(`ARX_SEQ_TIMEOUT_CAL_RST, `ARX_F_SEQ_TIMEOUT0_CAL_LSB,
                       `ARX_F_SEQ_TIMEOUT0_CAL_W) |
              field(`ARX_SEQ_TIMEOUT_FACQ_RST, `ARX_F_SEQ_TIMEOUT0_FACQ_LSB,
                    `ARX_F_SEQ_TIMEOUT0_FACQ_W);
        end
        SEQ_TIMEOUT1: begin
          address = `ARX_REG_SEQ_TIMEOUT1;
          set = `ARX_SET_SEQ;
          bits = field(`ARX_SEQ_TIMEOUT_PLOCK_RST, `ARX_F_SEQ_TIMEOUT1_PLOCK_LSB,
                       `ARX_F_SEQ_TIMEOUT1_PLOCK_W) |
              field(`ARX_SEQ_TIMEOUT_ADAPT_RST, `ARX_F_SEQ_TIMEOUT1_ADAPT_LSB,
                    `ARX_F_SEQ_TIMEOUT1_ADAPT_W);
        end
        SEQ_TIMEOUT2: begin
          address = `ARX_REG_SEQ_TIMEOUT2;
          set = `ARX_SET_SEQ;
          bits = field(`ARX_SEQ_TIMEOUT_DET_RST, `ARX_F_SEQ_TIMEOUT2_DET_LSB,
                       `ARX_F_SEQ_TIMEOUT2_DET_W);
        end
        SEQ_LOCK: begin
          address = `ARX_REG_SEQ_LOCK;
          set = `ARX_SET_SEQ;
          bits = field(`ARX_SEQ_LOCK_WIN_RST, `ARX_F_SEQ_LOCK_LOCK_WIN_LSB,
                       `ARX_F_SEQ_LOCK_LOCK_WIN_W) |
              field(`ARX_SEQ_TED_THR_RST, `ARX_F_SEQ_LOCK_TED_THR_LSB, `ARX_F_SEQ_LOCK_TED_THR_W);
        end
        SEQ_THR: begin
          address = `ARX_REG_SEQ_THR;
          set = `ARX_SET_SEQ;
          bits = field(`ARX_SEQ_LOCK_THR_RST, `ARX_F_SEQ_THR_LOCK_THR_LSB, `ARX_F_SEQ_THR_LOCK_THR_W) |
              field(`ARX_SEQ_UNLOCK_THR_RST, `ARX_F_SEQ_THR_UNLOCK_THR_LSB,
                    `ARX_F_SEQ_THR_UNLOCK_THR_W);
        end
        ADAPT_CTRL: begin
          address = `ARX_REG_ADAPT_CTRL;
          set = `ARX_SET_ADAPT;
          bits = field(0, `ARX_F_ADAPT_CTRL_FREEZE_LSB, `ARX_F_ADAPT_CTRL_FREEZE_W) |
              field(0, `ARX_F_ADAPT_CTRL_FORCE_LSB, `ARX_F_ADAPT_CTRL_FORCE_W);
        end
        ADAPT_MAIN: begin
          address = `ARX_REG_ADAPT_MAIN;
          set = `ARX_SET_ADAPT;
          bits = field(`ARX_COEF_MAIN_RST, `ARX_F_ADAPT_MAIN_MAIN_LSB, `ARX_F_ADAPT_MAIN_MAIN_W);
        end
        ADAPT_PRE: begin
          address = `ARX_REG_ADAPT_PRE;
          set = `ARX_SET_ADAPT;
          bits = field(`ARX_PRE_MIN_RST, `ARX_F_ADAPT_PRE_MIN_LSB, `ARX_F_ADAPT_PRE_MIN_W) |
              field(`ARX_PRE_MAX_RST, `ARX_F_ADAPT_PRE_MAX_LSB, `ARX_F_ADAPT_PRE_MAX_W);
        end
        ADAPT_POST: begin
          address = `ARX_REG_ADAPT_POST;
          set = `ARX_SET_ADAPT;
          bits = field(`ARX_POST_MIN_RST, `ARX_F_ADAPT_POST_MIN_LSB, `ARX_F_ADAPT_POST_MIN_W) |
              field(`ARX_POST_MAX_RST, `ARX_F_ADAPT_POST_MAX_LSB, `ARX_F_ADAPT_POST_MAX_W);
        end
        ADAPT_RHO: begin
          address = `ARX_REG_ADAPT_RHO;
          set = `ARX_SET_ADAPT;
          bits = field(`ARX_RHO_MAX_RST, `ARX_F_ADAPT_RHO_MAX_LSB, `ARX_F_ADAPT_RHO_MAX_W);
        end
        ADAPT_SHIFT0: begin
          address = `ARX_REG_ADAPT_SHIFT0;
          set = `ARX_SET_ADAPT;
          bits = field(`ARX_TAP_SHIFT_ACQ_RST, `ARX_F_ADAPT_SHIFT0_TAP_ACQ_LSB,
                       `ARX_F_ADAPT_SHIFT0_TAP_ACQ_W) |
              field(`ARX_TAP_SHIFT_TRK_RST, `ARX_F_ADAPT_SHIFT0_TAP_TRK_LSB,
                    `ARX_F_ADAPT_SHIFT0_TAP_TRK_W) |
              field(`ARX_LEVEL_SHIFT_ACQ_RST, `ARX_F_ADAPT_SHIFT0_LEVEL_ACQ_LSB,
                    `ARX_F_ADAPT_SHIFT0_LEVEL_ACQ_W) |
              field(`ARX_LEVEL_SHIFT_TRK_RST, `ARX_F_ADAPT_SHIFT0_LEVEL_TRK_LSB,
                    `ARX_F_ADAPT_SHIFT0_LEVEL_TRK_W);
        end
        ADAPT_SHIFT1: begin
          address = `ARX_REG_ADAPT_SHIFT1;
          set = `ARX_SET_ADAPT;
          bits = field(`ARX_RHO_SHIFT_ACQ_RST, `ARX_F_ADAPT_SHIFT1_RHO_ACQ_LSB,
                       `ARX_F_ADAPT_SHIFT1_RHO_ACQ_W) |
              field(`ARX_RHO_SHIFT_TRK_RST, `ARX_F_ADAPT_SHIFT1_RHO_TRK_LSB,
                    `ARX_F_ADAPT_SHIFT1_RHO_TRK_W) |
              field(`ARX_BLIND_SHIFT_RST, `ARX_F_ADAPT_SHIFT1_BLIND_SHIFT_LSB,
                    `ARX_F_ADAPT_SHIFT1_BLIND_SHIFT_W) |
              field(`ARX_BLIND_WINDOWS_RST, `ARX_F_ADAPT_SHIFT1_BLIND_WINDOWS_LSB,
                    `ARX_F_ADAPT_SHIFT1_BLIND_WINDOWS_W);
        end
        ADAPT_WINDOW: begin
          address = `ARX_REG_ADAPT_WINDOW;
          set = `ARX_SET_ADAPT;
          bits = field(`ARX_ADAPT_WINDOW_RST, `ARX_F_ADAPT_WINDOW_WINDOW_LSB,
                       `ARX_F_ADAPT_WINDOW_WINDOW_W) |
              field(`ARX_ADAPT_LEVEL_MIN_RST, `ARX_F_ADAPT_WINDOW_LEVEL_MIN_LSB,
                    `ARX_F_ADAPT_WINDOW_LEVEL_MIN_W);
        end
        ADAPT_SAT: begin
          address = `ARX_REG_ADAPT_SAT;
          set = `ARX_SET_ADAPT;
          bits = field(ADAPT_SAT_MAX_RST, `ARX_F_ADAPT_SAT_SAT_MAX_LSB,
                       `ARX_F_ADAPT_SAT_SAT_MAX_W);
        end
        FORCE_RHO: begin
          address = `ARX_REG_FORCE_RHO;
          set = `ARX_SET_FORCE;
          bits = field(`ARX_RHO_RST, `ARX_F_FORCE_RHO_VALUE_LSB, `ARX_F_FORCE_RHO_VALUE_W);
        end
        CAL_CTRL: begin
          address = `ARX_REG_CAL_CTRL;
          set = `ARX_SET_CAL;
          bits = field(0, `ARX_F_CAL_CTRL_FREEZE_LSB, `ARX_F_CAL_CTRL_FREEZE_W) |
              field(`ARX_TICAL_WINDOW_RST, `ARX_F_CAL_CTRL_WINDOW_LSB, `ARX_F_CAL_CTRL_WINDOW_W);
        end
        CAL_LEVEL: begin
          address = `ARX_REG_CAL_LEVEL;
          set = `ARX_SET_CAL;
          bits = field(CAL_LEVEL_MIN_RST, `ARX_F_CAL_LEVEL_LEVEL_MIN_LSB,
                       `ARX_F_CAL_LEVEL_LEVEL_MIN_W) |
              field(CAL_SAT_MAX_RST, `ARX_F_CAL_LEVEL_SAT_MAX_LSB,
                    `ARX_F_CAL_LEVEL_SAT_MAX_W);
        end
        CAL_GAIN: begin
          address = `ARX_REG_CAL_GAIN;
          set = `ARX_SET_CAL;
          bits = field(`ARX_TICAL_PEAK_TARGET_RST, `ARX_F_CAL_GAIN_PEAK_TARGET_LSB,
                       `ARX_F_CAL_GAIN_PEAK_TARGET_W) |
              field(`ARX_TICAL_OFFSET_SHIFT_RST, `ARX_F_CAL_GAIN_OFFSET_SHIFT_LSB,
                    `ARX_F_CAL_GAIN_OFFSET_SHIFT_W) |
              field(`ARX_TICAL_GAIN_SHIFT_RST, `ARX_F_CAL_GAIN_GAIN_SHIFT_LSB,
                    `ARX_F_CAL_GAIN_GAIN_SHIFT_W) |
              field(`ARX_TICAL_SETTLE_STEP_RST, `ARX_F_CAL_GAIN_SETTLE_STEP_LSB,
                    `ARX_F_CAL_GAIN_SETTLE_STEP_W);
        end
        CAL_SKEW: begin
          address = `ARX_REG_CAL_SKEW;
          set = `ARX_SET_CAL;
          bits = field(`ARX_TICAL_SKEW_INTERVAL_RST, `ARX_F_CAL_SKEW_INTERVAL_LSB,
                       `ARX_F_CAL_SKEW_INTERVAL_W) |
              field(`ARX_TICAL_SKEW_SHIFT_RST, `ARX_F_CAL_SKEW_SHIFT_LSB, `ARX_F_CAL_SKEW_SHIFT_W);
        end
        CAL_SCALE: begin
          address = `ARX_REG_CAL_SCALE;
          set = `ARX_SET_CAL;
          bits = field(`ARX_TICAL_SCALE_RST, `ARX_F_CAL_SCALE_FACTOR_LSB, `ARX_F_CAL_SCALE_FACTOR_W) |
              field(`ARX_GAIN_STEP_ENABLE_RST, `ARX_F_CAL_SCALE_STEP_ENABLE_LSB,
                    `ARX_F_CAL_SCALE_STEP_ENABLE_W) |
              field(`ARX_GAIN_STEP_WINDOWS_RST, `ARX_F_CAL_SCALE_STEP_WINDOWS_LSB,
                    `ARX_F_CAL_SCALE_STEP_WINDOWS_W) |
              field(`ARX_GAIN_STEP_LIMIT_RST, `ARX_F_CAL_SCALE_STEP_LIMIT_LSB,
                    `ARX_F_CAL_SCALE_STEP_LIMIT_W) |
              field(`ARX_GAIN_STEP_HYSTERESIS_RST, `ARX_F_CAL_SCALE_STEP_HYSTERESIS_LSB,
                    `ARX_F_CAL_SCALE_STEP_HYSTERESIS_W) |
              field(`ARX_GAIN_STEP_INTERVAL_RST, `ARX_F_CAL_SCALE_STEP_INTERVAL_LSB,
                    `ARX_F_CAL_SCALE_STEP_INTERVAL_W);
        end
        MON_CTRL: begin
          address = `ARX_REG_MON_CTRL;
          set = `ARX_SET_MON;
          bits = field(MON_PRBS_SEL_RST, `ARX_F_MON_CTRL_PRBS_SEL_LSB, `ARX_F_MON_CTRL_PRBS_SEL_W) |
              field(0, `ARX_F_MON_CTRL_HIST_FREEZE_LSB, `ARX_F_MON_CTRL_HIST_FREEZE_W) |
              field(MON_SNR_WINDOW_RST, `ARX_F_MON_CTRL_SNR_WINDOW_LSB,
                    `ARX_F_MON_CTRL_SNR_WINDOW_W);
        end
        RETIME_SLOPE0: begin
          address = `ARX_REG_RETIME_SLOPE0;
          set = `ARX_SET_CTRL;
          bits = field(`ARX_F_RETIME_SLOPE0_W_M3_RST, `ARX_F_RETIME_SLOPE0_W_M3_LSB,
                       `ARX_F_RETIME_SLOPE0_W_M3_W) |
              field(`ARX_F_RETIME_SLOPE0_W_M2_RST, `ARX_F_RETIME_SLOPE0_W_M2_LSB,
                    `ARX_F_RETIME_SLOPE0_W_M2_W) |
              field(`ARX_F_RETIME_SLOPE0_W_M1_RST, `ARX_F_RETIME_SLOPE0_W_M1_LSB,
                    `ARX_F_RETIME_SLOPE0_W_M1_W) |
              field(`ARX_F_RETIME_SLOPE0_W_0_RST, `ARX_F_RETIME_SLOPE0_W_0_LSB,
                    `ARX_F_RETIME_SLOPE0_W_0_W);
        end
        RETIME_SLOPE1: begin
          address = `ARX_REG_RETIME_SLOPE1;
          set = `ARX_SET_CTRL;
          bits = field(`ARX_F_RETIME_SLOPE1_W_P1_RST, `ARX_F_RETIME_SLOPE1_W_P1_LSB,
                       `ARX_F_RETIME_SLOPE1_W_P1_W) |
              field(`ARX_F_RETIME_SLOPE1_W_P2_RST, `ARX_F_RETIME_SLOPE1_W_P2_LSB,
                    `ARX_F_RETIME_SLOPE1_W_P2_W) |
              field(`ARX_F_RETIME_SLOPE1_W_P3_RST, `ARX_F_RETIME_SLOPE1_W_P3_LSB,
                    `ARX_F_RETIME_SLOPE1_W_P3_W);
        end
        default: begin
          address = `ARX_REG_MON_THR;
          set = `ARX_SET_MON;
          bits = field(`ARX_MON_PE_THR_RST, `ARX_F_MON_THR_PE_THR_LSB,
                       `ARX_F_MON_THR_PE_THR_W) |
              field(0, `ARX_F_MON_THR_SAT_THR_LSB, `ARX_F_MON_THR_SAT_THR_W);
        end
      endcase
    end
    shadow_entry = {address, set, bits};
  end
endfunction
/* verilator lint_on WIDTHEXPAND */

// the table columns as parameter vectors, selected by the number of the lowest column bit
function [SHADOWS*32-1:0] shadow_column;
  input integer column;
  integer index;
  reg [78:0] row;
  begin
    shadow_column = {SHADOWS * 32{1'b0}};
    for (index = 0; index < SHADOWS; index = index + 1) begin
      row = shadow_entry(index);
      case (column)
        67: shadow_column[index*12+:12] = row[78:67];
        64: shadow_column[index*3+:3] = row[66:64];
        32: shadow_column[index*32+:32] = row[63:32];
        default: shadow_column[index*32+:32] = row[31:0];
      endcase
    end
  end
endfunction
/* verilator coverage_on */

localparam [SHADOWS*32-1:0] ADDRESS_COLUMN = shadow_column(67);
localparam [SHADOWS*32-1:0] SET_COLUMN = shadow_column(64);
localparam [SHADOWS*12-1:0] SHADOW_ADDRESS = ADDRESS_COLUMN[SHADOWS*12-1:0];
localparam [SHADOWS*3-1:0] SHADOW_SET = SET_COLUMN[SHADOWS*3-1:0];
localparam [SHADOWS*32-1:0] SHADOW_MASK = shadow_column(32);
localparam [SHADOWS*32-1:0] SHADOW_RESET = shadow_column(0);
