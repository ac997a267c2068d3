// Register offsets of the APB map.

// WINDOWS
localparam integer FUJ_RM_WIN_BITS = 12;  // 4 KB per window
localparam [31:0] FUJ_RM_ID_VALUE = 32'h4655_4a44;

// GLOBAL WINDOW
localparam [11:0] FUJ_RG_ID = 12'h000;
localparam [11:0] FUJ_RG_BUILD = 12'h004;
localparam [11:0] FUJ_RG_MODE = 12'h008;
localparam [11:0] FUJ_RG_FRAME_LEN = 12'h00c;
localparam [11:0] FUJ_RG_SLOT_LEN = 12'h010;
localparam [11:0] FUJ_RG_FRAME_COMMIT = 12'h014;
localparam [11:0] FUJ_RG_SCHED_STATUS = 12'h018;
localparam [11:0] FUJ_RG_QUAR_STATUS = 12'h01c;
localparam [11:0] FUJ_RG_IRQ_SUMMARY = 12'h020;
localparam [11:0] FUJ_RG_FRAME_TABLE = 12'h100;  // + 4 i

localparam integer FUJ_SLOT_LEN_MIN = 16384;
localparam integer FUJ_SLOT_LEN_MAX = 65535;

// CHAIN WINDOW
localparam [11:0] FUJ_RC_CTRL = 12'h000;
localparam [11:0] FUJ_RC_COMMIT = 12'h004;
localparam [11:0] FUJ_RC_STATUS = 12'h008;
localparam [11:0] FUJ_RC_SWAP = 12'h00c;
localparam [11:0] FUJ_RC_IRQ_STATUS = 12'h010;
localparam [11:0] FUJ_RC_IRQ_ENABLE = 12'h014;
localparam [11:0] FUJ_RC_QUAR_RELEASE = 12'h018;
localparam [11:0] FUJ_RC_IDLE_CNT = 12'h020;
localparam [11:0] FUJ_RC_STALL_CNT = 12'h024;
localparam [11:0] FUJ_RC_SAT_CNT = 12'h028;
localparam [11:0] FUJ_RC_LAST_OUTCOME = 12'h02c;
localparam [11:0] FUJ_RC_FAIL_CNT = 12'h030;
localparam [11:0] FUJ_RC_FWD_CTRL = 12'h040;
localparam [11:0] FUJ_RC_NCO3_FREQ = 12'h044;
localparam [11:0] FUJ_RC_NCO5_FREQ = 12'h048;
localparam [11:0] FUJ_RC_ORX_SETTLE = 12'h04c;
localparam [11:0] FUJ_RC_NOM_DELAY = 12'h050;
localparam [11:0] FUJ_RC_LAMBDA = 12'h054;
localparam [11:0] FUJ_RC_MU = 12'h058;
localparam [11:0] FUJ_RC_NORM_BOUND = 12'h05c;
localparam [11:0] FUJ_RC_RB_MARGIN = 12'h060;
localparam [11:0] FUJ_RC_ALIGN_Q = 12'h064;
localparam [11:0] FUJ_RC_CLIP_LIMIT = 12'h068;
localparam [11:0] FUJ_RC_FAIL_LIMIT = 12'h06c;
localparam [11:0] FUJ_RC_MIN_ENERGY = 12'h070;
localparam [11:0] FUJ_RC_CLIP_LEVEL = 12'h074;
localparam [11:0] FUJ_RC_ORX_TUNE = 12'h080;  // + 4 S
localparam [11:0] FUJ_RC_NORM_GAIN = 12'h090;  // + 4 S
localparam [11:0] FUJ_RC_RES_POWER = 12'h0a0;  // + 8 S
localparam [11:0] FUJ_RC_UPDATE_CNT = 12'h0c0;  // + 4 S
localparam [11:0] FUJ_RC_REF_ENERGY = 12'h0d0;  // + 8 S
localparam [11:0] FUJ_RC_DELAY = 12'h0f0;  // + 4 S
localparam [11:0] FUJ_RC_XTAP = 12'h100;  // + 64 S + 4 i
localparam [11:0] FUJ_RC_ITAP = 12'h200;  // + 64 S + 4 i
localparam [11:0] FUJ_RC_RTAP = 12'h600;  // + 192 P + 4 i
localparam [11:0] FUJ_RC_COEF = 12'h400;  // + 128 S + 64 K + 4 i
localparam [11:0] FUJ_RC_COEF_EXP = 12'h430;  // + 128 S + 64 K, word 12 of the bank
localparam [11:0] FUJ_RC_CFR_CTRL = 12'h800;
localparam [11:0] FUJ_RC_CFR_THRESH = 12'h804;  // + 4 T
localparam [11:0] FUJ_RC_CFR_PULSE = 12'h900;  // + 256 T + 4 i

// RANGES AND RESET VALUES
localparam integer FUJ_NOM_DELAY_MAX = 1950;
localparam [15:0] FUJ_MU_RESET = 16'h4000;
localparam [15:0] FUJ_MU_MAX = 16'h8000;
localparam [3:0] FUJ_FAIL_LIMIT_RESET = 4'd4;
localparam [15:0] FUJ_CLIP_LEVEL_RESET = 16'h7fff;
localparam [1:0] FUJ_CFR_CTRL_RESET = 2'b11;  // both stages bypassed
localparam [15:0] FUJ_CFR_THRESH_MAX = 16'h7fff;

// FIELD WIDTHS OF THE CHAIN WINDOW
localparam integer FUJ_SETTLE_W = 16;
localparam integer FUJ_NOM_DELAY_W = 11;
localparam integer FUJ_LAMBDA_W = 16;
localparam integer FUJ_MU_W = 16;
localparam integer FUJ_NORM_BOUND_W = 32;
localparam integer FUJ_RB_MARGIN_W = 16;
localparam integer FUJ_ALIGN_Q_W = 5;
localparam integer FUJ_CLIP_LIMIT_W = 13;
localparam integer FUJ_FAIL_LIMIT_W = 4;
localparam integer FUJ_MIN_ENERGY_W = 32;
localparam integer FUJ_CLIP_LEVEL_W = 16;
localparam integer FUJ_ORX_TUNE_W = 16;
localparam integer FUJ_NORM_GAIN_W = 32;
localparam integer FUJ_IRQ_W = 4;  // QUARANTINE, UPDATE, FAIL, ROLLBACK
localparam integer FUJ_LAST_OUTCOME_W = 9;  // register image, [8] valid
localparam integer FUJ_FAIL_CNT_W = 4;
localparam integer FUJ_RES_W = 48;  // RES_POWER and REF_ENERGY
localparam integer FUJ_UPDATE_CNT_W = 32;
localparam integer FUJ_DELAY_W = 16;  // DELAY register image, {valid, eighths, integer delay}
localparam integer FUJ_SLOT_LEN_W = 16;
localparam integer FUJ_SLOT_IDX_W = 5;
localparam integer FUJ_FRAME_ENTRY_W = 4;  // [2:0] chain, [3] valid

// ACTIVE ADAPTATION SETTINGS VECTOR, REGISTERS TO SCHEDULER
localparam integer FUJ_AC_SETTLE = 0;
localparam integer FUJ_AC_NOM_DELAY = 16;
localparam integer FUJ_AC_LAMBDA = 27;
localparam integer FUJ_AC_MU = 43;
localparam integer FUJ_AC_NORM_BOUND = 59;
localparam integer FUJ_AC_RB_MARGIN = 91;
localparam integer FUJ_AC_ALIGN_Q = 107;
localparam integer FUJ_AC_CLIP_LIMIT = 112;
localparam integer FUJ_AC_FAIL_LIMIT = 125;
localparam integer FUJ_AC_MIN_ENERGY = 129;
localparam integer FUJ_AC_CLIP_LEVEL = 161;
localparam integer FUJ_AC_ORX_TUNE = 177;  // ORX_TUNE[S] at FUJ_AC_ORX_TUNE + 16 S
localparam integer FUJ_AC_NORM_GAIN = 241;  // NORM_GAIN[S] at FUJ_AC_NORM_GAIN + 32 S
localparam integer FUJ_AC_RTAP = 369;  // RTAP[P][i] at FUJ_AC_RTAP + 16 * (48 P + i)
localparam integer FUJ_AC_W = 1905;
