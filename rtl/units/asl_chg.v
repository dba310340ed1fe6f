// ============================================================================
// asl_chg.v : group tables, commit engine and live select
// ============================================================================

module asl_chg (
    clk,
    rst_n,
    uplink_up,
    csr_admin_down,
    csr_weight,
    csr_weight_wr,
    chg_weight_s12,
    lane_mem_valid_s8,
    lane_group_s8,
    lane_slot_s8,
    lane_div_s8,
    chg_live_s10,
    chg_mask_s15,
    chg_hash_path_s15,
    chg_hash_kind_s15,
    chg_grp_ok_s15,
    chg_walk_s15,
    flt_settled,
    csr_win_req,
    csr_win_write,
    csr_win_group,
    csr_win_quad,
    csr_win_wdata,
    csr_win_strb,
    chg_win_ack,
    chg_win_rdata,
    csr_commit_req,
    csr_commit_op,
    csr_commit_group,
    chg_commit_busy,
    chg_grp_valid,
    chg_ev_commit,
    chg_ev_commit_wait
);

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  input wire clk;
  input wire rst_n;

  // status snapshot
  input wire [ASL_UPLINKS-1:0] uplink_up;
  input wire [ASL_UPLINKS-1:0] csr_admin_down;

  // weight vectors
  input wire [ASL_WEIGHT_VEC_W-1:0] csr_weight;
  input wire csr_weight_wr;
  output wire [ASL_WEIGHT_VEC_W-1:0] chg_weight_s12;

  // lane member reads
  input wire [ASL_LANES-1:0] lane_mem_valid_s8;
  input wire [ASL_LANES*ASL_GROUP_W-1:0] lane_group_s8;
  input wire [ASL_LANES*ASL_SLOT_W-1:0] lane_slot_s8;
  input wire [ASL_LANES*ASL_DIV_W-1:0] lane_div_s8;
  output wire [ASL_LANES*ASL_UPLINKS-1:0] chg_live_s10;
  output wire [ASL_LANES*ASL_UPLINKS-1:0] chg_mask_s15;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] chg_hash_path_s15;
  output wire [ASL_LANES*ASL_KIND_W-1:0] chg_hash_kind_s15;
  output wire [ASL_LANES-1:0] chg_grp_ok_s15;
  output wire [ASL_LANES*ASL_UPLINKS-1:0] chg_walk_s15;
  input wire [ASL_LANES-1:0] flt_settled;

  // shadow window
  input wire csr_win_req;
  input wire csr_win_write;
  input wire [ASL_GROUP_W-1:0] csr_win_group;
  input wire [5:0] csr_win_quad;
  input wire [31:0] csr_win_wdata;
  input wire [3:0] csr_win_strb;
  output wire chg_win_ack;
  output wire [31:0] chg_win_rdata;

  // commit
  input wire csr_commit_req;
  input wire [1:0] csr_commit_op;
  input wire [ASL_GROUP_W-1:0] csr_commit_group;
  output wire chg_commit_busy;
  output wire [ASL_GROUPS-1:0] chg_grp_valid;
  output wire chg_ev_commit;
  output wire chg_ev_commit_wait;

  localparam MACRO_W = 3;
  localparam QUAD_W = 6;
  localparam SLOTS_W = ASL_MEM_SLOTS * ASL_UPLINK_W;
  localparam TABLE_W = ASL_SLOTS * ASL_UPLINK_W;
  localparam PAD_W = ASL_MEM_WORD_W - SLOTS_W;
  localparam REPLICAS = ASL_LANES * ASL_MEM_MACROS;
  localparam STEP_W = 3;
  localparam [STEP_W-1:0] STEP_SWITCH = 3'd7;
  localparam [1:0] WIN_IDLE = 2'd0;
  localparam [1:0] WIN_CAPTURE = 2'd1;
  localparam [1:0] WIN_FINISH = 2'd2;
  localparam WEIGHT_STAGES = ASL_WEIGHT_STAGES;
  localparam WEIGHT_TAKE = 7;
  localparam WEIGHT_VEC_W = ASL_WEIGHT_VEC_W;
  localparam [WEIGHT_VEC_W-1:0] WEIGHT_RESET = {ASL_WEIGHT_REGS{ASL_WEIGHT_RESET}};

  // ---------------------------------------------------------------- status snapshot
  reg [ASL_UPLINKS-1:0] chg_snap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chg_snap_q <= {ASL_UPLINKS{1'b0}};
    else chg_snap_q <= uplink_up & ~csr_admin_down;
  end

  // ---------------------------------------------------------------- weight delay line
  // Stage j holds the WEIGHT value of j cycles ago. A write shows in the
  // register from the cycle after its strobe, so stage j loads from stage
  // j-1 only in the j-th cycle after a strobe and holds otherwise.
  reg [WEIGHT_STAGES:1] chg_weight_strobe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chg_weight_strobe_q <= {WEIGHT_STAGES{1'b0}};
    else chg_weight_strobe_q <= {chg_weight_strobe_q[WEIGHT_STAGES-1:1], csr_weight_wr};
  end

  wire [(WEIGHT_STAGES+1)*WEIGHT_VEC_W-1:0] chg_weight_line;

  assign chg_weight_line[WEIGHT_VEC_W-1:0] = csr_weight;

  genvar stage;
  generate
    for (stage = 1; stage <= WEIGHT_STAGES; stage = stage + 1) begin : g_weight
      // The gate also opens while reset is held, so the stage clears even
      // when reset is low from power-up with no falling edge.
      wire chg_weight_en = chg_weight_strobe_q[stage] | ~rst_n;
      wire chg_weight_gclk;
      reg [WEIGHT_VEC_W-1:0] chg_weight_q;

      asl_cg u_cg (
          .clk    (clk),
          .en     (chg_weight_en),
          .test_en(1'b0),
          .gclk   (chg_weight_gclk)
      );

      always @(posedge chg_weight_gclk or negedge rst_n) begin
        if (!rst_n) chg_weight_q <= WEIGHT_RESET;
        else chg_weight_q <= chg_weight_line[(stage-1)*WEIGHT_VEC_W+:WEIGHT_VEC_W];
      end

      assign chg_weight_line[stage*WEIGHT_VEC_W+:WEIGHT_VEC_W] = chg_weight_q;
    end
  endgenerate

  // descriptor taps, each the vector of cycle t+7
  wire [WEIGHT_VEC_W-1:0] chg_weight_s10 =
      chg_weight_line[(10-WEIGHT_TAKE)*WEIGHT_VEC_W+:WEIGHT_VEC_W];
  wire [WEIGHT_VEC_W-1:0] chg_weight_s14 =
      chg_weight_line[(14-WEIGHT_TAKE)*WEIGHT_VEC_W+:WEIGHT_VEC_W];

  assign chg_weight_s12 = chg_weight_line[(12-WEIGHT_TAKE)*WEIGHT_VEC_W+:WEIGHT_VEC_W];

  // ---------------------------------------------------------------- shadow clear
  reg                   chg_clr_busy_q;
  reg [ASL_GROUP_W-1:0] chg_clr_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_clr_busy_q <= 1'b1;
      chg_clr_addr_q <= {ASL_GROUP_W{1'b0}};
    end else if (chg_clr_busy_q) begin
      chg_clr_addr_q <= chg_clr_addr_q + 1'b1;
      if (chg_clr_addr_q == {ASL_GROUP_W{1'b1}}) chg_clr_busy_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- commit command
  reg chg_cmt_busy_q;
  reg chg_cmt_commit_q;
  reg [ASL_GROUP_W-1:0] chg_cmt_group_q;
  reg [STEP_W-1:0] chg_cmt_step_q;
  reg chg_cmt_wait_q;
  reg chg_cmt_rd_pend_q;
  reg chg_cmt_load_q;
  reg chg_cmt_zero_q;
  reg chg_cmt_build_q;
  reg chg_serve_q;
  reg [REPLICAS-1:0] chg_done_q;
  reg chg_ev_q;
  reg chg_ev_wait_q;
  reg [ASL_GROUPS-1:0] chg_grp_valid_q;

  wire chg_op_commit = csr_commit_op == ASL_COMMIT_OP_COMMIT;
  wire chg_op_disable = csr_commit_op == ASL_COMMIT_OP_DISABLE;
  wire chg_cmd = csr_commit_req & ~chg_cmt_busy_q & (chg_op_commit | chg_op_disable);
  wire chg_cmd_commit = chg_cmd & chg_op_commit;

  // ---------------------------------------------------------------- window state
  reg [1:0] chg_win_state_q;
  reg [SLOTS_W-1:0] chg_win_word_q;
  reg [31:0] chg_win_rdata_q;
  reg chg_win_write_q;
  reg [ASL_GROUP_W-1:0] chg_win_group_q;
  reg [MACRO_W-1:0] chg_win_macro_q;

  wire chg_win_wr_now = (chg_win_state_q == WIN_FINISH) & chg_win_write_q;
  wire [MACRO_W-1:0] chg_win_macro = csr_win_quad[QUAD_W-1:QUAD_W-MACRO_W];
  wire [QUAD_W-MACRO_W-1:0] chg_win_sub = csr_win_quad[QUAD_W-MACRO_W-1:0];

  // ---------------------------------------------------------------- shadow arbitration
  // The commit read takes every shadow macro for one cycle. It yields only to
  // a window write already in its last cycle and then follows one cycle later.
  wire chg_cmt_rd_now = (chg_cmd_commit & ~chg_clr_busy_q & ~chg_win_wr_now) | chg_cmt_rd_pend_q;
  wire chg_win_start = (chg_win_state_q == WIN_IDLE) & csr_win_req & ~chg_clr_busy_q & ~chg_cmt_rd_now;

  wire [ASL_MEM_MACROS-1:0] chg_sh_ce;
  wire [ASL_MEM_MACROS-1:0] chg_sh_we;
  wire [ASL_GROUP_W-1:0] chg_sh_addr =
      chg_clr_busy_q ? chg_clr_addr_q :
      chg_cmt_rd_pend_q ? chg_cmt_group_q :
      chg_cmt_rd_now ? csr_commit_group :
      chg_win_wr_now ? chg_win_group_q : csr_win_group;
  wire [ASL_MEM_WORD_W-1:0] chg_sh_wdata =
      chg_clr_busy_q ? {ASL_MEM_WORD_W{1'b0}} : {{PAD_W{1'b0}}, chg_win_word_q};
  wire [ASL_MEM_WORD_W*ASL_MEM_MACROS-1:0] chg_sh_rdata;

  genvar m;
  generate
    for (m = 0; m < ASL_MEM_MACROS; m = m + 1) begin : g_shadow
      wire chg_win_rd = chg_win_start & (chg_win_macro == m);
      wire chg_win_wr = chg_win_wr_now & (chg_win_macro_q == m);

      assign chg_sh_ce[m] = chg_clr_busy_q | chg_cmt_rd_now | chg_win_rd | chg_win_wr;
      assign chg_sh_we[m] = chg_clr_busy_q | chg_win_wr;

      asl_ram_sp #(
          .DEPTH (ASL_GROUPS),
          .WIDTH (ASL_MEM_WORD_W),
          .ADDR_W(ASL_GROUP_W)
      ) u_shadow (
          .clk  (clk),
          .ce   (chg_sh_ce[m]),
          .we   (chg_sh_we[m]),
          .addr (chg_sh_addr),
          .wdata(chg_sh_wdata),
          .rdata(chg_sh_rdata[m*ASL_MEM_WORD_W+:ASL_MEM_WORD_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- window access
  wire [ASL_MEM_WORD_W-1:0] chg_win_rword = chg_sh_rdata[chg_win_macro_q*ASL_MEM_WORD_W+:ASL_MEM_WORD_W];

  reg [SLOTS_W-1:0] chg_win_merge;
  reg [31:0] chg_win_rbyte;

  integer j;

  always @(*) begin
    chg_win_merge = chg_win_rword[SLOTS_W-1:0];
    chg_win_rbyte = 32'd0;
    for (j = 0; j < ASL_MEM_SLOTS; j = j + 1) begin
      if (j[4:2] == chg_win_sub) begin
        chg_win_rbyte[8*j[1:0]+:ASL_UPLINK_W] = chg_win_rword[ASL_UPLINK_W*j+:ASL_UPLINK_W];
        if (csr_win_strb[j[1:0]])
          chg_win_merge[ASL_UPLINK_W*j+:ASL_UPLINK_W] = csr_win_wdata[8*j[1:0]+:ASL_UPLINK_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_win_state_q <= WIN_IDLE;
      chg_win_write_q <= 1'b0;
    end else begin
      if (chg_win_start) chg_win_write_q <= csr_win_write;
      case (chg_win_state_q)
        WIN_IDLE: if (chg_win_start) chg_win_state_q <= WIN_CAPTURE;
        WIN_CAPTURE: chg_win_state_q <= WIN_FINISH;
        default: chg_win_state_q <= WIN_IDLE;
      endcase
    end
  end

  // The write goes to the word that was read, whatever the request shows in
  // its acknowledge cycle.
  always @(posedge clk) begin
    if (chg_win_start) begin
      chg_win_group_q <= csr_win_group;
      chg_win_macro_q <= chg_win_macro;
    end
    if (chg_win_state_q == WIN_CAPTURE) begin
      chg_win_word_q  <= chg_win_merge;
      chg_win_rdata_q <= chg_win_rbyte;
    end
  end

  assign chg_win_ack   = chg_win_state_q == WIN_FINISH;
  assign chg_win_rdata = chg_win_rdata_q;

  // ---------------------------------------------------------------- commit sequence
  // The group state switches at the end of cycle R+7, so reads issued from
  // R+8 see the new state and reads up to R+7 the old one.
  wire                chg_switch = chg_cmt_wait_q & (chg_cmt_step_q == STEP_SWITCH);
  wire [REPLICAS-1:0] chg_wr_pend = {REPLICAS{chg_serve_q}} & ~chg_done_q;
  wire [REPLICAS-1:0] chg_wr_done;
  wire [REPLICAS-1:0] chg_done_next = chg_done_q | chg_wr_done;
  wire                chg_release = chg_serve_q & (&chg_done_next);
  wire                chg_wr_held = |(chg_wr_pend & ~chg_wr_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_cmt_busy_q    <= 1'b0;
      chg_cmt_commit_q  <= 1'b0;
      chg_cmt_group_q   <= {ASL_GROUP_W{1'b0}};
      chg_cmt_step_q    <= {STEP_W{1'b0}};
      chg_cmt_wait_q    <= 1'b0;
      chg_cmt_rd_pend_q <= 1'b0;
      chg_cmt_load_q    <= 1'b0;
      chg_cmt_zero_q    <= 1'b0;
      chg_cmt_build_q   <= 1'b0;
      chg_serve_q       <= 1'b0;
      chg_done_q        <= {REPLICAS{1'b0}};
      chg_ev_q          <= 1'b0;
      chg_ev_wait_q     <= 1'b0;
      chg_grp_valid_q   <= {ASL_GROUPS{1'b0}};
    end else begin
      chg_cmt_rd_pend_q <= chg_cmd_commit & ~chg_clr_busy_q & chg_win_wr_now;
      chg_cmt_load_q    <= chg_cmt_rd_now | (chg_cmd_commit & chg_clr_busy_q);
      chg_cmt_zero_q    <= chg_cmd_commit & chg_clr_busy_q;
      chg_cmt_build_q   <= chg_cmt_load_q;
      chg_ev_q          <= 1'b0;
      chg_ev_wait_q     <= chg_wr_held;

      if (chg_cmd) begin
        chg_cmt_busy_q   <= 1'b1;
        chg_cmt_commit_q <= chg_op_commit;
        chg_cmt_group_q  <= csr_commit_group;
        chg_cmt_step_q   <= {{(STEP_W - 1) {1'b0}}, 1'b1};
        chg_cmt_wait_q   <= 1'b1;
        chg_done_q       <= {REPLICAS{1'b0}};
      end else if (chg_cmt_wait_q) begin
        chg_cmt_step_q <= chg_cmt_step_q + 1'b1;
      end

      if (chg_switch) begin
        chg_cmt_wait_q                   <= 1'b0;
        chg_grp_valid_q[chg_cmt_group_q] <= chg_cmt_commit_q;
        chg_serve_q                      <= chg_cmt_commit_q;
        if (!chg_cmt_commit_q) begin
          chg_cmt_busy_q <= 1'b0;
          chg_ev_q       <= 1'b1;
        end
      end

      if (chg_serve_q) chg_done_q <= chg_done_next;

      if (chg_release) begin
        chg_serve_q    <= 1'b0;
        chg_cmt_busy_q <= 1'b0;
        chg_ev_q       <= 1'b1;
      end
    end
  end

  assign chg_commit_busy    = chg_cmt_busy_q | chg_cmd;
  assign chg_grp_valid      = chg_grp_valid_q;
  assign chg_ev_commit      = chg_ev_q;
  assign chg_ev_commit_wait = chg_ev_wait_q;

  // ---------------------------------------------------------------- commit buffer
  // The slots load in the cycle after the shadow read, zero when the commit
  // came during the post-reset clear, and the mask is built from them a
  // cycle later. Both are steady from R+4 until the buffer is released.
  wire chg_buf_gclk;

  asl_cg u_buf_cg (
      .clk    (clk),
      .en     (chg_cmt_load_q),
      .test_en(1'b0),
      .gclk   (chg_buf_gclk)
  );

  reg [TABLE_W-1:0] chg_buf_slots_q;
  reg [ASL_UPLINKS-1:0] chg_buf_mask_q;
  reg [TABLE_W-1:0] chg_sh_slots;
  reg [ASL_UPLINKS-1:0] chg_buf_build;

  integer k;

  always @(*) begin
    for (k = 0; k < ASL_MEM_MACROS; k = k + 1) begin
      chg_sh_slots[k*SLOTS_W+:SLOTS_W] = chg_sh_rdata[k*ASL_MEM_WORD_W+:SLOTS_W];
    end
  end

  always @(posedge chg_buf_gclk) begin
    chg_buf_slots_q <= chg_cmt_zero_q ? {TABLE_W{1'b0}} : chg_sh_slots;
  end

  always @(*) begin
    chg_buf_build = {ASL_UPLINKS{1'b0}};
    for (k = 0; k < ASL_SLOTS; k = k + 1) begin
      chg_buf_build[chg_buf_slots_q[k*ASL_UPLINK_W+:ASL_UPLINK_W]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (chg_cmt_build_q) chg_buf_mask_q <= chg_buf_build;
  end

  // ---------------------------------------------------------------- lanes
  genvar lane;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_lane
      asl_chg_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .chg_snap(chg_snap_q),
          .chg_weight_s10(chg_weight_s10),
          .chg_weight_s14(chg_weight_s14),
          .lane_mem_valid_s8(lane_mem_valid_s8[lane]),
          .lane_group_s8(lane_group_s8[lane*ASL_GROUP_W+:ASL_GROUP_W]),
          .lane_slot_s8(lane_slot_s8[lane*ASL_SLOT_W+:ASL_SLOT_W]),
          .lane_div_s8(lane_div_s8[lane*ASL_DIV_W+:ASL_DIV_W]),
          .chg_grp_valid(chg_grp_valid_q),
          .chg_serve_q(chg_serve_q),
          .chg_buf_group_q(chg_cmt_group_q),
          .chg_buf_slots_q(chg_buf_slots_q),
          .chg_buf_mask_q(chg_buf_mask_q),
          .chg_wr_pend(chg_wr_pend[lane*ASL_MEM_MACROS+:ASL_MEM_MACROS]),
          .chg_wr_done(chg_wr_done[lane*ASL_MEM_MACROS+:ASL_MEM_MACROS]),
          .chg_live_s10(chg_live_s10[lane*ASL_UPLINKS+:ASL_UPLINKS]),
          .chg_mask_s15(chg_mask_s15[lane*ASL_UPLINKS+:ASL_UPLINKS]),
          .chg_hash_path_s15(chg_hash_path_s15[lane*ASL_UPLINK_W+:ASL_UPLINK_W]),
          .chg_hash_kind_s15(chg_hash_kind_s15[lane*ASL_KIND_W+:ASL_KIND_W]),
          .chg_grp_ok_s15(chg_grp_ok_s15[lane]),
          .chg_walk_s15(chg_walk_s15[lane*ASL_UPLINKS+:ASL_UPLINKS]),
          .flt_settled(flt_settled[lane])
      );
    end
  endgenerate

endmodule
