// ============================================================================
// asl_gap_sva.sv : bound assertions for the adaptive gap unit
// ============================================================================

module asl_gap_sva (
    clk,
    rst_n,
    gap_clear,
    gap_clear_q,
    fbrx_rp_valid,
    queue_first,
    queue_count,
    key0,
    key1,
    key2,
    key3,
    gap_wr_valid,
    gap_wen,
    gap_wr_col,
    gap_wmask,
    gap_lane_drop,
    gap_ev_drop,
    gap_fresh,
    lane_valid_s1,
    read_valid_s2,
    read_min_s2,
    read_margin_s2,
    read_adapt_s2,
    gap_use_s3,
    gap_value_s3,
    info_gap_s2,
    info_min_s2,
    gap_info
);

  `include "asl_defs.vh"

  localparam int KEY_W = ASL_LEAF_W;
  localparam int QUEUE = ASL_GAP_QUEUE;

  input logic clk;
  input logic rst_n;
  input logic gap_clear;
  input logic gap_clear_q;
  input logic [ASL_LANES-1:0] fbrx_rp_valid;
  input logic [1:0] queue_first;
  input logic [2:0] queue_count;
  input logic [KEY_W-1:0] key0;
  input logic [KEY_W-1:0] key1;
  input logic [KEY_W-1:0] key2;
  input logic [KEY_W-1:0] key3;
  input logic gap_wr_valid;
  input logic gap_wen;
  input logic [2:0] gap_wr_col;
  input logic [63:0] gap_wmask;
  input logic [ASL_LANES-1:0] gap_lane_drop;
  input logic [2:0] gap_ev_drop;
  input logic [ASL_LEAVES-1:0] gap_fresh;
  input logic [ASL_LANES-1:0] lane_valid_s1;
  input logic [ASL_LANES-1:0] read_valid_s2;
  input logic [ASL_LANES*ASL_TS_W-1:0] read_min_s2;
  input logic [ASL_LANES*ASL_TS_W-1:0] read_margin_s2;
  input logic [ASL_LANES-1:0] read_adapt_s2;
  input logic [ASL_LANES-1:0] gap_use_s3;
  input logic [ASL_LANES*ASL_TS_W-1:0] gap_value_s3;
  input logic [ASL_TS_W-1:0] info_gap_s2;
  input logic [ASL_TS_W-1:0] info_min_s2;
  input logic [31:0] gap_info;

  logic [QUEUE-1:0][KEY_W-1:0] keys;
  logic [QUEUE-1:0] waiting;
  logic [QUEUE-1:0][1:0] offset;

  always_comb begin
    keys[0] = key0;
    keys[1] = key1;
    keys[2] = key2;
    keys[3] = key3;
    for (int slot = 0; slot < QUEUE; slot++) begin
      offset[slot]  = 2'(slot) - queue_first;
      waiting[slot] = !gap_clear_q && {1'b0, offset[slot]} < queue_count;
    end
  end

  // Previous-cycle copies, kept in flops rather than taken with $past,
  // because the simulator samples some combinational terms after the edge.
  logic [QUEUE-1:0][KEY_W-1:0] keys_q;
  logic [QUEUE-1:0][1:0] offset_q;
  logic [ASL_LANES-1:0] drop_q;
  logic [ASL_LANES-1:0] report_q;
  logic [2:0] count_q;
  logic clear_q;
  logic held_q;
  logic write_q;
  logic live_q;

  always_ff @(posedge clk) begin
    keys_q   <= keys;
    offset_q <= offset;
    drop_q   <= gap_lane_drop;
    report_q <= fbrx_rp_valid;
    count_q  <= queue_count;
    clear_q  <= gap_clear;
    held_q   <= gap_clear_q;
    write_q  <= gap_wr_valid;
    live_q   <= rst_n;
  end

  // ---------------------------------------------------------------- occupancy
  // The clear of a cycle acts from the flop in the next one, where the queue
  // reads as empty and takes only that cycle's reports.
  a_clear_flop :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> gap_clear_q == clear_q);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'(QUEUE));

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q && held_q |-> queue_first == '0 && queue_count <= 3'($countones(
      report_q
  )));

  a_clear_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) gap_clear_q |-> !gap_wr_valid);

  // The queue never holds, so a waiting report is written in every cycle
  // that does not follow a clear.
  a_write_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      gap_wr_valid == (queue_count != '0 && !gap_clear_q));

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q && !held_q |-> queue_count <= count_q - 3'(write_q) + 3'($countones(
      report_q
  )));

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      gap_lane_drop != '0 |=> queue_count == 3'(QUEUE));

  a_drop_only_report :
  assert property (@(posedge clk) disable iff (!rst_n) (gap_lane_drop & ~fbrx_rp_valid) == '0);

  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q |-> gap_ev_drop == (clear_q ? 3'd0 : 3'($countones(
      drop_q
  ))));

  // ---------------------------------------------------------------- order
  // A waiting report stays in its slot with its leaf until it is the oldest
  // and written, and no two waiting reports share a leaf.
  generate
    for (genvar a = 0; a < QUEUE; a++) begin : g_a
      a_slot_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting[a] && !gap_clear && !(gap_wr_valid && offset[a] == 2'd0)
          |=> waiting[a] && keys[a] == keys_q[a] && offset[a] == offset_q[a] - 2'(write_q));

      for (genvar b = a + 1; b < QUEUE; b++) begin : g_b
        a_unique_leaf :
        assert property (@(posedge clk) disable iff (!rst_n)
            waiting[a] && waiting[b] |-> keys[a] != keys[b]);
      end
    end
  endgenerate

  // ---------------------------------------------------------------- table writes
  // A head write in a clear cycle leaves the tables as they were.
  a_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) gap_wen == (gap_wr_valid && !gap_clear));

  a_write_one_byte :
  assert property (@(posedge clk) disable iff (!rst_n)
      gap_wen |-> gap_wmask == 64'hFF << (8 * gap_wr_col));

  // ---------------------------------------------------------------- freshness
  a_clear_stale :
  assert property (@(posedge clk) disable iff (!rst_n) live_q && held_q |-> gap_fresh == '0);

  // ---------------------------------------------------------------- gap values
  // The adaptive value is at least GAP_MIN, or the margin when larger. The
  // saturation value is the largest that 12 bits hold.
  generate
    for (genvar lane = 0; lane < ASL_LANES; lane++) begin : g_lane
      logic [ASL_TS_W-1:0] min_q, margin_q, floor_q;

      always_ff @(posedge clk) begin
        min_q    <= read_min_s2[lane*ASL_TS_W+:ASL_TS_W];
        margin_q <= read_margin_s2[lane*ASL_TS_W+:ASL_TS_W];
      end

      assign floor_q = min_q > margin_q ? min_q : margin_q;

      a_value_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_valid_s2[lane] |=> gap_value_s3[lane*ASL_TS_W+:ASL_TS_W] >= floor_q)
      else
        $error(
            "lane %0d gap value %0d below floor %0d",
            lane,
            gap_value_s3[lane*ASL_TS_W+:ASL_TS_W],
            floor_q
        );

      // Every leaf reads as stale in the cycle after a clear.
      a_clear_read_stale :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_valid_s1[lane] && gap_clear_q |=> ##1 !gap_use_s3[lane]);

      a_use_needs_adapt :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_valid_s2[lane] && !read_adapt_s2[lane] |=> !gap_use_s3[lane]);
    end
  endgenerate

  // ---------------------------------------------------------------- register read
  a_info_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      gap_info[31:24] == '0 && !gap_info[11] && gap_info[23:12] <= info_gap_s2
      && (gap_info[23:12] == info_gap_s2 || gap_info[23:12] >= info_min_s2));

endmodule

bind asl_gap asl_gap_sva u_gap_sva (
    .clk(clk),
    .rst_n(rst_n),
    .gap_clear(gap_clear),
    .gap_clear_q(gap_clear_q),
    .fbrx_rp_valid(fbrx_rp_valid),
    .queue_first(u_queue.gap_first_q),
    .queue_count(u_queue.gap_count_q),
    .key0(u_queue.gap_key_q[0]),
    .key1(u_queue.gap_key_q[1]),
    .key2(u_queue.gap_key_q[2]),
    .key3(u_queue.gap_key_q[3]),
    .gap_wr_valid(gap_wr_valid),
    .gap_wen(gap_wen),
    .gap_wr_col(gap_wr_col),
    .gap_wmask(gap_wmask),
    .gap_lane_drop(gap_lane_drop),
    .gap_ev_drop(gap_ev_drop),
    .gap_fresh(gap_fresh),
    .lane_valid_s1(lane_valid_s1),
    .read_valid_s2({
      g_lane[3].u_read.gap_valid_s2,
      g_lane[2].u_read.gap_valid_s2,
      g_lane[1].u_read.gap_valid_s2,
      g_lane[0].u_read.gap_valid_s2
    }),
    .read_min_s2({
      g_lane[3].u_read.gap_min_s2,
      g_lane[2].u_read.gap_min_s2,
      g_lane[1].u_read.gap_min_s2,
      g_lane[0].u_read.gap_min_s2
    }),
    .read_margin_s2({
      g_lane[3].u_read.gap_margin_s2,
      g_lane[2].u_read.gap_margin_s2,
      g_lane[1].u_read.gap_margin_s2,
      g_lane[0].u_read.gap_margin_s2
    }),
    .read_adapt_s2({
      g_lane[3].u_read.gap_adapt_s2,
      g_lane[2].u_read.gap_adapt_s2,
      g_lane[1].u_read.gap_adapt_s2,
      g_lane[0].u_read.gap_adapt_s2
    }),
    .gap_use_s3(gap_use_s3),
    .gap_value_s3(gap_value_s3),
    .info_gap_s2(u_info.gap_gap_s2),
    .info_min_s2(u_info.gap_min_s2),
    .gap_info(gap_info)
);
