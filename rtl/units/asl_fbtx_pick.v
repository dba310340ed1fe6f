// ============================================================================
// asl_fbtx_pick.v : entry choice of one pick lane
// ============================================================================

// TAG_W must exceed 3, the width of the request counts.
module asl_fbtx_pick #(
    parameter TAGS  = 64,
    parameter TAG_W = 6
) (
    pick_changed,
    pick_ptr,
    pick_group,
    pick_rank,
    pick_tag,
    pick_hit,
    pick_end,
    pick_take_valid,
    pick_take_tag
);

  `include "asl_defs.vh"

  // ---------------------------------------------------------------- local sizes
  localparam TAKES = ASL_LANES;
  localparam COUNT_W = 3;
  localparam RANK_W = 2;
  localparam LEVELS = TAG_W;
  localparam [COUNT_W-1:0] FULL = TAKES;

  // entries that read as changed, pointer of the leaf
  input wire [TAGS-1:0] pick_changed;
  input wire [TAG_W-1:0] pick_ptr;

  // requests of the leaf in this cycle, and this lane's place among them
  input wire [COUNT_W-1:0] pick_group;
  input wire [RANK_W-1:0] pick_rank;

  // this lane's entry
  output wire [TAG_W-1:0] pick_tag;
  output wire pick_hit;

  // leaf results: next pointer and the changed entries taken
  output wire [TAG_W-1:0] pick_end;
  output wire [TAKES-1:0] pick_take_valid;
  output wire [TAKES*TAG_W-1:0] pick_take_tag;

  // ---------------------------------------------------------------- rotate
  // Bit i of the rotated vector is the entry i places after the pointer.
  reg [TAGS-1:0] pick_rot;
  integer shift;

  always @(*) begin
    pick_rot = pick_changed;
    for (shift = 0; shift < TAG_W; shift = shift + 1) begin
      if (pick_ptr[shift]) begin
        pick_rot = (pick_rot >> (1 << shift)) | (pick_rot << (TAGS - (1 << shift)));
      end
    end
  end

  // ---------------------------------------------------------------- prefix counts
  // Saturating counts of set bits in [0, i], Kogge-Stone over the levels.
  reg [COUNT_W-1:0] pick_count[0:LEVELS][0:TAGS-1];
  reg [COUNT_W:0] pick_sum;
  integer level;
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < TAGS; bit_index = bit_index + 1) begin
      pick_count[0][bit_index] = {{COUNT_W - 1{1'b0}}, pick_rot[bit_index]};
    end
    for (level = 0; level < LEVELS; level = level + 1) begin
      for (bit_index = 0; bit_index < TAGS; bit_index = bit_index + 1) begin
        if (bit_index >= (1 << level)) begin
          pick_sum = {1'b0, pick_count[level][bit_index]} +
              {1'b0, pick_count[level][bit_index-(1<<level)]};
          pick_count[level+1][bit_index] = (pick_sum > {1'b0, FULL}) ? FULL :
              pick_sum[COUNT_W-1:0];
        end else begin
          pick_count[level+1][bit_index] = pick_count[level][bit_index];
        end
      end
    end
  end

  // ---------------------------------------------------------------- first four set bits
  reg [TAGS-1:0] pick_onehot[0:TAKES-1];
  reg [TAG_W-1:0] pick_pos[0:TAKES-1];
  reg [TAKES-1:0] pick_found;
  reg [COUNT_W-1:0] pick_before;
  integer take;

  always @(*) begin
    for (take = 0; take < TAKES; take = take + 1) begin
      for (bit_index = 0; bit_index < TAGS; bit_index = bit_index + 1) begin
        pick_before = (bit_index == 0) ? {COUNT_W{1'b0}} : pick_count[LEVELS][bit_index-1];
        pick_onehot[take][bit_index] = pick_rot[bit_index] & (pick_before == take[COUNT_W-1:0]);
      end
      pick_found[take] = |pick_onehot[take];
      pick_pos[take] = {TAG_W{1'b0}};
      for (bit_index = 0; bit_index < TAGS; bit_index = bit_index + 1) begin
        pick_pos[take] = pick_pos[take] |
            ({TAG_W{pick_onehot[take][bit_index]}} & bit_index[TAG_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------- refresh positions
  // After the changed entries run out, requests take the entries that follow
  // the last one, counted from this offset.
  reg [COUNT_W-1:0] pick_changes;
  reg [TAG_W-1:0] pick_after;

  always @(*) begin
    pick_changes = {COUNT_W{1'b0}};
    pick_after   = {TAG_W{1'b0}};
    for (take = 0; take < TAKES; take = take + 1) begin
      if (pick_found[take]) begin
        pick_changes = take[COUNT_W-1:0] + 3'd1;
        pick_after   = pick_pos[take] + {{TAG_W - 1{1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------- this lane
  wire [COUNT_W-1:0] pick_rank_wide = {1'b0, pick_rank};
  wire pick_own_hit = pick_rank_wide < pick_changes;
  wire [COUNT_W-1:0] pick_own_extra = pick_rank_wide - pick_changes;
  wire [TAG_W-1:0] pick_own_offset = pick_own_hit ? pick_pos[pick_rank] :
      pick_after + {{TAG_W - COUNT_W{1'b0}}, pick_own_extra};

  assign pick_hit = pick_own_hit;
  assign pick_tag = pick_ptr + pick_own_offset;

  // ---------------------------------------------------------------- leaf results
  wire [RANK_W-1:0] pick_last = pick_group[RANK_W-1:0] - 2'd1;
  wire pick_all_hit = pick_group <= pick_changes;
  wire [COUNT_W-1:0] pick_end_extra = pick_group - pick_changes;
  wire [TAG_W-1:0] pick_end_offset = pick_all_hit ?
      pick_pos[pick_last] + {{TAG_W - 1{1'b0}}, 1'b1} :
      pick_after + {{TAG_W - COUNT_W{1'b0}}, pick_end_extra};

  assign pick_end = pick_ptr + pick_end_offset;

  genvar slot;
  generate
    for (slot = 0; slot < TAKES; slot = slot + 1) begin : g_take
      assign pick_take_valid[slot] = pick_found[slot] & (slot < pick_group);
      assign pick_take_tag[slot*TAG_W+:TAG_W] = pick_ptr + pick_pos[slot];
    end
  endgenerate

endmodule
