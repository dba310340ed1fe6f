// ============================================================================
// asl_fbtx.v : feedback pick port and response shim
// ============================================================================

module asl_fbtx (
    clk,
    rst_n,
    pick_valid,
    pick_ready,
    pick_leaf,
    pick_uplink,
    pick_stamp,
    rsp_valid,
    rsp_shim,
    csr_leaf_id,
    dre_metric,
    csr_skew_en,
    csr_stamp_every,
    csr_stamp_shift,
    ctb_tl_clr_q,
    fbtx_tl_rd_en,
    fbtx_tl_rd_row,
    ctb_tl_rd_data,
    ctb_tl_rd_ptr,
    fbtx_tl_clr_valid,
    fbtx_tl_clr_leaf,
    fbtx_tl_clr_tag,
    fbtx_tl_clr_metric,
    fbtx_tl_clr_par,
    fbtx_tl_ptr_wen,
    fbtx_tl_ptr_row,
    fbtx_tl_ptr_value,
    fbtx_tl_pend_clr,
    fbtx_ev_pick,
    fbtx_ev_changed,
    fbtx_ev_refresh,
    fbtx_ev_perr,
    fbtx_ev_stamp,
    fbtx_ev_report,
    fbtx_ev_rperr
);

  `include "asl_defs.vh"

  // Table size. The defaults are the built table, and the formal harness
  // shrinks it.
  parameter BANKS = ASL_CTB_BANKS;
  parameter TAGS = ASL_UPLINKS;
  parameter TAG_W = ASL_UPLINK_W;

  // ---------------------------------------------------------------- local sizes
  localparam BANK_W = 3;
  localparam RANK_W = 2;
  localparam COUNT_W = 3;
  localparam BANK_ROW_W = TAGS * ASL_TL_W;
  localparam METRICS_W = TAGS * ASL_METRIC_W;
  localparam WORD_W = 8 * ASL_TL_W;
  localparam WORDS = BANK_ROW_W / WORD_W;

  input wire clk;
  input wire rst_n;
  input wire [ASL_LANES-1:0] pick_valid;
  output wire [ASL_LANES-1:0] pick_ready;
  input wire [ASL_LANES*ASL_LEAF_W-1:0] pick_leaf;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] pick_uplink;
  input wire [ASL_LANES*ASL_STAMP_W-1:0] pick_stamp;
  output wire [ASL_LANES-1:0] rsp_valid;
  output wire [ASL_LANES*ASL_SHIM_W-1:0] rsp_shim;
  input wire [ASL_LEAF_W-1:0] csr_leaf_id;
  input wire [ASL_UPLINKS*ASL_METRIC_W-1:0] dre_metric;
  input wire csr_skew_en;
  input wire [ASL_STAMP_EVERY_W-1:0] csr_stamp_every;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;

  // Zero in the builds without congestion tables, which answer every pick
  // with the feedback valid bit low.
  parameter PICK_TABLE = 1;

  // to-leaf table
  input wire ctb_tl_clr_q;
  output wire [BANKS-1:0] fbtx_tl_rd_en;
  output wire [BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_rd_row;
  input wire [BANKS*BANK_ROW_W-1:0] ctb_tl_rd_data;
  input wire [BANKS*ASL_PW_W-1:0] ctb_tl_rd_ptr;
  output wire [ASL_LANES-1:0] fbtx_tl_clr_valid;
  output wire [ASL_LANES*ASL_LEAF_W-1:0] fbtx_tl_clr_leaf;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] fbtx_tl_clr_tag;
  output wire [ASL_LANES*ASL_METRIC_W-1:0] fbtx_tl_clr_metric;
  output wire [ASL_LANES-1:0] fbtx_tl_clr_par;
  output wire [BANKS-1:0] fbtx_tl_ptr_wen;
  output wire [BANKS*ASL_CTB_ROW_W-1:0] fbtx_tl_ptr_row;
  output wire [BANKS*ASL_PW_PICK_W-1:0] fbtx_tl_ptr_value;
  output wire [BANKS-1:0] fbtx_tl_pend_clr;

  // events, valid with the response
  output wire [ASL_LANES-1:0] fbtx_ev_pick;
  output wire [ASL_LANES-1:0] fbtx_ev_changed;
  output wire [ASL_LANES-1:0] fbtx_ev_refresh;
  output wire [ASL_LANES-1:0] fbtx_ev_perr;
  output wire [ASL_LANES-1:0] fbtx_ev_stamp;
  output wire [ASL_LANES-1:0] fbtx_ev_report;
  output wire [ASL_LANES-1:0] fbtx_ev_rperr;

  // ---------------------------------------------------------------- path pair
  // Every build answers with the request's uplink and its local metric.
  reg [ASL_LANES-1:0] fbtx_valid_q[1:ASL_PICK_LATENCY];
  reg [ASL_LANES*ASL_UPLINK_W-1:0] fbtx_uplink_q[1:ASL_PICK_LATENCY-1];
  wire [ASL_LANES-1:0] fbtx_accept = pick_valid & pick_ready;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= ASL_PICK_LATENCY; stage = stage + 1) begin
        fbtx_valid_q[stage] <= {ASL_LANES{1'b0}};
      end
    end else begin
      fbtx_valid_q[1] <= fbtx_accept;
      for (stage = 2; stage <= ASL_PICK_LATENCY; stage = stage + 1) begin
        fbtx_valid_q[stage] <= fbtx_valid_q[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    fbtx_uplink_q[1] <= pick_uplink;
    for (stage = 2; stage < ASL_PICK_LATENCY; stage = stage + 1) begin
      fbtx_uplink_q[stage] <= fbtx_uplink_q[stage-1];
    end
  end

  assign rsp_valid = fbtx_valid_q[ASL_PICK_LATENCY];

  // payload kind and payload of each lane, in the cycle before the response
  wire [ASL_LANES*ASL_SHIM_KIND_W-1:0] fbtx_kind_s5;
  wire [ASL_LANES*ASL_SHIM_PAY_W-1:0] fbtx_pay_s5;

  genvar lane;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_shim
      wire [ASL_UPLINK_W-1:0] fbtx_path =
          fbtx_uplink_q[ASL_PICK_LATENCY-1][lane*ASL_UPLINK_W+:ASL_UPLINK_W];
      reg [ASL_SHIM_W-1:0] fbtx_shim_q;

      always @(posedge clk) begin
        fbtx_shim_q <= {
          ASL_SHIM_VERSION,
          csr_leaf_id,
          fbtx_pay_s5[lane*ASL_SHIM_PAY_W+:ASL_SHIM_PAY_W],
          fbtx_kind_s5[lane*ASL_SHIM_KIND_W+:ASL_SHIM_KIND_W],
          dre_metric[fbtx_path*ASL_METRIC_W+:ASL_METRIC_W],
          fbtx_path
        };
      end

      assign rsp_shim[lane*ASL_SHIM_W+:ASL_SHIM_W] = fbtx_shim_q;
    end
  endgenerate

  generate
    if (PICK_TABLE != 0) begin : g_table
      // ============================================================ acceptance
      // Lanes are ranked from R each cycle. A lane waits when the first
      // earlier-ranked request to its bank names another leaf.
      reg [RANK_W-1:0] fbtx_rank_q;
      reg [ASL_LANES-1:0] fbtx_ready;
      reg fbtx_seen;
      reg [RANK_W-1:0] fbtx_place;
      reg [RANK_W-1:0] fbtx_before;
      integer ready_lane;
      integer place;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fbtx_rank_q <= {RANK_W{1'b0}};
        else fbtx_rank_q <= fbtx_rank_q + {{RANK_W - 1{1'b0}}, 1'b1};
      end

      always @(*) begin
        for (ready_lane = 0; ready_lane < ASL_LANES; ready_lane = ready_lane + 1) begin
          fbtx_seen = 1'b0;
          fbtx_ready[ready_lane] = rst_n;
          fbtx_place = ready_lane[RANK_W-1:0] - fbtx_rank_q;
          for (place = 0; place < ASL_LANES - 1; place = place + 1) begin
            fbtx_before = fbtx_rank_q + place[RANK_W-1:0];
            if (place[RANK_W-1:0] < fbtx_place && !fbtx_seen && pick_valid[fbtx_before] &&
                pick_leaf[fbtx_before*ASL_LEAF_W+:BANK_W] ==
                pick_leaf[ready_lane*ASL_LEAF_W+:BANK_W]) begin
              fbtx_seen = 1'b1;
              if (pick_leaf[fbtx_before*ASL_LEAF_W+:ASL_LEAF_W] !=
                  pick_leaf[ready_lane*ASL_LEAF_W+:ASL_LEAF_W]) begin
                fbtx_ready[ready_lane] = 1'b0;
              end
            end
          end
        end
      end

      assign pick_ready = fbtx_ready;

      // ============================================================ request registers
      reg [ASL_LANES*ASL_LEAF_W-1:0] fbtx_leaf_q[1:ASL_PICK_CLEAR];
      reg [ASL_LANES-1:0] fbtx_read_ok_q[2:ASL_PICK_LATENCY-1];
      reg [ASL_LANES*ASL_STAMP_W-1:0] fbtx_stamp_q[1:ASL_PICK_LATENCY-1];

      always @(posedge clk) begin
        fbtx_leaf_q[1]  <= pick_leaf;
        fbtx_stamp_q[1] <= pick_stamp;
        for (stage = 2; stage <= ASL_PICK_CLEAR; stage = stage + 1) begin
          fbtx_leaf_q[stage] <= fbtx_leaf_q[stage-1];
        end
        for (stage = 2; stage < ASL_PICK_LATENCY; stage = stage + 1) begin
          fbtx_stamp_q[stage] <= fbtx_stamp_q[stage-1];
        end
      end

      // ============================================================ read window
      // Reads are not valid in an init's clear window. Reset sets the flag
      // below to close reads until the first window starts, because the rows
      // and pointer words hold power-up contents until its clear.
      reg  fbtx_power_up_q;
      wire fbtx_read_closed = ctb_tl_clr_q | fbtx_power_up_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fbtx_power_up_q <= 1'b1;
        else if (ctb_tl_clr_q) fbtx_power_up_q <= 1'b0;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (stage = 2; stage < ASL_PICK_LATENCY; stage = stage + 1) begin
            fbtx_read_ok_q[stage] <= {ASL_LANES{1'b0}};
          end
        end else begin
          fbtx_read_ok_q[2] <= fbtx_valid_q[1] & {ASL_LANES{~fbtx_read_closed}};
          for (stage = 3; stage < ASL_PICK_LATENCY; stage = stage + 1) begin
            fbtx_read_ok_q[stage] <= fbtx_read_ok_q[stage-1];
          end
        end
      end

      // ============================================================ a+1: row reads
      reg [BANKS-1:0] fbtx_rd_en;
      reg [BANKS*ASL_CTB_ROW_W-1:0] fbtx_rd_row;
      integer read_bank;
      integer read_lane;

      always @(*) begin
        fbtx_rd_en  = {BANKS{1'b0}};
        fbtx_rd_row = {BANKS * ASL_CTB_ROW_W{1'b0}};
        for (read_bank = 0; read_bank < BANKS; read_bank = read_bank + 1) begin
          for (read_lane = 0; read_lane < ASL_LANES; read_lane = read_lane + 1) begin
            if (fbtx_valid_q[1][read_lane] &&
                fbtx_leaf_q[1][read_lane*ASL_LEAF_W+:BANK_W] == read_bank[BANK_W-1:0]) begin
              fbtx_rd_en[read_bank] = 1'b1;
              fbtx_rd_row[read_bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] =
                  fbtx_leaf_q[1][read_lane*ASL_LEAF_W+BANK_W+:ASL_CTB_ROW_W];
            end
          end
        end
      end

      assign fbtx_tl_rd_en  = fbtx_rd_en;
      assign fbtx_tl_rd_row = fbtx_rd_row;

      // ============================================================ a+1: groups and forwarding
      // The accepted requests of one bank name one leaf, so the bank decides
      // the group. Each lane is matched against the picks of the same leaf
      // from one, two and three cycles earlier whose reads were valid.
      reg [COUNT_W-1:0] fbtx_group_s1[0:ASL_LANES-1];
      reg [RANK_W-1:0] fbtx_rank_s1[0:ASL_LANES-1];
      reg [ASL_LANES-1:0] fbtx_match_s1[1:3][0:ASL_LANES-1];
      reg [COUNT_W-1:0] fbtx_group_q2[0:ASL_LANES-1];
      reg [RANK_W-1:0] fbtx_order_q2[0:ASL_LANES-1];
      reg [ASL_LANES-1:0] fbtx_match_q[1:3][0:ASL_LANES-1];
      reg [ASL_LANES-1:0] fbtx_match1_s3[0:ASL_LANES-1];
      integer group_lane;
      integer other_lane;
      integer back;

      always @(*) begin
        for (group_lane = 0; group_lane < ASL_LANES; group_lane = group_lane + 1) begin
          fbtx_group_s1[group_lane] = {COUNT_W{1'b0}};
          fbtx_rank_s1[group_lane]  = {RANK_W{1'b0}};
          for (other_lane = 0; other_lane < ASL_LANES; other_lane = other_lane + 1) begin
            if (fbtx_valid_q[1][other_lane] &&
                fbtx_leaf_q[1][other_lane*ASL_LEAF_W+:BANK_W] ==
                fbtx_leaf_q[1][group_lane*ASL_LEAF_W+:BANK_W]) begin
              fbtx_group_s1[group_lane] = fbtx_group_s1[group_lane] + 3'd1;
              if (other_lane < group_lane) begin
                fbtx_rank_s1[group_lane] = fbtx_rank_s1[group_lane] + 2'd1;
              end
            end
          end
          for (back = 1; back <= 3; back = back + 1) begin
            for (other_lane = 0; other_lane < ASL_LANES; other_lane = other_lane + 1) begin
              fbtx_match_s1[back][group_lane][other_lane] =
                  fbtx_read_ok_q[back+1][other_lane] &
                  (fbtx_leaf_q[back+1][other_lane*ASL_LEAF_W+:ASL_LEAF_W] ==
                   fbtx_leaf_q[1][group_lane*ASL_LEAF_W+:ASL_LEAF_W]);
            end
          end
        end
      end

      always @(posedge clk) begin
        for (group_lane = 0; group_lane < ASL_LANES; group_lane = group_lane + 1) begin
          fbtx_group_q2[group_lane] <= fbtx_group_s1[group_lane];
          fbtx_order_q2[group_lane] <= fbtx_rank_s1[group_lane];
          for (back = 1; back <= 3; back = back + 1) begin
            fbtx_match_q[back][group_lane] <= fbtx_match_s1[back][group_lane];
          end
          fbtx_match1_s3[group_lane] <= fbtx_match_q[1][group_lane];
        end
      end

      // ============================================================ a+2: configuration
      // STAMP_EVERY is a power of two from 2 to 16, so the stamp test is a
      // mask of the low count bits, decoded here by ORs without a subtract.
      wire [ASL_RSP_COUNT_W-1:0] fbtx_every_mask = {
        csr_stamp_every[4], |csr_stamp_every[4:3], |csr_stamp_every[4:2], |csr_stamp_every[4:1]
      };
      wire unused_every_low = csr_stamp_every[0];

      // ============================================================ leaf results in flight
      // Stage 4 holds the results of the picks of the previous cycle, stage 5
      // those of the cycle before. The count and the report state of a group
      // are settled in its decode, one cycle ahead of its entries, so they
      // are forwarded from stages 3, 4 and 5.
      reg [TAG_W-1:0] fbtx_end_q[4:5][0:ASL_LANES-1];
      reg [TAGS-1:0] fbtx_taken_s4[0:ASL_LANES-1];
      reg [TAGS-1:0] fbtx_taken_s5[0:ASL_LANES-1];
      reg [ASL_RSP_COUNT_W-1:0] fbtx_count_q[3:5][0:ASL_LANES-1];
      reg [ASL_LANES-1:0] fbtx_carry_q[3:5];

      // ============================================================ a+2: row decode
      reg [TAGS-1:0] fbtx_changed_s3[0:ASL_LANES-1];
      reg [TAGS-1:0] fbtx_perr_q[3:4][0:ASL_LANES-1];
      reg [METRICS_W-1:0] fbtx_metric_q[3:4][0:ASL_LANES-1];
      reg [TAG_W-1:0] fbtx_base_s3[0:ASL_LANES-1];

      // payload choice of each lane, and the group's entry requests
      reg [ASL_LANES-1:0] fbtx_st_q[3:5];
      reg [ASL_LANES-1:0] fbtx_rp_q[3:5];
      reg [ASL_LANES-1:0] fbtx_rperr_q[3:5];
      reg [ASL_SKEW_W-1:0] fbtx_res_q[3:5][0:ASL_LANES-1];
      reg [COUNT_W-1:0] fbtx_pair_group_s3[0:ASL_LANES-1];
      reg [RANK_W-1:0] fbtx_pair_rank_s3[0:ASL_LANES-1];

      genvar tag;
      genvar word;
      genvar word_bank;
      for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_decode
        wire [BANK_W-1:0] fbtx_bank_s1 = fbtx_leaf_q[1][lane*ASL_LEAF_W+:BANK_W];
        wire [BANK_ROW_W-1:0] fbtx_row;
        reg [BANKS-1:0] fbtx_bank_hot_s1;
        wire [ASL_PW_W-1:0] fbtx_pw;
        integer hot_bank;

        always @(*) begin
          for (hot_bank = 0; hot_bank < BANKS; hot_bank = hot_bank + 1) begin
            fbtx_bank_hot_s1[hot_bank] = fbtx_bank_s1 == hot_bank[BANK_W-1:0];
          end
        end

        // The read bank selects a whole row from every bank, so it is held
        // one-hot in a copy per word to keep each copy's load to one word.
        for (word = 0; word < WORDS; word = word + 1) begin : g_word
          reg [BANKS-1:0] fbtx_copy_s2;
          wire [BANKS*WORD_W-1:0] fbtx_bank_words;

          (* keep *)
          always @(posedge clk) fbtx_copy_s2 <= fbtx_bank_hot_s1;

          for (word_bank = 0; word_bank < BANKS; word_bank = word_bank + 1) begin : g_way
            assign fbtx_bank_words[word_bank*WORD_W+:WORD_W] =
                ctb_tl_rd_data[word_bank*BANK_ROW_W+word*WORD_W+:WORD_W];
          end

          asl_onehot_mux #(
              .WIDTH(WORD_W),
              .WAYS (BANKS)
          ) u_word (
              .select(fbtx_copy_s2),
              .ways  (fbtx_bank_words),
              .word  (fbtx_row[word*WORD_W+:WORD_W])
          );
        end

        // The pointer word (pointer, count and skew result) has a copy of
        // its own, whose load is one word.
        reg [BANKS-1:0] fbtx_pw_copy_s2;

        (* keep *)
        always @(posedge clk) fbtx_pw_copy_s2 <= fbtx_bank_hot_s1;

        asl_onehot_mux #(
            .WIDTH(ASL_PW_W),
            .WAYS (BANKS)
        ) u_pw (
            .select(fbtx_pw_copy_s2),
            .ways  (ctb_tl_rd_ptr),
            .word  (fbtx_pw)
        );

        wire [ASL_PTR_W-1:0] fbtx_ptr = fbtx_pw[ASL_PW_PTR_LSB+:ASL_PTR_W];
        wire [TAGS-1:0] fbtx_change;
        wire [TAGS-1:0] fbtx_perr;
        wire [METRICS_W-1:0] fbtx_metric;
        reg [TAGS-1:0] fbtx_reported;
        reg [TAG_W-1:0] fbtx_base;
        integer older;

        for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_entry
          wire [ASL_TL_W-1:0] fbtx_entry = fbtx_row[tag*ASL_TL_W+:ASL_TL_W];

          assign fbtx_perr[tag] = ^fbtx_entry;
          assign fbtx_change[tag] = fbtx_entry[ASL_TL_CHANGE_BIT] & ~fbtx_perr[tag];
          assign fbtx_metric[tag*ASL_METRIC_W+:ASL_METRIC_W] =
              fbtx_entry[ASL_TL_METRIC_LSB+:ASL_METRIC_W];
        end

        // forwarding from two and three cycles back
        always @(*) begin
          fbtx_reported = {TAGS{1'b0}};
          fbtx_base = fbtx_ptr[TAG_W-1:0];
          for (older = 0; older < ASL_LANES; older = older + 1) begin
            if (fbtx_match_q[3][lane][older]) begin
              fbtx_base = fbtx_end_q[5][older];
              fbtx_reported = fbtx_reported | fbtx_taken_s5[older];
            end
          end
          for (older = 0; older < ASL_LANES; older = older + 1) begin
            if (fbtx_match_q[2][lane][older]) begin
              fbtx_reported = fbtx_reported | fbtx_taken_s4[older];
            end
          end
          for (older = 0; older < ASL_LANES; older = older + 1) begin
            if (fbtx_match_q[2][lane][older]) begin
              fbtx_base = fbtx_end_q[4][older];
            end
          end
        end

        always @(posedge clk) begin
          fbtx_changed_s3[lane]  <= fbtx_change & ~fbtx_reported;
          fbtx_perr_q[3][lane]   <= fbtx_perr;
          fbtx_perr_q[4][lane]   <= fbtx_perr_q[3][lane];
          fbtx_metric_q[3][lane] <= fbtx_metric;
          fbtx_metric_q[4][lane] <= fbtx_metric_q[3][lane];
          fbtx_base_s3[lane]     <= fbtx_base;
        end

        // ---------------------------------------------------------- count and report
        // The count and the report state left by the latest earlier group of
        // the leaf, from one, two or three cycles back, or as read. Every
        // lane of a group forms the same values.
        wire [ASL_RSP_COUNT_W-1:0] fbtx_count_rd = fbtx_pw[ASL_PW_COUNT_LSB+:ASL_RSP_COUNT_W];
        wire fbtx_res_good = ~^fbtx_pw[ASL_PW_PAR_BIT:ASL_PW_RES_LSB];
        wire fbtx_shift_ok = fbtx_pw[ASL_PW_SHIFT_LSB+:ASL_STAMP_SHIFT_W] == csr_stamp_shift;
        reg [ASL_RSP_COUNT_W-1:0] fbtx_count;
        reg fbtx_carried;

        always @(*) begin
          fbtx_count   = fbtx_count_rd;
          fbtx_carried = 1'b0;
          for (older = 0; older < ASL_LANES; older = older + 1) begin
            if (fbtx_match_q[3][lane][older]) fbtx_count = fbtx_count_q[5][older];
            fbtx_carried = fbtx_carried | (fbtx_match_q[3][lane][older] & fbtx_carry_q[5][older]);
          end
          for (older = 0; older < ASL_LANES; older = older + 1) begin
            if (fbtx_match_q[2][lane][older]) fbtx_count = fbtx_count_q[4][older];
            fbtx_carried = fbtx_carried | (fbtx_match_q[2][lane][older] & fbtx_carry_q[4][older]);
          end
          for (older = 0; older < ASL_LANES; older = older + 1) begin
            if (fbtx_match_q[1][lane][older]) fbtx_count = fbtx_count_q[3][older];
            fbtx_carried = fbtx_carried | (fbtx_match_q[1][lane][older] & fbtx_carry_q[3][older]);
          end
        end

        // The pending bit as the group reads it, and the report as it may
        // be carried.
        wire fbtx_pend_rd = fbtx_pw[ASL_PW_PEND_BIT] & ~fbtx_carried;
        wire fbtx_pending = csr_skew_en & fbtx_pend_rd & fbtx_res_good & fbtx_shift_ok;

        // Request j of the group has the count K + j. Every place j of a
        // group is classed here, and the lane takes its own by its rank.
        // STAMP_EVERY is at least 2, so the report goes to place 0 or 1.
        wire [COUNT_W-1:0] fbtx_size = fbtx_group_q2[lane];
        wire [RANK_W-1:0] fbtx_slot = fbtx_order_q2[lane];
        reg [ASL_LANES-1:0] fbtx_in_group;
        reg [ASL_LANES-1:0] fbtx_st_at;
        reg [ASL_LANES-1:0] fbtx_rp_at;
        reg [ASL_LANES-1:0] fbtx_pair_at;
        reg [ASL_RSP_COUNT_W-1:0] fbtx_count_at;
        reg fbtx_open;
        reg [COUNT_W-1:0] fbtx_pairs_before[0:ASL_LANES];
        integer at;

        always @(*) begin
          fbtx_open = fbtx_pending;
          fbtx_pairs_before[0] = {COUNT_W{1'b0}};
          for (at = 0; at < ASL_LANES; at = at + 1) begin
            fbtx_count_at = fbtx_count + at[ASL_RSP_COUNT_W-1:0];
            fbtx_in_group[at] = at[COUNT_W-1:0] < fbtx_size;
            fbtx_st_at[at] = csr_skew_en & ((fbtx_count_at & fbtx_every_mask) == 4'd0);
            fbtx_rp_at[at] = fbtx_open & ~fbtx_st_at[at] & fbtx_in_group[at];
            fbtx_open = fbtx_open & fbtx_st_at[at];
            fbtx_pair_at[at] = fbtx_in_group[at] & ~fbtx_st_at[at] & ~fbtx_rp_at[at];
            fbtx_pairs_before[at+1] = fbtx_pairs_before[at] + {{COUNT_W - 1{1'b0}}, fbtx_pair_at[at]};
          end
        end

        wire fbtx_read_ok = fbtx_read_ok_q[2][lane];

        always @(posedge clk) begin
          fbtx_count_q[3][lane] <= fbtx_count + {1'b0, fbtx_size};
          fbtx_count_q[4][lane] <= fbtx_count_q[3][lane];
          fbtx_count_q[5][lane] <= fbtx_count_q[4][lane];
          fbtx_carry_q[3][lane] <= fbtx_read_ok & (|fbtx_rp_at);
          fbtx_carry_q[4][lane] <= fbtx_carry_q[3][lane];
          fbtx_carry_q[5][lane] <= fbtx_carry_q[4][lane];
          fbtx_st_q[3][lane] <= fbtx_read_ok & fbtx_st_at[fbtx_slot];
          fbtx_rp_q[3][lane] <= fbtx_read_ok & fbtx_rp_at[fbtx_slot];
          fbtx_rperr_q[3][lane] <= fbtx_read_ok & (fbtx_slot == 2'd0) & fbtx_pend_rd &
              ~fbtx_res_good;
          fbtx_res_q[3][lane] <= fbtx_pw[ASL_PW_RES_LSB+:ASL_SKEW_W];
          fbtx_res_q[4][lane] <= fbtx_res_q[3][lane];
          fbtx_res_q[5][lane] <= fbtx_res_q[4][lane];
          fbtx_pair_group_s3[lane] <= fbtx_pairs_before[ASL_LANES];
          fbtx_pair_rank_s3[lane] <= fbtx_pairs_before[{1'b0, fbtx_slot}][RANK_W-1:0];
        end
      end

      always @(posedge clk) begin
        fbtx_st_q[4] <= fbtx_st_q[3];
        fbtx_st_q[5] <= fbtx_st_q[4];
        fbtx_rp_q[4] <= fbtx_rp_q[3];
        fbtx_rp_q[5] <= fbtx_rp_q[4];
        fbtx_rperr_q[4] <= fbtx_rperr_q[3];
        fbtx_rperr_q[5] <= fbtx_rperr_q[4];
      end

      // ============================================================ a+3: choice
      // Picks of one leaf in back-to-back cycles chain through the stage 4
      // results, so the pointer select, mask, rotate and find of the previous
      // cycle's picks form a one-cycle loop. Only the requests that carry
      // pairs take entries, and their number may be zero.
      reg [TAG_W-1:0] fbtx_tag_s4[0:ASL_LANES-1];
      reg [ASL_LANES-1:0] fbtx_hit_s4;

      for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_choice
        reg [TAGS-1:0] fbtx_recent;
        reg [TAG_W-1:0] fbtx_start;
        wire [TAG_W-1:0] fbtx_tag;
        wire fbtx_hit;
        wire [TAG_W-1:0] fbtx_end;
        wire [TAGS-1:0] fbtx_taken;
        integer last;

        always @(*) begin
          fbtx_recent = {TAGS{1'b0}};
          fbtx_start  = fbtx_base_s3[lane];
          for (last = 0; last < ASL_LANES; last = last + 1) begin
            if (fbtx_match1_s3[lane][last]) begin
              fbtx_recent = fbtx_recent | fbtx_taken_s4[last];
              fbtx_start  = fbtx_end_q[4][last];
            end
          end
        end

        asl_fbtx_pick #(
            .TAGS (TAGS),
            .TAG_W(TAG_W)
        ) u_pick (
            .pick_changed(fbtx_changed_s3[lane] & ~fbtx_recent),
            .pick_ptr    (fbtx_start),
            .pick_group  (fbtx_pair_group_s3[lane]),
            .pick_rank   (fbtx_pair_rank_s3[lane]),
            .pick_tag    (fbtx_tag),
            .pick_hit    (fbtx_hit),
            .pick_end    (fbtx_end),
            .pick_taken  (fbtx_taken)
        );

        always @(posedge clk) begin
          fbtx_tag_s4[lane]   <= fbtx_tag;
          fbtx_hit_s4[lane]   <= fbtx_hit;
          fbtx_end_q[4][lane] <= fbtx_end;
          fbtx_end_q[5][lane] <= fbtx_end_q[4][lane];
          fbtx_taken_s4[lane] <= fbtx_taken;
          fbtx_taken_s5[lane] <= fbtx_taken_s4[lane];
        end
      end

      // ============================================================ a+4: clears and pointers
      wire [ASL_LANES-1:0] fbtx_live_s4 = fbtx_read_ok_q[ASL_PICK_CLEAR];
      wire [ASL_LANES-1:0] fbtx_pair_s4 = ~fbtx_st_q[4] & ~fbtx_rp_q[4];
      wire [ASL_LANES*ASL_METRIC_W-1:0] fbtx_metric_s4;
      wire [ASL_LANES-1:0] fbtx_perr_s4;
      reg [BANKS-1:0] fbtx_ptr_wen;
      reg [BANKS*ASL_CTB_ROW_W-1:0] fbtx_ptr_row;
      reg [BANKS*ASL_PW_PICK_W-1:0] fbtx_ptr_value;
      reg [BANKS-1:0] fbtx_pend_clr;
      integer ptr_bank;
      integer ptr_lane;

      for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_clear
        wire [TAG_W-1:0] fbtx_tag = fbtx_tag_s4[lane];

        assign fbtx_metric_s4[lane*ASL_METRIC_W+:ASL_METRIC_W] =
            fbtx_metric_q[4][lane][fbtx_tag*ASL_METRIC_W+:ASL_METRIC_W];
        assign fbtx_perr_s4[lane] = fbtx_perr_q[4][lane][fbtx_tag];
        assign fbtx_tl_clr_tag[lane*ASL_UPLINK_W+:ASL_UPLINK_W] = fbtx_tag;
        // The table stores the cleared entry with this parity. It is formed
        // here, ahead of the fan-out to every bank's write data, so that the
        // table's write path carries no parity tree.
        assign fbtx_tl_clr_par[lane] = ^fbtx_metric_s4[lane*ASL_METRIC_W+:ASL_METRIC_W];
      end

      assign fbtx_tl_clr_valid  = fbtx_live_s4 & fbtx_pair_s4 & fbtx_hit_s4;
      assign fbtx_tl_clr_leaf   = fbtx_leaf_q[ASL_PICK_CLEAR];
      assign fbtx_tl_clr_metric = fbtx_metric_s4;

      // The pointer word of each leaf that was read takes the pointer left
      // by its pair requests and the count advanced by all its requests.
      always @(*) begin
        fbtx_ptr_wen   = {BANKS{1'b0}};
        fbtx_ptr_row   = {BANKS * ASL_CTB_ROW_W{1'b0}};
        fbtx_ptr_value = {BANKS * ASL_PW_PICK_W{1'b0}};
        fbtx_pend_clr  = {BANKS{1'b0}};
        for (ptr_bank = 0; ptr_bank < BANKS; ptr_bank = ptr_bank + 1) begin
          for (ptr_lane = 0; ptr_lane < ASL_LANES; ptr_lane = ptr_lane + 1) begin
            if (fbtx_live_s4[ptr_lane] &&
                fbtx_leaf_q[ASL_PICK_CLEAR][ptr_lane*ASL_LEAF_W+:BANK_W] ==
                ptr_bank[BANK_W-1:0]) begin
              fbtx_ptr_wen[ptr_bank] = 1'b1;
              fbtx_ptr_row[ptr_bank*ASL_CTB_ROW_W+:ASL_CTB_ROW_W] =
                  fbtx_leaf_q[ASL_PICK_CLEAR][ptr_lane*ASL_LEAF_W+BANK_W+:ASL_CTB_ROW_W];
              fbtx_ptr_value[ptr_bank*ASL_PW_PICK_W+ASL_PW_PTR_LSB+:ASL_PTR_W] =
                  fbtx_end_q[4][ptr_lane];
              fbtx_ptr_value[ptr_bank*ASL_PW_PICK_W+ASL_PW_COUNT_LSB+:ASL_RSP_COUNT_W] =
                  fbtx_count_q[4][ptr_lane];
              fbtx_pend_clr[ptr_bank] = fbtx_carry_q[4][ptr_lane];
            end
          end
        end
      end

      assign fbtx_tl_ptr_wen   = fbtx_ptr_wen;
      assign fbtx_tl_ptr_row   = fbtx_ptr_row;
      assign fbtx_tl_ptr_value = fbtx_ptr_value;
      assign fbtx_tl_pend_clr  = fbtx_pend_clr;

      // ============================================================ a+5: payload
      wire [ASL_LANES-1:0] fbtx_live_s5 = fbtx_read_ok_q[ASL_PICK_LATENCY-1];
      reg [ASL_LANES-1:0] fbtx_hit_s5;
      reg [ASL_LANES-1:0] fbtx_perr_s5;
      reg [ASL_LANES*TAG_W-1:0] fbtx_tag_s5;
      reg [ASL_LANES*ASL_METRIC_W-1:0] fbtx_metric_s5;
      integer pair_lane;

      always @(posedge clk) begin
        fbtx_hit_s5    <= fbtx_hit_s4;
        fbtx_perr_s5   <= fbtx_perr_s4;
        fbtx_metric_s5 <= fbtx_metric_s4;
        for (pair_lane = 0; pair_lane < ASL_LANES; pair_lane = pair_lane + 1) begin
          fbtx_tag_s5[pair_lane*TAG_W+:TAG_W] <= fbtx_tag_s4[pair_lane];
        end
      end

      // The stamp and report flags already hold the read's validity.
      wire [ASL_LANES-1:0] fbtx_st_s5 = fbtx_st_q[5];
      wire [ASL_LANES-1:0] fbtx_rp_s5 = fbtx_rp_q[5];
      wire [ASL_LANES-1:0] fbtx_pair_s5 = fbtx_live_s5 & ~fbtx_st_s5 & ~fbtx_rp_s5;
      wire [ASL_LANES-1:0] fbtx_good_s5 = fbtx_pair_s5 & ~fbtx_perr_s5;

      // One-hot payload select: pair, stamp or report, and zero for none.
      for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_pair
        wire [ASL_UPLINK_W-1:0] fbtx_pair_tag = fbtx_tag_s5[lane*TAG_W+:TAG_W];
        wire [ASL_SHIM_PAY_W-1:0] fbtx_pair_pay = {
          fbtx_metric_s5[lane*ASL_METRIC_W+:ASL_METRIC_W], fbtx_pair_tag
        };
        wire [ASL_SHIM_PAY_W-1:0] fbtx_stamp_pay =
            fbtx_stamp_q[ASL_PICK_LATENCY-1][lane*ASL_STAMP_W+:ASL_STAMP_W];
        wire [ASL_SHIM_PAY_W-1:0] fbtx_report_pay = {1'b0, fbtx_res_q[5][lane]};

        assign fbtx_pay_s5[lane*ASL_SHIM_PAY_W+:ASL_SHIM_PAY_W] =
            ({ASL_SHIM_PAY_W{fbtx_good_s5[lane]}} & fbtx_pair_pay) |
            ({ASL_SHIM_PAY_W{fbtx_st_s5[lane]}} & fbtx_stamp_pay) |
            ({ASL_SHIM_PAY_W{fbtx_rp_s5[lane]}} & fbtx_report_pay);
        // pair 01, stamp 10, report 11
        assign fbtx_kind_s5[lane*ASL_SHIM_KIND_W+:ASL_SHIM_KIND_W] = {
          fbtx_st_s5[lane] | fbtx_rp_s5[lane], fbtx_good_s5[lane] | fbtx_rp_s5[lane]
        };
      end

      // ============================================================ events
      reg [ASL_LANES-1:0] fbtx_changed_q;
      reg [ASL_LANES-1:0] fbtx_refresh_q;
      reg [ASL_LANES-1:0] fbtx_tl_perr_q;
      reg [ASL_LANES-1:0] fbtx_stamp_ev_q;
      reg [ASL_LANES-1:0] fbtx_report_ev_q;
      reg [ASL_LANES-1:0] fbtx_rperr_ev_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fbtx_changed_q   <= {ASL_LANES{1'b0}};
          fbtx_refresh_q   <= {ASL_LANES{1'b0}};
          fbtx_tl_perr_q   <= {ASL_LANES{1'b0}};
          fbtx_stamp_ev_q  <= {ASL_LANES{1'b0}};
          fbtx_report_ev_q <= {ASL_LANES{1'b0}};
          fbtx_rperr_ev_q  <= {ASL_LANES{1'b0}};
        end else begin
          fbtx_changed_q   <= fbtx_good_s5 & fbtx_hit_s5;
          fbtx_refresh_q   <= fbtx_good_s5 & ~fbtx_hit_s5;
          fbtx_tl_perr_q   <= fbtx_pair_s5 & fbtx_perr_s5;
          fbtx_stamp_ev_q  <= fbtx_valid_q[ASL_PICK_LATENCY-1] & fbtx_st_s5;
          fbtx_report_ev_q <= fbtx_valid_q[ASL_PICK_LATENCY-1] & fbtx_rp_s5;
          fbtx_rperr_ev_q  <= fbtx_valid_q[ASL_PICK_LATENCY-1] & fbtx_rperr_q[5];
        end
      end

      assign fbtx_ev_pick    = rsp_valid;
      assign fbtx_ev_changed = fbtx_changed_q;
      assign fbtx_ev_refresh = fbtx_refresh_q;
      assign fbtx_ev_perr    = fbtx_tl_perr_q;
      assign fbtx_ev_stamp   = fbtx_stamp_ev_q;
      assign fbtx_ev_report  = fbtx_report_ev_q;
      assign fbtx_ev_rperr   = fbtx_rperr_ev_q;
    end else begin : g_no_table
      // ============================================================ no table
      // Every request is taken while out of reset and answered with kind
      // none and payload 0.
      assign pick_ready         = {ASL_LANES{rst_n}};
      assign fbtx_tl_rd_en      = {BANKS{1'b0}};
      assign fbtx_tl_rd_row     = {BANKS * ASL_CTB_ROW_W{1'b0}};
      assign fbtx_tl_clr_valid  = {ASL_LANES{1'b0}};
      assign fbtx_tl_clr_leaf   = {ASL_LANES * ASL_LEAF_W{1'b0}};
      assign fbtx_tl_clr_tag    = {ASL_LANES * ASL_UPLINK_W{1'b0}};
      assign fbtx_tl_clr_metric = {ASL_LANES * ASL_METRIC_W{1'b0}};
      assign fbtx_tl_clr_par    = {ASL_LANES{1'b0}};
      assign fbtx_tl_ptr_wen    = {BANKS{1'b0}};
      assign fbtx_tl_ptr_row    = {BANKS * ASL_CTB_ROW_W{1'b0}};
      assign fbtx_tl_ptr_value  = {BANKS * ASL_PW_PICK_W{1'b0}};
      assign fbtx_tl_pend_clr   = {BANKS{1'b0}};
      assign fbtx_ev_stamp      = {ASL_LANES{1'b0}};
      assign fbtx_ev_report     = {ASL_LANES{1'b0}};
      assign fbtx_ev_rperr      = {ASL_LANES{1'b0}};
      assign fbtx_ev_pick       = {ASL_LANES{1'b0}};
      assign fbtx_ev_changed    = {ASL_LANES{1'b0}};
      assign fbtx_ev_refresh    = {ASL_LANES{1'b0}};
      assign fbtx_ev_perr       = {ASL_LANES{1'b0}};
      assign fbtx_kind_s5       = {ASL_LANES * ASL_SHIM_KIND_W{1'b0}};
      assign fbtx_pay_s5        = {ASL_LANES * ASL_SHIM_PAY_W{1'b0}};

      wire unused_table = ^{
        pick_leaf,
        pick_stamp,
        csr_skew_en,
        csr_stamp_every,
        csr_stamp_shift,
        ctb_tl_clr_q,
        ctb_tl_rd_data,
        ctb_tl_rd_ptr
      };
    end
  endgenerate

endmodule
