// ============================================================================
// asl_skew.v : path-delay skew measurement of source leaves
// ============================================================================

module asl_skew (
    clk,
    rst_n,
    csr_skew_en,
    csr_stamp_shift,
    csr_skew_classes,
    csr_path_class,
    age_stamp,
    age_win_num,
    age_tbl_clear,
    fbrx_st_valid,
    fbrx_tl_leaf,
    fbrx_tl_tag,
    fbrx_payload,
    skew_res_valid,
    skew_res_leaf,
    skew_res_value,
    skew_res_shift,
    skew_ev_sample,
    skew_ev_skip,
    skew_ev_result,
    skew_ev_perr
);

  `include "asl_defs.vh"

  // ---------------------------------------------------------------- local sizes
  localparam LANE_W = 2;
  localparam LANE_COUNT_W = 3;
  localparam BANKS = 8;
  localparam BANK_W = 3;
  localparam ROWS = 128;
  localparam ROW_W = ASL_LEAF_W - BANK_W;
  localparam NUM_W = ASL_SKEW_WNUM_W;
  localparam OFFSET_W = ASL_STAMP_W;
  localparam STATE_W = ASL_WIN_CLASS_LSB + ASL_CLASSES;
  localparam ZERO_W = ASL_WIN_PAR_BIT - STATE_W;
  localparam CLASS_COUNT_W = 4;
  localparam SPREAD_W = OFFSET_W + 1;
  localparam [ASL_SKEW_W-1:0] SKEW_SAT = {ASL_SKEW_W{1'b1}};

  // The first clear write waits for the last sample write of the cycle before
  // the clear, which is two cycles behind its sample.
  localparam CLR_WAIT_W = 3;
  localparam [CLR_WAIT_W-1:0] CLR_WAIT_LAST = 3'd7;

  input wire clk;
  input wire rst_n;

  // configuration
  input wire csr_skew_en;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  input wire [ASL_SKEW_CLASSES_W-1:0] csr_skew_classes;
  input wire [ASL_PATH_CLASS_W-1:0] csr_path_class;

  // time and init
  input wire [ASL_STAMP_W-1:0] age_stamp;
  input wire [ASL_SKEW_WNUM_W-1:0] age_win_num;
  input wire age_tbl_clear;

  // stamp arrivals, registered by the shim ingress
  input wire [ASL_LANES-1:0] fbrx_st_valid;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] fbrx_tl_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] fbrx_tl_tag;
  input wire [ASL_LANES*ASL_SHIM_PAY_W-1:0] fbrx_payload;

  // results to the pick pointer words
  output wire skew_res_valid;
  output wire [ASL_LEAF_W-1:0] skew_res_leaf;
  output wire [ASL_SKEW_W-1:0] skew_res_value;
  output wire [ASL_STAMP_SHIFT_W-1:0] skew_res_shift;

  // events, one cycle after their event cycles
  output wire skew_ev_sample;
  output wire [2:0] skew_ev_skip;
  output wire skew_ev_result;
  output wire skew_ev_perr;

  // ==========================================================================
  // Stage 0: lane choice and macro read
  // ==========================================================================

  // ---------------------------------------------------------------- arrival stamp
  // Arrivals leave the shim ingress one cycle after their arrival cycle, so
  // the stamp they are measured against is the one of the cycle before.
  reg [ASL_STAMP_W-1:0] skew_stamp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) skew_stamp_q <= {ASL_STAMP_W{1'b0}};
    else skew_stamp_q <= age_stamp;
  end

  // ---------------------------------------------------------------- rotating lane choice
  reg     [      LANE_W-1:0] skew_turn_q;
  wire    [   ASL_LANES-1:0] skew_cand_s0;
  reg                        skew_found_s0;
  reg     [      LANE_W-1:0] skew_lane_s0;
  reg     [      LANE_W-1:0] skew_try_lane;
  reg     [LANE_COUNT_W-1:0] skew_cand_count_s0;
  wire                       skew_sample_s0;
  wire    [LANE_COUNT_W-1:0] skew_skip_s0;
  integer                    step;
  integer                    cand_lane;

  assign skew_cand_s0 = fbrx_st_valid & {ASL_LANES{csr_skew_en}};

  // Walk from the turn lane downwards so the nearest lane wins.
  always @(*) begin
    skew_found_s0 = 1'b0;
    skew_lane_s0  = skew_turn_q;
    skew_try_lane = skew_turn_q;
    for (step = ASL_LANES - 1; step >= 0; step = step - 1) begin
      skew_try_lane = skew_turn_q + step[LANE_W-1:0];
      if (skew_cand_s0[skew_try_lane]) begin
        skew_found_s0 = 1'b1;
        skew_lane_s0  = skew_try_lane;
      end
    end
  end

  always @(*) begin
    skew_cand_count_s0 = {LANE_COUNT_W{1'b0}};
    for (cand_lane = 0; cand_lane < ASL_LANES; cand_lane = cand_lane + 1) begin
      skew_cand_count_s0 = skew_cand_count_s0 +
          {{(LANE_COUNT_W - 1) {1'b0}}, skew_cand_s0[cand_lane]};
    end
  end

  assign skew_sample_s0 = skew_found_s0 & ~age_tbl_clear;
  assign skew_skip_s0   = skew_cand_count_s0 - {{(LANE_COUNT_W - 1) {1'b0}}, skew_sample_s0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) skew_turn_q <= {LANE_W{1'b0}};
    else if (skew_sample_s0) skew_turn_q <= skew_lane_s0 + 1'b1;
  end

  // ---------------------------------------------------------------- sample fields
  wire [    ASL_LEAF_W-1:0] skew_leaf_s0;
  wire [  ASL_UPLINK_W-1:0] skew_tag_s0;
  wire [ASL_SHIM_PAY_W-1:0] skew_sent_s0;
  wire [   ASL_STAMP_W-1:0] skew_x_s0;
  wire [   ASL_CLASS_W-1:0] skew_class_s0;
  wire [   ASL_CLASSES-1:0] skew_class_bit_s0;
  wire [         NUM_W-1:0] skew_prev_num_s0;

  assign skew_leaf_s0      = fbrx_tl_leaf[skew_lane_s0*ASL_LEAF_W+:ASL_LEAF_W];
  assign skew_tag_s0       = fbrx_tl_tag[skew_lane_s0*ASL_UPLINK_W+:ASL_UPLINK_W];
  assign skew_sent_s0      = fbrx_payload[skew_lane_s0*ASL_SHIM_PAY_W+:ASL_SHIM_PAY_W];
  assign skew_x_s0         = skew_stamp_q - skew_sent_s0;
  assign skew_class_s0     = csr_path_class[skew_tag_s0*ASL_CLASS_W+:ASL_CLASS_W];
  assign skew_class_bit_s0 = {{(ASL_CLASSES - 1) {1'b0}}, 1'b1} << skew_class_s0;
  assign skew_prev_num_s0  = age_win_num - 1'b1;

  // ---------------------------------------------------------------- forwarding
  // A sample of the leaf measured one or two cycles earlier has not reached
  // the macro by this read, so its new state is taken in place of the word.
  reg                   skew_valid_s1;
  reg  [ASL_LEAF_W-1:0] skew_leaf_s1;
  reg                   skew_valid_s2;
  reg  [ASL_LEAF_W-1:0] skew_leaf_s2;
  wire                  skew_fwd_near_s0;
  wire                  skew_fwd_far_s0;
  wire                  skew_read_s0;

  assign skew_fwd_near_s0 = skew_valid_s1 & (skew_leaf_s1 == skew_leaf_s0);
  assign skew_fwd_far_s0  = skew_valid_s2 & (skew_leaf_s2 == skew_leaf_s0) & ~skew_fwd_near_s0;
  assign skew_read_s0     = skew_sample_s0 & ~skew_fwd_near_s0 & ~skew_fwd_far_s0;

  // ---------------------------------------------------------------- stage 1 registers
  reg                          skew_read_s1;
  reg                          skew_fwd_near_s1;
  reg                          skew_fwd_far_s1;
  reg [             BANKS-1:0] skew_bank_s1;
  reg [       ASL_STAMP_W-1:0] skew_x_s1;
  reg [       ASL_CLASSES-1:0] skew_class_bit_s1;
  reg [ ASL_STAMP_SHIFT_W-1:0] skew_shift_s1;
  reg [ASL_SKEW_CLASSES_W-1:0] skew_need_s1;
  reg [             NUM_W-1:0] skew_num_s1;
  reg [             NUM_W-1:0] skew_prev_num_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_valid_s1    <= 1'b0;
      skew_read_s1     <= 1'b0;
      skew_fwd_near_s1 <= 1'b0;
      skew_fwd_far_s1  <= 1'b0;
    end else begin
      skew_valid_s1    <= skew_sample_s0;
      skew_read_s1     <= skew_read_s0;
      skew_fwd_near_s1 <= skew_sample_s0 & skew_fwd_near_s0;
      skew_fwd_far_s1  <= skew_sample_s0 & skew_fwd_far_s0;
    end
  end

  always @(posedge clk) begin
    if (skew_sample_s0) begin
      skew_leaf_s1      <= skew_leaf_s0;
      skew_bank_s1      <= {{(BANKS - 1) {1'b0}}, 1'b1} << skew_leaf_s0[BANK_W-1:0];
      skew_x_s1         <= skew_x_s0;
      skew_class_bit_s1 <= skew_class_bit_s0;
      skew_shift_s1     <= csr_stamp_shift;
      skew_need_s1      <= csr_skew_classes;
      skew_num_s1       <= age_win_num;
      skew_prev_num_s1  <= skew_prev_num_s0;
    end
  end

  // ==========================================================================
  // Window macros
  // ==========================================================================

  // ---------------------------------------------------------------- init clear
  // The row count wraps while the clear stays high, so the last 128 cycles
  // of a longer clear still write every row.
  reg  [CLR_WAIT_W-1:0] skew_clr_wait_q;
  reg  [     ROW_W-1:0] skew_clr_row_q;
  wire                  skew_clr_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_clr_wait_q <= {CLR_WAIT_W{1'b0}};
      skew_clr_row_q  <= {ROW_W{1'b0}};
    end else if (!age_tbl_clear) begin
      skew_clr_wait_q <= {CLR_WAIT_W{1'b0}};
      skew_clr_row_q  <= {ROW_W{1'b0}};
    end else if (skew_clr_wait_q != CLR_WAIT_LAST) begin
      skew_clr_wait_q <= skew_clr_wait_q + 1'b1;
    end else begin
      skew_clr_row_q <= skew_clr_row_q + 1'b1;
    end
  end

  assign skew_clr_write = age_tbl_clear & (skew_clr_wait_q == CLR_WAIT_LAST);

  // ---------------------------------------------------------------- sample write
  reg  [  STATE_W-1:0] skew_state_s2;
  wire [ASL_WIN_W-1:0] skew_word_s2;
  wire [    ROW_W-1:0] skew_wr_row;
  wire [ASL_WIN_W-1:0] skew_wr_data;

  assign skew_word_s2 = {^skew_state_s2, {ZERO_W{1'b0}}, skew_state_s2};
  assign skew_wr_row  = skew_clr_write ? skew_clr_row_q : skew_leaf_s2[BANK_W+:ROW_W];
  assign skew_wr_data = skew_clr_write ? {ASL_WIN_W{1'b0}} : skew_word_s2;

  // ---------------------------------------------------------------- macros
  wire [BANKS*ASL_WIN_W-1:0] skew_rd_data;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_win
      wire skew_bank_read = skew_read_s0 & (skew_leaf_s0[BANK_W-1:0] == bank);
      wire skew_bank_write = skew_clr_write | (skew_valid_s2 & (skew_leaf_s2[BANK_W-1:0] == bank));

      asl_ram_rf #(
          .DEPTH (ROWS),
          .WIDTH (ASL_WIN_W),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .ren  (skew_bank_read),
          .raddr(skew_leaf_s0[BANK_W+:ROW_W]),
          .rdata(skew_rd_data[bank*ASL_WIN_W+:ASL_WIN_W]),
          .wen  (skew_bank_write),
          .waddr(skew_wr_row),
          .wdata(skew_wr_data),
          .wmask({ASL_WIN_W{1'b1}})
      );
    end
  endgenerate

  // ==========================================================================
  // Stage 1: entry update and result
  // ==========================================================================

  // ---------------------------------------------------------------- entry source
  reg  [  STATE_W-1:0] skew_state_s3;
  wire [ASL_WIN_W-1:0] skew_rd_word_s1;
  reg  [  STATE_W-1:0] skew_entry_s1;
  wire                 skew_perr_s1;

  asl_onehot_mux #(
      .WIDTH(ASL_WIN_W),
      .WAYS (BANKS)
  ) u_rd_mux (
      .select(skew_bank_s1),
      .ways  (skew_rd_data),
      .word  (skew_rd_word_s1)
  );

  always @(*) begin
    if (skew_fwd_near_s1) skew_entry_s1 = skew_state_s2;
    else if (skew_fwd_far_s1) skew_entry_s1 = skew_state_s3;
    else skew_entry_s1 = skew_rd_word_s1[STATE_W-1:0];
  end

  assign skew_perr_s1 = skew_read_s1 & ^skew_rd_word_s1;

  // ---------------------------------------------------------------- entry fields
  wire                         skew_old_valid_s1;
  wire [ASL_STAMP_SHIFT_W-1:0] skew_old_shift_s1;
  wire [            NUM_W-1:0] skew_old_num_s1;
  wire [         OFFSET_W-1:0] skew_old_base_s1;
  wire [         OFFSET_W-1:0] skew_old_lo_s1;
  wire [         OFFSET_W-1:0] skew_old_hi_s1;
  wire [      ASL_CLASSES-1:0] skew_old_classes_s1;

  assign skew_old_valid_s1   = skew_entry_s1[ASL_WIN_VALID_BIT];
  assign skew_old_shift_s1   = skew_entry_s1[ASL_WIN_SHIFT_LSB+:ASL_STAMP_SHIFT_W];
  assign skew_old_num_s1     = skew_entry_s1[ASL_WIN_NUM_LSB+:NUM_W];
  assign skew_old_base_s1    = skew_entry_s1[ASL_WIN_BASE_LSB+:OFFSET_W];
  assign skew_old_lo_s1      = skew_entry_s1[ASL_WIN_LO_LSB+:OFFSET_W];
  assign skew_old_hi_s1      = skew_entry_s1[ASL_WIN_HI_LSB+:OFFSET_W];
  assign skew_old_classes_s1 = skew_entry_s1[ASL_WIN_CLASS_LSB+:ASL_CLASSES];

  // ---------------------------------------------------------------- window decision
  wire skew_usable_s1;
  wire skew_same_s1;
  wire skew_extend_s1;
  wire skew_finish_s1;

  assign skew_usable_s1 = skew_old_valid_s1 & ~skew_perr_s1 & (skew_old_shift_s1 == skew_shift_s1);
  assign skew_same_s1   = skew_old_num_s1 == skew_num_s1;
  assign skew_extend_s1 = skew_usable_s1 & skew_same_s1;
  assign skew_finish_s1 = skew_usable_s1 & ~skew_same_s1;

  // ---------------------------------------------------------------- offset range
  wire signed [OFFSET_W-1:0] skew_offset_s1;
  wire signed [OFFSET_W-1:0] skew_lo_bound_s1;
  wire signed [OFFSET_W-1:0] skew_hi_bound_s1;
  wire        [OFFSET_W-1:0] skew_lo_s1;
  wire        [OFFSET_W-1:0] skew_hi_s1;

  assign skew_offset_s1   = skew_x_s1 - skew_old_base_s1;
  assign skew_lo_bound_s1 = skew_old_lo_s1;
  assign skew_hi_bound_s1 = skew_old_hi_s1;
  assign skew_lo_s1       = (skew_offset_s1 < skew_lo_bound_s1) ? skew_offset_s1 : skew_lo_bound_s1;
  assign skew_hi_s1       = (skew_offset_s1 > skew_hi_bound_s1) ? skew_offset_s1 : skew_hi_bound_s1;

  // ---------------------------------------------------------------- new state
  reg [STATE_W-1:0] skew_state_s1;

  always @(*) begin
    skew_state_s1 = {STATE_W{1'b0}};
    skew_state_s1[ASL_WIN_VALID_BIT] = 1'b1;
    skew_state_s1[ASL_WIN_SHIFT_LSB+:ASL_STAMP_SHIFT_W] = skew_shift_s1;
    skew_state_s1[ASL_WIN_NUM_LSB+:NUM_W] = skew_num_s1;
    if (skew_extend_s1) begin
      skew_state_s1[ASL_WIN_BASE_LSB+:OFFSET_W] = skew_old_base_s1;
      skew_state_s1[ASL_WIN_LO_LSB+:OFFSET_W] = skew_lo_s1;
      skew_state_s1[ASL_WIN_HI_LSB+:OFFSET_W] = skew_hi_s1;
      skew_state_s1[ASL_WIN_CLASS_LSB+:ASL_CLASSES] = skew_old_classes_s1 | skew_class_bit_s1;
    end else begin
      skew_state_s1[ASL_WIN_BASE_LSB+:OFFSET_W] = skew_x_s1;
      skew_state_s1[ASL_WIN_CLASS_LSB+:ASL_CLASSES] = skew_class_bit_s1;
    end
  end

  // ---------------------------------------------------------------- finished window result
  reg     [CLASS_COUNT_W-1:0] skew_class_count_s1;
  wire    [     SPREAD_W-1:0] skew_spread_s1;
  wire    [   ASL_SKEW_W-1:0] skew_value_s1;
  wire                        skew_store_s1;
  integer                     class_bit;

  always @(*) begin
    skew_class_count_s1 = {CLASS_COUNT_W{1'b0}};
    for (class_bit = 0; class_bit < ASL_CLASSES; class_bit = class_bit + 1) begin
      skew_class_count_s1 = skew_class_count_s1 +
          {{(CLASS_COUNT_W - 1) {1'b0}}, skew_old_classes_s1[class_bit]};
    end
  end

  // The window keeps lo <= 0 <= hi, so the spread is 0 to 511 and its top
  // two bits only saturate it.
  assign skew_spread_s1 = {skew_old_hi_s1[OFFSET_W-1], skew_old_hi_s1} -
                          {skew_old_lo_s1[OFFSET_W-1], skew_old_lo_s1};
  assign skew_value_s1 = (skew_spread_s1[SPREAD_W-1:ASL_SKEW_W] != 2'b00) ? SKEW_SAT :
                         skew_spread_s1[ASL_SKEW_W-1:0];
  assign skew_store_s1 = skew_valid_s1 & skew_finish_s1 & (skew_old_num_s1 == skew_prev_num_s1) &
                         (skew_class_count_s1 >= skew_need_s1);

  // ---------------------------------------------------------------- stage 2 registers
  reg                         skew_res_valid_s2;
  reg [       ASL_LEAF_W-1:0] skew_res_leaf_s2;
  reg [       ASL_SKEW_W-1:0] skew_res_value_s2;
  reg [ASL_STAMP_SHIFT_W-1:0] skew_res_shift_s2;
  reg                         skew_perr_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_valid_s2     <= 1'b0;
      skew_res_valid_s2 <= 1'b0;
      skew_perr_s2      <= 1'b0;
    end else begin
      skew_valid_s2     <= skew_valid_s1;
      skew_res_valid_s2 <= skew_store_s1;
      skew_perr_s2      <= skew_perr_s1;
    end
  end

  always @(posedge clk) begin
    if (skew_valid_s1) begin
      skew_leaf_s2  <= skew_leaf_s1;
      skew_state_s2 <= skew_state_s1;
    end
    if (skew_store_s1) begin
      skew_res_leaf_s2  <= skew_leaf_s1;
      skew_res_value_s2 <= skew_value_s1;
      skew_res_shift_s2 <= skew_old_shift_s1;
    end
  end

  // ==========================================================================
  // Stage 2: macro write, kept one more cycle for forwarding
  // ==========================================================================

  always @(posedge clk) begin
    if (skew_valid_s2) skew_state_s3 <= skew_state_s2;
  end

  // ---------------------------------------------------------------- events
  reg                    skew_ev_sample_q;
  reg [LANE_COUNT_W-1:0] skew_ev_skip_q;
  reg                    skew_ev_result_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_ev_sample_q <= 1'b0;
      skew_ev_skip_q   <= {LANE_COUNT_W{1'b0}};
      skew_ev_result_q <= 1'b0;
    end else begin
      skew_ev_sample_q <= skew_sample_s0;
      skew_ev_skip_q   <= skew_skip_s0;
      skew_ev_result_q <= skew_res_valid_s2;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign skew_res_valid = skew_res_valid_s2;
  assign skew_res_leaf  = skew_res_leaf_s2;
  assign skew_res_value = skew_res_value_s2;
  assign skew_res_shift = skew_res_shift_s2;
  assign skew_ev_sample = skew_ev_sample_q;
  assign skew_ev_skip   = skew_ev_skip_q;
  assign skew_ev_result = skew_ev_result_q;
  assign skew_ev_perr   = skew_perr_s2;

endmodule
