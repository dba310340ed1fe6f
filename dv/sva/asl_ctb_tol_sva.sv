// ============================================================================
// asl_ctb_tol_sva.sv : bound assertions for the to-leaf table
// ============================================================================

module asl_ctb_tol_sva (
    clk,
    rst_n,
    ctb_clr_q,
    head_valid,
    head_key,
    queue_wait,
    queue_key,
    pick_wen,
    pick_bytes,
    pick_row,
    ptr_wen,
    ptr_row,
    ptr_value,
    pend_clr,
    res_valid,
    res_leaf,
    res_value,
    res_shift,
    pw_wen,
    pw_row,
    pw_wdata,
    pw_wmask,
    ctb_tl_drop_count,
    ctb_ev_lost
);

  `include "asl_defs.vh"

  localparam PATH_W = 3;
  localparam ENTRIES = 8;
  localparam KEY_W = ASL_CTB_ROW_W + PATH_W;
  localparam MACROS = ASL_CTB_BANKS * ASL_CTB_COLS;
  localparam HISTORY = ASL_PICK_CLEAR - ASL_PICK_READ;

  input logic clk;
  input logic rst_n;
  input logic [ASL_CTB_BANKS-1:0] ctb_clr_q;
  input logic [MACROS-1:0] head_valid;
  input logic [MACROS*KEY_W-1:0] head_key;
  input logic [MACROS*ASL_CTB_QUEUE-1:0] queue_wait;
  input logic [MACROS*ASL_CTB_QUEUE*KEY_W-1:0] queue_key;
  input logic [MACROS-1:0] pick_wen;
  input logic [MACROS*ENTRIES-1:0] pick_bytes;
  input logic [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] pick_row;
  input logic [ASL_CTB_BANKS-1:0] ptr_wen;
  input logic [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] ptr_row;
  input logic [ASL_CTB_BANKS*ASL_PW_PICK_W-1:0] ptr_value;
  input logic [ASL_CTB_BANKS-1:0] pend_clr;
  input logic res_valid;
  input logic [ASL_LEAF_W-1:0] res_leaf;
  input logic [ASL_SKEW_W-1:0] res_value;
  input logic [ASL_STAMP_SHIFT_W-1:0] res_shift;
  input logic [ASL_CTB_BANKS-1:0] pw_wen;
  input logic [ASL_CTB_BANKS*ASL_CTB_ROW_W-1:0] pw_row;
  input logic [ASL_CTB_BANKS*ASL_PW_W-1:0] pw_wdata;
  input logic [ASL_CTB_BANKS*ASL_PW_W-1:0] pw_wmask;
  input logic [2:0] ctb_tl_drop_count;
  input logic ctb_ev_lost;

  // ---------------------------------------------------------------- head history
  // The checker keeps its own record of the queue heads written to each
  // macro, with the cycles since the last reset.
  logic [HISTORY-1:0] seen_valid[MACROS];
  logic [KEY_W-1:0] seen_key[MACROS][HISTORY];
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      for (int m = 0; m < MACROS; m++) seen_valid[m] <= '0;
    end else begin
      if (since_reset < HISTORY) since_reset <= since_reset + 1;
      for (int m = 0; m < MACROS; m++) begin
        seen_valid[m]  <= {seen_valid[m][HISTORY-2:0], head_valid[m]};
        seen_key[m][0] <= head_key[m*KEY_W+:KEY_W];
        for (int age = 1; age < HISTORY; age++) seen_key[m][age] <= seen_key[m][age-1];
      end
    end
  end

  // ---------------------------------------------------------------- change-bit rule
  // A pick clear never writes an entry whose arrival reached the macro after
  // the pick's read, or that still waits in the macro's queue.
  generate
    for (genvar m = 0; m < MACROS; m++) begin : g_macro
      localparam BANK = m / ASL_CTB_COLS;
      logic [ENTRIES-1:0] late;

      always_comb begin
        for (int e = 0; e < ENTRIES; e++) begin
          late[e] = 1'b0;
          for (int age = 0; age < HISTORY; age++) begin
            late[e] |= seen_valid[m][age] &&
                seen_key[m][age] == {pick_row[BANK*ASL_CTB_ROW_W+:ASL_CTB_ROW_W], PATH_W'(e)};
          end
          for (int slot = 0; slot < ASL_CTB_QUEUE; slot++) begin
            late[e] |= queue_wait[m*ASL_CTB_QUEUE+slot] &&
                queue_key[(m*ASL_CTB_QUEUE+slot)*KEY_W+:KEY_W] ==
                {pick_row[BANK*ASL_CTB_ROW_W+:ASL_CTB_ROW_W], PATH_W'(e)};
          end
        end
      end

      a_clear_not_late :
      assert property (@(posedge clk) disable iff (!rst_n)
          pick_wen[m] && since_reset >= HISTORY |-> (pick_bytes[m*ENTRIES+:ENTRIES] & late) == '0);

      a_clear_has_bytes :
      assert property (@(posedge clk) disable iff (!rst_n)
          pick_wen[m] |-> pick_bytes[m*ENTRIES+:ENTRIES] != '0);

      a_clear_holds_queue :
      assert property (@(posedge clk) disable iff (!rst_n) pick_wen[m] |-> !head_valid[m]);

      a_init_owns_port :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctb_clr_q[BANK] |-> !pick_wen[m] && !head_valid[m]);
    end
  endgenerate

  // ---------------------------------------------------------------- pointer words and results
  // The checker keeps, for every leaf, the last result presented and whether
  // it is newer than the leaf's last result write, and for every bank the
  // rows of the results written in the last HISTORY cycles. These are the
  // properties of the bounded proof in dv/formal/pend (p_pend_only_pick,
  // p_result_newer, p_pend_set_by_result), on the full table.
  localparam LEAVES = ASL_CTB_BANKS * ASL_CTB_ROWS;

  logic [ASL_SKEW_W-1:0] last_value[LEAVES];
  logic [ASL_STAMP_SHIFT_W-1:0] last_shift[LEAVES];
  logic [LEAVES-1:0] fresh;
  logic [HISTORY-1:0] rhist_valid[ASL_CTB_BANKS];
  logic [ASL_CTB_ROW_W-1:0] rhist_row[ASL_CTB_BANKS][HISTORY];
  logic [1:0] res_valid_h;
  logic [ASL_CTB_BANKS-1:0] res_write;

  always_comb begin
    for (int b = 0; b < ASL_CTB_BANKS; b++) begin
      res_write[b] = pw_wen[b] && !ctb_clr_q[b] && pw_wmask[b*ASL_PW_W+ASL_PW_RES_LSB];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= '0;
      res_valid_h <= '0;
      for (int b = 0; b < ASL_CTB_BANKS; b++) rhist_valid[b] <= '0;
    end else begin
      res_valid_h <= {res_valid_h[0], res_valid};
      for (int b = 0; b < ASL_CTB_BANKS; b++) begin
        rhist_valid[b]  <= {rhist_valid[b][HISTORY-2:0], res_write[b]};
        rhist_row[b][0] <= pw_row[b*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];
        for (int k = 1; k < HISTORY; k++) rhist_row[b][k] <= rhist_row[b][k-1];
        // A result write or the init clear of a row leaves no newer result.
        if (pw_wen[b] && (res_write[b] || ctb_clr_q[b])) begin
          fresh[{pw_row[b*ASL_CTB_ROW_W+:ASL_CTB_ROW_W], 3'(b)}] <= 1'b0;
        end
      end
      if (res_valid) begin
        fresh[res_leaf]      <= 1'b1;
        last_value[res_leaf] <= res_value;
        last_shift[res_leaf] <= res_shift;
      end
    end
  end

  generate
    for (genvar b = 0; b < ASL_CTB_BANKS; b++) begin : g_pw
      wire [ASL_CTB_ROW_W-1:0] row = pw_row[b*ASL_CTB_ROW_W+:ASL_CTB_ROW_W];
      wire [ASL_LEAF_W-1:0] leaf = {row, 3'(b)};
      wire [ASL_PW_W-1:0] data = pw_wdata[b*ASL_PW_W+:ASL_PW_W];
      wire [ASL_PW_W-1:0] mask = pw_wmask[b*ASL_PW_W+:ASL_PW_W];
      wire live = pw_wen[b] && !ctb_clr_q[b];
      logic seen;

      always_comb begin
        seen = 1'b0;
        for (int k = 0; k < HISTORY; k++) seen |= rhist_valid[b][k] && rhist_row[b][k] == row;
      end

      // The pending bit is written 0 only by a pick pointer write of the
      // row that carried the report, with no result of the row written in
      // the three cycles before or in this one.
      a_pend_only_pick :
      assert property (@(posedge clk) disable iff (!rst_n)
          live && mask[ASL_PW_PEND_BIT] && !data[ASL_PW_PEND_BIT] |->
          ptr_wen[b] && pend_clr[b] && row == ptr_row[b*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] && !seen &&
          !res_write[b]);

      // The pending bit is set only with a result.
      a_pend_set_by_result :
      assert property (@(posedge clk) disable iff (!rst_n)
          live && mask[ASL_PW_PEND_BIT] && data[ASL_PW_PEND_BIT] |-> res_write[b]);

      // A result write stores the latest result presented for the leaf,
      // newer than its last one, with the pending bit and even parity.
      a_result_newer :
      assert property (@(posedge clk) disable iff (!rst_n)
          res_write[b] |-> fresh[leaf] && data[ASL_PW_RES_LSB+:ASL_SKEW_W] == last_value[leaf] &&
          data[ASL_PW_SHIFT_LSB+:ASL_STAMP_SHIFT_W] == last_shift[leaf] &&
          mask[ASL_PW_PAR_BIT:ASL_PW_PEND_BIT] == '1 && data[ASL_PW_PEND_BIT] &&
          !(^data[ASL_PW_PAR_BIT:ASL_PW_RES_LSB]));

      // A pick pointer write always writes its pointer and count.
      a_pick_writes_pointer :
      assert property (@(posedge clk) disable iff (!rst_n)
          ptr_wen[b] && !ctb_clr_q[b] |-> pw_wen[b] &&
          row == ptr_row[b*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] && mask[ASL_PW_PICK_W-1:0] == '1 &&
          data[ASL_PW_PICK_W-1:0] == ptr_value[b*ASL_PW_PICK_W+:ASL_PW_PICK_W]);

      // Only a pick writes the pointer and count, and the init clear owns
      // the port with a whole zero word.
      a_pointer_only_pick :
      assert property (@(posedge clk) disable iff (!rst_n)
          live && mask[ASL_PW_PICK_W-1:0] != '0 |-> ptr_wen[b]);

      a_init_clears_word :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctb_clr_q[b] |-> pw_wen[b] && mask == '1 && data == '0);
    end
  endgenerate

  // A lost result is shown two cycles after a result was presented.
  a_lost_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_ev_lost |-> res_valid_h[1]);

  // ---------------------------------------------------------------- events
  a_drop_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_tl_drop_count <= 3'(ASL_LANES));

endmodule

bind asl_ctb_tol asl_ctb_tol_sva u_tol_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctb_clr_q        (ctb_clr_q),
    .head_valid       (tol_head_valid),
    .head_key         (tol_head_key),
    .queue_wait       (tol_queue_wait),
    .queue_key        (tol_queue_key),
    .pick_wen         (tol_pick_wen),
    .pick_bytes       (tol_pick_bytes),
    .pick_row         (tol_pick_row),
    .ptr_wen          (fbtx_tl_ptr_wen),
    .ptr_row          (fbtx_tl_ptr_row),
    .ptr_value        (fbtx_tl_ptr_value),
    .pend_clr         (fbtx_tl_pend_clr),
    .res_valid        (skew_res_valid),
    .res_leaf         (skew_res_leaf),
    .res_value        (skew_res_value),
    .res_shift        (skew_res_shift),
    .pw_wen           (tol_pw_wen),
    .pw_row           (tol_pw_row),
    .pw_wdata         (tol_pw_wdata),
    .pw_wmask         (tol_pw_wmask),
    .ctb_tl_drop_count(ctb_tl_drop_count),
    .ctb_ev_lost      (ctb_ev_lost)
);

// ============================================================================
// write queue, checked from its ports
// ============================================================================

module asl_ctb_tol_queue_sva (
    clk,
    rst_n,
    ctb_flush_q,
    ctb_hold,
    ctb_lane_hit,
    ctb_head_valid,
    ctb_lane_drop,
    ctb_wait_valid
);

  `include "asl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ctb_flush_q;
  input logic ctb_hold;
  input logic [ASL_LANES-1:0] ctb_lane_hit;
  input logic ctb_head_valid;
  input logic [ASL_LANES-1:0] ctb_lane_drop;
  input logic [ASL_CTB_QUEUE-1:0] ctb_wait_valid;

  // ---------------------------------------------------------------- occupancy
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ctb_wait_valid) <= ASL_CTB_QUEUE);

  // Waiting slots grow by at most the lanes of a cycle.
  a_occupancy_step :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      ctb_flush_q
  ) |-> $countones(
      ctb_wait_valid
  ) <= $countones(
      $past(ctb_wait_valid)
  ) + $countones(
      $past(ctb_lane_hit)
  ));

  // A drop happens only at four waiting writes, and leaves the queue full.
  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctb_lane_drop != '0 && !ctb_flush_q |=> ctb_wait_valid == '1);

  a_drop_only_hit :
  assert property (@(posedge clk) disable iff (!rst_n) (ctb_lane_drop & ~ctb_lane_hit) == '0);

  // ---------------------------------------------------------------- head
  a_hold_stops_head :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_hold |-> !ctb_head_valid);

  a_head_waits :
  assert property (@(posedge clk) disable iff (!rst_n) ctb_head_valid |-> ctb_wait_valid != '0);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) $past(ctb_flush_q) |-> ctb_wait_valid == '0);

endmodule

bind asl_ctb_queue asl_ctb_tol_queue_sva u_tol_queue_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctb_flush_q   (ctb_flush_q),
    .ctb_hold      (ctb_hold),
    .ctb_lane_hit  (ctb_lane_hit),
    .ctb_head_valid(ctb_head_valid),
    .ctb_lane_drop (ctb_lane_drop),
    .ctb_wait_valid(ctb_wait_valid)
);
