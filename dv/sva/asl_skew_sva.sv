// ============================================================================
// asl_skew_sva.sv : bound assertions for the skew measurement
// ============================================================================

module asl_skew_sva (
    clk,
    rst_n,
    csr_skew_en,
    age_tbl_clear,
    fbrx_st_valid,
    skew_turn_q,
    skew_lane_s0,
    skew_sample_s0,
    skew_read_s0,
    skew_valid_s1,
    skew_read_s1,
    skew_fwd_near_s1,
    skew_fwd_far_s1,
    skew_leaf_s1,
    skew_usable_s1,
    skew_same_s1,
    skew_old_num_s1,
    skew_num_s1,
    skew_class_count_s1,
    skew_need_s1,
    skew_valid_s2,
    skew_leaf_s2,
    skew_clr_write,
    skew_clr_wait_q,
    skew_clr_row_q,
    skew_res_valid,
    skew_res_leaf,
    skew_ev_sample,
    skew_ev_skip,
    skew_ev_result,
    skew_ev_perr
);

  `include "asl_defs.vh"

  localparam LANE_W = 2;
  localparam ROW_W = 7;
  localparam CLR_WAIT_W = 3;

  input logic clk;
  input logic rst_n;
  input logic csr_skew_en;
  input logic age_tbl_clear;
  input logic [ASL_LANES-1:0] fbrx_st_valid;
  input logic [LANE_W-1:0] skew_turn_q;
  input logic [LANE_W-1:0] skew_lane_s0;
  input logic skew_sample_s0;
  input logic skew_read_s0;
  input logic skew_valid_s1;
  input logic skew_read_s1;
  input logic skew_fwd_near_s1;
  input logic skew_fwd_far_s1;
  input logic [ASL_LEAF_W-1:0] skew_leaf_s1;
  input logic skew_usable_s1;
  input logic skew_same_s1;
  input logic [ASL_SKEW_WNUM_W-1:0] skew_old_num_s1;
  input logic [ASL_SKEW_WNUM_W-1:0] skew_num_s1;
  input logic [3:0] skew_class_count_s1;
  input logic [ASL_SKEW_CLASSES_W-1:0] skew_need_s1;
  input logic skew_valid_s2;
  input logic [ASL_LEAF_W-1:0] skew_leaf_s2;
  input logic skew_clr_write;
  input logic [CLR_WAIT_W-1:0] skew_clr_wait_q;
  input logic [ROW_W-1:0] skew_clr_row_q;
  input logic skew_res_valid;
  input logic [ASL_LEAF_W-1:0] skew_res_leaf;
  input logic skew_ev_sample;
  input logic [2:0] skew_ev_skip;
  input logic skew_ev_result;
  input logic skew_ev_perr;

  wire [ASL_LANES-1:0] cand = fbrx_st_valid & {ASL_LANES{csr_skew_en}};

  // lanes passed over on the way from the turn lane to the chosen one
  function automatic logic passed_over(input logic [ASL_LANES-1:0] valid,
                                       input logic [LANE_W-1:0] turn,
                                       input logic [LANE_W-1:0] lane);
    logic [LANE_W-1:0] span;
    logic any;
    span = lane - turn;
    any  = 1'b0;
    for (int step = 0; step < ASL_LANES; step++) begin
      if (step < span) any |= valid[LANE_W'(turn+step)];
    end
    return any;
  endfunction

  // ---------------------------------------------------------------- lane choice
  a_sample_has_stamp :
  assert property (@(posedge clk) disable iff (!rst_n) skew_sample_s0 |-> cand[skew_lane_s0]);

  a_sample_nearest :
  assert property (@(posedge clk) disable iff (!rst_n) skew_sample_s0 |-> !passed_over(
      cand, skew_turn_q, skew_lane_s0
  ));

  a_sample_none_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) age_tbl_clear |-> !skew_sample_s0);

  a_sample_when_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cand != '0) && !age_tbl_clear |-> skew_sample_s0);

  a_turn_moves :
  assert property (@(posedge clk) disable iff (!rst_n) skew_sample_s0 |=> skew_turn_q == $past(
      skew_lane_s0
  ) + 1'b1);

  a_turn_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !skew_sample_s0 |=> skew_turn_q == $past(
      skew_turn_q
  ));

  // Every stamp taken while SKEW_EN is set is either measured or skipped.
  a_stamps_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> 3'(skew_ev_sample) + skew_ev_skip == 3'($countones(
      $past(cand)
  )));

  a_sample_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> skew_ev_sample == $past(
      skew_sample_s0
  ));

  // ---------------------------------------------------------------- stage valids
  // The history is kept in the checker from reset, so a stage valid that
  // holds no sample measured since reset is caught in the first cycle.
  logic [1:2] sample_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sample_hist_q <= '0;
    else sample_hist_q <= {skew_sample_s0, sample_hist_q[1]};
  end

  a_stage_valids :
  assert property (@(posedge clk) disable iff (!rst_n)
      skew_valid_s1 == sample_hist_q[1] && skew_valid_s2 == sample_hist_q[2]);

  // ---------------------------------------------------------------- forwarding
  a_fwd_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {skew_read_s1, skew_fwd_near_s1, skew_fwd_far_s1}
  ));

  a_fwd_source_of_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      skew_valid_s1 == (skew_read_s1 | skew_fwd_near_s1 | skew_fwd_far_s1));

  a_fwd_near_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      skew_fwd_near_s1 |-> skew_valid_s2 && skew_leaf_s2 == skew_leaf_s1);

  a_fwd_far_match :
  assert property (@(posedge clk) disable iff (!rst_n) skew_fwd_far_s1 |-> $past(
      skew_valid_s2
  ) && $past(
      skew_leaf_s2
  ) == skew_leaf_s1 && !(skew_valid_s2 && skew_leaf_s2 == skew_leaf_s1));

  // A sample that reads the macro has no write of its leaf still on the way.
  a_read_is_current :
  assert property (@(posedge clk) disable iff (!rst_n) skew_read_s1 && $past(
      rst_n
  ) |-> !(skew_valid_s2 && skew_leaf_s2 == skew_leaf_s1) && !($past(
      skew_valid_s2
  ) && $past(
      skew_leaf_s2
  ) == skew_leaf_s1));

  // ---------------------------------------------------------------- init clear
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      skew_clr_write |-> !skew_valid_s2 && !skew_read_s0);

  a_clear_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) age_tbl_clear |-> !skew_read_s0);

  // The clear ends on the last row, so every row was written once.
  a_clear_complete :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      age_tbl_clear
  ) |-> $past(
      skew_clr_write
  ) && $past(
      skew_clr_row_q
  ) == '1);

  // ---------------------------------------------------------------- results
  a_result_finished :
  assert property (@(posedge clk) disable iff (!rst_n) skew_res_valid |-> $past(
      skew_valid_s1 && skew_usable_s1 && !skew_same_s1
  ));

  a_result_last_window :
  assert property (@(posedge clk) disable iff (!rst_n) skew_res_valid |-> $past(
      skew_old_num_s1 + 1'b1 == skew_num_s1
  ));

  a_result_classes :
  assert property (@(posedge clk) disable iff (!rst_n) skew_res_valid |-> $past(
      skew_class_count_s1 >= skew_need_s1
  ));

  a_result_leaf :
  assert property (@(posedge clk) disable iff (!rst_n)
      skew_res_valid |-> skew_valid_s2 && skew_res_leaf == skew_leaf_s2);

  a_result_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> skew_ev_result == $past(
      skew_res_valid
  ));

  a_perr_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) skew_ev_perr |-> $past(skew_read_s1));

endmodule

bind asl_skew asl_skew_sva u_skew_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_skew_en        (csr_skew_en),
    .age_tbl_clear      (age_tbl_clear),
    .fbrx_st_valid      (fbrx_st_valid),
    .skew_turn_q        (skew_turn_q),
    .skew_lane_s0       (skew_lane_s0),
    .skew_sample_s0     (skew_sample_s0),
    .skew_read_s0       (skew_read_s0),
    .skew_valid_s1      (skew_valid_s1),
    .skew_read_s1       (skew_read_s1),
    .skew_fwd_near_s1   (skew_fwd_near_s1),
    .skew_fwd_far_s1    (skew_fwd_far_s1),
    .skew_leaf_s1       (skew_leaf_s1),
    .skew_usable_s1     (skew_usable_s1),
    .skew_same_s1       (skew_same_s1),
    .skew_old_num_s1    (skew_old_num_s1),
    .skew_num_s1        (skew_num_s1),
    .skew_class_count_s1(skew_class_count_s1),
    .skew_need_s1       (skew_need_s1),
    .skew_valid_s2      (skew_valid_s2),
    .skew_leaf_s2       (skew_leaf_s2),
    .skew_clr_write     (skew_clr_write),
    .skew_clr_wait_q    (skew_clr_wait_q),
    .skew_clr_row_q     (skew_clr_row_q),
    .skew_res_valid     (skew_res_valid),
    .skew_res_leaf      (skew_res_leaf),
    .skew_ev_sample     (skew_ev_sample),
    .skew_ev_skip       (skew_ev_skip),
    .skew_ev_result     (skew_ev_result),
    .skew_ev_perr       (skew_ev_perr)
);
