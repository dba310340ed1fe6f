// ============================================================================
// asl_ctb_sva.sv : bound assertions for the congestion tables
// ============================================================================

module asl_ctb_sva (
    clk,
    rst_n,
    ctb_clr_q,
    clr_bank,
    clr_row,
    tl_clr_bank,
    tl_clr_row,
    phase,
    scrub_cycle,
    head_valid,
    tile_hit,
    scrub_rd_en,
    scrub_wr_en,
    ctb_drop_count,
    ctb_perr_count
);

  `include "asl_defs.vh"

  localparam MACROS = ASL_CTB_BANKS * ASL_CTB_COLS;
  localparam PORTS = ASL_TILES * ASL_CTB_BANKS;

  input logic clk;
  input logic rst_n;
  input logic ctb_clr_q;
  input logic [ASL_CTB_BANKS-1:0] clr_bank;
  input logic [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] clr_row;
  input logic [ASL_CTB_BANKS-1:0] tl_clr_bank;
  input logic [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] tl_clr_row;
  input logic [2:0] phase;
  input logic scrub_cycle;
  input logic [MACROS-1:0] head_valid;
  input logic [PORTS-1:0] tile_hit;
  input logic [PORTS-1:0] scrub_rd_en;
  input logic [MACROS-1:0] scrub_wr_en;
  input logic [2:0] ctb_drop_count;
  input logic [1:0] ctb_perr_count;

  // ---------------------------------------------------------------- clear copies
  wire [ASL_CTB_ROW_W-1:0] row = clr_row[ASL_CTB_ROW_W-1:0];

  a_clear_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      clr_bank == {ASL_CTB_BANKS{ctb_clr_q}} && tl_clr_bank == {ASL_CTB_BANKS{ctb_clr_q}});

  a_clear_row_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      clr_row == {ASL_CTB_BANKS{row}} && tl_clr_row == {ASL_CTB_BANKS{row}});

  // ---------------------------------------------------------------- clear window
  a_clear_first_row :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ctb_clr_q) |-> row == '0);

  a_clear_row_step :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_clr_q && $past(
      ctb_clr_q
  ) |-> row == $past(
      row
  ) + 1'b1);

  a_clear_owns_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctb_clr_q |-> head_valid == '0 && scrub_wr_en == '0 && scrub_rd_en == '0);

  // ---------------------------------------------------------------- scrub cycles
  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> phase == $past(phase) + 3'd1);

  a_scrub_cycle_phase :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_cycle == (phase == 3'd7));

  a_scrub_cycle_no_queue_write :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_cycle |-> head_valid == '0);

  // ---------------------------------------------------------------- port sharing
  a_scrub_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (scrub_wr_en & head_valid) == '0);

  a_scrub_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) (scrub_rd_en & tile_hit) == '0);

  a_scrub_read_one_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scrub_rd_en[ASL_CTB_BANKS-1:0] & scrub_rd_en[PORTS-1:ASL_CTB_BANKS]) == '0);

  a_tile_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      tile_hit[ASL_CTB_BANKS-1:0]
  ) && $onehot0(
      tile_hit[PORTS-1:ASL_CTB_BANKS]
  ));

  // ---------------------------------------------------------------- event counts
  a_drop_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_drop_count <= 3'(ASL_LANES));

  a_perr_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_perr_count <= 2'(ASL_TILES));

endmodule

bind asl_ctb asl_ctb_sva u_ctb_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctb_clr_q     (ctb_clr_q),
    .clr_bank      (ctb_clr_bank_q),
    .clr_row       (ctb_clr_row_q),
    .tl_clr_bank   (ctb_tl_clr_bank_q),
    .tl_clr_row    (ctb_tl_clr_row_q),
    .phase         (ctb_phase_q),
    .scrub_cycle   (ctb_scrub_cycle_q),
    .head_valid    (ctb_head_valid),
    .tile_hit      (ctb_tile_hit),
    .scrub_rd_en   (ctb_scrub_rd_en),
    .scrub_wr_en   (ctb_scrub_wr_en),
    .ctb_drop_count(ctb_drop_count),
    .ctb_perr_count(ctb_perr_count)
);

// ============================================================================
// write queue
// ============================================================================

module asl_ctb_queue_sva (
    clk,
    rst_n,
    ctb_flush_q,
    ctb_hold,
    ctb_first_q,
    ctb_count_q,
    key0,
    key1,
    key2,
    key3,
    ctb_head_valid,
    ctb_lane_hit,
    ctb_lane_drop
);

  `include "asl_defs.vh"

  localparam KEY_W = ASL_CTB_ROW_W + 3;

  input logic clk;
  input logic rst_n;
  input logic ctb_flush_q;
  input logic ctb_hold;
  input logic [1:0] ctb_first_q;
  input logic [2:0] ctb_count_q;
  input logic [KEY_W-1:0] key0;
  input logic [KEY_W-1:0] key1;
  input logic [KEY_W-1:0] key2;
  input logic [KEY_W-1:0] key3;
  input logic ctb_head_valid;
  input logic [ASL_LANES-1:0] ctb_lane_hit;
  input logic [ASL_LANES-1:0] ctb_lane_drop;

  logic [KEY_W-1:0] keys[4];
  logic [3:0] occupied;

  always_comb begin
    keys[0] = key0;
    keys[1] = key1;
    keys[2] = key2;
    keys[3] = key3;
    for (int slot = 0; slot < 4; slot++) begin
      occupied[slot] = 3'(2'(slot - ctb_first_q)) < ctb_count_q;
    end
  end

  // ---------------------------------------------------------------- occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_count_q <= 3'(ASL_CTB_QUEUE));

  a_hold_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_hold |-> !ctb_head_valid);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) $past(ctb_flush_q) |-> ctb_count_q == '0);

  a_head_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctb_head_valid |-> ctb_count_q != '0 && !ctb_flush_q);

  // A drop leaves the queue full.
  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctb_flush_q && ctb_lane_drop != '0 |=> ctb_count_q == 3'(ASL_CTB_QUEUE));

  a_drop_only_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (ctb_lane_drop & ~ctb_lane_hit) == '0);

  // ---------------------------------------------------------------- merge
  // Writes to one entry merge, so no two waiting slots share a key.
  generate
    for (genvar a = 0; a < 4; a++) begin : g_a
      for (genvar b = a + 1; b < 4; b++) begin : g_b
        a_unique_key :
        assert property (@(posedge clk) disable iff (!rst_n)
            occupied[a] && occupied[b] |-> keys[a] != keys[b]);
      end
    end
  endgenerate

endmodule

bind asl_ctb_queue asl_ctb_queue_sva u_queue_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctb_flush_q   (ctb_flush_q),
    .ctb_hold      (ctb_hold),
    .ctb_first_q   (ctb_first_q),
    .ctb_count_q   (ctb_count_q),
    .key0          (ctb_key_q[0]),
    .key1          (ctb_key_q[1]),
    .key2          (ctb_key_q[2]),
    .key3          (ctb_key_q[3]),
    .ctb_head_valid(ctb_head_valid),
    .ctb_lane_hit  (ctb_lane_hit),
    .ctb_lane_drop (ctb_lane_drop)
);

// ============================================================================
// scrub
// ============================================================================

module asl_ctb_scrub_sva (
    clk,
    rst_n,
    ctb_clr_q,
    ctb_run_q,
    ctb_pass_start,
    ctb_tile_hit,
    ctb_scrub_rd_en,
    ctb_scrub_wr_en,
    ctb_scrub_ovr_q
);

  `include "asl_defs.vh"

  localparam MACROS = ASL_CTB_BANKS * ASL_CTB_COLS;
  localparam PORTS = ASL_TILES * ASL_CTB_BANKS;

  input logic clk;
  input logic rst_n;
  input logic ctb_clr_q;
  input logic ctb_run_q;
  input logic ctb_pass_start;
  input logic [PORTS-1:0] ctb_tile_hit;
  input logic [PORTS-1:0] ctb_scrub_rd_en;
  input logic [MACROS-1:0] ctb_scrub_wr_en;
  input logic ctb_scrub_ovr_q;

  // ---------------------------------------------------------------- pass
  a_clear_stops_pass :
  assert property (@(posedge clk) disable iff (!rst_n) $past(ctb_clr_q) |-> !ctb_run_q);

  a_read_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_scrub_rd_en != '0 |-> ctb_run_q);

  a_write_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_scrub_wr_en != '0 |-> ctb_run_q);

  a_overrun_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_scrub_ovr_q |-> $past(ctb_run_q));

  a_overrun_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_scrub_ovr_q |=> !ctb_scrub_ovr_q);

  // ---------------------------------------------------------------- pass time
  // A pass ends within 1,040 cycles under any tile and arrival load.
  localparam PASS_LIMIT = 1040;

  int pass_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_cycles <= 0;
    else if (ctb_pass_start) pass_cycles <= 0;
    else if (ctb_run_q) pass_cycles <= pass_cycles + 1;
  end

  a_pass_time :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_run_q |-> pass_cycles < PASS_LIMIT);

endmodule

bind asl_ctb_scrub asl_ctb_scrub_sva u_scrub_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctb_clr_q      (ctb_clr_q),
    .ctb_run_q      (ctb_run_q),
    .ctb_pass_start (ctb_pass_start),
    .ctb_tile_hit   (ctb_tile_hit),
    .ctb_scrub_rd_en(ctb_scrub_rd_en),
    .ctb_scrub_wr_en(ctb_scrub_wr_en),
    .ctb_scrub_ovr_q(ctb_scrub_ovr_q)
);

// ============================================================================
// bank arrivals
// ============================================================================

module asl_ctb_arrival_sva (
    clk,
    rst_n,
    ctb_flush_q,
    ctb_head_valid,
    ctb_queue_drop,
    ctb_drop_q
);

  `include "asl_defs.vh"

  parameter COLS = ASL_CTB_COLS;

  input logic clk;
  input logic rst_n;
  input logic ctb_flush_q;
  input logic [COLS-1:0] ctb_head_valid;
  input logic [COLS*ASL_LANES-1:0] ctb_queue_drop;
  input logic [ASL_LANES-1:0] ctb_drop_q;

  logic [ASL_LANES-1:0] lanes;
  logic started;

  always_comb begin
    lanes = '0;
    for (int col = 0; col < COLS; col++) lanes |= ctb_queue_drop[col*ASL_LANES+:ASL_LANES];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  // ---------------------------------------------------------------- init clear
  a_flush_no_head :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_flush_q |-> ctb_head_valid == '0);

  a_flush_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_flush_q |=> ctb_drop_q == '0);

  // ---------------------------------------------------------------- drops
  // A lane is dropped by at most one queue of the bank.
  a_drop_one_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(ctb_queue_drop) == $countones(lanes));

  a_drop_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && !$past(ctb_flush_q) |-> ctb_drop_q == $past(lanes));

endmodule

bind asl_ctb_arrival asl_ctb_arrival_sva #(
    .COLS(COLS)
) u_arrival_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctb_flush_q   (ctb_flush_q),
    .ctb_head_valid(ctb_head_valid),
    .ctb_queue_drop(ctb_queue_drop),
    .ctb_drop_q    (ctb_drop_q)
);

// ============================================================================
// drop count
// ============================================================================

module asl_ctb_drop_sva (
    clk,
    rst_n,
    ctb_bank_drop_q,
    ctb_drop_count
);

  `include "asl_defs.vh"

  parameter BANKS = ASL_CTB_BANKS;

  input logic clk;
  input logic rst_n;
  input logic [BANKS*ASL_LANES-1:0] ctb_bank_drop_q;
  input logic [2:0] ctb_drop_count;

  logic [ASL_LANES-1:0] lanes;
  logic started;

  always_comb begin
    lanes = '0;
    for (int bank = 0; bank < BANKS; bank++) lanes |= ctb_bank_drop_q[bank*ASL_LANES+:ASL_LANES];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  // A lane is dropped in at most one bank, and the count of the bank drops
  // is seen a cycle later, zero before that after reset.
  a_drop_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(ctb_bank_drop_q) == $countones(lanes));

  a_count_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> ctb_drop_count == 3'($countones(
      $past(lanes)
  )));

  a_count_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !started |-> ctb_drop_count == '0);

endmodule

bind asl_ctb_drop asl_ctb_drop_sva #(
    .BANKS(BANKS)
) u_drop_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctb_bank_drop_q(ctb_bank_drop_q),
    .ctb_drop_count (ctb_drop_count)
);
