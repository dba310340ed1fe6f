// ============================================================================
// asl_pick_formal.sv : change bits against a last-arrival reference
// ============================================================================

module asl_pick_formal (
    clk,
    arr_valid,
    arr_leaf,
    arr_tag,
    arr_metric,
    pick_valid,
    pick_row,
    pick_stamp,
    skew_en,
    stamp_every,
    stamp_shift,
    res_valid,
    res_row,
    res_value,
    res_shift,
    watch
);

  `include "asl_defs.vh"
  `include "asl_tl_formal_params.vh"

  localparam ENTRY_W = 5;

  input wire clk;
  input wire [ASL_LANES-1:0] arr_valid;
  input wire [ASL_LANES-1:0] arr_leaf;
  input wire [ASL_LANES*TAG_W-1:0] arr_tag;
  input wire [ASL_LANES*ASL_METRIC_W-1:0] arr_metric;
  input wire [ASL_LANES-1:0] pick_valid;
  input wire [ASL_LANES-1:0] pick_row;
  input wire [ASL_LANES*ASL_STAMP_W-1:0] pick_stamp;
  input wire skew_en;
  input wire [ASL_STAMP_EVERY_W-1:0] stamp_every;
  input wire [ASL_STAMP_SHIFT_W-1:0] stamp_shift;
  input wire res_valid;
  input wire res_row;
  input wire [ASL_SKEW_W-1:0] res_value;
  input wire [ASL_STAMP_SHIFT_W-1:0] res_shift;
  input wire [ENTRY_W-1:0] watch;

  // ---------------------------------------------------------------- arrivals
  wire [  ASL_LANES*ASL_LEAF_W-1:0] tl_leaf;
  wire [ASL_LANES*ASL_UPLINK_W-1:0] tl_tag;

  genvar lane;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_stim
      assign tl_leaf[lane*ASL_LEAF_W+:ASL_LEAF_W] = {6'd0, arr_leaf[lane], 3'd0};
      assign tl_tag[lane*ASL_UPLINK_W+:ASL_UPLINK_W] = {2'd0, arr_tag[lane*TAG_W+:TAG_W]};
    end
  endgenerate

  `include "asl_tl_formal_env.svh"

  // ---------------------------------------------------------------- start state
  // The run starts from a cleared table, as an init leaves it.
  wire [WORD_W-1:0] pointer0 = u_tol.g_bank[0].u_ptr_ram.mem_q[0];
  wire [WORD_W-1:0] pointer1 = u_tol.g_bank[0].u_ptr_ram.mem_q[1];

  always @(*) begin
    if (!rst_n) begin
      m_start_clear : assume ((word00 | word01 | word10 | word11 | pointer0 | pointer1) == 0);
    end
  end

  // ---------------------------------------------------------------- watched entry
  // The solver picks one entry, held for the whole run, and the checks
  // below follow it. Every entry is covered because the choice is free.
  reg [ENTRY_W-1:0] watch_q;
  reg watch_held = 1'b0;

  always @(posedge clk) begin
    watch_q    <= watch;
    watch_held <= 1'b1;
  end

  always @(*) begin
    if (watch_held) begin
      m_watch_fixed : assume (watch == watch_q);
    end
  end

  wire watch_row = watch[ENTRY_W-1];
  wire watch_col = watch[TAG_W-1];
  wire [2:0] watch_path = watch[2:0];

  // One arrival a cycle keeps the queue merges out of the search. Merges of
  // same-cycle arrivals are left to the unit test.
  always @(*) begin
    m_one_arrival : assume ((arr_valid & (arr_valid - 4'd1)) == 4'd0);
  end

  // ---------------------------------------------------------------- reference
  // The metric of the last arrival to the watched entry that its queue
  // took, in lane order, zero from the start.
  reg [ASL_LANES-1:0] dropped;
  reg [ASL_METRIC_W-1:0] ref_metric = {ASL_METRIC_W{1'b0}};
  reg [ASL_METRIC_W-1:0] ref_next;
  integer ref_lane;
  integer ref_macro;

  always @(*) begin
    dropped = {ASL_LANES{1'b0}};
    for (ref_macro = 0; ref_macro < COLS; ref_macro = ref_macro + 1) begin
      dropped = dropped | u_tol.g_bank[0].u_arrival.ctb_queue_drop[ref_macro*ASL_LANES+:ASL_LANES];
    end
    ref_next = ref_metric;
    for (ref_lane = 0; ref_lane < ASL_LANES; ref_lane = ref_lane + 1) begin
      if (arr_valid[ref_lane] && !dropped[ref_lane] &&
          {arr_leaf[ref_lane], arr_tag[ref_lane*TAG_W+:TAG_W]} == watch) begin
        ref_next = arr_metric[ref_lane*ASL_METRIC_W+:ASL_METRIC_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) ref_metric <= ref_next;
  end

  // ---------------------------------------------------------------- clears against the reference
  // A clear of the watched entry that reaches its macro writes the metric
  // of the entry's last arrival, and its response carries that metric two
  // cycles later.
  wire [ASL_LANES-1:0] cleared;
  wire [ASL_LANES-1:0] cleared_watch;
  reg [ASL_LANES-1:0] expect_q[1:2];
  reg [ASL_METRIC_W-1:0] expect_metric_q[1:2];

  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_clear
      wire [TAG_W-1:0] tag = clr_tag[lane*ASL_UPLINK_W+:TAG_W];
      wire row = clr_leaf[lane*ASL_LEAF_W+3];
      wire [ASL_METRIC_W-1:0] metric = clr_metric[lane*ASL_METRIC_W+:ASL_METRIC_W];

      assign cleared[lane] = clr_valid[lane] && u_tol.tol_pick_wen[tag[TAG_W-1]] &&
          u_tol.tol_pick_bytes[tag[TAG_W-1]*8+tag[2:0]];
      assign cleared_watch[lane] = cleared[lane] && {row, tag} == watch;

      always @(*) begin
        if (rst_n && cleared_watch[lane]) begin
          a_clear_metric : assert (metric == ref_metric);
        end
        if (rst_n && cleared[lane]) begin
          a_clear_row : assert (u_tol.tol_pick_row[0] == row);
        end
        if (rst_n && expect_q[2][lane]) begin
          a_response_carries :
          assert (rsp_valid[lane] &&
              rsp_shim[lane*ASL_SHIM_W+ASL_SHIM_KIND_LSB+:ASL_SHIM_KIND_W] == ASL_SHIM_KIND_PAIR &&
              rsp_shim[lane*ASL_SHIM_W+ASL_SHIM_FTAG_LSB+:ASL_UPLINK_W] ==
              {2'd0, watch[TAG_W-1:0]} &&
              rsp_shim[lane*ASL_SHIM_W+ASL_SHIM_FMET_LSB+:ASL_METRIC_W] == expect_metric_q[2]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    expect_q[1] <= rst_n ? cleared_watch : {ASL_LANES{1'b0}};
    expect_q[2] <= rst_n ? expect_q[1] : {ASL_LANES{1'b0}};
    expect_metric_q[1] <= ref_metric;
    expect_metric_q[2] <= expect_metric_q[1];
  end

  // ---------------------------------------------------------------- watched entry in the macro
  wire [WORD_W-1:0] watch_word = watch_row ? (watch_col ? word11 : word10) :
      (watch_col ? word01 : word00);
  wire [ASL_TL_W-1:0] watch_entry = watch_word[watch_path*ASL_TL_W+:ASL_TL_W];

  // A change bit falls only where a pick clear wrote the entry.
  reg change_q;
  reg cleared_q;
  reg started_q = 1'b0;

  always @(posedge clk) begin
    change_q  <= watch_entry[ASL_TL_CHANGE_BIT];
    cleared_q <= |cleared_watch;
    started_q <= rst_n;
  end

  always @(*) begin
    if (started_q && change_q && !watch_entry[ASL_TL_CHANGE_BIT]) begin
      a_only_picks_clear : assert (cleared_q);
    end
  end

  // With no write to it waiting, the entry holds the reference metric and
  // good parity, and a queue head that writes it carries the reference.
  wire [ASL_CTB_QUEUE-1:0] wait_valid = watch_col ? u_tol.g_bank[0].g_col[1].tol_wait_valid :
      u_tol.g_bank[0].g_col[0].tol_wait_valid;
  wire [ASL_CTB_QUEUE*10-1:0] wait_key = watch_col ? u_tol.g_bank[0].g_col[1].tol_wait_key :
      u_tol.g_bank[0].g_col[0].tol_wait_key;
  wire head_valid = u_tol.tol_head_valid[watch_col];
  wire [9:0] head_key = watch_col ? u_tol.tol_head_key[19:10] : u_tol.tol_head_key[9:0];
  wire [ASL_METRIC_W-1:0] head_metric = watch_col ? u_tol.g_bank[0].g_col[1].tol_head_metric :
      u_tol.g_bank[0].g_col[0].tol_head_metric;
  reg pending;
  integer slot;

  always @(*) begin
    pending = 1'b0;
    for (slot = 0; slot < ASL_CTB_QUEUE; slot = slot + 1) begin
      if (wait_valid[slot] && wait_key[slot*10+:10] == {6'd0, watch_row, watch_path}) begin
        pending = 1'b1;
      end
    end
    if (rst_n && !pending) begin
      a_stored_reference : assert (watch_entry[ASL_METRIC_W-1:0] == ref_metric && !(^watch_entry));
    end
    if (rst_n && head_valid && head_key == {6'd0, watch_row, watch_path}) begin
      a_head_reference : assert (head_metric == ref_metric);
    end
  end

  // ---------------------------------------------------------------- reads in flight
  // A pick read of the watched leaf returns the reference metric unless an
  // arrival to the entry was waiting at the read or was taken since. The
  // dirty flag of stage s covers the s - 1 cycles from the read.
  reg taken_watch;
  reg dirty_q[2:4];

  always @(*) begin
    taken_watch = 1'b0;
    for (ref_lane = 0; ref_lane < ASL_LANES; ref_lane = ref_lane + 1) begin
      if (arr_valid[ref_lane] && !dropped[ref_lane] &&
          {arr_leaf[ref_lane], arr_tag[ref_lane*TAG_W+:TAG_W]} == watch) begin
        taken_watch = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    dirty_q[2] <= pending | taken_watch;
    dirty_q[3] <= dirty_q[2] | taken_watch;
    dirty_q[4] <= dirty_q[3] | taken_watch;
  end

  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_flight
      wire [BANKS*TAGS*ASL_TL_W-1:0] read_row = rd_data;
      wire [TAGS*ASL_METRIC_W-1:0] metric3 = u_fbtx.g_table.fbtx_metric_q[3][lane];
      wire [TAGS*ASL_METRIC_W-1:0] metric4 = u_fbtx.g_table.fbtx_metric_q[4][lane];
      wire ok2 = u_fbtx.g_table.fbtx_read_ok_q[2][lane] &&
          u_fbtx.g_table.fbtx_leaf_q[2][lane*ASL_LEAF_W+3] == watch_row;
      wire ok3 = u_fbtx.g_table.fbtx_read_ok_q[3][lane] &&
          u_fbtx.g_table.fbtx_leaf_q[3][lane*ASL_LEAF_W+3] == watch_row;
      wire ok4 = u_fbtx.g_table.fbtx_read_ok_q[4][lane] &&
          u_fbtx.g_table.fbtx_leaf_q[4][lane*ASL_LEAF_W+3] == watch_row;

      always @(*) begin
        if (rst_n && ok2 && !dirty_q[2]) begin
          a_read_reference :
          assert (read_row[watch[TAG_W-1:0]*ASL_TL_W+:ASL_METRIC_W] == ref_metric);
        end
        if (rst_n && ok3 && !dirty_q[3]) begin
          a_stage3_reference :
          assert (metric3[watch[TAG_W-1:0]*ASL_METRIC_W+:ASL_METRIC_W] == ref_metric);
        end
        if (rst_n && ok4 && !dirty_q[4]) begin
          a_stage4_reference :
          assert (metric4[watch[TAG_W-1:0]*ASL_METRIC_W+:ASL_METRIC_W] == ref_metric);
        end
        if (rst_n && cleared_watch[lane]) begin
          a_clear_clean : assert (ok4 && !dirty_q[4]);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- reach
  // The run must reach a clear, one of the watched entry and its response,
  // a cancelled clear and four picks of one leaf.
  always @(*) begin
    if (rst_n) begin
      c_clear : cover (|cleared);
      c_watch_clear : cover (|cleared_watch);
      c_watch_response : cover (|expect_q[2]);
      c_cancelled : cover (|(clr_valid & ~cleared));
      c_four_picks : cover (&(pick_valid & pick_ready) && pick_row == 4'd0);
    end
  end

  wire unused_formal = ^{ptr_wen, ptr_row, ptr_value, drop_count, ev_pick, ev_changed, ev_refresh,
      ev_perr, rd_ptr, pend_clr, ev_lost, ev_stamp, ev_report, ev_rperr};

endmodule
