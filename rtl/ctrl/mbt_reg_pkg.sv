// Register offsets and flag positions, shared by the register file and benches
package mbt_reg_pkg;

  // Byte offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h004;
  localparam logic [11:0] ADDR_CONTROL = 12'h008;
  localparam logic [11:0] ADDR_COMMIT = 12'h00C;
  localparam logic [11:0] ADDR_STATUS = 12'h010;
  localparam logic [11:0] ADDR_FLAGS = 12'h014;
  localparam logic [11:0] ADDR_AGC_STATUS = 12'h018;
  localparam logic [11:0] ADDR_TRK_STATUS = 12'h01C;
  localparam logic [11:0] ADDR_NCO_FREQ_LO = 12'h020;
  localparam logic [11:0] ADDR_NCO_FREQ_HI = 12'h024;
  localparam logic [11:0] ADDR_NCO_RATE = 12'h028;
  localparam logic [11:0] ADDR_ACQ_FREQ_LO = 12'h030;
  localparam logic [11:0] ADDR_ACQ_FREQ_HI = 12'h034;
  localparam logic [11:0] ADDR_ACQ_PEAK = 12'h038;
  localparam logic [11:0] ADDR_ACQ_METRIC = 12'h03C;
  localparam logic [11:0] ADDR_SHADOW_CHECK = 12'h040;
  localparam logic [11:0] ADDR_ACQ_OFFSET = 12'h044;
  localparam logic [11:0] ADDR_CN0_STATUS = 12'h048;
  localparam logic [11:0] ADDR_HOLD_STATUS = 12'h04C;
  localparam logic [11:0] ADDR_HOLD_FREQ_LO = 12'h050;
  localparam logic [11:0] ADDR_HOLD_FREQ_HI = 12'h054;
  localparam logic [11:0] ADDR_HOLD_RATE = 12'h058;
  localparam logic [11:0] ADDR_PPS_PERIOD = 12'h060;
  localparam logic [11:0] ADDR_PPS_WINDOW = 12'h064;
  localparam logic [11:0] ADDR_PPS_REARM = 12'h068;
  localparam logic [11:0] ADDR_SECONDS = 12'h06C;
  localparam logic [11:0] ADDR_RECORD_ENABLE = 12'h070;
  localparam logic [11:0] ADDR_STATUS_REQUEST = 12'h074;
  localparam logic [11:0] ADDR_TIME_SECONDS = 12'h078;
  localparam logic [11:0] ADDR_TIME_TICKS = 12'h07C;
  localparam logic [11:0] ADDR_FIFO_LEVEL = 12'h080;
  localparam logic [11:0] ADDR_FE_CIC = 12'h100;
  localparam logic [11:0] ADDR_FE_CIC_GAIN = 12'h104;
  localparam logic [11:0] ADDR_FE_PHASE = 12'h108;
  localparam logic [11:0] ADDR_FE_FMIN_LO = 12'h110;
  localparam logic [11:0] ADDR_FE_FMIN_HI = 12'h114;
  localparam logic [11:0] ADDR_FE_FMAX_LO = 12'h118;
  localparam logic [11:0] ADDR_FE_FMAX_HI = 12'h11C;
  localparam logic [11:0] ADDR_DEC_CFG = 12'h120;
  localparam logic [11:0] ADDR_TRK_SUM = 12'h140;
  localparam logic [11:0] ADDR_TRK_FLL_C1 = 12'h144;
  localparam logic [11:0] ADDR_TRK_FLL_C2 = 12'h148;
  localparam logic [11:0] ADDR_TRK_PLL_C1 = 12'h14C;
  localparam logic [11:0] ADDR_TRK_PLL_C2 = 12'h150;
  localparam logic [11:0] ADDR_TRK_PLL_C3 = 12'h154;
  localparam logic [11:0] ADDR_TRK_HANDOVER = 12'h158;
  localparam logic [11:0] ADDR_TRK_FLL_CONV = 12'h15C;
  localparam logic [11:0] ADDR_TRK_LOCK = 12'h160;
  localparam logic [11:0] ADDR_AGC_TARGET = 12'h180;
  localparam logic [11:0] ADDR_AGC_GAIN_CFG = 12'h184;
  localparam logic [11:0] ADDR_ACQ_BIN_FREQ = 12'h1A0;
  localparam logic [11:0] ADDR_ACQ_STEP = 12'h1A4;
  localparam logic [11:0] ADDR_ACQ_SPAN = 12'h1A8;
  localparam logic [11:0] ADDR_ACQ_RATE = 12'h1AC;
  localparam logic [11:0] ADDR_ACQ_BAND = 12'h1B0;
  localparam logic [11:0] ADDR_ACQ_SETTLE = 12'h1B4;
  localparam logic [11:0] ADDR_ACQ_THRESH = 12'h1B8;
  localparam logic [11:0] ADDR_ACQ_LINE = 12'h1BC;
  localparam logic [11:0] ADDR_CN0_CFG = 12'h1C0;
  localparam logic [11:0] ADDR_HOLD_THRESH = 12'h1C4;
  localparam logic [11:0] ADDR_HOLD_QUALIFY = 12'h1C8;
  localparam logic [11:0] ADDR_HOLD_COUNT = 12'h1CC;
  localparam logic [11:0] ADDR_MEAS_ACTIVE = 12'h1D0;
  localparam logic [11:0] ADDR_MEAS_DUMP = 12'h1D4;
  localparam logic [11:0] ADDR_SEQ_NOMINAL_LO = 12'h1E0;
  localparam logic [11:0] ADDR_SEQ_NOMINAL_HI = 12'h1E4;
  localparam logic [11:0] ADDR_SEQ_NOMINAL_RATE = 12'h1E8;
  localparam logic [11:0] ADDR_SEQ_TIMEOUT = 12'h1EC;
  localparam logic [11:0] ADDR_SEQ_PLL = 12'h1F0;
  localparam logic [11:0] ADDR_SEQ_RECOVERY = 12'h1F4;

  // Commit checks, one SHADOW_CHECK bit each
  localparam int unsigned COMMIT_CHECKS = 11;

  // FLAGS bits above the saturation byte
  localparam int unsigned FLAG_VALID_GAP = 8;
  localparam int unsigned FLAG_CLAMP_HIT = 9;
  localparam int unsigned FLAG_COMMIT_REFUSED = 10;
  localparam int unsigned FLAG_INTEGRATOR_SAT = 11;
  localparam int unsigned FLAG_PPS = 12;
  localparam int unsigned FLAG_AGC_GAIN_LIMIT = 13;
  localparam int unsigned FLAG_PPS_REJECT = 14;
  localparam int unsigned FLAG_PPS_MISSING = 15;
  localparam int unsigned FLAG_RECORD_DROP = 16;
  localparam int unsigned FLAG_HOLDOVER_SAT = 17;

endpackage
