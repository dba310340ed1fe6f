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
    pick_taken
);

  `include "asl_defs.vh"

  // ---------------------------------------------------------------- local sizes
  localparam TAKES = ASL_LANES;
  localparam COUNT_W = 3;
  localparam RANK_W = 2;
  localparam LEVELS = TAG_W;
  localparam CHOICES = TAKES + 1;

  // entries that read as changed, pointer of the leaf
  input wire [TAGS-1:0] pick_changed;
  input wire [TAG_W-1:0] pick_ptr;

  // requests of the leaf in this cycle that take entries (0 to 4), and this
  // lane's place among them. A group of 0 takes no entry and leaves the
  // pointer where it is, and the lane's own outputs are then not used.
  input wire [COUNT_W-1:0] pick_group;
  input wire [RANK_W-1:0] pick_rank;

  // this lane's entry
  output wire [TAG_W-1:0] pick_tag;
  output wire pick_hit;

  // leaf results: next pointer and the changed entries taken
  output wire [TAG_W-1:0] pick_end;
  output wire [TAGS-1:0] pick_taken;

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
  // Counts of set bits in [0, i] as thermometer codes (bit k set for a count
  // above k, saturating at four), merged Kogge-Stone style. A merge is one
  // AND-OR level, where a binary adder would be several.
  reg [TAKES-1:0] pick_therm[0:LEVELS][0:TAGS-1];
  reg [TAKES-1:0] pick_low;
  reg [TAKES-1:0] pick_high;
  integer level;
  integer bit_index;
  integer above;
  integer part;

  always @(*) begin
    pick_low  = {TAKES{1'b0}};
    pick_high = {TAKES{1'b0}};
    for (bit_index = 0; bit_index < TAGS; bit_index = bit_index + 1) begin
      pick_therm[0][bit_index] = {{TAKES - 1{1'b0}}, pick_rot[bit_index]};
    end
    for (level = 0; level < LEVELS; level = level + 1) begin
      for (bit_index = 0; bit_index < TAGS; bit_index = bit_index + 1) begin
        if (bit_index >= (1 << level)) begin
          pick_low  = pick_therm[level][bit_index-(1<<level)];
          pick_high = pick_therm[level][bit_index];
          for (above = 0; above < TAKES; above = above + 1) begin
            pick_therm[level+1][bit_index][above] = pick_low[above] | pick_high[above];
            for (part = 0; part < above; part = part + 1) begin
              pick_therm[level+1][bit_index][above] = pick_therm[level+1][bit_index][above] |
                  (pick_low[part] & pick_high[above-1-part]);
            end
          end
        end else begin
          pick_therm[level+1][bit_index] = pick_therm[level][bit_index];
        end
      end
    end
  end

  // ---------------------------------------------------------------- first four set bits
  reg [TAGS-1:0] pick_onehot[0:TAKES-1];
  reg [TAG_W-1:0] pick_pos[0:TAKES-1];
  reg [TAKES-1:0] pick_found;
  reg [TAKES-1:0] pick_before;
  reg [TAGS-1:0] pick_taken_rot;
  integer take;

  // A group of four and a group of none share the low bits of the size.
  wire pick_some = |pick_group;

  always @(*) begin
    for (bit_index = 0; bit_index < TAGS; bit_index = bit_index + 1) begin
      pick_before = (bit_index == 0) ? {TAKES{1'b0}} : pick_therm[LEVELS][bit_index-1];
      pick_onehot[0][bit_index] = pick_rot[bit_index] & ~pick_before[0];
      for (take = 1; take < TAKES; take = take + 1) begin
        pick_onehot[take][bit_index] = pick_rot[bit_index] & pick_before[take-1] &
            ~pick_before[take];
      end
      pick_taken_rot[bit_index] = pick_rot[bit_index] & pick_some &
          ~pick_before[pick_group[RANK_W-1:0]-2'd1];
    end
    for (take = 0; take < TAKES; take = take + 1) begin
      pick_found[take] = |pick_onehot[take];
      pick_pos[take]   = {TAG_W{1'b0}};
      for (bit_index = 0; bit_index < TAGS; bit_index = bit_index + 1) begin
        pick_pos[take] = pick_pos[take] |
            ({TAG_W{pick_onehot[take][bit_index]}} & bit_index[TAG_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------- taken entries
  // Changed entries taken by the leaf's requests, rotated back to tag order.
  reg [TAGS-1:0] pick_taken_tags;

  always @(*) begin
    pick_taken_tags = pick_taken_rot;
    for (shift = 0; shift < TAG_W; shift = shift + 1) begin
      if (pick_ptr[shift]) begin
        pick_taken_tags = (pick_taken_tags << (1 << shift)) |
            (pick_taken_tags >> (TAGS - (1 << shift)));
      end
    end
  end

  assign pick_taken = pick_taken_tags;

  // ---------------------------------------------------------------- positions
  // A request of rank k takes the changed entry k when there is one, and
  // otherwise the entry k - j places after the last changed entry j (the
  // pointer itself when none has changed). The leaf's next pointer follows
  // the same rule for rank = group size. Position -1 stands for "none", so
  // the sums below start from the pointer and the last changed entry.
  reg [COUNT_W-1:0] pick_changes;

  always @(*) begin
    pick_changes = {COUNT_W{1'b0}};
    for (take = 0; take < TAKES; take = take + 1) begin
      if (pick_found[take]) pick_changes = take[COUNT_W-1:0] + 3'd1;
    end
  end

  wire [COUNT_W-1:0] pick_rank_wide = {1'b0, pick_rank};
  wire pick_own_hit = pick_rank_wide < pick_changes;
  wire [COUNT_W-1:0] pick_end_last = (pick_group <= pick_changes) ? pick_group : pick_changes;

  // The pointer plus the distance from position j, indexed by j + 1. The
  // base sums do not wait for the find, and the position is added for every
  // j before the count of changed entries selects one sum.
  reg [TAG_W-1:0] pick_end_base[0:CHOICES-1];
  reg [TAG_W-1:0] pick_end_sum[0:CHOICES-1];
  integer choice;

  always @(*) begin
    for (choice = 0; choice < CHOICES; choice = choice + 1) begin
      pick_end_base[choice] = pick_ptr + {{TAG_W - COUNT_W{1'b0}}, pick_group} -
          choice[TAG_W-1:0] + {{TAG_W - 1{1'b0}}, 1'b1};
      pick_end_sum[choice] = pick_end_base[choice] +
          ((choice == 0) ? {TAG_W{1'b1}} : pick_pos[choice-1]);
    end
  end

  assign pick_end = pick_end_sum[pick_end_last];

  // Own entry, the same rule with rank in place of the group size. The hit
  // sum and the miss sum of every count are formed beside the find.
  reg [TAG_W-1:0] pick_miss_base[0:TAKES-1];
  reg [TAG_W-1:0] pick_miss_sum [0:TAKES-1];

  always @(*) begin
    for (choice = 0; choice < TAKES; choice = choice + 1) begin
      pick_miss_base[choice] = pick_ptr + {{TAG_W - COUNT_W{1'b0}}, pick_rank_wide} -
          choice[TAG_W-1:0] + {{TAG_W - 1{1'b0}}, 1'b1};
      pick_miss_sum[choice] = pick_miss_base[choice] +
          ((choice == 0) ? {TAG_W{1'b1}} : pick_pos[choice-1]);
    end
  end

  wire [TAG_W-1:0] pick_hit_sum = pick_ptr + pick_pos[pick_rank];

  assign pick_hit = pick_own_hit;
  assign pick_tag = pick_own_hit ? pick_hit_sum : pick_miss_sum[pick_changes[RANK_W-1:0]];

endmodule
