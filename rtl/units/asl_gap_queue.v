// ============================================================================
// asl_gap_queue.v : merging skew report queue
// ============================================================================

module asl_gap_queue (
    clk,
    rst_n,
    gap_clear_q,
    gap_lane_hit,
    gap_lane_leaf,
    gap_lane_value,
    gap_lane_same,
    gap_head_valid,
    gap_head_leaf,
    gap_head_value,
    gap_lane_drop
);

  `include "asl_defs.vh"

  // ---------------------------------------------------------------- local sizes
  localparam KEY_W = ASL_LEAF_W;
  localparam VALUE_W = ASL_SKEW_W;
  localparam QUEUE = ASL_GAP_QUEUE;
  localparam SLOT_W = 2;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] FULL = QUEUE;
  // lane pair (l, j) with j < l at bit l*(l-1)/2 + j
  localparam PAIRS = ASL_LANES * (ASL_LANES - 1) / 2;

  generate
    if (QUEUE != 4) begin : g_bad_queue
      initial $fatal(1, "asl_gap_queue: the slot ring is sized for four reports");
    end
  endgenerate

  input wire clk;
  input wire rst_n;
  input wire gap_clear_q;
  input wire [ASL_LANES-1:0] gap_lane_hit;
  input wire [ASL_LANES*KEY_W-1:0] gap_lane_leaf;
  input wire [ASL_LANES*VALUE_W-1:0] gap_lane_value;
  input wire [PAIRS-1:0] gap_lane_same;
  output wire gap_head_valid;
  output wire [KEY_W-1:0] gap_head_leaf;
  output wire [VALUE_W-1:0] gap_head_value;
  output wire [ASL_LANES-1:0] gap_lane_drop;

  // ---------------------------------------------------------------- slots
  // Slots form a ring. Slot gap_first is the oldest and gap_count slots wait.
  reg [KEY_W-1:0] gap_key_q[0:QUEUE-1];
  reg [VALUE_W-1:0] gap_value_q[0:QUEUE-1];
  reg [SLOT_W-1:0] gap_first_q;
  reg [COUNT_W-1:0] gap_count_q;

  // The clear of the last cycle is applied here rather than at its own
  // edge, because it comes late from the register write decode. The queue
  // is read as empty, so it writes no head and the reports of this cycle
  // take the slots from 0, as they would after a flush at the last edge.
  wire [SLOT_W-1:0] gap_first = gap_first_q & {SLOT_W{~gap_clear_q}};
  wire [COUNT_W-1:0] gap_count = gap_count_q & {COUNT_W{~gap_clear_q}};

  // ---------------------------------------------------------------- head write
  wire gap_pop = gap_count != {COUNT_W{1'b0}};
  reg [KEY_W-1:0] gap_first_key;
  reg [VALUE_W-1:0] gap_first_value;
  integer head_slot;

  always @(*) begin
    gap_first_key   = {KEY_W{1'b0}};
    gap_first_value = {VALUE_W{1'b0}};
    for (head_slot = 0; head_slot < QUEUE; head_slot = head_slot + 1) begin
      if (gap_first == head_slot[SLOT_W-1:0]) begin
        gap_first_key   = gap_first_key | gap_key_q[head_slot];
        gap_first_value = gap_first_value | gap_value_q[head_slot];
      end
    end
  end

  assign gap_head_valid = gap_pop;
  assign gap_head_leaf  = gap_first_key;
  assign gap_head_value = gap_first_value;

  wire [COUNT_W-1:0] gap_count_after_pop = gap_count - {{COUNT_W - 1{1'b0}}, gap_pop};
  wire [SLOT_W-1:0] gap_tail = gap_first + gap_count[SLOT_W-1:0];

  // ---------------------------------------------------------------- waiting slots
  // Slots held at the cycle start, and those still waiting after the head
  // write. A free slot takes the new write of its rank from the tail.
  wire [QUEUE-1:0] gap_held;
  wire [QUEUE-1:0] gap_waiting;
  wire [QUEUE*SLOT_W-1:0] gap_free_rank;

  genvar held;
  generate
    for (held = 0; held < QUEUE; held = held + 1) begin : g_held
      wire [SLOT_W-1:0] gap_held_offset = held[SLOT_W-1:0] - gap_first;

      assign gap_held[held] = {1'b0, gap_held_offset} < gap_count;
      assign gap_waiting[held] = gap_held[held] & ~(gap_pop & (gap_held_offset == {SLOT_W{1'b0}}));
      assign gap_free_rank[held*SLOT_W+:SLOT_W] = held[SLOT_W-1:0] - gap_tail;
    end
  endgenerate

  // ---------------------------------------------------------------- merge
  // Lanes of one leaf form a group. The group replaces a waiting value, or
  // its first lane takes a free slot when it is a new write, and the last
  // lane of the group leaves its value in the slot. Drops follow from that.
  // Match and target are not gated by the lane's hit, because the new, last
  // and drop terms that use them are.
  reg [KEY_W-1:0] gap_lane_key[0:ASL_LANES-1];
  reg [QUEUE-1:0] gap_lane_match[0:ASL_LANES-1];
  reg [QUEUE-1:0] gap_lane_free[0:ASL_LANES-1];
  reg [QUEUE-1:0] gap_lane_target[0:ASL_LANES-1];
  reg [ASL_LANES-1:0] gap_lane_new;
  reg [ASL_LANES-1:0] gap_lane_matched;
  reg [ASL_LANES-1:0] gap_lane_last;
  reg [SLOT_W-1:0] gap_rank;
  reg gap_earlier_same;
  reg gap_later_same;
  integer slot;
  integer lane;
  integer other;

  always @(*) begin
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      gap_lane_key[lane] = gap_lane_leaf[lane*KEY_W+:KEY_W];
      for (slot = 0; slot < QUEUE; slot = slot + 1) begin
        gap_lane_match[lane][slot] = gap_waiting[slot] & (gap_key_q[slot] == gap_lane_key[lane]);
      end
    end

    // first and last lane of each group
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      gap_earlier_same = 1'b0;
      gap_later_same   = 1'b0;
      for (other = 0; other < lane; other = other + 1) begin
        gap_earlier_same = gap_earlier_same |
            (gap_lane_hit[other] & gap_lane_same[lane*(lane-1)/2+other]);
      end
      for (other = lane + 1; other < ASL_LANES; other = other + 1) begin
        gap_later_same = gap_later_same |
            (gap_lane_hit[other] & gap_lane_same[other*(other-1)/2+lane]);
      end
      gap_lane_matched[lane] = |gap_lane_match[lane];
      gap_lane_new[lane] = gap_lane_hit[lane] & ~gap_earlier_same & ~gap_lane_matched[lane];
      gap_lane_last[lane] = gap_lane_hit[lane] & ~gap_later_same;
    end

    // new writes take free slots in lane order
    gap_rank = {SLOT_W{1'b0}};
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      for (slot = 0; slot < QUEUE; slot = slot + 1) begin
        gap_lane_free[lane][slot] = gap_lane_new[lane] & ~gap_waiting[slot] &
            (gap_free_rank[slot*SLOT_W+:SLOT_W] == gap_rank);
      end
      gap_rank = gap_rank + {{SLOT_W - 1{1'b0}}, gap_lane_new[lane]};
    end

    // Only the first lane of a group can be new, so the group's free slot
    // is an OR over its lanes.
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      gap_lane_target[lane] = gap_lane_match[lane] | gap_lane_free[lane];
      for (other = 0; other < lane; other = other + 1) begin
        gap_lane_target[lane] = gap_lane_target[lane] | ({QUEUE{
            gap_lane_hit[other] & gap_lane_same[lane*(lane-1)/2+other]
        }} & gap_lane_free[other]);
      end
    end
  end

  // ---------------------------------------------------------------- drops
  // A group is dropped when it matches no waiting write and the new writes
  // ahead of its first lane fill every free slot. This is the placement
  // above worked out without the slot ranks, to keep the drop shallow.
  wire [31:0] gap_count_wide = {{32 - COUNT_W{1'b0}}, gap_count};
  reg [QUEUE-1:0] gap_room;
  reg [ASL_LANES-1:0] gap_full_at;
  reg [ASL_LANES-1:0] gap_group_full;
  reg gap_ahead_all;
  reg gap_first_lane;
  integer room;
  integer ahead;
  integer count;
  integer group;

  always @(*) begin
    // more than room free slots after the head write
    for (room = 0; room < QUEUE; room = room + 1) begin
      gap_room[room] = (gap_count_wide < QUEUE - room) |
          (gap_pop & (gap_count_wide == QUEUE - room));
    end

    // A lane finds no free slot when some set of k new writes ahead of it
    // meets at most k free slots. Every set is tried at once, so that the
    // lane count adds no carry chain.
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      gap_full_at[lane] = ~gap_room[0];
      for (ahead = 1; ahead < (1 << lane); ahead = ahead + 1) begin
        gap_ahead_all = 1'b1;
        count = 0;
        for (other = 0; other < lane; other = other + 1) begin
          if (ahead[other]) begin
            gap_ahead_all = gap_ahead_all & gap_lane_new[other];
            count = count + 1;
          end
        end
        if (count < QUEUE) begin
          gap_full_at[lane] = gap_full_at[lane] | (gap_ahead_all & ~gap_room[count]);
        end
      end
    end

    // the first lane of each group decides for the group
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      gap_group_full[lane] = 1'b0;
      for (group = 0; group <= lane; group = group + 1) begin
        if (group == lane) begin
          gap_first_lane = 1'b1;
        end else begin
          gap_first_lane = gap_lane_hit[group] & gap_lane_same[lane*(lane-1)/2+group];
        end
        for (other = 0; other < group; other = other + 1) begin
          gap_first_lane = gap_first_lane &
              ~(gap_lane_hit[other] & gap_lane_same[group*(group-1)/2+other]);
        end
        gap_group_full[lane] = gap_group_full[lane] | (gap_first_lane & gap_full_at[group]);
      end
    end
  end

  assign gap_lane_drop = gap_lane_hit & ~gap_lane_matched & gap_group_full;

  // ---------------------------------------------------------------- occupancy
  // New writes fill the free slots and the rest drop, so the count is the
  // sum capped at the queue size.
  reg [COUNT_W-1:0] gap_new_count;
  reg [COUNT_W:0] gap_count_sum;
  reg [COUNT_W-1:0] gap_count_next;
  integer new_lane;

  always @(*) begin
    gap_new_count = {COUNT_W{1'b0}};
    for (new_lane = 0; new_lane < ASL_LANES; new_lane = new_lane + 1) begin
      gap_new_count = gap_new_count + {{COUNT_W - 1{1'b0}}, gap_lane_new[new_lane]};
    end
    gap_count_sum = {1'b0, gap_count_after_pop} + {1'b0, gap_new_count};
    if (gap_count_sum > {1'b0, FULL}) begin
      gap_count_next = FULL;
    end else begin
      gap_count_next = gap_count_sum[COUNT_W-1:0];
    end
  end

  // ---------------------------------------------------------------- slot update
  // At most one last lane aims at a slot, so the lanes are merged by an OR.
  reg [QUEUE-1:0] gap_slot_write;
  reg [KEY_W-1:0] gap_slot_key[0:QUEUE-1];
  reg [VALUE_W-1:0] gap_slot_value[0:QUEUE-1];
  integer fill_slot;
  integer fill_lane;

  always @(*) begin
    for (fill_slot = 0; fill_slot < QUEUE; fill_slot = fill_slot + 1) begin
      gap_slot_write[fill_slot] = 1'b0;
      gap_slot_key[fill_slot]   = {KEY_W{1'b0}};
      gap_slot_value[fill_slot] = {VALUE_W{1'b0}};
      for (fill_lane = 0; fill_lane < ASL_LANES; fill_lane = fill_lane + 1) begin
        if (gap_lane_last[fill_lane] & gap_lane_target[fill_lane][fill_slot]) begin
          gap_slot_write[fill_slot] = 1'b1;
          gap_slot_key[fill_slot] = gap_slot_key[fill_slot] | gap_lane_key[fill_lane];
          gap_slot_value[fill_slot] = gap_slot_value[fill_slot] |
              gap_lane_value[fill_lane*VALUE_W+:VALUE_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (fill_slot = 0; fill_slot < QUEUE; fill_slot = fill_slot + 1) begin
      if (gap_slot_write[fill_slot]) begin
        gap_key_q[fill_slot]   <= gap_slot_key[fill_slot];
        gap_value_q[fill_slot] <= gap_slot_value[fill_slot];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_first_q <= {SLOT_W{1'b0}};
      gap_count_q <= {COUNT_W{1'b0}};
    end else begin
      gap_first_q <= gap_first + {{SLOT_W - 1{1'b0}}, gap_pop};
      gap_count_q <= gap_count_next;
    end
  end

endmodule
