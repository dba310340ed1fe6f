// ============================================================================
// asl_ctb_queue.v : merging write queue of one column macro
// ============================================================================

module asl_ctb_queue (
    clk,
    rst_n,
    ctb_flush_q,
    ctb_hold,
    ctb_lane_hit,
    ctb_lane_row,
    ctb_lane_path,
    ctb_lane_value,
    ctb_lane_same,
    ctb_head_valid,
    ctb_head_row,
    ctb_head_path,
    ctb_head_value,
    ctb_lane_drop,
    ctb_wait_valid,
    ctb_wait_key
);

  `include "asl_defs.vh"

  parameter VALUE_W = ASL_RMT_STAMP_W + ASL_METRIC_W;

  // ---------------------------------------------------------------- local sizes
  localparam PATH_W = 3;
  localparam KEY_W = ASL_CTB_ROW_W + PATH_W;
  localparam SLOT_W = 2;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] FULL = ASL_CTB_QUEUE;
  // lane pair (l, j) with j < l at bit l*(l-1)/2 + j
  localparam PAIRS = ASL_LANES * (ASL_LANES - 1) / 2;

  input wire clk;
  input wire rst_n;
  input wire ctb_flush_q;
  input wire ctb_hold;
  input wire [ASL_LANES-1:0] ctb_lane_hit;
  input wire [ASL_LANES*ASL_CTB_ROW_W-1:0] ctb_lane_row;
  input wire [ASL_LANES*PATH_W-1:0] ctb_lane_path;
  input wire [ASL_LANES*VALUE_W-1:0] ctb_lane_value;
  input wire [PAIRS-1:0] ctb_lane_same;
  output wire ctb_head_valid;
  output wire [ASL_CTB_ROW_W-1:0] ctb_head_row;
  output wire [PATH_W-1:0] ctb_head_path;
  output wire [VALUE_W-1:0] ctb_head_value;
  output wire [ASL_LANES-1:0] ctb_lane_drop;
  output wire [ASL_CTB_QUEUE-1:0] ctb_wait_valid;
  output wire [ASL_CTB_QUEUE*KEY_W-1:0] ctb_wait_key;

  // ---------------------------------------------------------------- slots
  // Slots form a ring. Slot ctb_first_q is the oldest and ctb_count_q slots wait.
  reg [KEY_W-1:0] ctb_key_q[0:ASL_CTB_QUEUE-1];
  reg [VALUE_W-1:0] ctb_value_q[0:ASL_CTB_QUEUE-1];
  reg [SLOT_W-1:0] ctb_first_q;
  reg [COUNT_W-1:0] ctb_count_q;

  // ---------------------------------------------------------------- head write
  // A held head waits while another writer owns the macro's write port. The
  // flush is left out of the merge below and acts only on the registers and
  // the head write, so that it does not run through the lane logic.
  wire ctb_pop = (ctb_count_q != {COUNT_W{1'b0}}) & ~ctb_hold;
  reg [KEY_W-1:0] ctb_first_key;
  reg [VALUE_W-1:0] ctb_first_value;
  integer head_slot;

  always @(*) begin
    ctb_first_key   = {KEY_W{1'b0}};
    ctb_first_value = {VALUE_W{1'b0}};
    for (head_slot = 0; head_slot < ASL_CTB_QUEUE; head_slot = head_slot + 1) begin
      if (ctb_first_q == head_slot[SLOT_W-1:0]) begin
        ctb_first_key   = ctb_first_key | ctb_key_q[head_slot];
        ctb_first_value = ctb_first_value | ctb_value_q[head_slot];
      end
    end
  end

  assign ctb_head_valid = ctb_pop & ~ctb_flush_q;
  assign ctb_head_row   = ctb_first_key[PATH_W+:ASL_CTB_ROW_W];
  assign ctb_head_path  = ctb_first_key[0+:PATH_W];
  assign ctb_head_value = ctb_first_value;

  wire [COUNT_W-1:0] ctb_count_after_pop = ctb_count_q - {{COUNT_W - 1{1'b0}}, ctb_pop};
  wire [SLOT_W-1:0] ctb_tail = ctb_first_q + ctb_count_q[SLOT_W-1:0];

  // ---------------------------------------------------------------- waiting slots
  // Slots held at the cycle start, and those still waiting after the head
  // write. A free slot takes the new write of its rank from the tail.
  wire [ASL_CTB_QUEUE-1:0] ctb_waiting;
  wire [ASL_CTB_QUEUE*SLOT_W-1:0] ctb_free_rank;

  genvar held;
  generate
    for (held = 0; held < ASL_CTB_QUEUE; held = held + 1) begin : g_held
      wire [SLOT_W-1:0] ctb_held_offset = held[SLOT_W-1:0] - ctb_first_q;

      assign ctb_wait_valid[held] = {1'b0, ctb_held_offset} < ctb_count_q;
      assign ctb_wait_key[held*KEY_W+:KEY_W] = ctb_key_q[held];
      assign ctb_waiting[held] = ctb_wait_valid[held] &
          ~(ctb_pop & (ctb_held_offset == {SLOT_W{1'b0}}));
      assign ctb_free_rank[held*SLOT_W+:SLOT_W] = held[SLOT_W-1:0] - ctb_tail;
    end
  endgenerate

  // ---------------------------------------------------------------- merge
  // Lanes of one key form a group. The group replaces a waiting value, or
  // its first lane takes a free slot when it is a new write, and the last
  // lane of the group leaves its value in the slot. Drops follow from that.
  // Match and target are not gated by the lane's hit, because the new, last
  // and drop terms that use them are.
  reg [KEY_W-1:0] ctb_lane_key[0:ASL_LANES-1];
  reg [ASL_CTB_QUEUE-1:0] ctb_lane_match[0:ASL_LANES-1];
  reg [ASL_CTB_QUEUE-1:0] ctb_lane_fresh[0:ASL_LANES-1];
  reg [ASL_CTB_QUEUE-1:0] ctb_lane_target[0:ASL_LANES-1];
  reg [ASL_LANES-1:0] ctb_lane_new;
  reg [ASL_LANES-1:0] ctb_lane_matched;
  reg [ASL_LANES-1:0] ctb_lane_last;
  reg [SLOT_W-1:0] ctb_rank;
  reg ctb_earlier_same;
  reg ctb_later_same;
  integer slot;
  integer lane;
  integer other;

  always @(*) begin
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      ctb_lane_key[lane] = {
        ctb_lane_row[lane*ASL_CTB_ROW_W+:ASL_CTB_ROW_W], ctb_lane_path[lane*PATH_W+:PATH_W]
      };
      for (slot = 0; slot < ASL_CTB_QUEUE; slot = slot + 1) begin
        ctb_lane_match[lane][slot] = ctb_waiting[slot] & (ctb_key_q[slot] == ctb_lane_key[lane]);
      end
    end

    // first and last lane of each group
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      ctb_earlier_same = 1'b0;
      ctb_later_same   = 1'b0;
      for (other = 0; other < lane; other = other + 1) begin
        ctb_earlier_same = ctb_earlier_same |
            (ctb_lane_hit[other] & ctb_lane_same[lane*(lane-1)/2+other]);
      end
      for (other = lane + 1; other < ASL_LANES; other = other + 1) begin
        ctb_later_same = ctb_later_same |
            (ctb_lane_hit[other] & ctb_lane_same[other*(other-1)/2+lane]);
      end
      ctb_lane_matched[lane] = |ctb_lane_match[lane];
      ctb_lane_new[lane] = ctb_lane_hit[lane] & ~ctb_earlier_same & ~ctb_lane_matched[lane];
      ctb_lane_last[lane] = ctb_lane_hit[lane] & ~ctb_later_same;
    end

    // new writes take free slots in lane order
    ctb_rank = {SLOT_W{1'b0}};
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      for (slot = 0; slot < ASL_CTB_QUEUE; slot = slot + 1) begin
        ctb_lane_fresh[lane][slot] = ctb_lane_new[lane] & ~ctb_waiting[slot] &
            (ctb_free_rank[slot*SLOT_W+:SLOT_W] == ctb_rank);
      end
      ctb_rank = ctb_rank + {{SLOT_W - 1{1'b0}}, ctb_lane_new[lane]};
    end

    // Only the first lane of a group can be new, so the group's fresh slot
    // is an OR over its lanes.
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      ctb_lane_target[lane] = ctb_lane_match[lane] | ctb_lane_fresh[lane];
      for (other = 0; other < lane; other = other + 1) begin
        ctb_lane_target[lane] = ctb_lane_target[lane] | ({ASL_CTB_QUEUE{
            ctb_lane_hit[other] & ctb_lane_same[lane*(lane-1)/2+other]
        }} & ctb_lane_fresh[other]);
      end
    end
  end

  // ---------------------------------------------------------------- drops
  // A group is dropped when it matches no waiting write and the new writes
  // ahead of its first lane fill every free slot. This is the placement
  // above worked out without the slot ranks, to keep the drop shallow.
  wire [31:0] ctb_count_wide = {{32 - COUNT_W{1'b0}}, ctb_count_q};
  reg [ASL_CTB_QUEUE-1:0] ctb_room;
  reg [ASL_LANES-1:0] ctb_full_at;
  reg [ASL_LANES-1:0] ctb_group_full;
  reg ctb_ahead_all;
  reg ctb_first;
  integer room;
  integer ahead;
  integer count;
  integer group;

  always @(*) begin
    // more than room free slots after the head write
    for (room = 0; room < ASL_CTB_QUEUE; room = room + 1) begin
      ctb_room[room] = (ctb_count_wide < ASL_CTB_QUEUE - room) |
          (ctb_pop & (ctb_count_wide == ASL_CTB_QUEUE - room));
    end

    // A lane finds no free slot when some set of k new writes ahead of it
    // meets at most k free slots. Every set is tried at once, so that the
    // lane count adds no carry chain.
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      ctb_full_at[lane] = ~ctb_room[0];
      for (ahead = 1; ahead < (1 << lane); ahead = ahead + 1) begin
        ctb_ahead_all = 1'b1;
        count = 0;
        for (other = 0; other < lane; other = other + 1) begin
          if (ahead[other]) begin
            ctb_ahead_all = ctb_ahead_all & ctb_lane_new[other];
            count = count + 1;
          end
        end
        if (count < ASL_CTB_QUEUE) begin
          ctb_full_at[lane] = ctb_full_at[lane] | (ctb_ahead_all & ~ctb_room[count]);
        end
      end
    end

    // the first lane of each group decides for the group
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      ctb_group_full[lane] = 1'b0;
      for (group = 0; group <= lane; group = group + 1) begin
        if (group == lane) begin
          ctb_first = 1'b1;
        end else begin
          ctb_first = ctb_lane_hit[group] & ctb_lane_same[lane*(lane-1)/2+group];
        end
        for (other = 0; other < group; other = other + 1) begin
          ctb_first = ctb_first & ~(ctb_lane_hit[other] & ctb_lane_same[group*(group-1)/2+other]);
        end
        ctb_group_full[lane] = ctb_group_full[lane] | (ctb_first & ctb_full_at[group]);
      end
    end
  end

  assign ctb_lane_drop = ctb_lane_hit & ~ctb_lane_matched & ctb_group_full;

  // ---------------------------------------------------------------- occupancy
  // New writes fill the free slots and the rest drop, so the count is the
  // sum capped at the queue size. The sum is taken from the new lanes, not
  // from the slots they land in, to keep it off the slot ranks.
  reg [COUNT_W-1:0] ctb_new_count;
  reg [COUNT_W:0] ctb_count_sum;
  reg [COUNT_W-1:0] ctb_count_next;
  integer new_lane;

  always @(*) begin
    ctb_new_count = {COUNT_W{1'b0}};
    for (new_lane = 0; new_lane < ASL_LANES; new_lane = new_lane + 1) begin
      ctb_new_count = ctb_new_count + {{COUNT_W - 1{1'b0}}, ctb_lane_new[new_lane]};
    end
    ctb_count_sum = {1'b0, ctb_count_after_pop} + {1'b0, ctb_new_count};
    if (ctb_count_sum > {1'b0, FULL}) begin
      ctb_count_next = FULL;
    end else begin
      ctb_count_next = ctb_count_sum[COUNT_W-1:0];
    end
  end

  // ---------------------------------------------------------------- slot update
  // At most one last lane aims at a slot, so the lanes are merged by an OR.
  reg [ASL_CTB_QUEUE-1:0] ctb_slot_write;
  reg [KEY_W-1:0] ctb_slot_key[0:ASL_CTB_QUEUE-1];
  reg [VALUE_W-1:0] ctb_slot_value[0:ASL_CTB_QUEUE-1];
  integer fill_slot;
  integer fill_lane;

  always @(*) begin
    for (fill_slot = 0; fill_slot < ASL_CTB_QUEUE; fill_slot = fill_slot + 1) begin
      ctb_slot_write[fill_slot] = 1'b0;
      ctb_slot_key[fill_slot]   = {KEY_W{1'b0}};
      ctb_slot_value[fill_slot] = {VALUE_W{1'b0}};
      for (fill_lane = 0; fill_lane < ASL_LANES; fill_lane = fill_lane + 1) begin
        if (ctb_lane_last[fill_lane] & ctb_lane_target[fill_lane][fill_slot]) begin
          ctb_slot_write[fill_slot] = 1'b1;
          ctb_slot_key[fill_slot] = ctb_slot_key[fill_slot] | ctb_lane_key[fill_lane];
          ctb_slot_value[fill_slot] = ctb_slot_value[fill_slot] |
              ctb_lane_value[fill_lane*VALUE_W+:VALUE_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (fill_slot = 0; fill_slot < ASL_CTB_QUEUE; fill_slot = fill_slot + 1) begin
      if (ctb_slot_write[fill_slot] & ~ctb_flush_q) begin
        ctb_key_q[fill_slot]   <= ctb_slot_key[fill_slot];
        ctb_value_q[fill_slot] <= ctb_slot_value[fill_slot];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctb_first_q <= {SLOT_W{1'b0}};
      ctb_count_q <= {COUNT_W{1'b0}};
    end else if (ctb_flush_q) begin
      ctb_first_q <= {SLOT_W{1'b0}};
      ctb_count_q <= {COUNT_W{1'b0}};
    end else begin
      ctb_first_q <= ctb_first_q + {{SLOT_W - 1{1'b0}}, ctb_pop};
      ctb_count_q <= ctb_count_next;
    end
  end

endmodule
