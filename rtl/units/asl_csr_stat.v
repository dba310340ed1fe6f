// ============================================================================
// asl_csr_stat.v : event counters and interrupt status
// ============================================================================

module asl_csr_stat (
    clk,
    rst_n,
    csr_cnt_clear,
    csr_cnt_idx,
    csr_cnt_rdata,
    csr_irq_clear,
    csr_irq_enable,
    csr_irq_status,
    irq,
    age_ev_init_done,
    lane_events,
    lane_bytes,
    flt_events,
    flt_wr_count,
    sel_tile_use,
    sel_tile_rsv,
    sel_rd_en_s9,
    ctb_perr_count,
    ctb_drop_count,
    ctb_ev_scrub_ovr,
    fbrx_ev_bad,
    fbrx_ev_arrival,
    chg_ev_commit,
    chg_ev_commit_wait,
    fbtx_ev_pick,
    fbtx_ev_changed,
    fbtx_ev_refresh,
    fbtx_ev_perr,
    ctb_tl_drop_count,
    fbtx_ev_stamp,
    fbtx_ev_report,
    fbtx_ev_rperr,
    fbrx_rp_valid,
    skew_ev_sample,
    skew_ev_skip,
    skew_ev_result,
    skew_ev_perr,
    ctb_ev_lost,
    gap_ev_drop
);

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  parameter ASL_CNT_W = 32;
  parameter CNT_IDX_W = 6;
  parameter CLEAR_GROUPS = 10;

  input wire clk;
  input wire rst_n;

  // register interface
  input wire [CLEAR_GROUPS-1:0] csr_cnt_clear;
  input wire [CNT_IDX_W-1:0] csr_cnt_idx;
  output wire [31:0] csr_cnt_rdata;
  input wire [ASL_IRQ_W-1:0] csr_irq_clear;
  input wire [ASL_IRQ_W-1:0] csr_irq_enable;
  output wire [ASL_IRQ_W-1:0] csr_irq_status;
  output wire irq;

  // events
  input wire age_ev_init_done;
  input wire [ASL_LANES*ASL_LEV_W-1:0] lane_events;
  input wire [ASL_LANES*ASL_LEN_W-1:0] lane_bytes;
  input wire [ASL_LANES*ASL_FEV_W-1:0] flt_events;
  input wire [ASL_LANES*ASL_FLT_WCNT_W-1:0] flt_wr_count;
  input wire [ASL_TILES-1:0] sel_tile_use;
  input wire sel_tile_rsv;
  input wire [ASL_TILES-1:0] sel_rd_en_s9;
  input wire [1:0] ctb_perr_count;
  input wire [2:0] ctb_drop_count;
  input wire ctb_ev_scrub_ovr;
  input wire [ASL_LANES-1:0] fbrx_ev_bad;
  input wire [ASL_LANES-1:0] fbrx_ev_arrival;
  input wire chg_ev_commit;
  input wire chg_ev_commit_wait;
  input wire [ASL_LANES-1:0] fbtx_ev_pick;
  input wire [ASL_LANES-1:0] fbtx_ev_changed;
  input wire [ASL_LANES-1:0] fbtx_ev_refresh;
  input wire [ASL_LANES-1:0] fbtx_ev_perr;
  input wire [2:0] ctb_tl_drop_count;

  // adaptive gap events, those of the skew, gap and to-leaf units one cycle
  // after their event cycle
  input wire [ASL_LANES-1:0] fbtx_ev_stamp;
  input wire [ASL_LANES-1:0] fbtx_ev_report;
  input wire [ASL_LANES-1:0] fbtx_ev_rperr;
  input wire [ASL_LANES-1:0] fbrx_rp_valid;
  input wire skew_ev_sample;
  input wire [2:0] skew_ev_skip;
  input wire skew_ev_result;
  input wire skew_ev_perr;
  input wire ctb_ev_lost;
  input wire [2:0] gap_ev_drop;

  // ---------------------------------------------------------------- constants
  localparam CSR_CNT_NUM = 44;
  localparam CSR_CNT_INC_W = 14;

  genvar idx;
  integer lane;

  // ---------------------------------------------------------------- event staging
  // Events are registered before the adders. The clear also drops the events
  // of its own cycle, so it still wins over them one cycle later. Clear group
  // 0 drives the staging and groups 1 and up share the counters.
  reg [ASL_LANES*ASL_LEV_W-1:0] csr_lane_ev_q;
  reg [ASL_LANES*ASL_LEN_W-1:0] csr_lane_bytes_q;
  reg [ASL_LANES*ASL_FEV_W-1:0] csr_flt_ev_q;
  reg [ASL_LANES*ASL_FLT_WCNT_W-1:0] csr_flt_wr_q;
  reg [ASL_TILES-1:0] csr_tile_use_q;
  reg csr_tile_rsv_q;
  reg [ASL_TILES-1:0] csr_row_read_q;
  reg [1:0] csr_ctb_perr_q;
  reg [2:0] csr_ctb_drop_q;
  reg csr_scrub_ovr_q;
  reg [ASL_LANES-1:0] csr_shim_bad_q;
  reg [ASL_LANES-1:0] csr_arrival_q;
  reg csr_commit_ev_q;
  reg csr_commit_wait_q;
  reg [ASL_LANES-1:0] csr_pick_q;
  reg [ASL_LANES-1:0] csr_pick_changed_q;
  reg [ASL_LANES-1:0] csr_pick_refresh_q;
  reg [ASL_LANES-1:0] csr_tl_perr_q;
  reg [2:0] csr_tl_drop_q;
  reg [ASL_LANES*ASL_LEN_W-1:0] csr_lane_bytes;

  always @(*) begin
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      csr_lane_bytes[lane*ASL_LEN_W+:ASL_LEN_W] = lane_bytes[lane*ASL_LEN_W+:ASL_LEN_W]
          & {ASL_LEN_W{lane_events[lane*ASL_LEV_W+ASL_LEV_DECISION]}};
    end
  end

  wire csr_stage_en = ~csr_cnt_clear[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_lane_ev_q      <= {ASL_LANES * ASL_LEV_W{1'b0}};
      csr_lane_bytes_q   <= {ASL_LANES * ASL_LEN_W{1'b0}};
      csr_flt_ev_q       <= {ASL_LANES * ASL_FEV_W{1'b0}};
      csr_flt_wr_q       <= {ASL_LANES * ASL_FLT_WCNT_W{1'b0}};
      csr_tile_use_q     <= {ASL_TILES{1'b0}};
      csr_tile_rsv_q     <= 1'b0;
      csr_row_read_q     <= {ASL_TILES{1'b0}};
      csr_ctb_perr_q     <= 2'd0;
      csr_ctb_drop_q     <= 3'd0;
      csr_scrub_ovr_q    <= 1'b0;
      csr_shim_bad_q     <= {ASL_LANES{1'b0}};
      csr_arrival_q      <= {ASL_LANES{1'b0}};
      csr_commit_ev_q    <= 1'b0;
      csr_commit_wait_q  <= 1'b0;
      csr_pick_q         <= {ASL_LANES{1'b0}};
      csr_pick_changed_q <= {ASL_LANES{1'b0}};
      csr_pick_refresh_q <= {ASL_LANES{1'b0}};
      csr_tl_perr_q      <= {ASL_LANES{1'b0}};
      csr_tl_drop_q      <= 3'd0;
    end else begin
      csr_lane_ev_q      <= lane_events & {ASL_LANES * ASL_LEV_W{csr_stage_en}};
      csr_lane_bytes_q   <= csr_lane_bytes & {ASL_LANES * ASL_LEN_W{csr_stage_en}};
      csr_flt_ev_q       <= flt_events & {ASL_LANES * ASL_FEV_W{csr_stage_en}};
      csr_flt_wr_q       <= flt_wr_count & {ASL_LANES * ASL_FLT_WCNT_W{csr_stage_en}};
      csr_tile_use_q     <= sel_tile_use & {ASL_TILES{csr_stage_en}};
      csr_tile_rsv_q     <= sel_tile_rsv & csr_stage_en;
      csr_row_read_q     <= sel_rd_en_s9 & {ASL_TILES{csr_stage_en}};
      csr_ctb_perr_q     <= ctb_perr_count & {2{csr_stage_en}};
      csr_ctb_drop_q     <= ctb_drop_count & {3{csr_stage_en}};
      csr_scrub_ovr_q    <= ctb_ev_scrub_ovr & csr_stage_en;
      csr_shim_bad_q     <= fbrx_ev_bad & {ASL_LANES{csr_stage_en}};
      csr_arrival_q      <= fbrx_ev_arrival & {ASL_LANES{csr_stage_en}};
      csr_commit_ev_q    <= chg_ev_commit & csr_stage_en;
      csr_commit_wait_q  <= chg_ev_commit_wait & csr_stage_en;
      csr_pick_q         <= fbtx_ev_pick & {ASL_LANES{csr_stage_en}};
      csr_pick_changed_q <= fbtx_ev_changed & {ASL_LANES{csr_stage_en}};
      csr_pick_refresh_q <= fbtx_ev_refresh & {ASL_LANES{csr_stage_en}};
      csr_tl_perr_q      <= fbtx_ev_perr & {ASL_LANES{csr_stage_en}};
      csr_tl_drop_q      <= ctb_tl_drop_count & {3{csr_stage_en}};
    end
  end

  // ---------------------------------------------------------------- adaptive gap staging
  // The skew, gap and lost-result events arrive one cycle after their event
  // cycle, so their staging also drops the cycle after a clear. The clear
  // then wins over the events of its own cycle for them as for the rest.
  reg csr_clear_late_q;
  reg [ASL_LANES-1:0] csr_stamp_sent_q;
  reg [ASL_LANES-1:0] csr_report_sent_q;
  reg [ASL_LANES-1:0] csr_report_recv_q;
  reg [ASL_LANES-1:0] csr_rperr_q;
  reg csr_sample_q;
  reg [2:0] csr_skip_q;
  reg csr_result_q;
  reg csr_skew_perr_q;
  reg csr_lost_q;
  reg [2:0] csr_gap_drop_q;

  wire csr_late_en = ~csr_cnt_clear[0] & ~csr_clear_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_clear_late_q  <= 1'b0;
      csr_stamp_sent_q  <= {ASL_LANES{1'b0}};
      csr_report_sent_q <= {ASL_LANES{1'b0}};
      csr_report_recv_q <= {ASL_LANES{1'b0}};
      csr_rperr_q       <= {ASL_LANES{1'b0}};
      csr_sample_q      <= 1'b0;
      csr_skip_q        <= 3'd0;
      csr_result_q      <= 1'b0;
      csr_skew_perr_q   <= 1'b0;
      csr_lost_q        <= 1'b0;
      csr_gap_drop_q    <= 3'd0;
    end else begin
      csr_clear_late_q  <= csr_cnt_clear[0];
      csr_stamp_sent_q  <= fbtx_ev_stamp & {ASL_LANES{csr_stage_en}};
      csr_report_sent_q <= fbtx_ev_report & {ASL_LANES{csr_stage_en}};
      csr_report_recv_q <= fbrx_rp_valid & {ASL_LANES{csr_stage_en}};
      csr_rperr_q       <= fbtx_ev_rperr & {ASL_LANES{csr_stage_en}};
      csr_sample_q      <= skew_ev_sample & csr_late_en;
      csr_skip_q        <= skew_ev_skip & {3{csr_late_en}};
      csr_result_q      <= skew_ev_result & csr_late_en;
      csr_skew_perr_q   <= skew_ev_perr & csr_late_en;
      csr_lost_q        <= ctb_ev_lost & csr_late_en;
      csr_gap_drop_q    <= gap_ev_drop & {3{csr_late_en}};
    end
  end

  // ---------------------------------------------------------------- counter increments
  // count of one event bit over the four lanes, lane l at bit l*stride+bit_pos
  function [2:0] csr_lane_sum;
    input [ASL_LANES*ASL_LEV_W-1:0] events;
    input integer stride;
    input integer bit_pos;
    integer l;
    begin
      csr_lane_sum = 3'd0;
      for (l = 0; l < ASL_LANES; l = l + 1) begin
        csr_lane_sum = csr_lane_sum + {2'd0, events[l*stride+bit_pos]};
      end
    end
  endfunction

  // count of the set bits of one lane vector
  function [2:0] csr_lane_count;
    input [ASL_LANES-1:0] events;
    integer l;
    begin
      csr_lane_count = 3'd0;
      for (l = 0; l < ASL_LANES; l = l + 1) begin
        csr_lane_count = csr_lane_count + {2'd0, events[l]};
      end
    end
  endfunction

  wire [ASL_LANES*ASL_LEV_W-1:0] csr_flt_ev_wide = {
    {(ASL_LANES * (ASL_LEV_W - ASL_FEV_W)) {1'b0}}, csr_flt_ev_q
  };
  wire [ASL_LANES*ASL_LEV_W-1:0] csr_shim_bad_wide = {
    {(ASL_LANES * (ASL_LEV_W - 1)) {1'b0}}, csr_shim_bad_q
  };
  wire [ASL_LANES*ASL_LEV_W-1:0] csr_arrival_wide = {
    {(ASL_LANES * (ASL_LEV_W - 1)) {1'b0}}, csr_arrival_q
  };

  wire [ASL_LANES*ASL_LEV_W-1:0] csr_pick_wide = {
    {(ASL_LANES * (ASL_LEV_W - 1)) {1'b0}}, csr_pick_q
  };
  wire [ASL_LANES*ASL_LEV_W-1:0] csr_pick_changed_wide = {
    {(ASL_LANES * (ASL_LEV_W - 1)) {1'b0}}, csr_pick_changed_q
  };
  wire [ASL_LANES*ASL_LEV_W-1:0] csr_pick_refresh_wide = {
    {(ASL_LANES * (ASL_LEV_W - 1)) {1'b0}}, csr_pick_refresh_q
  };
  wire [ASL_LANES*ASL_LEV_W-1:0] csr_tl_perr_wide = {
    {(ASL_LANES * (ASL_LEV_W - 1)) {1'b0}}, csr_tl_perr_q
  };

  reg [CSR_CNT_NUM*CSR_CNT_INC_W-1:0] csr_cnt_inc;
  reg [6:0] csr_flt_wr_sum;

  always @(*) begin
    csr_cnt_inc = {CSR_CNT_NUM * CSR_CNT_INC_W{1'b0}};
    csr_flt_wr_sum = 7'd0;
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      csr_cnt_inc[lane*CSR_CNT_INC_W] = csr_lane_ev_q[lane*ASL_LEV_W+ASL_LEV_DECISION];
      csr_cnt_inc[(4+lane)*CSR_CNT_INC_W+:CSR_CNT_INC_W] =
          csr_lane_bytes_q[lane*ASL_LEN_W+:ASL_LEN_W];
      csr_flt_wr_sum = csr_flt_wr_sum + {3'd0, csr_flt_wr_q[lane*ASL_FLT_WCNT_W+:ASL_FLT_WCNT_W]};
    end
    csr_cnt_inc[8*CSR_CNT_INC_W+:3]  = csr_lane_sum(csr_lane_ev_q, ASL_LEV_W, ASL_LEV_START);
    csr_cnt_inc[9*CSR_CNT_INC_W+:3]  = csr_lane_sum(csr_lane_ev_q, ASL_LEV_W, ASL_LEV_HIT);
    csr_cnt_inc[10*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_lane_ev_q, ASL_LEV_W, ASL_LEV_COLLISION);
    csr_cnt_inc[11*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_lane_ev_q, ASL_LEV_W, ASL_LEV_INHERITED);
    csr_cnt_inc[12*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_lane_ev_q, ASL_LEV_W, ASL_LEV_TILE_OVF);
    csr_cnt_inc[13*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_lane_ev_q, ASL_LEV_W, ASL_LEV_NOPATH);
    csr_cnt_inc[14*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_flt_ev_wide, ASL_FEV_W, ASL_FEV_PERR);
    csr_cnt_inc[15*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_flt_ev_wide, ASL_FEV_W, ASL_FEV_WB_DROP);
    csr_cnt_inc[16*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_flt_ev_wide, ASL_FEV_W, ASL_FEV_SWEEP_OVR);
    csr_cnt_inc[17*CSR_CNT_INC_W]    = csr_commit_ev_q;
    csr_cnt_inc[18*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_lane_ev_q, ASL_LEV_W, ASL_LEV_CONG);
    csr_cnt_inc[19*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_lane_ev_q, ASL_LEV_W, ASL_LEV_REMAP);
    csr_cnt_inc[20*CSR_CNT_INC_W+:2] = csr_ctb_perr_q;
    csr_cnt_inc[21*CSR_CNT_INC_W+:3] = csr_ctb_drop_q;
    csr_cnt_inc[22*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_shim_bad_wide, 1, 0);
    csr_cnt_inc[23*CSR_CNT_INC_W]    = csr_scrub_ovr_q;
    csr_cnt_inc[24*CSR_CNT_INC_W+:2] = {1'b0, csr_row_read_q[0]} + {1'b0, csr_row_read_q[1]};
    csr_cnt_inc[25*CSR_CNT_INC_W+:7] = csr_flt_wr_sum;
    csr_cnt_inc[26*CSR_CNT_INC_W+:2] = {1'b0, csr_tile_use_q[0]} + {1'b0, csr_tile_use_q[1]};
    csr_cnt_inc[27*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_arrival_wide, 1, 0);
    csr_cnt_inc[28*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_pick_wide, 1, 0);
    csr_cnt_inc[29*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_pick_changed_wide, 1, 0);
    csr_cnt_inc[30*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_pick_refresh_wide, 1, 0);
    csr_cnt_inc[31*CSR_CNT_INC_W+:3] = csr_lane_sum(csr_tl_perr_wide, 1, 0);
    csr_cnt_inc[32*CSR_CNT_INC_W+:3] = csr_tl_drop_q;
    csr_cnt_inc[33*CSR_CNT_INC_W]    = csr_commit_wait_q;
    csr_cnt_inc[34*CSR_CNT_INC_W]    = csr_tile_rsv_q;
    csr_cnt_inc[35*CSR_CNT_INC_W]    = csr_sample_q;
    csr_cnt_inc[36*CSR_CNT_INC_W+:3] = csr_skip_q;
    csr_cnt_inc[37*CSR_CNT_INC_W]    = csr_result_q;
    csr_cnt_inc[38*CSR_CNT_INC_W]    = csr_lost_q;
    csr_cnt_inc[39*CSR_CNT_INC_W+:3] = csr_lane_count(csr_stamp_sent_q);
    csr_cnt_inc[40*CSR_CNT_INC_W+:3] = csr_lane_count(csr_report_sent_q);
    csr_cnt_inc[41*CSR_CNT_INC_W+:3] = csr_lane_count(csr_report_recv_q);
    csr_cnt_inc[42*CSR_CNT_INC_W+:3] = csr_gap_drop_q;
    csr_cnt_inc[43*CSR_CNT_INC_W+:3] = csr_lane_count(csr_rperr_q) + {2'd0, csr_skew_perr_q};
  end

  // ---------------------------------------------------------------- counters
  wire [31:0] csr_cnt_rd[0:(1<<CNT_IDX_W)-1];

  generate
    for (idx = 0; idx < CSR_CNT_NUM; idx = idx + 1) begin : g_cnt
      wire [ASL_CNT_W-1:0] csr_cnt_value;

      asl_csr_cnt #(
          .CNT_W(ASL_CNT_W),
          .INC_W(CSR_CNT_INC_W)
      ) u_cnt (
          .clk      (clk),
          .rst_n    (rst_n),
          .cnt_clear(csr_cnt_clear[1+idx*(CLEAR_GROUPS-1)/CSR_CNT_NUM]),
          .cnt_inc  (csr_cnt_inc[idx*CSR_CNT_INC_W+:CSR_CNT_INC_W]),
          .cnt_value(csr_cnt_value)
      );

      assign csr_cnt_rd[idx] = {{(32 - ASL_CNT_W) {1'b0}}, csr_cnt_value};
    end
    for (idx = CSR_CNT_NUM; idx < (1 << CNT_IDX_W); idx = idx + 1) begin : g_cnt_none
      assign csr_cnt_rd[idx] = 32'd0;
    end
  endgenerate

  // ---------------------------------------------------------------- interrupts
  // Every clear takes effect in the cycle after its write, and a set that
  // reaches the register in that cycle wins. Bits 11 to 13 are set two cycles
  // after their event cycle. Their events reach the unit a cycle late, except
  // the result parity flag, which is held a cycle here instead.
  reg [ASL_IRQ_W-1:0] csr_irq_status_q;
  reg csr_irq_q;
  reg [ASL_IRQ_W-1:0] csr_irq_set;
  reg csr_rperr_late_q;

  always @(*) begin
    csr_irq_set = {ASL_IRQ_W{1'b0}};
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      csr_irq_set[ASL_IRQ_WB_DROP] = csr_irq_set[ASL_IRQ_WB_DROP]
          | flt_events[lane*ASL_FEV_W+ASL_FEV_WB_DROP];
      csr_irq_set[ASL_IRQ_SWEEP_OVR] = csr_irq_set[ASL_IRQ_SWEEP_OVR]
          | flt_events[lane*ASL_FEV_W+ASL_FEV_SWEEP_OVR];
      csr_irq_set[ASL_IRQ_FLT_PERR] = csr_irq_set[ASL_IRQ_FLT_PERR]
          | flt_events[lane*ASL_FEV_W+ASL_FEV_PERR];
    end
    csr_irq_set[ASL_IRQ_CTB_PERR]    = |ctb_perr_count;
    csr_irq_set[ASL_IRQ_CTB_DROP]    = |ctb_drop_count;
    csr_irq_set[ASL_IRQ_SHIM_BAD]    = |fbrx_ev_bad;
    csr_irq_set[ASL_IRQ_INIT_DONE]   = age_ev_init_done;
    csr_irq_set[ASL_IRQ_COMMIT_DONE] = chg_ev_commit;
    csr_irq_set[ASL_IRQ_SCRUB_OVR]   = ctb_ev_scrub_ovr;
    csr_irq_set[ASL_IRQ_TL_PERR]     = |fbtx_ev_perr;
    csr_irq_set[ASL_IRQ_TL_DROP]     = |ctb_tl_drop_count;
    csr_irq_set[ASL_IRQ_GAP_DROP]    = |gap_ev_drop;
    csr_irq_set[ASL_IRQ_SKEW_PERR]   = csr_rperr_late_q | skew_ev_perr;
    csr_irq_set[ASL_IRQ_SKEW_LOST]   = ctb_ev_lost;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_irq_status_q <= {ASL_IRQ_W{1'b0}};
      csr_irq_q        <= 1'b0;
      csr_rperr_late_q <= 1'b0;
    end else begin
      csr_irq_status_q <= (csr_irq_status_q & ~csr_irq_clear) | csr_irq_set;
      csr_irq_q        <= |(csr_irq_status_q & csr_irq_enable);
      csr_rperr_late_q <= |fbtx_ev_rperr;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign csr_cnt_rdata  = csr_cnt_rd[csr_cnt_idx];
  assign csr_irq_status = csr_irq_status_q;
  assign irq            = csr_irq_q;

endmodule
