// ============================================================================
// asl_defs.vh : shared widths, field layouts and codes
// ============================================================================

// ---------------------------------------------------------------- sizes
localparam ASL_LANES       = 4;
localparam ASL_LATENCY     = 16;
localparam ASL_UPLINKS     = 64;
localparam ASL_UPLINK_W    = 6;
localparam ASL_GROUPS      = 256;
localparam ASL_GROUP_W     = 8;
localparam ASL_SLOTS       = 256;
localparam ASL_SLOT_W      = 8;
localparam ASL_LEAVES      = 1024;
localparam ASL_LEAF_W      = 10;
localparam ASL_KEY_W       = 128;
localparam ASL_LEN_W       = 14;
localparam ASL_HASH_W      = 32;
localparam ASL_METRIC_W    = 3;
localparam ASL_KIND_W      = 3;
localparam ASL_TILES       = 2;

// cycles in a row of both tiles on one from-leaf bank before tile 1 gives
// the bank's second read port to the scrub for one cycle
localparam ASL_TILE_RSV_RUN = 5;

// ---------------------------------------------------------------- decision kinds
localparam [2:0] ASL_KIND_KEEP   = 3'd0;
localparam [2:0] ASL_KIND_CONG   = 3'd1;
localparam [2:0] ASL_KIND_HASH   = 3'd2;
localparam [2:0] ASL_KIND_REMAP  = 3'd3;
localparam [2:0] ASL_KIND_NOPATH = 3'd4;

// ---------------------------------------------------------------- hash fields
// H0 gives the flowlet index and tag, H1 the slot and remap dividend
localparam ASL_FLT_BANKS     = 8;
localparam ASL_FLT_BANK_W    = 3;
localparam ASL_FLT_ROWS      = 2048;
localparam ASL_FLT_ROW_W     = 11;
localparam ASL_FLT_INDEX_W   = 14;
localparam ASL_FLT_TAG_W     = 17;
localparam ASL_H0_BANK_LSB   = 0;
localparam ASL_H0_ROW_LSB    = 3;
localparam ASL_H0_TAG_LSB    = 14;
localparam ASL_H1_SLOT_LSB   = 0;
localparam ASL_H1_DIV_LSB    = 16;
localparam ASL_DIV_W         = 16;

// ---------------------------------------------------------------- flowlet entry
localparam ASL_TS_W          = 12;
localparam ASL_ENT_TS_LSB    = 0;
localparam ASL_ENT_PATH_LSB  = 12;
localparam ASL_ENT_TAG_LSB   = 18;
localparam ASL_ENT_INH_BIT   = 35;
localparam ASL_ENT_CON_BIT   = 36;
localparam ASL_ENT_VALID_BIT = 37;
localparam ASL_ENT_PAR_BIT   = 38;
localparam ASL_ENT_W         = 39;
localparam ASL_ENT_DATA_W    = 38;

// ---------------------------------------------------------------- flowlet store
// a drop mark stands for every index with the same row bits 7:0
localparam ASL_FLT_MARK_W    = 8;
localparam ASL_FLT_WB_DEPTH  = 16;
localparam ASL_FLT_CLEAR_MIN = 2047;
// a lane settles 8 cycles after its last mark and 17 after an uncovered s7
localparam ASL_FLT_SETTLE_MARK = 8;
localparam ASL_FLT_SETTLE_SPAN = 17;
localparam ASL_FLT_SETTLE_W    = 5;
// run ages count past the 4096 wrap, below 8192 quanta
localparam ASL_FLT_RUN_AGE_W   = 13;

// ---------------------------------------------------------------- reserve levels
localparam ASL_CHG_LEVELS      = 4;

// ---------------------------------------------------------------- member word
// word {group, m} holds slots 32m to 32m+31 and the group's member mask
localparam ASL_MEM_WORD_W    = 256;
localparam ASL_MEM_SLOTS     = 32;
localparam ASL_MEM_MACROS    = 8;
localparam ASL_MEM_MACRO_W   = 3;
localparam ASL_MEM_MASK_LSB  = 192;
localparam ASL_MEM_BANKS     = 2;
localparam ASL_MEM_BANK_MACROS = ASL_MEM_MACROS / ASL_MEM_BANKS;
localparam ASL_MEM_BANK_MACRO_W = ASL_MEM_MACRO_W - 1;

// ---------------------------------------------------------------- uplink weights
// a 4-bit weight an uplink, 1 to 15, eight to a register; the weighted remap
// sums them over a live vector, and the delay line keeps each descriptor's
// vector from t+7 to its select in t+14
localparam ASL_WEIGHT_W       = 4;
localparam ASL_WEIGHT_MAX     = 15;
localparam ASL_WEIGHT_VEC_W   = ASL_UPLINKS * ASL_WEIGHT_W;
localparam ASL_WEIGHT_REGS    = ASL_WEIGHT_VEC_W / 32;
localparam ASL_WSUM_MAX       = ASL_UPLINKS * ASL_WEIGHT_MAX;
localparam ASL_WSUM_W         = $clog2(ASL_WSUM_MAX + 1);
localparam ASL_WEIGHT_STAGES  = 7;

// ---------------------------------------------------------------- tile tie state
// pointer and run count of each group in each tile
localparam ASL_TIE_COUNT_W    = 4;
localparam ASL_TIE_W          = ASL_UPLINK_W + ASL_TIE_COUNT_W;

// ---------------------------------------------------------------- from-leaf entry
// metric, age stamp and even parity, eight entries to a 64-bit column
localparam ASL_RMT_METRIC_LSB = 0;
localparam ASL_RMT_STAMP_LSB  = 3;
localparam ASL_RMT_STAMP_W    = 4;
localparam ASL_RMT_PAR_BIT    = 7;
localparam ASL_RMT_W          = 8;
localparam ASL_CTB_BANKS      = 8;
localparam ASL_CTB_ROWS       = 128;
localparam ASL_CTB_ROW_W      = 7;
localparam ASL_CTB_COLS       = 8;
localparam ASL_CTB_QUEUE      = 4;

// ---------------------------------------------------------------- to-leaf entry
// metric, change bit and even parity, eight entries to a 64-bit column, and
// one pick pointer word per leaf in a pointer macro of each bank
localparam ASL_TL_METRIC_LSB  = 0;
localparam ASL_TL_CHANGE_BIT  = 3;
localparam ASL_TL_PAR_BIT     = 7;
localparam ASL_TL_W           = 8;
localparam ASL_TL_LEAF_W      = ASL_UPLINKS * ASL_TL_W;
localparam ASL_PTR_W          = 6;

// ---------------------------------------------------------------- fabric shim
// version 2: a payload kind and a 9-bit payload replace the feedback pair
localparam ASL_SHIM_W         = 32;
localparam ASL_SHIM_PTAG_LSB  = 0;
localparam ASL_SHIM_PCONG_LSB = 6;
localparam ASL_SHIM_KIND_LSB  = 9;
localparam ASL_SHIM_KIND_W    = 2;
localparam ASL_SHIM_PAY_LSB   = 11;
localparam ASL_SHIM_PAY_W     = 9;
localparam ASL_SHIM_FTAG_LSB  = 11;
localparam ASL_SHIM_FMET_LSB  = 17;
localparam ASL_SHIM_LEAF_LSB  = 20;
localparam ASL_SHIM_VER_LSB   = 30;
localparam ASL_SHIM_VER_W     = 2;
localparam [1:0] ASL_SHIM_VERSION     = 2'd2;
localparam [1:0] ASL_SHIM_KIND_NONE   = 2'd0;
localparam [1:0] ASL_SHIM_KIND_PAIR   = 2'd1;
localparam [1:0] ASL_SHIM_KIND_STAMP  = 2'd2;
localparam [1:0] ASL_SHIM_KIND_REPORT = 2'd3;

// ---------------------------------------------------------------- stamps and skew
localparam ASL_STAMP_W        = 9;
localparam ASL_STAMP_SHIFT_W  = 3;
localparam ASL_STAMP_EVERY_W  = 5;
localparam ASL_RSP_COUNT_W    = 4;
localparam ASL_SKEW_W         = 8;
localparam ASL_SKEW_WINDOW_W  = 16;
localparam ASL_SKEW_WNUM_W    = 15;
localparam ASL_SKEW_CLASSES_W = 4;
localparam ASL_SKEW_AGE_W     = 3;
localparam ASL_CLASS_W        = 3;
localparam ASL_CLASSES        = 8;
localparam ASL_PATH_CLASS_W   = ASL_UPLINKS * ASL_CLASS_W;
localparam ASL_GAP_QUEUE      = 4;
localparam ASL_GAP_SAT        = 4095;

// window entry of a source leaf, one to a 64-bit row of eight macros
localparam ASL_WIN_VALID_BIT  = 0;
localparam ASL_WIN_SHIFT_LSB  = 1;
localparam ASL_WIN_NUM_LSB    = 4;
localparam ASL_WIN_BASE_LSB   = 19;
localparam ASL_WIN_LO_LSB     = 28;
localparam ASL_WIN_HI_LSB     = 37;
localparam ASL_WIN_CLASS_LSB  = 46;
localparam ASL_WIN_PAR_BIT    = 63;
localparam ASL_WIN_W          = 64;

// pick pointer word of a destination leaf: pointer, response count and the
// skew result measured for it, whose parity covers result and shift only
localparam ASL_PW_PTR_LSB     = 0;
localparam ASL_PW_COUNT_LSB   = 6;
localparam ASL_PW_PEND_BIT    = 10;
localparam ASL_PW_RES_LSB     = 11;
localparam ASL_PW_SHIFT_LSB   = 19;
localparam ASL_PW_PAR_BIT     = 22;
localparam ASL_PW_W           = 23;
localparam ASL_PW_PICK_W      = ASL_PTR_W + ASL_RSP_COUNT_W;

// ---------------------------------------------------------------- estimators
localparam ASL_DRE_X_W        = 24;
localparam ASL_DRE_THR_W      = 28;
localparam ASL_DRE_THRESHOLDS = 7;
localparam ASL_DRE_SHIFT_W    = 4;
localparam ASL_SPEED_W        = 2;

// ---------------------------------------------------------------- time
localparam ASL_PERIOD_W       = 24;
localparam ASL_PERIOD_FRAC    = 16;
localparam ASL_NS_W           = 44;
localparam ASL_QUANT_W        = 4;
localparam ASL_QUANT_MIN      = 6;
localparam ASL_QUANT_MAX      = 12;
localparam ASL_GAP_MAX        = 3072;
localparam ASL_AGE_PERIOD_W   = 16;
localparam ASL_INIT_CYCLES    = 2048;

// ---------------------------------------------------------------- events
// lane event bits, valid with the decision
localparam ASL_LEV_DECISION  = 0;
localparam ASL_LEV_START     = 1;
localparam ASL_LEV_HIT       = 2;
localparam ASL_LEV_COLLISION = 3;
localparam ASL_LEV_INHERITED = 4;
localparam ASL_LEV_TILE_OVF  = 5;
localparam ASL_LEV_NOPATH    = 6;
localparam ASL_LEV_CONG      = 7;
localparam ASL_LEV_REMAP     = 8;
localparam ASL_LEV_W         = 9;

// flowlet store event bits
localparam ASL_FEV_PERR      = 0;
localparam ASL_FEV_WB_DROP   = 1;
localparam ASL_FEV_SWEEP_OVR = 2;
localparam ASL_FEV_W         = 3;
localparam ASL_FLT_WCNT_W    = 4;

// pick pipeline, in cycles after acceptance: row read, clear and pointer
// write, response
localparam ASL_PICK_READ     = 1;
localparam ASL_PICK_CLEAR    = 4;
localparam ASL_PICK_LATENCY  = 6;
