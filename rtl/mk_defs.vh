// =============================================================================
// mk_defs.vh : shared widths, tag fields, latencies and register map
// =============================================================================
// Included inside module bodies, so every name here is a localparam. Every
// includer uses only some of them.
// verilator lint_off UNUSEDPARAM

// -----------------------------------------------------------------------------
// Array geometry
// -----------------------------------------------------------------------------
localparam integer LANES          = 16;
localparam integer LANE_IDX_W     = 4;
localparam integer ADC_W          = 12;
localparam integer MAX_RESERVED   = 3;
localparam integer SLOT_IDX_W     = 2;

// -----------------------------------------------------------------------------
// Sample formats
// -----------------------------------------------------------------------------
localparam integer X_W            = 18;   // internal sample, Q2.16
localparam integer X_FRAC         = 16;
localparam integer OUT_W          = 16;   // output sample, Q1.15
localparam integer OUT_FRAC       = 15;
localparam integer ADC_FRAC       = 11;   // ADC code, Q1.11

// -----------------------------------------------------------------------------
// Parameter formats
// -----------------------------------------------------------------------------
localparam integer PAR_W          = 24;   // alpha, beta, phi state, Q2.22
localparam integer PAR_FRAC       = 22;
localparam integer G_W            = 20;   // gain reciprocal g, Q2.18
localparam integer G_FRAC         = 18;
localparam integer O_W            = 30;   // offset term o, LSB 2^-29
localparam integer O_FRAC         = 29;
localparam integer HINV_W         = 20;   // 1/h(0,phi), Q2.18
localparam integer HINV_FRAC      = 18;
localparam integer HP1_W          = 20;   // hinv*phi, LSB 2^-22
localparam integer HP2_W          = 17;   // hinv*phi^2, LSB 2^-22
localparam integer HP3_W          = 14;   // hinv*phi^3, LSB 2^-22
localparam integer HP_FRAC        = 22;
localparam integer BANK_ENTRY_W   = G_W + O_W + HINV_W + HP1_W + HP2_W + HP3_W;

// Clamp limits in PAR_FRAC units
localparam integer ALPHA_LIMIT    = 1048576;  // 0.25
localparam integer BETA_LIMIT     = 1048576;  // 0.25
localparam integer PHI_LIMIT      = 419430;   // 0.1, floor(0.1 * 2^22)

// -----------------------------------------------------------------------------
// Fixed filter geometry
// -----------------------------------------------------------------------------
localparam integer COEF_FRAC      = 20;
localparam integer VDF_HALF       = 16;   // 33 taps, d = -16..16
localparam integer VDF_TAPS       = 2 * VDF_HALF + 1;
localparam integer LPF_HALF       = 51;   // 103 taps, d = -51..51
localparam integer LPF_TAPS       = 2 * LPF_HALF + 1;

// -----------------------------------------------------------------------------
// NCO and reference
// -----------------------------------------------------------------------------
localparam integer PHASE_W        = 32;
localparam integer COS_IDX_W      = 12;   // 4096 points per turn
localparam integer COS_W          = 18;   // round(131071 * cos)

// -----------------------------------------------------------------------------
// Block tag fields
// -----------------------------------------------------------------------------
localparam integer TAG_VALID      = 0;
localparam integer TAG_BANK       = 1;    // 0 bank A, 1 bank B
localparam integer TAG_MODEL      = 2;    // 0 timing, 1 bandwidth
localparam integer TAG_FORM       = 3;    // 0 GSI, 1 aGSI
localparam integer TAG_ITER_LSB   = 4;    // iterations 0..6
localparam integer TAG_ITER_W     = 3;
localparam integer TAG_WINV       = 7;    // a window reached an invalid block
localparam integer TAG_EVT_LSB    = 8;    // guard event flags
localparam integer TAG_EVT_W      = 4;
localparam integer TAG_RES_LSB    = 12;   // reserved lanes
localparam integer TAG_CLIP_LSB   = 28;   // clipped lanes
localparam integer TAG_W          = 44;

// Guard event flag positions inside TAG_EVT
localparam integer EVT_REJECT     = 0;    // a reserved sample of this block was rejected
localparam integer EVT_OOB        = 1;    // out-of-band monitor above threshold
localparam integer EVT_ROLLBACK   = 2;    // watchdog rollback in progress
localparam integer EVT_ACQUIRE    = 3;    // guard in acquisition state

// -----------------------------------------------------------------------------
// TUSER fields
// -----------------------------------------------------------------------------
localparam integer TUSER_RECON_LSB = 0;
localparam integer TUSER_CLIP_LSB  = 16;
localparam integer TUSER_OVERFLOW  = 32;
localparam integer TUSER_WINV      = 33;
localparam integer TUSER_EVT_LSB   = 34;
localparam integer TUSER_W         = 40;  // bits 39:38 read as zero

// -----------------------------------------------------------------------------
// Unit latencies in clocks
// -----------------------------------------------------------------------------
localparam integer LAT_INGEST     = 2;
localparam integer LAT_OGCORR     = 2;
localparam integer LAT_STAGE      = 16;
localparam integer NUM_STAGES     = 6;
localparam integer LAT_BWEQ       = 6;
localparam integer LAT_AXIS       = 1;
localparam integer LAT_TOTAL      = LAT_INGEST + LAT_OGCORR + NUM_STAGES * LAT_STAGE
                                    + LAT_BWEQ + LAT_AXIS;
localparam integer GUARD_EVT_LAT  = LAT_OGCORR + LAT_STAGE;
localparam integer BANK_HOLDOFF   = 128;  // clocks after a flip before the old bank is rewritten
localparam integer FIFO_DEPTH     = 64;
localparam integer FIFO_LEVEL_W   = 7;

// -----------------------------------------------------------------------------
// Register map, byte offsets
// -----------------------------------------------------------------------------
localparam integer ADDR_W             = 12;
localparam [11:0] REG_ID              = 12'h000;
localparam [11:0] REG_CTRL            = 12'h004;
localparam [11:0] REG_MSIGMA          = 12'h008;
localparam [11:0] REG_LEAD            = 12'h00C;
localparam [11:0] REG_LANE_DELAY      = 12'h010;
localparam [11:0] REG_MU              = 12'h014;
localparam [11:0] REG_ZETA            = 12'h018;
localparam [11:0] REG_REF_FREQ        = 12'h01C;
localparam [11:0] REG_REF_AMP         = 12'h020;
localparam [11:0] REG_TRIM_PHASE      = 12'h024;
localparam [11:0] REG_TRIM_AMP        = 12'h028;
localparam [11:0] REG_COMMIT_INTERVAL = 12'h02C;
localparam [11:0] REG_CMD             = 12'h030;
localparam [11:0] REG_STATUS          = 12'h034;
localparam [11:0] REG_FIFO_LEVEL      = 12'h038;
localparam [11:0] REG_LATENCY         = 12'h03C;
localparam [11:0] REG_IRQ_STATUS      = 12'h040;
localparam [11:0] REG_IRQ_ENABLE      = 12'h044;
localparam [11:0] REG_OVR_STATUS      = 12'h048;
localparam [11:0] REG_GUARD_CTRL      = 12'h04C;
localparam [11:0] REG_OUTLIER_MULT    = 12'h050;
localparam [11:0] REG_OUTLIER_FLOOR   = 12'h054;
localparam [11:0] REG_OUTLIER_CEIL    = 12'h058;
localparam [11:0] REG_ACQ_EXIT        = 12'h05C;
localparam [11:0] REG_OOB_THRESH      = 12'h060;
localparam [11:0] REG_WDOG_MULT       = 12'h064;
localparam [11:0] REG_WDOG_WINDOW     = 12'h068;
localparam [11:0] REG_REJECT_RESTART  = 12'h06C;
localparam [11:0] REG_RESIDUAL        = 12'h074;
localparam [11:0] REG_RESIDUAL_FLOOR  = 12'h078;
localparam [11:0] REG_OOB_POWER       = 12'h07C;
localparam [11:0] REG_CNT_REJ_OVR     = 12'h080;
localparam [11:0] REG_CNT_REJ_INVALID = 12'h084;
localparam [11:0] REG_CNT_REJ_OUTLIER = 12'h088;
localparam [11:0] REG_CNT_BUSY_SKIP   = 12'h08C;
localparam [11:0] REG_CNT_CLAMP       = 12'h090;
localparam [11:0] REG_CNT_FREEZE      = 12'h094;
localparam [11:0] REG_CNT_OVERFLOW    = 12'h098;
localparam [11:0] REG_CNT_OOB         = 12'h09C;
localparam [11:0] REG_CNT_UPDATE      = 12'h0A0;
localparam [11:0] REG_CNT_COMMIT      = 12'h0A4;
localparam [11:0] REG_STAGE_BASE      = 12'h100;  // 16 x {alpha, beta, phi, pad}
localparam [11:0] REG_LIVE_BASE       = 12'h200;  // 16 x {alpha, beta, phi, pad}
localparam [11:0] REG_BANK_A_BASE     = 12'h300;  // 16 x {alpha, beta, phi, g}
localparam [11:0] REG_BANK_B_BASE     = 12'h400;  // 16 x {alpha, beta, phi, g}
localparam [11:0] REG_BANK_DERIVED    = 12'h500;  // 16 x {o, hinv, hp1, hp2|hp3} of the active bank
localparam [31:0] ID_VALUE            = 32'h4D4B_5401;

// CTRL fields
localparam integer CTRL_MODE_LSB  = 0;    // 2 bits: 0 auto, 1 freeze, 2 manual, 3 off
localparam integer CTRL_MODEL     = 2;
localparam integer CTRL_FORM      = 3;
localparam integer CTRL_ITER_LSB  = 4;    // 3 bits
localparam integer CTRL_EST_LMS   = 7;
localparam integer CTRL_CM_REMOVE = 8;

localparam [1:0] MODE_AUTO        = 2'd0;
localparam [1:0] MODE_FREEZE      = 2'd1;
localparam [1:0] MODE_MANUAL      = 2'd2;
localparam [1:0] MODE_OFF         = 2'd3;

// Register values after reset, also the settings of inject cycle 0
localparam [31:0] CTRL_RESET       = 32'h0000_0168;
localparam [31:0] MSIGMA_RESET     = 32'h0000_0007;
localparam [31:0] LEAD_RESET       = 32'h0000_0000;
localparam [31:0] REF_FREQ_RESET   = 32'h0980_0000;
localparam [31:0] REF_AMP_RESET    = 32'h0000_0400;
localparam [31:0] TRIM_PHASE_RESET = 32'h0000_0000;

// CMD bits, write 1 to act
localparam integer CMD_COMMIT     = 0;
localparam integer CMD_DISCARD    = 1;
localparam integer CMD_CNT_CLEAR  = 2;
localparam integer CMD_OVR_CLEAR  = 3;

// IRQ bits
localparam integer IRQ_OVERFLOW   = 0;
localparam integer IRQ_REJECT     = 1;
localparam integer IRQ_CLAMP      = 2;
localparam integer IRQ_COMMIT     = 3;
localparam integer IRQ_OOB        = 4;
localparam integer IRQ_ROLLBACK   = 5;
localparam integer IRQ_BUSY_SKIP  = 6;
localparam integer IRQ_ACQUIRE    = 7;
localparam integer IRQ_REF_ERROR  = 8;
localparam integer IRQ_W          = 9;
// verilator lint_on UNUSEDPARAM
