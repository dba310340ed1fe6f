// ============================================================================
// asl_csr_skew.v : adaptive gap configuration registers
// ============================================================================

module asl_csr_skew (
    cfg_clk,
    rst_n,
    csr_write,
    csr_ctrl_write,
    csr_wsel_q,
    csr_wdata_q,
    csr_wmask,
    csr_hit,
    csr_setup_wdata,
    csr_setup_strb,
    csr_range_bad,
    csr_skew_rdata,
    csr_skew_en,
    csr_adapt_en,
    csr_stamp_shift,
    csr_shift_change,
    csr_stamp_every,
    csr_skew_window,
    csr_skew_classes,
    csr_skew_age,
    csr_gap_min,
    csr_gap_margin,
    csr_path_class,
    csr_skew_leaf
);

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  // ---------------------------------------------------------------- register select
  localparam SEL_SHIFT = 0;
  localparam SEL_EVERY = 1;
  localparam SEL_WINDOW = 2;
  localparam SEL_CLASSES = 3;
  localparam SEL_AGE = 4;
  localparam SEL_GAP_MIN = 5;
  localparam SEL_MARGIN = 6;
  localparam SEL_LEAF = 7;
  localparam SEL_PATH0 = 8;
  localparam PATH_FIELDS = 8;
  localparam PATH_REGS = ASL_UPLINKS / PATH_FIELDS;
  localparam SEL_W = SEL_PATH0 + PATH_REGS;
  localparam SETUP_W = 16;

  input wire cfg_clk;
  input wire rst_n;

  // held access
  input wire csr_write;
  input wire csr_ctrl_write;
  input wire [SEL_W-1:0] csr_wsel_q;
  input wire [31:0] csr_wdata_q;
  input wire [31:0] csr_wmask;

  // setup cycle
  input wire [SEL_W-1:0] csr_hit;
  input wire [SETUP_W-1:0] csr_setup_wdata;
  input wire [SETUP_W/8-1:0] csr_setup_strb;
  output wire csr_range_bad;

  // read data of the held select
  output wire [31:0] csr_skew_rdata;

  // configuration
  output wire csr_skew_en;
  output wire csr_adapt_en;
  output wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  output wire csr_shift_change;
  output wire [ASL_STAMP_EVERY_W-1:0] csr_stamp_every;
  output wire [ASL_SKEW_WINDOW_W-1:0] csr_skew_window;
  output wire [ASL_SKEW_CLASSES_W-1:0] csr_skew_classes;
  output wire [ASL_SKEW_AGE_W-1:0] csr_skew_age;
  output wire [ASL_TS_W-1:0] csr_gap_min;
  output wire [ASL_TS_W-1:0] csr_gap_margin;
  output wire [ASL_PATH_CLASS_W-1:0] csr_path_class;
  output wire [ASL_LEAF_W-1:0] csr_skew_leaf;

  // ---------------------------------------------------------------- constants
  localparam SHIFT_W = ASL_STAMP_SHIFT_W;
  localparam EVERY_W = ASL_STAMP_EVERY_W;
  localparam WINDOW_W = ASL_SKEW_WINDOW_W;
  localparam CLASSES_W = ASL_SKEW_CLASSES_W;
  localparam AGE_W = ASL_SKEW_AGE_W;
  localparam PATH_FIELD_W = 4;
  localparam [EVERY_W-1:0] EVERY_2 = 2;
  localparam [EVERY_W-1:0] EVERY_4 = 4;
  localparam [EVERY_W-1:0] EVERY_8 = 8;
  localparam [EVERY_W-1:0] EVERY_16 = 16;
  localparam [CLASSES_W-1:0] CLASSES_MAX = ASL_CLASSES;
  localparam [ASL_TS_W-1:0] GAP_LIMIT = ASL_GAP_MAX;

  genvar idx;
  genvar field;
  integer entry;

  // ---------------------------------------------------------------- registers
  reg csr_skew_en_q;
  reg csr_adapt_en_q;
  reg [SHIFT_W-1:0] csr_shift_q;
  reg [EVERY_W-1:0] csr_every_q;
  reg [WINDOW_W-1:0] csr_window_q;
  reg [CLASSES_W-1:0] csr_classes_q;
  reg [AGE_W-1:0] csr_age_q;
  reg [ASL_TS_W-1:0] csr_gap_min_q;
  reg [ASL_TS_W-1:0] csr_margin_q;
  reg [ASL_LEAF_W-1:0] csr_leaf_q;
  reg [ASL_PATH_CLASS_W-1:0] csr_path_class_q;

  // register values as read, zero above the field
  wire [31:0] csr_shift_word = {{(32 - SHIFT_W) {1'b0}}, csr_shift_q};
  wire [31:0] csr_every_word = {{(32 - EVERY_W) {1'b0}}, csr_every_q};
  wire [31:0] csr_window_word = {{(32 - WINDOW_W) {1'b0}}, csr_window_q};
  wire [31:0] csr_classes_word = {{(32 - CLASSES_W) {1'b0}}, csr_classes_q};
  wire [31:0] csr_age_word = {{(32 - AGE_W) {1'b0}}, csr_age_q};
  wire [31:0] csr_gap_min_word = {{(32 - ASL_TS_W) {1'b0}}, csr_gap_min_q};
  wire [31:0] csr_margin_word = {{(32 - ASL_TS_W) {1'b0}}, csr_margin_q};
  wire [31:0] csr_leaf_word = {{(32 - ASL_LEAF_W) {1'b0}}, csr_leaf_q};

  // Bit 3 of every path class field is not stored and reads as 0.
  wire [PATH_REGS*32-1:0] csr_path_word;

  generate
    for (idx = 0; idx < PATH_REGS; idx = idx + 1) begin : g_path_word
      for (field = 0; field < PATH_FIELDS; field = field + 1) begin : g_field
        assign csr_path_word[idx*32+field*PATH_FIELD_W+:PATH_FIELD_W] = {
          {(PATH_FIELD_W - ASL_CLASS_W) {1'b0}},
          csr_path_class_q[(idx*PATH_FIELDS+field)*ASL_CLASS_W+:ASL_CLASS_W]
        };
      end
    end
  endgenerate

  // ---------------------------------------------------------------- write
  wire [SHIFT_W-1:0] csr_shift_merged = (csr_shift_q & ~csr_wmask[SHIFT_W-1:0])
      | (csr_wdata_q[SHIFT_W-1:0] & csr_wmask[SHIFT_W-1:0]);
  wire [EVERY_W-1:0] csr_every_merged = (csr_every_q & ~csr_wmask[EVERY_W-1:0])
      | (csr_wdata_q[EVERY_W-1:0] & csr_wmask[EVERY_W-1:0]);
  wire [WINDOW_W-1:0] csr_window_merged = (csr_window_q & ~csr_wmask[WINDOW_W-1:0])
      | (csr_wdata_q[WINDOW_W-1:0] & csr_wmask[WINDOW_W-1:0]);
  wire [CLASSES_W-1:0] csr_classes_merged = (csr_classes_q & ~csr_wmask[CLASSES_W-1:0])
      | (csr_wdata_q[CLASSES_W-1:0] & csr_wmask[CLASSES_W-1:0]);
  wire [AGE_W-1:0] csr_age_merged = (csr_age_q & ~csr_wmask[AGE_W-1:0])
      | (csr_wdata_q[AGE_W-1:0] & csr_wmask[AGE_W-1:0]);
  wire [ASL_TS_W-1:0] csr_gap_min_merged = (csr_gap_min_q & ~csr_wmask[ASL_TS_W-1:0])
      | (csr_wdata_q[ASL_TS_W-1:0] & csr_wmask[ASL_TS_W-1:0]);
  wire [ASL_TS_W-1:0] csr_margin_merged = (csr_margin_q & ~csr_wmask[ASL_TS_W-1:0])
      | (csr_wdata_q[ASL_TS_W-1:0] & csr_wmask[ASL_TS_W-1:0]);
  wire [ASL_LEAF_W-1:0] csr_leaf_merged = (csr_leaf_q & ~csr_wmask[ASL_LEAF_W-1:0])
      | (csr_wdata_q[ASL_LEAF_W-1:0] & csr_wmask[ASL_LEAF_W-1:0]);

  always @(posedge cfg_clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_skew_en_q  <= 1'b0;
      csr_adapt_en_q <= 1'b0;
      csr_shift_q    <= ASL_STAMP_SHIFT_RESET;
      csr_every_q    <= ASL_STAMP_EVERY_RESET;
      csr_window_q   <= ASL_SKEW_WINDOW_RESET;
      csr_classes_q  <= ASL_SKEW_CLASSES_RESET;
      csr_age_q      <= ASL_SKEW_AGE_RESET;
      csr_gap_min_q  <= ASL_GAP_MIN_RESET;
      csr_margin_q   <= ASL_GAP_MARGIN_RESET;
      csr_leaf_q     <= {ASL_LEAF_W{1'b0}};
    end else if (csr_write) begin
      if (csr_ctrl_write) begin
        csr_skew_en_q  <= csr_wdata_q[ASL_CTRL_SKEW_EN];
        csr_adapt_en_q <= csr_wdata_q[ASL_CTRL_ADAPT_EN];
      end
      if (csr_wsel_q[SEL_SHIFT]) csr_shift_q <= csr_shift_merged;
      if (csr_wsel_q[SEL_EVERY]) csr_every_q <= csr_every_merged;
      if (csr_wsel_q[SEL_WINDOW]) csr_window_q <= csr_window_merged;
      if (csr_wsel_q[SEL_CLASSES]) csr_classes_q <= csr_classes_merged;
      if (csr_wsel_q[SEL_AGE]) csr_age_q <= csr_age_merged;
      if (csr_wsel_q[SEL_GAP_MIN]) csr_gap_min_q <= csr_gap_min_merged;
      if (csr_wsel_q[SEL_MARGIN]) csr_margin_q <= csr_margin_merged;
      if (csr_wsel_q[SEL_LEAF]) csr_leaf_q <= csr_leaf_merged;
    end
  end

  generate
    for (idx = 0; idx < PATH_REGS; idx = idx + 1) begin : g_path
      wire [31:0] csr_path_merged = (csr_path_word[idx*32+:32] & ~csr_wmask)
          | (csr_wdata_q & csr_wmask);

      for (field = 0; field < PATH_FIELDS; field = field + 1) begin : g_field
        localparam RESERVED = field * PATH_FIELD_W + ASL_CLASS_W;

        wire unused_reserved = ^csr_path_merged[RESERVED+:PATH_FIELD_W-ASL_CLASS_W];

        always @(posedge cfg_clk or negedge rst_n) begin
          if (!rst_n)
            csr_path_class_q[(idx*PATH_FIELDS+field)*ASL_CLASS_W+:ASL_CLASS_W] <=
                ASL_PATH_CLASS_RESET[field*PATH_FIELD_W+:ASL_CLASS_W];
          else if (csr_write & csr_wsel_q[SEL_PATH0+idx])
            csr_path_class_q[(idx*PATH_FIELDS+field)*ASL_CLASS_W+:ASL_CLASS_W] <=
                csr_path_merged[field*PATH_FIELD_W+:ASL_CLASS_W];
        end
      end
    end
  endgenerate

  // A write that leaves STAMP_SHIFT as it is does not count as a change.
  assign csr_shift_change = csr_write & csr_wsel_q[SEL_SHIFT] & (csr_shift_merged != csr_shift_q);

  // ---------------------------------------------------------------- range check
  // Taken in the setup cycle on the field as the write would merge it. The
  // checked fields all lie in the low two bytes.
  wire [SETUP_W-1:0] csr_setup_mask = {{8{csr_setup_strb[1]}}, {8{csr_setup_strb[0]}}};

  wire [EVERY_W-1:0] csr_every_field = (csr_every_q & ~csr_setup_mask[EVERY_W-1:0])
      | (csr_setup_wdata[EVERY_W-1:0] & csr_setup_mask[EVERY_W-1:0]);
  wire [WINDOW_W-1:0] csr_window_field = (csr_window_q & ~csr_setup_mask[WINDOW_W-1:0])
      | (csr_setup_wdata[WINDOW_W-1:0] & csr_setup_mask[WINDOW_W-1:0]);
  wire [CLASSES_W-1:0] csr_classes_field = (csr_classes_q & ~csr_setup_mask[CLASSES_W-1:0])
      | (csr_setup_wdata[CLASSES_W-1:0] & csr_setup_mask[CLASSES_W-1:0]);
  wire [AGE_W-1:0] csr_age_field = (csr_age_q & ~csr_setup_mask[AGE_W-1:0])
      | (csr_setup_wdata[AGE_W-1:0] & csr_setup_mask[AGE_W-1:0]);
  wire [ASL_TS_W-1:0] csr_gap_min_field = (csr_gap_min_q & ~csr_setup_mask[ASL_TS_W-1:0])
      | (csr_setup_wdata[ASL_TS_W-1:0] & csr_setup_mask[ASL_TS_W-1:0]);
  wire [ASL_TS_W-1:0] csr_margin_field = (csr_margin_q & ~csr_setup_mask[ASL_TS_W-1:0])
      | (csr_setup_wdata[ASL_TS_W-1:0] & csr_setup_mask[ASL_TS_W-1:0]);

  wire csr_every_bad = (csr_every_field != EVERY_2) & (csr_every_field != EVERY_4)
      & (csr_every_field != EVERY_8) & (csr_every_field != EVERY_16);
  wire csr_window_bad = (csr_window_field == {WINDOW_W{1'b0}});
  wire csr_classes_bad = (csr_classes_field == {CLASSES_W{1'b0}})
      | (csr_classes_field > CLASSES_MAX);
  wire csr_age_bad = (csr_age_field == {AGE_W{1'b0}});
  wire csr_gap_min_bad = (csr_gap_min_field == {ASL_TS_W{1'b0}}) | (csr_gap_min_field > GAP_LIMIT);
  wire csr_margin_bad = (csr_margin_field > GAP_LIMIT);

  assign csr_range_bad = (csr_hit[SEL_EVERY] & csr_every_bad)
      | (csr_hit[SEL_WINDOW] & csr_window_bad)
      | (csr_hit[SEL_CLASSES] & csr_classes_bad)
      | (csr_hit[SEL_AGE] & csr_age_bad)
      | (csr_hit[SEL_GAP_MIN] & csr_gap_min_bad)
      | (csr_hit[SEL_MARGIN] & csr_margin_bad);

  // ---------------------------------------------------------------- read data
  // The held select is one-hot, so the words are merged with AND-OR.
  reg [31:0] csr_rdata;

  always @(*) begin
    csr_rdata = ({32{csr_wsel_q[SEL_SHIFT]}} & csr_shift_word)
        | ({32{csr_wsel_q[SEL_EVERY]}} & csr_every_word)
        | ({32{csr_wsel_q[SEL_WINDOW]}} & csr_window_word)
        | ({32{csr_wsel_q[SEL_CLASSES]}} & csr_classes_word)
        | ({32{csr_wsel_q[SEL_AGE]}} & csr_age_word)
        | ({32{csr_wsel_q[SEL_GAP_MIN]}} & csr_gap_min_word)
        | ({32{csr_wsel_q[SEL_MARGIN]}} & csr_margin_word)
        | ({32{csr_wsel_q[SEL_LEAF]}} & csr_leaf_word);
    for (entry = 0; entry < PATH_REGS; entry = entry + 1) begin
      csr_rdata = csr_rdata | ({32{csr_wsel_q[SEL_PATH0+entry]}} & csr_path_word[entry*32+:32]);
    end
  end

  // ---------------------------------------------------------------- outputs
  assign csr_skew_rdata   = csr_rdata;
  assign csr_skew_en      = csr_skew_en_q;
  assign csr_adapt_en     = csr_adapt_en_q;
  assign csr_stamp_shift  = csr_shift_q;
  assign csr_stamp_every  = csr_every_q;
  assign csr_skew_window  = csr_window_q;
  assign csr_skew_classes = csr_classes_q;
  assign csr_skew_age     = csr_age_q;
  assign csr_gap_min      = csr_gap_min_q;
  assign csr_gap_margin   = csr_margin_q;
  assign csr_path_class   = csr_path_class_q;
  assign csr_skew_leaf    = csr_leaf_q;

endmodule
