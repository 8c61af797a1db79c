// Telemetry demodulator register offsets, flag positions, checks and reset values
package mbt_tlm_reg_pkg;

  import mbt_pkg::*;
  import mbt_tlm_pkg::*;

  // Identification
  localparam logic [31:0] TLM_ID_VALUE = 32'h4D42_5454;  // "MBTT"
  localparam logic [31:0] TLM_VERSION_VALUE = 32'h0001_0000;

  // Control and status
  localparam logic [11:0] TLM_ADDR_ID = 12'h000;
  localparam logic [11:0] TLM_ADDR_VERSION = 12'h004;
  localparam logic [11:0] TLM_ADDR_CONTROL = 12'h008;
  localparam logic [11:0] TLM_ADDR_COMMIT = 12'h00C;
  localparam logic [11:0] TLM_ADDR_STATUS = 12'h010;
  localparam logic [11:0] TLM_ADDR_FLAGS = 12'h014;
  localparam logic [11:0] TLM_ADDR_AGC_STATUS = 12'h018;
  localparam logic [11:0] TLM_ADDR_LOCK_STATUS = 12'h01C;
  localparam logic [11:0] TLM_ADDR_NCO_FREQ_LO = 12'h020;
  localparam logic [11:0] TLM_ADDR_NCO_FREQ_HI = 12'h024;
  localparam logic [11:0] TLM_ADDR_NCO_RATE = 12'h028;
  localparam logic [11:0] TLM_ADDR_RATE_OFFSET = 12'h02C;
  localparam logic [11:0] TLM_ADDR_BE_STATUS = 12'h030;
  localparam logic [11:0] TLM_ADDR_FIFO_LEVEL = 12'h034;
  localparam logic [11:0] TLM_ADDR_TIME_SECONDS = 12'h038;
  localparam logic [11:0] TLM_ADDR_TIME_TICKS = 12'h03C;
  localparam logic [11:0] TLM_ADDR_SHADOW_CHECK = 12'h040;

  // Time and output, not shadowed
  localparam logic [11:0] TLM_ADDR_PPS_PERIOD = 12'h060;
  localparam logic [11:0] TLM_ADDR_PPS_WINDOW = 12'h064;
  localparam logic [11:0] TLM_ADDR_PPS_REARM = 12'h068;
  localparam logic [11:0] TLM_ADDR_SECONDS = 12'h06C;
  localparam logic [11:0] TLM_ADDR_STATUS_REQUEST = 12'h074;

  // Front end, restart class but for FE_PHASE and the limits
  localparam logic [11:0] TLM_ADDR_FE_CIC = 12'h100;
  localparam logic [11:0] TLM_ADDR_FE_CIC_GAIN = 12'h104;
  localparam logic [11:0] TLM_ADDR_FE_CHAIN = 12'h108;
  localparam logic [11:0] TLM_ADDR_FE_PHASE = 12'h10C;
  localparam logic [11:0] TLM_ADDR_FE_FMIN_LO = 12'h110;
  localparam logic [11:0] TLM_ADDR_FE_FMIN_HI = 12'h114;
  localparam logic [11:0] TLM_ADDR_FE_FMAX_LO = 12'h118;
  localparam logic [11:0] TLM_ADDR_FE_FMAX_HI = 12'h11C;

  // AGC, live
  localparam logic [11:0] TLM_ADDR_AGC_TARGET = 12'h140;
  localparam logic [11:0] TLM_ADDR_AGC_GAIN_CFG = 12'h144;

  // Timing, TIM_STEP and TIM_STEP_RECIP restart class
  localparam logic [11:0] TLM_ADDR_TIM_STEP = 12'h150;
  localparam logic [11:0] TLM_ADDR_TIM_STEP_RECIP = 12'h154;
  localparam logic [11:0] TLM_ADDR_TIM_KP = 12'h158;
  localparam logic [11:0] TLM_ADDR_TIM_KI = 12'h15C;
  localparam logic [11:0] TLM_ADDR_TIM_INT_LIMIT = 12'h160;
  localparam logic [11:0] TLM_ADDR_TIM_INT_FLAG = 12'h164;
  localparam logic [11:0] TLM_ADDR_TIM_PROP_LIMIT = 12'h168;

  // Carrier, CAR_MOD restart class
  localparam logic [11:0] TLM_ADDR_CAR_MOD = 12'h170;
  localparam logic [11:0] TLM_ADDR_CAR_FLL_C1 = 12'h174;
  localparam logic [11:0] TLM_ADDR_CAR_FLL_C2 = 12'h178;
  localparam logic [11:0] TLM_ADDR_CAR_COSTAS_C1 = 12'h17C;
  localparam logic [11:0] TLM_ADDR_CAR_COSTAS_C2 = 12'h180;
  localparam logic [11:0] TLM_ADDR_CAR_COSTAS_C3 = 12'h184;
  localparam logic [11:0] TLM_ADDR_CAR_LOOP = 12'h188;
  localparam logic [11:0] TLM_ADDR_CAR_CONV = 12'h18C;
  localparam logic [11:0] TLM_ADDR_CAR_ALARM = 12'h190;
  localparam logic [11:0] TLM_ADDR_CAR_SYMBOL_CLOCKS = 12'h194;
  localparam logic [11:0] TLM_ADDR_CAR_BE_CLOCKS = 12'h198;
  localparam logic [11:0] TLM_ADDR_CAR_BE_BLOCK = 12'h19C;

  // Lock and Es/N0, live
  localparam logic [11:0] TLM_ADDR_LOCK_THRESH = 12'h1A0;
  localparam logic [11:0] TLM_ADDR_LOCK_DWELL = 12'h1A4;
  localparam logic [11:0] TLM_ADDR_LOCK_AVG = 12'h1A8;

  // Sequencer, live
  localparam logic [11:0] TLM_ADDR_SEQ_NOMINAL_LO = 12'h1C0;
  localparam logic [11:0] TLM_ADDR_SEQ_NOMINAL_HI = 12'h1C4;
  localparam logic [11:0] TLM_ADDR_SEQ_NOMINAL_RATE = 12'h1C8;
  localparam logic [11:0] TLM_ADDR_SEQ_SWEEP_STEP = 12'h1CC;
  localparam logic [11:0] TLM_ADDR_SEQ_SWEEP = 12'h1D0;
  localparam logic [11:0] TLM_ADDR_SEQ_PULL_IN = 12'h1D4;
  localparam logic [11:0] TLM_ADDR_SEQ_TIMEOUT = 12'h1D8;

  // Output, live
  localparam logic [11:0] TLM_ADDR_OUT_PACKET = 12'h1E0;
  localparam logic [11:0] TLM_ADDR_OUT_STATUS_INTERVAL = 12'h1E4;

  // Filter taps, restart class, one word each at base + 4k
  localparam logic [11:0] TLM_ADDR_MF_COEF = 12'h200;
  localparam logic [11:0] TLM_ADDR_BE_RE = 12'h300;
  localparam logic [11:0] TLM_ADDR_BE_IM = 12'h400;

  // Commit checks, one SHADOW_CHECK bit each
  localparam int unsigned TLM_CHECK_RATIO = 0;
  localparam int unsigned TLM_CHECK_HB = 1;
  localparam int unsigned TLM_CHECK_MF_RATE = 2;
  localparam int unsigned TLM_CHECK_CIC_SHIFT = 3;
  localparam int unsigned TLM_CHECK_STEP = 4;
  localparam int unsigned TLM_CHECK_STEP_RECIP = 5;
  localparam int unsigned TLM_CHECK_CLOCKS = 6;
  localparam int unsigned TLM_CHECK_LIMITS = 7;
  localparam int unsigned TLM_CHECK_PACKET = 8;
  localparam int unsigned TLM_CHECK_TIMING_LOOP = 9;
  localparam int unsigned TLM_CHECK_FLL_LOOP = 10;
  localparam int unsigned TLM_CHECK_COSTAS_LOOP = 11;
  localparam int unsigned TLM_CHECK_TIMING_ORDER = 12;
  localparam int unsigned TLM_CHECK_LOCK_ORDER = 13;
  localparam int unsigned TLM_CHECK_AGC_ORDER = 14;
  localparam int unsigned TLM_CHECK_ALARM_ORDER = 15;
  localparam int unsigned TLM_CHECK_SWEEP = 16;
  localparam int unsigned TLM_COMMIT_CHECKS = 17;

  // Check bounds
  localparam logic [31:0] TLM_STEP_MIN = 32'h4000_0000;  // 0.25 as Q0.32
  localparam logic [31:0] TLM_STEP_MAX = 32'h8000_0000;  // 0.5
  localparam logic [23:0] TLM_STEP_RECIP_MIN = 24'h40_0000;  // 2.0 as Q3.21
  localparam logic [23:0] TLM_STEP_RECIP_MAX = 24'h80_0000;  // 4.0
  localparam logic [19:0] TLM_SYMBOL_CLOCKS_MIN = 20'd600;  // 1 Msym/s
  localparam logic [19:0] TLM_SYMBOL_CLOCKS_MAX = 20'd600_000;  // 1 ksym/s
  localparam int unsigned TLM_SWEEP_SPAN_LOG2_MAX = 29;

  // FLAGS bits
  localparam int unsigned TLM_FLAG_SAT_MIXER = 0;
  localparam int unsigned TLM_FLAG_SAT_CIC_COMB = 1;
  localparam int unsigned TLM_FLAG_SAT_CIC_GAIN = 2;
  localparam int unsigned TLM_FLAG_SAT_COMP_FIR = 3;
  localparam int unsigned TLM_FLAG_SAT_HALFBAND1 = 4;
  localparam int unsigned TLM_FLAG_SAT_HALFBAND = 5;
  localparam int unsigned TLM_FLAG_SAT_DEMOD = 6;
  localparam int unsigned TLM_FLAG_SAT_SOFT = 7;
  localparam int unsigned TLM_FLAG_VALID_GAP = 8;
  localparam int unsigned TLM_FLAG_CLAMP_HIT = 9;
  localparam int unsigned TLM_FLAG_COMMIT_REFUSED = 10;
  localparam int unsigned TLM_FLAG_TIMING_FLAG = 11;
  localparam int unsigned TLM_FLAG_TIMING_SAT = 12;
  localparam int unsigned TLM_FLAG_LOOP_SAT = 13;
  localparam int unsigned TLM_FLAG_AGC_GAIN_LIMIT = 14;
  localparam int unsigned TLM_FLAG_BE_ALARM = 15;
  localparam int unsigned TLM_FLAG_SYMBOL_SLIP = 16;
  localparam int unsigned TLM_FLAG_LOCK_LOST = 17;
  localparam int unsigned TLM_FLAG_PPS = 18;
  localparam int unsigned TLM_FLAG_PPS_REJECT = 19;
  localparam int unsigned TLM_FLAG_PPS_MISSING = 20;
  localparam int unsigned TLM_FLAG_SYMBOL_DROP = 21;
  localparam int unsigned TLM_FLAG_RECORD_DROP = 22;
  localparam int unsigned TLM_FLAGS = 23;

  // Sequencer waits that have no register
  localparam int unsigned TLM_NCO_SETTLE = 16;  // clocks from a host or sweep write to the loop load
  localparam int unsigned TLM_SWEEP_CLOCKS = 32;  // length of a SWEEP visit
  localparam int unsigned TLM_CLOSE_BOUND = 16;  // clocks from a close request to packet_open low

  // Reset values
  localparam logic [CIC_RATIO_W-1:0] TLM_RESET_CIC_RATIO = 10'd50;
  localparam logic [CIC_SHIFT_W-1:0] TLM_RESET_CIC_SHIFT = 6'd21;
  localparam logic [GAIN_W-1:0] TLM_RESET_CIC_GAIN = 18'h36F9C;
  localparam logic [COEF_W-1:0] TLM_RESET_MF_CENTRE = 18'h1FFFF;  // h[32]
  localparam logic [31:0] TLM_RESET_STEP = 32'h5555_5555;  // 1/3, 6 samples a symbol
  localparam logic [23:0] TLM_RESET_STEP_RECIP = 24'h60_0000;  // 3.0
  localparam logic [15:0] TLM_RESET_AGC_TARGET = 16'h1A00;  // 26.0
  localparam logic [31:0] TLM_RESET_KP = 32'h7B31_7DD0;  // 492.8
  localparam logic [31:0] TLM_RESET_KI = 32'h691F_FE16;  // 6.570
  localparam logic [19:0] TLM_RESET_SYMBOL_CLOCKS = 20'd600;
  localparam logic [19:0] TLM_RESET_BE_CLOCKS = 20'd400;
  localparam logic [15:0] TLM_RESET_ALARM_THRESH = 16'hFFFF;
  localparam logic [15:0] TLM_RESET_CONV_DWELL = 16'd1;
  localparam logic [15:0] TLM_RESET_ALARM_DWELL = 16'd1;
  localparam logic [15:0] TLM_RESET_FLL_TIMEOUT = 16'h0400;
  localparam logic [15:0] TLM_RESET_TIMING_SETTLE = 16'h0040;
  localparam logic [15:0] TLM_RESET_LOCK_TIMEOUT = 16'h0400;
  localparam logic [15:0] TLM_RESET_HOLD_TIMEOUT = 16'h0400;
  localparam logic [PACKET_COUNT_W-1:0] TLM_RESET_PACKET_SYMBOLS = 11'd256;
  localparam logic [TICKS_W-1:0] TLM_RESET_PPS_PERIOD = 30'd600_000_000;
  localparam logic [TICKS_W-1:0] TLM_RESET_PPS_WINDOW = 30'd60_000;

endpackage
