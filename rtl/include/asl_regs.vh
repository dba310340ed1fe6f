// ============================================================================
// asl_regs.vh : register map
// ============================================================================

localparam ASL_APB_ADDR_W = 12;

// ---------------------------------------------------------------- identity and control
localparam [11:0] ASL_REG_ID           = 12'h000;
localparam [11:0] ASL_REG_BUILD        = 12'h004;
localparam [11:0] ASL_REG_CTRL         = 12'h008;
localparam [11:0] ASL_REG_CMD          = 12'h00C;
localparam [11:0] ASL_REG_STATUS       = 12'h010;
localparam [11:0] ASL_REG_LEAF_ID      = 12'h014;
localparam [11:0] ASL_REG_SEED0        = 12'h018;
localparam [11:0] ASL_REG_SEED1        = 12'h01C;
localparam [11:0] ASL_REG_CLK_PERIOD   = 12'h020;
localparam [11:0] ASL_REG_QUANTUM      = 12'h024;
localparam [11:0] ASL_REG_GAP          = 12'h028;
localparam [11:0] ASL_REG_ADMIN_LO     = 12'h02C;
localparam [11:0] ASL_REG_ADMIN_HI     = 12'h030;
localparam [11:0] ASL_REG_DRE_CFG      = 12'h034;
localparam [11:0] ASL_REG_DRE_THR0     = 12'h038;
localparam [11:0] ASL_REG_SPEED0       = 12'h054;
localparam [11:0] ASL_REG_AGE_PERIOD   = 12'h064;
localparam [11:0] ASL_REG_WIN_ADDR     = 12'h068;
localparam [11:0] ASL_REG_WIN_DATA     = 12'h06C;
localparam [11:0] ASL_REG_COMMIT       = 12'h070;
localparam [11:0] ASL_REG_COMMIT_STAT  = 12'h074;
localparam [11:0] ASL_REG_VERSION      = 12'h078;
localparam [11:0] ASL_REG_GROUP_VALID0 = 12'h080;
localparam [11:0] ASL_REG_IRQ_STATUS   = 12'h0A0;
localparam [11:0] ASL_REG_IRQ_ENABLE   = 12'h0A4;
localparam [11:0] ASL_REG_WEIGHT0      = 12'h0C0;

// ---------------------------------------------------------------- adaptive gap
localparam [11:0] ASL_REG_STAMP_SHIFT  = 12'h200;
localparam [11:0] ASL_REG_STAMP_EVERY  = 12'h204;
localparam [11:0] ASL_REG_SKEW_WINDOW  = 12'h208;
localparam [11:0] ASL_REG_SKEW_CLASSES = 12'h20C;
localparam [11:0] ASL_REG_SKEW_AGE     = 12'h210;
localparam [11:0] ASL_REG_GAP_MIN      = 12'h214;
localparam [11:0] ASL_REG_GAP_MARGIN   = 12'h218;
localparam [11:0] ASL_REG_SKEW_LEAF    = 12'h21C;
localparam [11:0] ASL_REG_SKEW_INFO    = 12'h220;
localparam [11:0] ASL_REG_PATH_CLASS0  = 12'h240;

// ---------------------------------------------------------------- counters
localparam [11:0] ASL_REG_CNT_DECISIONS0 = 12'h100;
localparam [11:0] ASL_REG_CNT_BYTES0     = 12'h110;
localparam [11:0] ASL_REG_CNT_STARTS     = 12'h120;
localparam [11:0] ASL_REG_CNT_HITS       = 12'h124;
localparam [11:0] ASL_REG_CNT_COLLISIONS = 12'h128;
localparam [11:0] ASL_REG_CNT_INHERITED  = 12'h12C;
localparam [11:0] ASL_REG_CNT_TILE_OVF   = 12'h130;
localparam [11:0] ASL_REG_CNT_NOPATH     = 12'h134;
localparam [11:0] ASL_REG_CNT_FLT_PERR   = 12'h138;
localparam [11:0] ASL_REG_CNT_WB_DROP    = 12'h13C;
localparam [11:0] ASL_REG_CNT_SWEEP_OVR  = 12'h140;
localparam [11:0] ASL_REG_CNT_COMMITS    = 12'h144;
localparam [11:0] ASL_REG_CNT_CONG       = 12'h148;
localparam [11:0] ASL_REG_CNT_REMAPS     = 12'h14C;
localparam [11:0] ASL_REG_CNT_CTB_PERR   = 12'h150;
localparam [11:0] ASL_REG_CNT_CTB_DROP   = 12'h154;
localparam [11:0] ASL_REG_CNT_SHIM_BAD   = 12'h158;
localparam [11:0] ASL_REG_CNT_SCRUB_OVR  = 12'h15C;
localparam [11:0] ASL_REG_CNT_ROW_READS  = 12'h160;
localparam [11:0] ASL_REG_CNT_FLT_WRITES = 12'h164;
localparam [11:0] ASL_REG_CNT_TILE_USE   = 12'h168;
localparam [11:0] ASL_REG_CNT_ARRIVALS   = 12'h16C;
localparam [11:0] ASL_REG_CNT_PICKS        = 12'h170;
localparam [11:0] ASL_REG_CNT_PICK_CHANGED = 12'h174;
localparam [11:0] ASL_REG_CNT_PICK_REFRESH = 12'h178;
localparam [11:0] ASL_REG_CNT_TL_PERR      = 12'h17C;
localparam [11:0] ASL_REG_CNT_TL_DROP      = 12'h180;
localparam [11:0] ASL_REG_CNT_COMMIT_WAIT  = 12'h184;
localparam [11:0] ASL_REG_CNT_TILE_RSV     = 12'h188;
localparam [11:0] ASL_REG_CNT_SKEW_SAMPLES = 12'h18C;
localparam [11:0] ASL_REG_CNT_SKEW_SKIP    = 12'h190;
localparam [11:0] ASL_REG_CNT_SKEW_RESULTS = 12'h194;
localparam [11:0] ASL_REG_CNT_SKEW_LOST    = 12'h198;
localparam [11:0] ASL_REG_CNT_STAMPS_SENT  = 12'h19C;
localparam [11:0] ASL_REG_CNT_REPORTS_SENT = 12'h1A0;
localparam [11:0] ASL_REG_CNT_REPORTS_RECV = 12'h1A4;
localparam [11:0] ASL_REG_CNT_GAP_DROP     = 12'h1A8;
localparam [11:0] ASL_REG_CNT_SKEW_PERR    = 12'h1AC;
localparam [11:0] ASL_REG_CNT_LAST         = 12'h1AC;

// ---------------------------------------------------------------- fields
localparam [31:0] ASL_ID_VALUE          = 32'h41534C01;
localparam [31:0] ASL_VERSION_VALUE     = 32'h00010002;
localparam [31:0] ASL_WEIGHT_RESET      = 32'h11111111;
localparam        ASL_CTRL_CONG_EN      = 0;
localparam        ASL_CTRL_SKEW_EN      = 1;
localparam        ASL_CTRL_ADAPT_EN     = 2;
localparam [2:0]  ASL_STAMP_SHIFT_RESET = 3'd0;
localparam [4:0]  ASL_STAMP_EVERY_RESET = 5'd8;
localparam [15:0] ASL_SKEW_WINDOW_RESET = 16'd64;
localparam [3:0]  ASL_SKEW_CLASSES_RESET = 4'd2;
localparam [2:0]  ASL_SKEW_AGE_RESET    = 3'd3;
localparam [11:0] ASL_GAP_MIN_RESET     = 12'd16;
localparam [11:0] ASL_GAP_MARGIN_RESET  = 12'd8;
localparam [31:0] ASL_PATH_CLASS_RESET  = 32'h76543210;
localparam        ASL_CMD_FLUSH         = 0;
localparam        ASL_CMD_CLEAR_CNT     = 1;
localparam        ASL_STATUS_INIT_BUSY  = 0;
localparam        ASL_STATUS_COMMIT_BUSY = 1;
localparam        ASL_STATUS_WINDOW     = 2;
localparam [1:0]  ASL_COMMIT_OP_COMMIT  = 2'd1;
localparam [1:0]  ASL_COMMIT_OP_DISABLE = 2'd2;

// ---------------------------------------------------------------- interrupt bits
localparam ASL_IRQ_WB_DROP     = 0;
localparam ASL_IRQ_SWEEP_OVR   = 1;
localparam ASL_IRQ_FLT_PERR    = 2;
localparam ASL_IRQ_CTB_PERR    = 3;
localparam ASL_IRQ_CTB_DROP    = 4;
localparam ASL_IRQ_SHIM_BAD    = 5;
localparam ASL_IRQ_INIT_DONE   = 6;
localparam ASL_IRQ_COMMIT_DONE = 7;
localparam ASL_IRQ_SCRUB_OVR   = 8;
localparam ASL_IRQ_TL_PERR     = 9;
localparam ASL_IRQ_TL_DROP     = 10;
localparam ASL_IRQ_GAP_DROP    = 11;
localparam ASL_IRQ_SKEW_PERR   = 12;
localparam ASL_IRQ_SKEW_LOST   = 13;
localparam ASL_IRQ_W           = 14;
