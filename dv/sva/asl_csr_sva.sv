// ============================================================================
// asl_csr_sva.sv : bound checker for the APB slave and commands
// ============================================================================

module asl_csr_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         psel,
    input wire         penable,
    input wire         pwrite,
    input wire [ 11:0] paddr,
    input wire [ 31:0] pwdata,
    input wire [  3:0] pstrb,
    input wire         pready,
    input wire [ 31:0] prdata,
    input wire         pslverr,
    input wire         irq,
    input wire [ 13:0] csr_irq_status,
    input wire [ 13:0] csr_irq_enable_q,
    input wire [ 13:0] csr_irq_set,
    input wire [ 23:0] csr_clk_period,
    input wire [  3:0] csr_quantum,
    input wire [ 11:0] csr_gap,
    input wire [ 47:0] csr_gap_lane,
    input wire [ 15:0] csr_age_period,
    input wire         csr_ctrl_rd,
    input wire [  3:0] csr_cong_en_lane,
    input wire [255:0] csr_weight,
    input wire         csr_weight_wr,
    input wire         csr_flush,
    input wire [  9:0] csr_cnt_clear_q,
    input wire [  9:0] csr_cnt_clear,
    input wire         csr_win_req,
    input wire         csr_win_write,
    input wire [  7:0] csr_win_group,
    input wire [  5:0] csr_win_quad,
    input wire [ 31:0] csr_win_wdata,
    input wire [  3:0] csr_win_strb,
    input wire         chg_win_ack,
    input wire         csr_commit_req,
    input wire [  1:0] csr_commit_op,
    input wire         chg_commit_busy,
    input wire         age_init_busy,
    input wire         build_cong,
    input wire         csr_skew_en,
    input wire         csr_adapt_en,
    input wire [  2:0] csr_stamp_shift,
    input wire         csr_shift_change,
    input wire [  4:0] csr_stamp_every,
    input wire [ 15:0] csr_skew_window,
    input wire [  3:0] csr_skew_classes,
    input wire [  2:0] csr_skew_age,
    input wire [ 11:0] csr_gap_min,
    input wire [ 11:0] csr_gap_margin,
    input wire [191:0] csr_path_class,
    input wire [  9:0] csr_skew_leaf,
    input wire         csr_info_rd
);

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire apb_done = psel && penable && pready;

  // ---------------------------------------------------------------- APB master rules
  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable);

  // write data and strobes only matter for writes
  wire [48:0] apb_request = {paddr, pwrite, pwrite ? {pwdata, pstrb} : 36'd0};

  a_access_stable :
  assert property (psel && penable && !pready |=> psel && penable && $stable(apb_request));

  // ---------------------------------------------------------------- APB slave
  a_ready_in_access :
  assert property (pready |-> psel && penable);

  wire long_read = paddr == ASL_REG_WIN_DATA || paddr == ASL_REG_SKEW_INFO;

  a_read_waits_one :
  assert property (psel && !penable && !pwrite && !long_read |=> !pready ##1 pready);

  a_info_waits_two :
  assert property (psel && !penable && !pwrite && paddr == ASL_REG_SKEW_INFO |=>
      !pready ##1 !pready ##1 pready);

  a_write_no_wait :
  assert property (psel && !penable && pwrite && paddr != ASL_REG_WIN_DATA |=> pready);

  a_error_with_ready :
  assert property (pslverr |-> pready);

  a_no_read_data_on_error :
  assert property (pslverr |-> prdata == 32'd0);

  a_version_read :
  assert property (apb_done && !pwrite && paddr == ASL_REG_VERSION |->
      !pslverr && prdata == ASL_VERSION_VALUE);

  a_version_write_refused :
  assert property (apb_done && pwrite && paddr == ASL_REG_VERSION |-> pslverr);

  // ---------------------------------------------------------------- shadow window
  a_win_hold :
  assert property (csr_win_req && !chg_win_ack |=> csr_win_req && $stable(
      {csr_win_write, csr_win_group, csr_win_quad, csr_win_wdata, csr_win_strb}
  ));

  a_win_ack_with_req :
  assert property (chg_win_ack |-> csr_win_req);

  a_win_release :
  assert property (csr_win_req && chg_win_ack |=> !csr_win_req);

  // ---------------------------------------------------------------- commands
  a_flush_pulse :
  assert property (csr_flush |=> !csr_flush);

  a_flush_source :
  assert property (csr_flush |-> $past(
      apb_done && pwrite && !pslverr && paddr == ASL_REG_CMD && pwdata[ASL_CMD_FLUSH]
  ));

  a_flush_not_busy :
  assert property (csr_flush |-> !$past(age_init_busy, 2));

  a_cnt_clear_copies :
  assert property (csr_cnt_clear_q == {10{csr_cnt_clear_q[0]}});

  a_cnt_clear_source :
  assert property (|csr_cnt_clear |-> csr_cnt_clear == 10'h3FF && apb_done && pwrite && !pslverr
      && paddr == ASL_REG_CMD && pwdata[ASL_CMD_CLEAR_CNT]);

  a_cnt_clear_taken :
  assert property (apb_done && pwrite && !pslverr && paddr == ASL_REG_CMD
      && pwdata[ASL_CMD_CLEAR_CNT] |-> csr_cnt_clear == 10'h3FF);

  a_commit_pulse :
  assert property (csr_commit_req |=> !csr_commit_req);

  a_commit_source :
  assert property (csr_commit_req |-> $past(
      apb_done && pwrite && !pslverr && paddr == ASL_REG_COMMIT
  ));

  a_commit_op :
  assert property (csr_commit_req |->
      csr_commit_op == ASL_COMMIT_OP_COMMIT || csr_commit_op == ASL_COMMIT_OP_DISABLE);

  a_commit_not_busy :
  assert property (csr_commit_req |-> !$past(chg_commit_busy, 2));

  // ---------------------------------------------------------------- configuration
  a_clk_period_legal :
  assert property (csr_clk_period != {ASL_PERIOD_W{1'b0}});

  a_quantum_legal :
  assert property (csr_quantum >= ASL_QUANT_MIN && csr_quantum <= ASL_QUANT_MAX);

  a_gap_legal :
  assert property (csr_gap != {ASL_TS_W{1'b0}} && csr_gap <= ASL_GAP_MAX);

  a_age_period_not_one :
  assert property (csr_age_period != 16'd1);

  a_gap_copies :
  assert property (csr_gap_lane == {ASL_LANES{csr_gap}});

  a_cong_en_copies :
  assert property (csr_cong_en_lane == {ASL_LANES{csr_ctrl_rd}});

  // ---------------------------------------------------------------- uplink weights
  localparam [11:0] WEIGHT_LAST = ASL_REG_WEIGHT0 + 4 * (ASL_WEIGHT_REGS - 1);

  wire weight_addr = paddr >= ASL_REG_WEIGHT0 && paddr <= WEIGHT_LAST && paddr[1:0] == 2'b00;
  wire weight_write_done = apb_done && pwrite && !pslverr && weight_addr;

  // expected vector after the write of this cycle
  wire [2:0] weight_index = paddr[4:2];
  wire [31:0] weight_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] weight_merged = (csr_weight[weight_index*32+:32] & ~weight_mask)
      | (pwdata & weight_mask);
  wire [31:0] weight_stored;
  wire [ASL_WEIGHT_VEC_W-1:0] weight_next;
  wire [ASL_UPLINKS-1:0] weight_zero;

  genvar field;
  genvar idx;

  for (field = 0; field < 32 / ASL_WEIGHT_W; field = field + 1) begin : g_weight_stored
    assign weight_stored[field*ASL_WEIGHT_W+:ASL_WEIGHT_W] =
        weight_merged[field*ASL_WEIGHT_W+:ASL_WEIGHT_W] == 0 ?
        ASL_WEIGHT_W'(1) : weight_merged[field*ASL_WEIGHT_W+:ASL_WEIGHT_W];
  end
  for (idx = 0; idx < ASL_WEIGHT_REGS; idx = idx + 1) begin : g_weight_next
    assign weight_next[idx*32+:32] = weight_index == idx ? weight_stored : csr_weight[idx*32+:32];
  end
  for (idx = 0; idx < ASL_UPLINKS; idx = idx + 1) begin : g_weight_zero
    assign weight_zero[idx] = csr_weight[idx*ASL_WEIGHT_W+:ASL_WEIGHT_W] == 0;
  end

  a_weight_not_zero :
  assert property (weight_zero == {ASL_UPLINKS{1'b0}});

  a_weight_write_accepted :
  assert property (apb_done && pwrite && weight_addr |-> !pslverr);

  a_weight_wr_source :
  assert property (csr_weight_wr |-> weight_write_done);

  a_weight_wr_taken :
  assert property (weight_write_done |-> csr_weight_wr);

  a_weight_change_after_wr :
  assert property (!$stable(csr_weight) |-> $past(csr_weight_wr));

  a_weight_write_value :
  assert property (weight_write_done |=> csr_weight == $past(weight_next));

  // ---------------------------------------------------------------- adaptive gap
  wire info_setup = psel && !penable && !pwrite && paddr == ASL_REG_SKEW_INFO;

  a_info_rd_source :
  assert property (csr_info_rd |-> build_cong && $past(info_setup));

  a_info_rd_taken :
  assert property (build_cong && info_setup |=> csr_info_rd);

  a_shift_change_source :
  assert property (csr_shift_change |-> apb_done && pwrite && !pslverr
      && paddr == ASL_REG_STAMP_SHIFT);

  a_shift_change_value :
  assert property (csr_shift_change |=> csr_stamp_shift != $past(csr_stamp_shift));

  a_shift_only_on_change :
  assert property (!$stable(csr_stamp_shift) |-> $past(csr_shift_change));

  a_stamp_every_legal :
  assert property (build_cong |-> csr_stamp_every == 5'd2 || csr_stamp_every == 5'd4
      || csr_stamp_every == 5'd8 || csr_stamp_every == 5'd16);

  a_skew_ranges_legal :
  assert property (build_cong |-> csr_skew_window != 16'd0 && csr_skew_classes >= 4'd1
      && csr_skew_classes <= 4'd8 && csr_skew_age != 3'd0 && csr_gap_min != 12'd0
      && csr_gap_min <= ASL_GAP_MAX && csr_gap_margin <= ASL_GAP_MAX);

  a_skew_zero_reduced :
  assert property (!build_cong |-> {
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
      csr_skew_leaf,
      csr_info_rd
    } == 0);

  // ---------------------------------------------------------------- interrupt
  a_irq_level :
  assert property (irq == $past(|(csr_irq_status & csr_irq_enable_q)));

  // W1C bits of an accepted IRQ_STATUS write
  wire irq_status_write = apb_done && pwrite && !pslverr && paddr == ASL_REG_IRQ_STATUS;
  wire [31:0] irq_byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [13:0] irq_w1c = {14{irq_status_write}} & pwdata[13:0] & irq_byte_mask[13:0];

  for (idx = 0; idx < 14; idx = idx + 1) begin : g_irq_bit
    a_irq_cleared :
    assert property (irq_w1c[idx] && !csr_irq_set[idx] |=> !csr_irq_status[idx]);

    a_irq_set :
    assert property (csr_irq_set[idx] |=> csr_irq_status[idx]);

    a_irq_held :
    assert property (csr_irq_status[idx] && !irq_w1c[idx] |=> csr_irq_status[idx]);

    a_irq_no_set :
    assert property (!csr_irq_status[idx] && !csr_irq_set[idx] |=> !csr_irq_status[idx]);
  end

endmodule

bind asl_csr asl_csr_sva u_csr_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .pready          (pready),
    .prdata          (prdata),
    .pslverr         (pslverr),
    .irq             (irq),
    .csr_irq_status  (csr_irq_status),
    .csr_irq_enable_q(csr_irq_enable_q),
    .csr_irq_set     (u_stat.csr_irq_set),
    .csr_clk_period  (csr_clk_period),
    .csr_quantum     (csr_quantum),
    .csr_gap         (csr_gap),
    .csr_gap_lane    (csr_gap_lane),
    .csr_age_period  (csr_age_period),
    .csr_ctrl_rd     (csr_ctrl_rd),
    .csr_cong_en_lane(csr_cong_en_lane),
    .csr_weight      (csr_weight),
    .csr_weight_wr   (csr_weight_wr),
    .csr_flush       (csr_flush),
    .csr_cnt_clear_q (csr_cnt_clear_q),
    .csr_cnt_clear   (csr_cnt_clear),
    .csr_win_req     (csr_win_req),
    .csr_win_write   (csr_win_write),
    .csr_win_group   (csr_win_group),
    .csr_win_quad    (csr_win_quad),
    .csr_win_wdata   (csr_win_wdata),
    .csr_win_strb    (csr_win_strb),
    .chg_win_ack     (chg_win_ack),
    .csr_commit_req  (csr_commit_req),
    .csr_commit_op   (csr_commit_op),
    .chg_commit_busy (chg_commit_busy),
    .age_init_busy   (age_init_busy),
    .build_cong      (ASL_CONG != 0),
    .csr_skew_en     (csr_skew_en),
    .csr_adapt_en    (csr_adapt_en),
    .csr_stamp_shift (csr_stamp_shift),
    .csr_shift_change(csr_shift_change),
    .csr_stamp_every (csr_stamp_every),
    .csr_skew_window (csr_skew_window),
    .csr_skew_classes(csr_skew_classes),
    .csr_skew_age    (csr_skew_age),
    .csr_gap_min     (csr_gap_min),
    .csr_gap_margin  (csr_gap_margin),
    .csr_path_class  (csr_path_class),
    .csr_skew_leaf   (csr_skew_leaf),
    .csr_info_rd     (csr_info_rd)
);
