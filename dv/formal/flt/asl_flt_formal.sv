// ============================================================================
// asl_flt_formal.sv : flowlet store against an in-order reference memory
// ============================================================================

module asl_flt_formal (
    clk,
    lane_flt_valid_s3,
    lane_index_s3,
    lane_wr_en_s15,
    lane_wr_hit_s15,
    lane_wr_entry_s15,
    age_now_q,
    csr_gap,
    age_clr_en,
    age_clr_row,
    desc_ts_s3,
    desc_gap_s3,
    desc_tag_s3,
    chg_mask,
    chg_live,
    lane_snap
);

  `include "asl_defs.vh"

  parameter WB_DEPTH = 16;
`ifndef FLT_CHECK
`define FLT_CHECK 1023
`endif
`ifndef FLT_SEL
`define FLT_SEL -1
`endif
  localparam [9:0] CHECK = `FLT_CHECK;
  localparam integer SEL = `FLT_SEL;

  localparam ROWS = 2;
  localparam ROW_W = 1;
  localparam IDX_W = ROW_W + ASL_FLT_BANK_W;
  localparam ENTRIES = ROWS * ASL_FLT_BANKS;
  localparam [1:0] SW_READ = 2'd0;
  localparam [1:0] SW_WAIT = 2'd1;
  localparam [1:0] SW_WRITE = 2'd2;
  localparam [ASL_TS_W-1:0] TS_MAX = {ASL_TS_W{1'b1}};

  input wire clk;
  input wire lane_flt_valid_s3;
  input wire [IDX_W-1:0] lane_index_s3;
  input wire lane_wr_en_s15;
  input wire lane_wr_hit_s15;
  input wire [ASL_ENT_DATA_W-1:0] lane_wr_entry_s15;
  input wire [ASL_TS_W-1:0] age_now_q;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire age_clr_en;
  input wire [ASL_FLT_ROW_W-1:0] age_clr_row;

  // Free per-descriptor values for the class check: the timestamp T of
  // cycle t, the descriptor's own gap G and its tag, taken at s3, and the
  // group's member and live vectors and the status snapshot at the check.
  input wire [ASL_TS_W-1:0] desc_ts_s3;
  input wire [ASL_TS_W-1:0] desc_gap_s3;
  input wire [ASL_FLT_TAG_W-1:0] desc_tag_s3;
  input wire [ASL_UPLINKS-1:0] chg_mask;
  input wire [ASL_UPLINKS-1:0] chg_live;
  input wire [ASL_UPLINKS-1:0] lane_snap;

  // ---------------------------------------------------------------- reset
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // one cycle after reset, the registered timestamps agree
  reg settled = 1'b0;
  always @(posedge clk) settled <= rst_n;

  // ---------------------------------------------------------------- lane write register
  // The lane's s15 write is free at the ports and held here for s16, as the
  // lane holds it. The write carries the timestamp T of its descriptor for
  // the run time of a drop mark, and a free hit flag.
  reg                      lane_wr_v_s16 = 1'b0;
  reg                      lane_wr_hit_s16 = 1'b0;
  reg [ASL_ENT_DATA_W-1:0] lane_wr_entry_s16;
  reg [      ASL_TS_W-1:0] lane_wr_ts_s16;

  always @(posedge clk) begin
    lane_wr_v_s16     <= rst_n & lane_wr_en_s15;
    lane_wr_hit_s16   <= rst_n & lane_wr_en_s15 & lane_wr_hit_s15;
    lane_wr_entry_s16 <= lane_wr_entry_s15;
  end

  // ---------------------------------------------------------------- design
  wire [ASL_ENT_DATA_W-1:0] flt_entry_s7;
  wire                      flt_match_s7;
  wire [ASL_ENT_DATA_W-1:0] flt_entry_s8;
  wire                      flt_dep_s8;
  wire                      flt_cover_s8;
  wire                      flt_mark_s8;
  wire                      flt_run_s8;
  wire [      ASL_TS_W-1:0] flt_run_age_s8;
  wire [ASL_ENT_DATA_W-1:0] flt_entry_s14;
  wire                      flt_match_s14;
  wire [ASL_ENT_DATA_W-1:0] flt_entry_s15;
  wire                      flt_match_s15;
  wire [     ASL_FEV_W-1:0] flt_events;
  wire [ASL_FLT_WCNT_W-1:0] flt_wr_count;

  asl_flt #(
      .ROWS    (ROWS),
      .ROW_W   (ROW_W),
      .WB_DEPTH(WB_DEPTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_flt_valid_s3(lane_flt_valid_s3),
      .lane_index_s3    (lane_index_s3),
      .flt_entry_s7     (flt_entry_s7),
      .flt_match_s7     (flt_match_s7),
      .flt_entry_s8     (flt_entry_s8),
      .flt_dep_s8       (flt_dep_s8),
      .flt_cover_s8     (flt_cover_s8),
      .flt_mark_s8      (flt_mark_s8),
      .flt_run_s8       (flt_run_s8),
      .flt_run_age_s8   (flt_run_age_s8),
      .flt_entry_s14    (flt_entry_s14),
      .flt_match_s14    (flt_match_s14),
      .flt_entry_s15    (flt_entry_s15),
      .flt_match_s15    (flt_match_s15),
      .lane_wr_v_s16    (lane_wr_v_s16),
      .lane_wr_hit_s16  (lane_wr_hit_s16),
      .lane_wr_entry_s16(lane_wr_entry_s16),
      .lane_wr_ts_s16   (lane_wr_ts_s16),
      .age_now_q        (age_now_q),
      .csr_gap          (csr_gap),
      .age_clr_en       (age_clr_en),
      .age_clr_bank     ({ASL_FLT_BANKS{age_clr_en}}),
      .age_clr_row      (age_clr_row),
      .flt_events       (flt_events),
      .flt_wr_count     (flt_wr_count)
  );

  // ---------------------------------------------------------------- descriptor history
  // Stage k holds the descriptor that was at s3 k-3 cycles ago. The s16
  // write timestamp is that of the descriptor of s15 a cycle earlier.
  reg [16:4] h_v = 13'd0;
  reg [IDX_W-1:0] h_idx[4:16];
  reg [ASL_TS_W-1:0] h_ts[4:16];
  reg [ASL_TS_W-1:0] h_gap[4:16];
  reg [ASL_FLT_TAG_W-1:0] h_tag[4:16];
  integer k;

  always @(posedge clk) begin
    h_v[4]   <= rst_n & lane_flt_valid_s3;
    h_idx[4] <= lane_index_s3;
    h_ts[4]  <= desc_ts_s3;
    h_gap[4] <= desc_gap_s3;
    h_tag[4] <= desc_tag_s3;
    lane_wr_ts_s16 <= h_ts[15];
    for (k = 4; k < 16; k = k + 1) begin
      h_v[k+1]   <= h_v[k];
      h_idx[k+1] <= h_idx[k];
      h_ts[k+1]  <= h_ts[k];
      h_gap[k+1] <= h_gap[k];
      h_tag[k+1] <= h_tag[k];
    end
  end

  // ---------------------------------------------------------------- reference memory
  // Writes are applied in descriptor order at their broadcast cycle. The
  // write of s16 is the lane register above, for the descriptor of s15 one
  // cycle earlier.
  wire                      ref_wr_v = lane_wr_v_s16;
  reg  [         IDX_W-1:0] ref_wr_idx;
  wire [ASL_ENT_DATA_W-1:0] ref_wr_data = lane_wr_entry_s16;
  reg  [ASL_ENT_DATA_W-1:0] ref_mem                     [0:ENTRIES-1];
  reg  [       ENTRIES-1:0] ref_known = {ENTRIES{1'b0}};

  always @(posedge clk) begin
    ref_wr_idx <= h_idx[15];
    if (ref_wr_v) begin
      ref_mem[ref_wr_idx]   <= ref_wr_data;
      ref_known[ref_wr_idx] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- entry functions
  function automatic [ASL_ENT_W-1:0] full;
    input [ASL_ENT_DATA_W-1:0] data;
    full = {^data, data};
  endfunction

  function automatic [ASL_ENT_DATA_W-1:0] cleared;
    input [ASL_ENT_DATA_W-1:0] data;
    begin
      cleared = data;
      cleared[ASL_ENT_VALID_BIT] = 1'b0;
    end
  endfunction

  function automatic [ASL_TS_W-1:0] age;
    input [ASL_ENT_DATA_W-1:0] data;
    age = age_now_q - data[ASL_ENT_TS_LSB+:ASL_TS_W];
  endfunction

  // An entry is stale when the sweeper may clear it, older than the clear
  // age, the larger of GAP and 2047 (section 5.8).
  localparam [ASL_TS_W-1:0] CLEAR_MIN = ASL_FLT_CLEAR_MIN;
  localparam [ASL_TS_W-1:0] GAP_PROVED_MAX = CLEAR_MIN - 12'd17;
  wire [ASL_TS_W-1:0] clear_age = csr_gap > CLEAR_MIN ? csr_gap : CLEAR_MIN;

  function automatic stale;
    input [ASL_ENT_DATA_W-1:0] data;
    stale = data[ASL_ENT_VALID_BIT] && age(data) > clear_age;
  endfunction

  // The sweeper may have cleared valid on a stale entry.
  // Entries in flight carry no parity.
  function automatic accept;
    input [ASL_ENT_DATA_W-1:0] got;
    input [ASL_ENT_DATA_W-1:0] want;
    accept = (got == want) || (stale(want) && got == cleared(want));
  endfunction

  // As accept, with staleness taken from the old flag of the entry.
  function automatic accept_old;
    input [ASL_ENT_DATA_W-1:0] got;
    input [ASL_ENT_DATA_W-1:0] want;
    input old;
    accept_old = (got == want) || (old && got == cleared(want));
  endfunction

  // As accept_old, for bank words with their parity bit.
  function automatic accept_word;
    input [ASL_ENT_W-1:0] got;
    input [ASL_ENT_DATA_W-1:0] want;
    input old;
    accept_word = (got == full(want)) || (old && got == full(cleared(want)));
  endfunction

  // ---------------------------------------------------------------- old flags
  // An entry is old once it has been stale since its last write. Proofs
  // carry this flag instead of redoing timestamp arithmetic in every stage.
  reg [ENTRIES-1:0] ref_old = {ENTRIES{1'b0}};

  always @(posedge clk) begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      if (ref_wr_v && ref_wr_idx == k) ref_old[k] <= 1'b0;
      else ref_old[k] <= ref_old[k] | stale(ref_mem[k]);
    end
  end

  // ---------------------------------------------------------------- environment
  reg [ASL_TS_W-1:0] prev_now;
  reg [ASL_TS_W-1:0] prev_gap;
  reg                started = 1'b0;

  always @(posedge clk) begin
    prev_now <= age_now_q;
    prev_gap <= csr_gap;
    started  <= 1'b1;
  end

  always @(*) begin
    assume (!age_clr_en);
    assume (!flt_events[ASL_FEV_WB_DROP]);
    assume ((u_dut.u_wbuf.wb_fill & u_dut.u_wbuf.wb_v_q) == {WB_DEPTH{1'b0}});
    if (!rst_n) assume (!lane_flt_valid_s3);
    if (lane_wr_en_s15) assume (h_v[15]);
    if (lane_wr_en_s15) assume (lane_wr_entry_s15[ASL_ENT_TS_LSB+:ASL_TS_W] == age_now_q);
    if (started) begin
      assume (age_now_q == prev_now || age_now_q == prev_now + 1'b1);
      assume (csr_gap == prev_gap);
    end
    // The harness takes staleness from the timestamp of the current cycle,
    // and a descriptor at s16 may be 16 quanta behind it. A cleared entry
    // is then at least 2032 quanta old for that descriptor and must be
    // older than GAP, which allows GAP up to 2031. The proved range stops
    // at 2030, one quantum short of that.
    assume (csr_gap >= 1 && csr_gap <= GAP_PROVED_MAX);
    if (lane_flt_valid_s3) begin
      assume (desc_gap_s3 <= csr_gap);
      assume (ts_lag(desc_ts_s3) <= 3);
    end
  end

  // No valid entry of the reference reaches age 4095, so its age never wraps.
  genvar gi;
  generate
    for (gi = 0; gi < ENTRIES; gi = gi + 1) begin : g_nowrap
      always @(*) begin
        if (ref_known[gi] && ref_mem[gi][ASL_ENT_VALID_BIT]) assume (age(ref_mem[gi]) != TS_MAX);
      end
    end
  endgenerate

  // ---------------------------------------------------------------- class rule
  // Section 5.3 with the descriptor's own gap G: a matching tag is judged
  // against G (fresh) and another tag against GAP (held). The class is
  // 1 hit, 2 collision and 0 start, and bit 2 is the early start of the
  // tile request, which leaves out the member check.
  function automatic [ASL_TS_W-1:0] ts_lag;
    input [ASL_TS_W-1:0] ts;
    ts_lag = age_now_q - ts;
  endfunction

  function automatic [2:0] lane_class;
    input [ASL_ENT_DATA_W-1:0] data;
    input [ASL_TS_W-1:0] ts;
    input [ASL_TS_W-1:0] own_gap;
    input [ASL_FLT_TAG_W-1:0] tag;
    reg [ASL_TS_W-1:0] entry_age;
    reg [ASL_UPLINK_W-1:0] path;
    reg fresh;
    reg held;
    reg same;
    reg hit;
    reg collision;
    begin
      entry_age = ts - data[ASL_ENT_TS_LSB+:ASL_TS_W];
      path = data[ASL_ENT_PATH_LSB+:ASL_UPLINK_W];
      fresh = data[ASL_ENT_VALID_BIT] && entry_age <= own_gap;
      held = data[ASL_ENT_VALID_BIT] && entry_age <= csr_gap;
      same = data[ASL_ENT_TAG_LSB+:ASL_FLT_TAG_W] == tag;
      hit = same && fresh && chg_mask[path] && chg_live[path];
      collision = (!same && held) || (same && fresh && !chg_mask[path]);
      lane_class[1:0] = hit ? 2'd1 : collision ? 2'd2 : 2'd0;
      lane_class[2] = same ? !fresh || !lane_snap[path] : !held;
    end
  endfunction

  // ---------------------------------------------------------------- lane views
  // The lane forwards its own write under the registered match flags.
  wire [ASL_ENT_DATA_W-1:0] view7 = (flt_match_s7 & lane_wr_v_s16) ? lane_wr_entry_s16 : flt_entry_s7;
  wire [ASL_ENT_DATA_W-1:0] view14 = (flt_match_s14 & lane_wr_v_s16) ? lane_wr_entry_s16 : flt_entry_s14;
  wire [ASL_ENT_DATA_W-1:0] view15 = (flt_match_s15 & lane_wr_v_s16) ? lane_wr_entry_s16 : flt_entry_s15;

  // ---------------------------------------------------------------- expected entries
  // The views of s7 and s14 are the entries that s8 and s15 load at the
  // next edge, so the write of s16 is applied to them.
  wire                      bc15 = ref_wr_v && ref_wr_idx == h_idx[15];
  wire [ASL_ENT_DATA_W-1:0] want15 = bc15 ? ref_wr_data : ref_mem[h_idx[15]];
  wire                      known15 = bc15 || ref_known[h_idx[15]];
  wire                      bc14 = ref_wr_v && ref_wr_idx == h_idx[14];
  wire [ASL_ENT_DATA_W-1:0] want14 = bc14 ? ref_wr_data : ref_mem[h_idx[14]];
  wire                      known14 = bc14 || ref_known[h_idx[14]];
  wire                      bc7 = ref_wr_v && ref_wr_idx == h_idx[7];
  wire [ASL_ENT_DATA_W-1:0] want7 = bc7 ? ref_wr_data : ref_mem[h_idx[7]];
  wire                      known7 = bc7 || ref_known[h_idx[7]];
  wire [ASL_ENT_DATA_W-1:0] want8 = ref_mem[h_idx[8]];
  wire                      known8 = ref_known[h_idx[8]];

  reg                       dep8;
  always @(*) begin
    dep8 = 1'b0;
    for (k = 9; k <= 16; k = k + 1) begin
      if (h_v[k] && h_idx[k] == h_idx[8]) dep8 = 1'b1;
    end
  end

  // ---------------------------------------------------------------- properties
  always @(*) begin
    if (CHECK[0]) begin
      if (rst_n && h_v[15] && known15) assert (accept(view15, want15));
      if (rst_n && h_v[14] && known14) assert (accept(view14, want14));
      if (rst_n && h_v[8] && known8) assert (accept(flt_entry_s8, want8));
      if (rst_n && h_v[7] && known7) assert (accept(view7, want7));
      if (rst_n && h_v[8]) assert (flt_dep_s8 == dep8);
      if (rst_n && h_v[15] && known15) begin
        assert (lane_class(view15, h_ts[15], h_gap[15], h_tag[15])
            == lane_class(want15, h_ts[15], h_gap[15], h_tag[15]));
      end
      if (rst_n && h_v[14] && known14) begin
        assert (lane_class(view14, h_ts[14], h_gap[14], h_tag[14])
            == lane_class(want14, h_ts[14], h_gap[14], h_tag[14]));
      end
      if (rst_n && h_v[8] && known8) begin
        assert (lane_class(flt_entry_s8, h_ts[8], h_gap[8], h_tag[8])
            == lane_class(want8, h_ts[8], h_gap[8], h_tag[8]));
      end
      if (rst_n && h_v[7] && known7) begin
        assert (lane_class(view7, h_ts[7], h_gap[7], h_tag[7])
            == lane_class(want7, h_ts[7], h_gap[7], h_tag[7]));
      end
    end
  end

  // ---------------------------------------------------------------- invariants
  // Strengthening for k-induction in nine groups, t a c w d m s l g. Every
  // group is asserted in its own task, which assumes all groups in the
  // previous cycle and the groups before it in the current cycle; the
  // properties assume all of them. The order is acyclic, so the tasks
  // together make one induction proof. The basecase of each task checks its
  // group from reset. The reference is indexed with constants only, which
  // keeps the induction step easy for the solvers.
  wire [ENTRIES-1:0] ok_t;
  wire ok_a;
  wire ok_c;
  wire [WB_DEPTH-1:0] ok_w;
  wire [ASL_FLT_BANKS:0] ok_d;
  wire [ENTRIES-1:0] ok_m;
  wire [ENTRIES-1:0] ok_s;
  wire [ENTRIES-1:0] ok_l;
  wire [ASL_FLT_BANKS-1:0] ok_g;
  wire [9:1] ok_now = {&ok_g, &ok_l, &ok_s, &ok_m, &ok_d, &ok_w, ok_c, ok_a, &ok_t};
  reg ok_q = 1'b1;

  localparam [9:1] LOW = CHECK[9:1] & (~CHECK[9:1] + 1'b1);
  localparam [9:1] PRIOR = (CHECK == 10'd1) ? 9'h1ff : LOW - 1'b1;

  always @(posedge clk) ok_q <= &ok_now;

  always @(*) begin
    assume (ok_q);
    assume ((ok_now & PRIOR) == PRIOR);
    if (CHECK[2]) assert (ok_a);
    if (CHECK[3]) assert (ok_c);
  end

  wire [ASL_ENT_W-1:0] wb_ent[0:WB_DEPTH-1];
  wire [IDX_W-1:0] wb_idx[0:WB_DEPTH-1];
  wire [WB_DEPTH-1:0] wb_v = u_dut.u_wbuf.wb_v_q;
  wire [15:4] fsel4 = u_dut.flt_fsel_s4;
  wire rd4 = u_dut.flt_rd_s4;
  wire use4 = u_dut.flt_use_data_s4;
  wire [IDX_W-1:0] idx4 = h_idx[4];
  wire [ASL_FLT_BANK_W-1:0] bank4 = idx4[ASL_FLT_BANK_W-1:0];
  reg [ENTRIES-1:0] in_wb;
  integer e;

  generate
    for (gi = 0; gi < WB_DEPTH; gi = gi + 1) begin : g_wbv
      assign wb_ent[gi] = u_dut.u_wbuf.wb_ent_q[gi];
      assign wb_idx[gi] = u_dut.u_wbuf.wb_idx_q[gi];
    end
  endgenerate

  always @(*) begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      in_wb[k] = 1'b0;
      for (e = 0; e < WB_DEPTH; e = e + 1) begin
        if (wb_v[e] && wb_idx[e] == k) in_wb[k] = 1'b1;
      end
    end
  end

  // group t, per entry: an old entry is stale
  generate
    for (gi = 0; gi < ENTRIES; gi = gi + 1) begin : g_old
      wire ok = !rst_n || !ref_known[gi] || !ref_old[gi] || stale(ref_mem[gi]);
      always @(*) begin
        if (CHECK[1] && (SEL < 0 || SEL == gi)) assert (ok);
      end
      assign ok_t[gi] = ok;
    end
  endgenerate

  // group a: reset, stage registers, s16 write, dependence flags
  reg a_ok;
  always @(*) begin
    a_ok = rst_n || (h_v == 13'd0 && !ref_wr_v && ref_known == {ENTRIES{1'b0}});
    for (k = 4; k <= 15; k = k + 1) begin
      if (rst_n && h_v[k] != u_dut.flt_v_q[k]) a_ok = 1'b0;
      if (rst_n && h_v[k] && h_idx[k] != u_dut.flt_idx_q[k]) a_ok = 1'b0;
    end
    if (rst_n && ref_wr_v != u_dut.flt_wr_v_s16) a_ok = 1'b0;
    if (rst_n && ref_wr_v && !(ref_wr_idx == u_dut.flt_wr_idx_s16
        && ref_wr_data == u_dut.flt_wr_data_s16 && h_v[16] && h_idx[16] == ref_wr_idx)) a_ok = 1'b0;
    if (rst_n && flt_match_s15 != (h_v[16] && u_dut.flt_wr_idx_s16 == u_dut.flt_idx_q[15])) a_ok = 1'b0;
    if (rst_n && flt_match_s14 != (h_v[16] && u_dut.flt_wr_idx_s16 == u_dut.flt_idx_q[14])) a_ok = 1'b0;
    if (rst_n && flt_match_s7 != (h_v[16] && u_dut.flt_wr_idx_s16 == u_dut.flt_idx_q[7])) a_ok = 1'b0;
    // each descriptor's T lags now by at most its stage, and its G is at
    // most GAP
    for (k = 4; k <= 16; k = k + 1) begin
      if (rst_n && h_v[k] && (ts_lag(h_ts[k]) > k || h_gap[k] > csr_gap)) a_ok = 1'b0;
    end
  end

  generate
    for (gi = 4; gi <= 8; gi = gi + 1) begin : g_dep
      reg dep;
      integer jj;
      always @(*) begin
        dep = 1'b0;
        for (jj = gi + 1; jj <= gi + 8; jj = jj + 1) begin
          if (h_v[jj] && h_idx[jj] == h_idx[gi]) dep = 1'b1;
        end
      end
      wire ok = !rst_n || u_dut.flt_dep_q[gi] == (h_v[gi] && dep);
    end
  endgenerate

  assign ok_a = a_ok && g_dep[4].ok && g_dep[5].ok && g_dep[6].ok && g_dep[7].ok && g_dep[8].ok;

  // group c: the s4 source is one of bank read, buffered or broadcast data,
  // forward; a bank read has no newer copy in flight or in the buffer
  reg c_ok;
  always @(*) begin
    c_ok = 1'b1;
    if (rst_n) begin
      if ((fsel4 & (fsel4 - 1'b1)) != 12'd0) c_ok = 1'b0;
      if ({1'b0, rd4} + {1'b0, use4} + {1'b0, |fsel4} != {1'b0, h_v[4]}) c_ok = 1'b0;
      for (k = 4; k <= 15; k = k + 1) begin
        if (fsel4[k] && !(h_v[k+1] && h_idx[k+1] == idx4)) c_ok = 1'b0;
      end
      for (k = 5; k <= 16; k = k + 1) begin
        if (rd4 && h_v[k] && h_idx[k] == idx4) c_ok = 1'b0;
      end
      if (rd4 && in_wb[idx4]) c_ok = 1'b0;
    end
  end
  assign ok_c = c_ok;

  // group w, per slot: one slot per entry, holding the latest write, and
  // the pin count of a held slot is the cycles left to the youngest lookup
  // of its index in flight from s4 to s16 (17 - s)
  localparam PIN_W = 4;

  generate
    for (gi = 0; gi < WB_DEPTH; gi = gi + 1) begin : g_wb
      reg ok;
      reg [PIN_W-1:0] pin_want;
      integer f;
      always @(*) begin
        ok = 1'b1;
        pin_want = {PIN_W{1'b0}};
        for (f = 16; f >= 4; f = f - 1) begin
          if (h_v[f] && h_idx[f] == wb_idx[gi]) pin_want = 17 - f;
        end
        if (wb_v[gi] && u_dut.u_wbuf.wb_pin_q[gi*PIN_W+:PIN_W] != pin_want) ok = 1'b0;
        for (f = gi + 1; f < WB_DEPTH; f = f + 1) begin
          if (wb_v[gi] && wb_v[f] && wb_idx[f] == wb_idx[gi]) ok = 1'b0;
        end
        for (f = 0; f < ENTRIES; f = f + 1) begin
          if (wb_v[gi] && wb_idx[gi] == f && !(ref_known[f] && wb_ent[gi] == full(ref_mem[f]))) ok = 1'b0;
        end
        ok = ok || !rst_n;
        if (CHECK[4]) assert (ok);
      end
      assign ok_w[gi] = ok;
    end
  endgenerate

  // group d: a drain writes, and a buffer lookup returns, the reference
  generate
    for (gi = 0; gi < ASL_FLT_BANKS; gi = gi + 1) begin : g_drain
      wire go = u_dut.flt_drain_go[gi];
      wire [ROW_W-1:0] row = u_dut.g_bank[gi].flt_addr;
      wire [ASL_ENT_W-1:0] wdata = u_dut.g_bank[gi].flt_wdata;
      wire [IDX_W-1:0] I0 = gi;
      wire [IDX_W-1:0] I1 = gi + ASL_FLT_BANKS;
      wire ok = !rst_n || !go
          || (row == 1'b0 ? (ref_known[I0] && in_wb[I0] && wdata == full(ref_mem[I0]))
                          : (ref_known[I1] && in_wb[I1] && wdata == full(ref_mem[I1])));
      always @(*) begin
        if (CHECK[5]) assert (ok);
      end
      assign ok_d[gi] = ok;
    end
  endgenerate

  reg look_ok;
  always @(*) begin
    look_ok = 1'b1;
    for (k = 0; k < ENTRIES; k = k + 1) begin
      if (u_dut.flt_wb_hit_s3 && lane_index_s3 == k
          && !(ref_known[k] && u_dut.flt_wb_ent_s3 == full(ref_mem[k]))) look_ok = 1'b0;
    end
    look_ok = look_ok || !rst_n;
    if (CHECK[5]) assert (look_ok);
  end
  assign ok_d[ASL_FLT_BANKS] = look_ok;

  // groups m, s and l, per entry: bank word and s4 data against the
  // reference (m), the state of every descriptor in flight (s) and the s4
  // entry (l)
  generate
    for (gi = 0; gi < ENTRIES; gi = gi + 1) begin : g_ent
      localparam [IDX_W-1:0] I = gi;
      localparam B = gi % ASL_FLT_BANKS;
      localparam R = gi / ASL_FLT_BANKS;
      wire [ASL_ENT_DATA_W-1:0] want = ref_mem[gi];
      wire known = ref_known[gi];
      wire old = ref_old[gi];
      wire [ASL_ENT_W-1:0] mem = u_dut.g_bank[B].u_ram.mem_q[R];
      reg s_ok;
      integer jj;

      wire m_ok = !rst_n || ((!known || in_wb[gi] || accept_word(mem, want, old))
          && !(use4 && idx4 == I && !(known && u_dut.flt_data_s4 == want)));
      wire l_ok = !rst_n || !(h_v[4] && idx4 == I && known) || accept_old(u_dut.flt_ent_s4, want, old);

      always @(*) begin
        s_ok = 1'b1;
        for (jj = 5; jj <= 16; jj = jj + 1) begin
          if (h_v[jj] && h_idx[jj] == I && known && !accept_old(u_dut.flt_st_q[jj], want, old)) s_ok = 1'b0;
        end
        s_ok = s_ok || !rst_n;
      end

      always @(*) begin
        if (CHECK[6] && (SEL < 0 || SEL == gi)) assert (m_ok);
        if (CHECK[7] && (SEL < 0 || SEL == gi)) assert (s_ok);
        if (CHECK[8] && (SEL < 0 || SEL == gi)) assert (l_ok);
      end

      assign ok_m[gi] = m_ok;
      assign ok_s[gi] = s_ok;
      assign ok_l[gi] = l_ok;
    end
  endgenerate

  // group g, per bank: read data and the sweep engine
  generate
    for (gi = 0; gi < ASL_FLT_BANKS; gi = gi + 1) begin : g_bank
      wire [ROW_W-1:0] sw_row = u_dut.u_sweep.g_eng[gi].sw_row_q;
      wire [1:0] sw_state = u_dut.u_sweep.g_eng[gi].sw_state_q;
      wire sw_touch = u_dut.u_sweep.g_eng[gi].sw_touch_q;
      wire [ASL_ENT_W-1:0] sw_ent = u_dut.u_sweep.g_eng[gi].sw_ent_q;
      wire [ASL_ENT_W-1:0] rdata = u_dut.g_bank[gi].u_ram.rdata_q;
      wire lane_rd4 = rd4 && bank4 == gi;
      wire [ASL_ENT_W-1:0] mem0 = u_dut.g_bank[gi].u_ram.mem_q[0];
      wire [ASL_ENT_W-1:0] mem1 = u_dut.g_bank[gi].u_ram.mem_q[1];
      wire [ASL_ENT_W-1:0] sw_mem = sw_row ? mem1 : mem0;
      wire [ASL_ENT_W-1:0] rd_mem = idx4[ASL_FLT_BANK_W] ? mem1 : mem0;
      wire known = sw_row ? ref_known[gi+ASL_FLT_BANKS] : ref_known[gi];
      wire wb = sw_row ? in_wb[gi+ASL_FLT_BANKS] : in_wb[gi];
      wire old = sw_row ? ref_old[gi+ASL_FLT_BANKS] : ref_old[gi];
      reg ok;

      always @(*) begin
        ok = 1'b1;
        if (lane_rd4 && rdata != rd_mem) ok = 1'b0;
        if (settled && u_dut.u_sweep.sw_prev_q != prev_now) ok = 1'b0;
        if (!settled && (u_dut.u_sweep.sw_prev_q != 0 || sw_state != SW_READ)) ok = 1'b0;
        if (sw_state == SW_WAIT && (lane_rd4 || rdata != sw_mem)) ok = 1'b0;
        // A known word read in the cycle before holds no timestamp after that
        // cycle. Unknown words keep their power-up contents.
        if (settled && sw_state == SW_WAIT && known && !wb && rdata[ASL_ENT_VALID_BIT]
            && prev_now - rdata[ASL_ENT_TS_LSB+:ASL_TS_W] == TS_MAX) ok = 1'b0;
        if (sw_state == SW_WRITE && !sw_touch) begin
          if (!sw_mem[ASL_ENT_VALID_BIT] || (^sw_mem)) ok = 1'b0;
          if (sw_ent != full(cleared(sw_mem[ASL_ENT_DATA_W-1:0]))) ok = 1'b0;
          if (known && !wb && !old) ok = 1'b0;
        end
        ok = ok || !rst_n;
        if (CHECK[9] && (SEL < 0 || SEL == gi)) assert (ok);
      end
      assign ok_g[gi] = ok;
    end
  endgenerate

endmodule
