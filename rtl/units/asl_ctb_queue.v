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
  localparam [COUNT_W-1:0] DEPTH = ASL_CTB_QUEUE;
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
  // A held head waits while another writer owns the macro's write port.
  wire ctb_pop = (ctb_count_q != {COUNT_W{1'b0}}) & ~ctb_flush_q & ~ctb_hold;
  wire [KEY_W-1:0] ctb_head_key = ctb_key_q[ctb_first_q];

  assign ctb_head_valid = ctb_pop;
  assign ctb_head_row   = ctb_head_key[PATH_W+:ASL_CTB_ROW_W];
  assign ctb_head_path  = ctb_head_key[0+:PATH_W];
  assign ctb_head_value = ctb_value_q[ctb_first_q];

  wire [COUNT_W-1:0] ctb_count_after_pop = ctb_count_q - {{COUNT_W - 1{1'b0}}, ctb_pop};
  wire [SLOT_W-1:0] ctb_tail = ctb_first_q + ctb_count_q[SLOT_W-1:0];

  // ---------------------------------------------------------------- waiting slots
  // Slots held at the cycle start, and those still waiting after the head write.
  wire [ASL_CTB_QUEUE-1:0] ctb_waiting;

  genvar held;
  generate
    for (held = 0; held < ASL_CTB_QUEUE; held = held + 1) begin : g_held
      wire [SLOT_W-1:0] ctb_held_offset = held[SLOT_W-1:0] - ctb_first_q;

      assign ctb_wait_valid[held] = {1'b0, ctb_held_offset} < ctb_count_q;
      assign ctb_wait_key[held*KEY_W+:KEY_W] = ctb_key_q[held];
      assign ctb_waiting[held] = ctb_wait_valid[held] &
          ~(ctb_pop & (ctb_held_offset == {SLOT_W{1'b0}}));
    end
  endgenerate

  // ---------------------------------------------------------------- merge
  // A lane either replaces a waiting value, follows an earlier lane of the
  // cycle with the same key, takes the next free slot or is dropped.
  reg [ASL_CTB_QUEUE-1:0] ctb_lane_match[0:ASL_LANES-1];
  reg [ASL_CTB_QUEUE-1:0] ctb_lane_target[0:ASL_LANES-1];
  reg [ASL_LANES-1:0] ctb_lane_new;
  reg [ASL_LANES-1:0] ctb_lane_append;
  reg [ASL_LANES-1:0] ctb_lane_placed;
  reg [COUNT_W-1:0] ctb_rank;
  reg [COUNT_W-1:0] ctb_appended;
  reg [SLOT_W-1:0] ctb_new_slot;
  reg ctb_earlier_same;
  integer slot;
  integer lane;
  integer other;

  always @(*) begin
    ctb_rank = {COUNT_W{1'b0}};
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      for (slot = 0; slot < ASL_CTB_QUEUE; slot = slot + 1) begin
        ctb_lane_match[lane][slot] = ctb_lane_hit[lane] & ctb_waiting[slot] &
            (ctb_key_q[slot] == {ctb_lane_row[lane*ASL_CTB_ROW_W+:ASL_CTB_ROW_W],
                                 ctb_lane_path[lane*PATH_W+:PATH_W]});
      end

      ctb_earlier_same = 1'b0;
      for (other = 0; other < lane; other = other + 1) begin
        ctb_earlier_same = ctb_earlier_same |
            (ctb_lane_hit[other] & ctb_lane_same[lane*(lane-1)/2+other]);
      end

      ctb_lane_new[lane]    = ctb_lane_hit[lane] & ~ctb_earlier_same & ~(|ctb_lane_match[lane]);
      ctb_lane_append[lane] = ctb_lane_new[lane] & (ctb_count_after_pop + ctb_rank < DEPTH);
      ctb_new_slot          = ctb_tail + ctb_rank[SLOT_W-1:0];
      ctb_rank              = ctb_rank + {{COUNT_W - 1{1'b0}}, ctb_lane_new[lane]};

      if (|ctb_lane_match[lane]) begin
        ctb_lane_target[lane] = ctb_lane_match[lane];
      end else if (ctb_lane_append[lane]) begin
        ctb_lane_target[lane] = {{ASL_CTB_QUEUE - 1{1'b0}}, 1'b1} << ctb_new_slot;
      end else begin
        ctb_lane_target[lane] = {ASL_CTB_QUEUE{1'b0}};
      end

      // Follow the lowest earlier lane with the same key.
      for (other = lane - 1; other >= 0; other = other - 1) begin
        if (ctb_lane_hit[lane] & ctb_lane_hit[other] & ctb_lane_same[lane*(lane-1)/2+other] &
            ~(|ctb_lane_match[lane])) begin
          ctb_lane_target[lane] = ctb_lane_target[other];
        end
      end

      ctb_lane_placed[lane] = |ctb_lane_target[lane];
    end

    ctb_appended = {COUNT_W{1'b0}};
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin
      ctb_appended = ctb_appended + {{COUNT_W - 1{1'b0}}, ctb_lane_append[lane]};
    end
  end

  assign ctb_lane_drop = ctb_lane_hit & ~ctb_lane_placed;

  // ---------------------------------------------------------------- slot update
  // The highest lane aimed at a slot leaves its value there.
  integer fill_slot;
  integer fill_lane;

  always @(posedge clk) begin
    for (fill_slot = 0; fill_slot < ASL_CTB_QUEUE; fill_slot = fill_slot + 1) begin
      for (fill_lane = 0; fill_lane < ASL_LANES; fill_lane = fill_lane + 1) begin
        if (ctb_lane_target[fill_lane][fill_slot]) begin
          ctb_key_q[fill_slot] <= {
            ctb_lane_row[fill_lane*ASL_CTB_ROW_W+:ASL_CTB_ROW_W],
            ctb_lane_path[fill_lane*PATH_W+:PATH_W]
          };
          ctb_value_q[fill_slot] <= ctb_lane_value[fill_lane*VALUE_W+:VALUE_W];
        end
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
      ctb_count_q <= ctb_count_after_pop + ctb_appended;
    end
  end

endmodule
