// ============================================================================
// asl_chg_sva.sv : bound checkers for the group tables
// ============================================================================

module asl_chg_sva (
    input wire         clk,
    input wire         rst_n,
    input wire         csr_win_req,
    input wire         csr_win_write,
    input wire [  7:0] csr_win_group,
    input wire [  5:0] csr_win_quad,
    input wire [ 31:0] csr_win_wdata,
    input wire [  3:0] csr_win_strb,
    input wire         chg_win_ack,
    input wire         chg_clr_busy_q,
    input wire         chg_cmt_rd_now,
    input wire         chg_win_start,
    input wire         chg_win_wr_now,
    input wire         chg_cmd,
    input wire         chg_cmt_busy_q,
    input wire         chg_cmt_wait_q,
    input wire         chg_cmt_load_q,
    input wire         chg_cmt_build_q,
    input wire         chg_cmt_rd_pend_q,
    input wire         chg_switch,
    input wire         chg_serve_q,
    input wire         chg_ev_q,
    input wire         chg_ev_wait_q,
    input wire [ 31:0] chg_done_q,
    input wire [ 31:0] chg_wr_done,
    input wire [255:0] chg_grp_valid_q,
    input wire         chg_commit_busy
);

  // ---------------------------------------------------------------- window wait
  // Outside the post-reset clear a window access is acknowledged within four
  // cycles, and the clear itself ends within 300 cycles of reset.
  reg [8:0] win_wait_q;
  reg [8:0] clr_cycles_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wait_q   <= 9'd0;
      clr_cycles_q <= 9'd0;
    end else begin
      if (csr_win_req && !chg_win_ack && !chg_clr_busy_q) win_wait_q <= win_wait_q + 9'd1;
      else win_wait_q <= 9'd0;
      if (chg_clr_busy_q && clr_cycles_q != 9'h1ff) clr_cycles_q <= clr_cycles_q + 9'd1;
    end
  end

  a_win_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) win_wait_q <= 9'd4);

  a_clear_bound :
  assert property (@(posedge clk) disable iff (!rst_n) clr_cycles_q <= 9'd300);

  // ---------------------------------------------------------------- window handshake
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) chg_win_ack |=> !chg_win_ack);

  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) chg_win_ack |-> csr_win_req);

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_win_req && !chg_win_ack |=> csr_win_req && $stable(
      csr_win_write
  ) && $stable(
      csr_win_group
  ) && $stable(
      csr_win_quad
  ) && $stable(
      csr_win_wdata
  ) && $stable(
      csr_win_strb
  ));

  // ---------------------------------------------------------------- shadow port
  a_shadow_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {chg_clr_busy_q, chg_cmt_rd_now, chg_win_start, chg_win_wr_now}
  ));

  // ---------------------------------------------------------------- commit sequence
  a_busy_from_request :
  assert property (@(posedge clk) disable iff (!rst_n) chg_cmd |-> chg_commit_busy);

  a_busy_through_switch :
  assert property (@(posedge clk) disable iff (!rst_n) chg_cmt_wait_q |-> chg_cmt_busy_q);

  a_buffer_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_switch |-> !chg_cmt_load_q && !chg_cmt_build_q && !chg_cmt_rd_pend_q);

  a_serve_after_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_serve_q |-> chg_cmt_busy_q && !chg_cmt_wait_q);

  a_replica_write_window :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_wr_done != 32'd0) |-> chg_serve_q);

  a_replica_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_wr_done & chg_done_q) == 32'd0);

  a_wait_while_serving :
  assert property (@(posedge clk) disable iff (!rst_n) chg_ev_wait_q |-> $past(chg_serve_q));

  a_event_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) chg_ev_q |-> $fell(chg_cmt_busy_q));

  a_release_event :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(chg_cmt_busy_q) |-> chg_ev_q);

  a_valid_only_at_switch :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      chg_switch
  ) |-> $stable(
      chg_grp_valid_q
  ));

endmodule

module asl_chg_lane_sva (
    input wire          clk,
    input wire          rst_n,
    input wire [   7:0] lane_group_s8,
    input wire [   2:0] chg_macro_s8,
    input wire          chg_reuse_s8,
    input wire          chg_reuse_s9,
    input wire [   7:0] chg_rd_en_s8,
    input wire [ 511:0] chg_bank_word_s9,
    input wire [ 255:0] chg_word_s9,
    input wire [   7:0] chg_wr_pend,
    input wire [   7:0] chg_wr_done,
    input wire [   7:0] chg_buf_group_q,
    input wire          chg_serve_q,
    input wire [  63:0] chg_live_s15,
    input wire [  63:0] chg_mask_s15,
    input wire [   5:0] chg_hash_path_s15,
    input wire [   2:0] chg_hash_kind_s15,
    input wire          chg_grp_ok_s15
);

  localparam [2:0] KIND_HASH = 3'd2;
  localparam [2:0] KIND_REMAP = 3'd3;
  localparam [2:0] KIND_NOPATH = 3'd4;

  // ---------------------------------------------------------------- replica ports
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chg_rd_en_s8));

  a_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_rd_en_s8 & chg_wr_done) == 8'd0);

  a_write_while_serving :
  assert property (@(posedge clk) disable iff (!rst_n) (chg_wr_done != 8'd0) |-> chg_serve_q);

  // ---------------------------------------------------------------- word reuse
  // The checker records the address of the lane's last replica read, the word
  // its bank returns a cycle later, and any replica write to that address
  // since the read.
  reg          last_valid_q;
  reg          last_written_q;
  reg          last_data_q;
  reg  [  7:0] last_group_q;
  reg  [  2:0] last_macro_q;
  reg  [255:0] last_word_q;

  wire         last_write_now = chg_wr_done[last_macro_q] && chg_buf_group_q == last_group_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q   <= 1'b0;
      last_written_q <= 1'b0;
      last_data_q    <= 1'b0;
    end else begin
      last_data_q <= chg_rd_en_s8 != 8'd0;
      if (chg_rd_en_s8 != 8'd0) begin
        last_valid_q   <= 1'b1;
        last_written_q <= 1'b0;
      end else if (last_write_now) begin
        last_written_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (chg_rd_en_s8 != 8'd0) begin
      last_group_q <= lane_group_s8;
      last_macro_q <= chg_macro_s8;
    end
    if (last_data_q) last_word_q <= chg_bank_word_s9[256*last_macro_q[2]+:256];
  end

  a_reuse_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_reuse_s8 |-> last_valid_q && lane_group_s8 == last_group_q
      && chg_macro_s8 == last_macro_q);

  a_reuse_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_reuse_s8 |-> !last_written_q && !last_write_now);

  a_reuse_word :
  assert property (@(posedge clk) disable iff (!rst_n) chg_reuse_s9 |-> chg_word_s9 == last_word_q);

  a_reuse_frees_macros :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_reuse_s8 |-> chg_rd_en_s8 == 8'd0 && chg_wr_done == chg_wr_pend);

  // ---------------------------------------------------------------- hash path
  a_kind_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_hash_kind_s15 == KIND_HASH || chg_hash_kind_s15 == KIND_REMAP
      || chg_hash_kind_s15 == KIND_NOPATH);

  a_nopath_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_hash_kind_s15 == KIND_NOPATH |-> chg_hash_path_s15 == 6'd0);

  a_path_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_grp_ok_s15 && chg_hash_kind_s15 != KIND_NOPATH |-> chg_live_s15[chg_hash_path_s15]);

  a_nopath_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_grp_ok_s15 && chg_hash_kind_s15 == KIND_NOPATH |-> chg_live_s15 == 64'd0);

  // live and mask hold no reset, so only reads of committed groups are checked
  a_live_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_grp_ok_s15 |-> (chg_live_s15 & ~chg_mask_s15) == 64'd0);

endmodule

module asl_chg_kth_sva #(
    parameter PATHS = 64
) (
    input wire                     clk,
    input wire [        PATHS-1:0] chg_live_s13,
    input wire [$clog2(PATHS)-1:0] chg_rank_s13,
    input wire [$clog2(PATHS)-1:0] chg_path_s14,
    input wire                     chg_found_s14
);

  // ---------------------------------------------------------------- reference select
  reg primed = 1'b0;
  reg [PATHS-1:0] live_q;
  reg [$clog2(PATHS)-1:0] rank_q;

  always @(posedge clk) begin
    primed <= 1'b1;
    live_q <= chg_live_s13;
    rank_q <= chg_rank_s13;
  end

  function automatic integer ones_below(input [PATHS-1:0] live, input integer top);
    integer i;
    begin
      ones_below = 0;
      for (i = 0; i < top; i = i + 1) ones_below = ones_below + live[i];
    end
  endfunction

  wire in_range = int'(rank_q) < ones_below(live_q, PATHS);

  a_found :
  assert property (@(posedge clk) primed |-> chg_found_s14 == in_range);

  a_kth_live :
  assert property (@(posedge clk) primed && in_range |-> live_q[chg_path_s14] && ones_below(
      live_q, int'(chg_path_s14)
  ) == int'(rank_q));

endmodule

module asl_chg_mod_sva #(
    parameter PATHS = 64
) (
    input wire                       clk,
    input wire [               15:0] chg_div_s11,
    input wire [$clog2(PATHS+1)-1:0] chg_count_s11,
    input wire [  $clog2(PATHS)-1:0] chg_rank_s13
);

  // ---------------------------------------------------------------- reference remainder
  reg [1:0] primed = 2'b00;
  reg [15:0] div_q[0:1];
  reg [$clog2(PATHS+1)-1:0] count_q[0:1];

  always @(posedge clk) begin
    primed <= {primed[0], 1'b1};
    div_q[0] <= chg_div_s11;
    div_q[1] <= div_q[0];
    count_q[0] <= chg_count_s11;
    count_q[1] <= count_q[0];
  end

  a_remainder :
  assert property (@(posedge clk) primed[1] && count_q[1] != 0 && count_q[1] <= PATHS |->
      int'(chg_rank_s13) == int'(div_q[1]) % int'(count_q[1]));

endmodule

// ---------------------------------------------------------------- binds
bind asl_chg asl_chg_sva u_chg_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .csr_win_req      (csr_win_req),
    .csr_win_write    (csr_win_write),
    .csr_win_group    (csr_win_group),
    .csr_win_quad     (csr_win_quad),
    .csr_win_wdata    (csr_win_wdata),
    .csr_win_strb     (csr_win_strb),
    .chg_win_ack      (chg_win_ack),
    .chg_clr_busy_q   (chg_clr_busy_q),
    .chg_cmt_rd_now   (chg_cmt_rd_now),
    .chg_win_start    (chg_win_start),
    .chg_win_wr_now   (chg_win_wr_now),
    .chg_cmd          (chg_cmd),
    .chg_cmt_busy_q   (chg_cmt_busy_q),
    .chg_cmt_wait_q   (chg_cmt_wait_q),
    .chg_cmt_load_q   (chg_cmt_load_q),
    .chg_cmt_build_q  (chg_cmt_build_q),
    .chg_cmt_rd_pend_q(chg_cmt_rd_pend_q),
    .chg_switch       (chg_switch),
    .chg_serve_q      (chg_serve_q),
    .chg_ev_q         (chg_ev_q),
    .chg_ev_wait_q    (chg_ev_wait_q),
    .chg_done_q       (chg_done_q),
    .chg_wr_done      (chg_wr_done),
    .chg_grp_valid_q  (chg_grp_valid_q),
    .chg_commit_busy  (chg_commit_busy)
);

bind asl_chg_lane asl_chg_lane_sva u_lane_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .lane_group_s8    (lane_group_s8),
    .chg_macro_s8     (chg_macro_s8),
    .chg_reuse_s8     (chg_reuse_s8),
    .chg_reuse_s9     (chg_reuse_s9),
    .chg_rd_en_s8     (chg_rd_en_s8),
    .chg_bank_word_s9 (chg_bank_word_s9),
    .chg_word_s9      (chg_word_s9),
    .chg_wr_pend      (chg_wr_pend),
    .chg_wr_done      (chg_wr_done),
    .chg_buf_group_q  (chg_buf_group_q),
    .chg_serve_q      (chg_serve_q),
    .chg_live_s15     (chg_live_s15),
    .chg_mask_s15     (chg_mask_s15),
    .chg_hash_path_s15(chg_hash_path_s15),
    .chg_hash_kind_s15(chg_hash_kind_s15),
    .chg_grp_ok_s15   (chg_grp_ok_s15)
);

bind asl_chg_kth asl_chg_kth_sva #(
    .PATHS(PATHS)
) u_kth_sva (
    .clk          (clk),
    .chg_live_s13 (chg_live_s13),
    .chg_rank_s13 (chg_rank_s13),
    .chg_path_s14 (chg_path_s14),
    .chg_found_s14(chg_found_s14)
);

bind asl_chg_mod asl_chg_mod_sva #(
    .PATHS(PATHS)
) u_mod_sva (
    .clk          (clk),
    .chg_div_s11  (chg_div_s11),
    .chg_count_s11(chg_count_s11),
    .chg_rank_s13 (chg_rank_s13)
);
