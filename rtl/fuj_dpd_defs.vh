// Shared widths, formats and codes of the DPD subsystem.

// SAMPLE AND BEAT
localparam integer FUJ_SW = 16;  // one I or Q component, Q1.15
localparam integer FUJ_CPLX_W = 2 * FUJ_SW;  // {Q, I}
localparam integer FUJ_BEAT_W = 2 * FUJ_CPLX_W;  // {sample 1, sample 0}
localparam integer FUJ_ORX_W = 32;  // {Q, I} observation sample

// SUB-BANDS
localparam integer FUJ_NSB = 4;
localparam integer FUJ_SB_L3 = 0;
localparam integer FUJ_SB_U3 = 1;
localparam integer FUJ_SB_L5 = 2;
localparam integer FUJ_SB_U5 = 3;
localparam integer FUJ_NPAIR = 2;
localparam integer FUJ_PAIR3 = 0;
localparam integer FUJ_PAIR5 = 1;

// BASIS AND MEMORY POLYNOMIAL
localparam integer FUJ_NORD = 3;  // b1, b2, b3
localparam integer FUJ_NMEM = 4;  // memory taps d = 0..3
localparam integer FUJ_NCOEF = FUJ_NORD * FUJ_NMEM;  // 12, index (k-1)*4 + d
localparam integer FUJ_CW = 16;  // coefficient component, Q2.14
localparam integer FUJ_COEF_W = 2 * FUJ_CW;  // {Q, I}
localparam integer FUJ_EXP_W = 4;  // bank shift E, 0 to 15
localparam integer FUJ_BANK_WORDS = FUJ_NCOEF + 1;  // word 12 holds E
localparam integer FUJ_BANK_EXP = FUJ_NCOEF * FUJ_COEF_W;  // 384, offset of E in a bank
localparam integer FUJ_BANK_W = FUJ_BANK_EXP + FUJ_EXP_W;  // 388

// NCO
localparam integer FUJ_PHASE_W = 32;  // phase accumulator, 2^32 = one turn
localparam integer FUJ_PHASE_IDX_W = 12;  // phase bits used by the table
localparam integer FUJ_QTBL_AW = 10;  // quarter-wave table address
localparam integer FUJ_TRIG_W = 16;  // sin and cos, Q1.15

// FILTERS
localparam integer FUJ_TAP_W = 16;  // extractor taps Q1.15, interpolator taps Q2.14
localparam integer FUJ_XTAPS = 16;  // unique taps of a 32-tap symmetric FIR
localparam integer FUJ_RTAPS = 48;  // unique taps of the 96-tap region filter
localparam integer FUJ_DECIM = 4;

// FORWARD LATENCY IN CYCLES
localparam integer FUJ_LAT_CFR = 36;  // both CFR stages
localparam integer FUJ_LAT_CORE = 44;  // everything but the CFR

// ADAPTATION
localparam integer FUJ_ACC_W = 48;
localparam integer FUJ_NR = 78;  // unique entries of R
localparam integer FUJ_NACC = 92;  // R, p, residual power, reference energy
localparam integer FUJ_ACC_IDX_W = 7;
localparam integer FUJ_ACC_P0 = 78;
localparam integer FUJ_ACC_RES = 90;
localparam integer FUJ_ACC_ENERGY = 91;
localparam integer FUJ_SLOT_LEN_DEF = 40960;
localparam integer FUJ_SETTLE_MAX = 2800;  // clk_obs cycles
localparam integer FUJ_CAP_OBS_DEPTH = 4096;
localparam integer FUJ_CAP_REF_DEPTH = 4096;  // 64-bit words, two samples each

// SLOT OUTCOMES
localparam integer FUJ_OUT_W = 4;
localparam [3:0] FUJ_OUT_UPDATE = 4'd0;
localparam [3:0] FUJ_OUT_IDLE = 4'd1;
localparam [3:0] FUJ_OUT_ORX_LOST = 4'd2;
localparam [3:0] FUJ_OUT_STREAM_GAP = 4'd3;
localparam [3:0] FUJ_OUT_RECONFIG = 4'd4;
localparam [3:0] FUJ_OUT_LOW_SIGNAL = 4'd5;
localparam [3:0] FUJ_OUT_ORX_TIMEOUT = 4'd6;
localparam [3:0] FUJ_OUT_ORX_TAG = 4'd7;
localparam [3:0] FUJ_OUT_ORX_CLIP = 4'd8;
localparam [3:0] FUJ_OUT_ALIGN_FAIL = 4'd9;
localparam [3:0] FUJ_OUT_SOLVE_FAIL = 4'd10;
localparam [3:0] FUJ_OUT_NORM_FAIL = 4'd11;
localparam [3:0] FUJ_OUT_OVERRUN = 4'd12;
localparam [3:0] FUJ_OUT_ROLLBACK = 4'd13;

// FORWARD SETTINGS VECTOR, REGISTERS TO CHAIN
localparam integer FUJ_FC_BYPASS = 0;
localparam integer FUJ_FC_NCO3 = 1;  // 32 bits
localparam integer FUJ_FC_NCO5 = 33;  // 32 bits
localparam integer FUJ_FC_XTAP = 65;  // XTAP[S][i] at FUJ_FC_XTAP + 16 * (16 * S + i)
localparam integer FUJ_FC_ITAP = 1089;  // ITAP[S][i] at FUJ_FC_ITAP + 16 * (16 * S + i)
localparam integer FUJ_FC_CFR_CTRL = 2113;  // bypass bit per stage
localparam integer FUJ_FC_CFR_THRESH = 2115;  // CFR_THRESH[T] at FUJ_FC_CFR_THRESH + 16 * T
localparam integer FUJ_FC_CFR_PULSE = 2147;  // CFR_PULSE[T][i] at FUJ_FC_CFR_PULSE + 32 * (29 * T + i)
localparam integer FUJ_FC_W = 4003;

// CFR
localparam integer FUJ_CFR_NSTAGE = 2;
localparam integer FUJ_CFR_TAPS = 29;  // pulse length, centred on tap 14
localparam integer FUJ_CFR_ALLOC = 16;  // pulse allocators per stage
localparam integer FUJ_CFR_PULSE_W = FUJ_CFR_NSTAGE * FUJ_CFR_TAPS * FUJ_CPLX_W;

// FLIP_PEND stays high through the entry of beat b0 + FUJ_FLIP_SETTLE - 1
localparam integer FUJ_FLIP_SETTLE = 17;
