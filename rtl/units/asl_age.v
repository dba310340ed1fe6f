// ============================================================================
// asl_age.v : timebase, init and flush sequencer, age epochs
// ============================================================================

module asl_age (
    clk,
    rst_n,
    csr_clk_period,
    csr_quantum,
    csr_gap,
    csr_age_period,
    csr_flush,
    csr_stamp_shift,
    csr_skew_window,
    age_now_q,
    age_init_busy,
    age_window,
    age_seed_load,
    age_clr_en,
    age_clr_row,
    age_clr_lane,
    age_clr_bank,
    age_clr_lane_row,
    age_rmt_epoch,
    age_ev_init_done,
    age_stamp,
    age_dec_stamp,
    age_win_step,
    age_win_num,
    age_tbl_clear
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_PERIOD_W-1:0] csr_clk_period;
  input wire [ASL_QUANT_W-1:0] csr_quantum;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire [ASL_AGE_PERIOD_W-1:0] csr_age_period;
  input wire csr_flush;
  input wire [ASL_STAMP_SHIFT_W-1:0] csr_stamp_shift;
  input wire [ASL_SKEW_WINDOW_W-1:0] csr_skew_window;
  output wire [ASL_TS_W-1:0] age_now_q;
  output wire age_init_busy;
  output wire age_window;
  output wire age_seed_load;
  output wire age_clr_en;
  output wire [ASL_FLT_ROW_W-1:0] age_clr_row;
  output wire [ASL_LANES-1:0] age_clr_lane;
  output wire [ASL_LANES*ASL_FLT_BANKS-1:0] age_clr_bank;
  output wire [ASL_LANES*ASL_FLT_ROW_W-1:0] age_clr_lane_row;
  output wire [ASL_RMT_STAMP_W-1:0] age_rmt_epoch;
  output wire age_ev_init_done;
  output wire [ASL_STAMP_W-1:0] age_stamp;
  output wire [ASL_STAMP_W-1:0] age_dec_stamp;
  output wire age_win_step;
  output wire [ASL_SKEW_WNUM_W-1:0] age_win_num;
  output wire age_tbl_clear;

  // ---------------------------------------------------------------- constants
  localparam AGE_STEP_W = 12;
  localparam [AGE_STEP_W-1:0] AGE_STEP_DONE = ASL_INIT_CYCLES - 1;
  localparam [AGE_STEP_W-1:0] AGE_STEP_CLR = 2;
  localparam [AGE_STEP_W-1:0] AGE_STEP_LAST = ASL_INIT_CYCLES + 2;
  localparam [ASL_FLT_ROW_W-1:0] AGE_ROW_LAST = {ASL_FLT_ROW_W{1'b1}};
  localparam [ASL_QUANT_W-1:0] AGE_QUANT_RESET = ASL_QUANT_MIN;
  // integer ns from bit 6, the smallest quantum
  localparam AGE_NS_LSB = ASL_PERIOD_FRAC + ASL_QUANT_MIN;
  localparam AGE_NS_W = ASL_NS_W - AGE_NS_LSB;
  // integer ns bit 10 flips once per 1.024 us, and CLK_PERIOD stays below 256 ns
  localparam AGE_TICK_BIT = ASL_PERIOD_FRAC + 10;

  // ---------------------------------------------------------------- timebase
  reg  [ASL_NS_W-1:0] age_time_q;
  wire [ASL_NS_W-1:0] age_time_next;

  assign age_time_next = age_time_q + {{(ASL_NS_W - ASL_PERIOD_W) {1'b0}}, csr_clk_period};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_time_q <= {ASL_NS_W{1'b0}};
    else age_time_q <= age_time_next;
  end

  // ---------------------------------------------------------------- active quantum
  // The flush pulse marks the init start cycle F, in which the new quantum
  // already applies, so the staged value is selected for that one cycle.
  reg  [ASL_QUANT_W-1:0] age_quant_q;
  wire [ASL_QUANT_W-1:0] age_quant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_quant_q <= AGE_QUANT_RESET;
    else if (csr_flush) age_quant_q <= csr_quantum;
  end

  assign age_quant = csr_flush ? csr_quantum : age_quant_q;

  // ---------------------------------------------------------------- timestamp
  wire [AGE_NS_W-1:0] age_ns;
  wire [ASL_TS_W-1:0] age_now;

  assign age_ns = age_time_q[ASL_NS_W-1:AGE_NS_LSB];

  localparam AGE_TS_NS_W = ASL_TS_W + ASL_QUANT_MAX - ASL_QUANT_MIN;

  function [ASL_TS_W-1:0] age_ts;
    input [ASL_QUANT_W-1:0] quant;
    input [AGE_TS_NS_W-1:0] ns;
    begin
      case (quant)
        4'd7:    age_ts = ns[1+:ASL_TS_W];
        4'd8:    age_ts = ns[2+:ASL_TS_W];
        4'd9:    age_ts = ns[3+:ASL_TS_W];
        4'd10:   age_ts = ns[4+:ASL_TS_W];
        4'd11:   age_ts = ns[5+:ASL_TS_W];
        4'd12:   age_ts = ns[6+:ASL_TS_W];
        default: age_ts = ns[0+:ASL_TS_W];
      endcase
    end
  endfunction

  assign age_now = age_ts(age_quant, age_ns[AGE_TS_NS_W-1:0]);

  // ---------------------------------------------------------------- init sequencer
  // Reset leaves the start flag set, so cycle 0 is the first init start.
  reg                      age_start_q;
  wire                     age_start;
  reg  [   AGE_STEP_W-1:0] age_step_q;
  reg                      age_busy_q;
  reg                      age_done_q;
  reg                      age_clr_en_q;
  reg  [ASL_FLT_ROW_W-1:0] age_clr_row_q;

  assign age_start = age_start_q | csr_flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_start_q <= 1'b1;
    else age_start_q <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_step_q <= {AGE_STEP_W{1'b0}};
    else if (age_start) age_step_q <= {{(AGE_STEP_W - 1) {1'b0}}, 1'b1};
    else if (age_step_q == AGE_STEP_LAST) age_step_q <= {AGE_STEP_W{1'b0}};
    else if (age_step_q != {AGE_STEP_W{1'b0}}) age_step_q <= age_step_q + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_busy_q <= 1'b0;
      age_done_q <= 1'b0;
    end else begin
      age_busy_q <= age_start | (age_busy_q & (age_step_q != AGE_STEP_DONE));
      age_done_q <= ~age_start & (age_step_q == AGE_STEP_DONE);
    end
  end

  // row clear, three cycles behind the start
  reg                     age_clr_en_next;
  reg [ASL_FLT_ROW_W-1:0] age_clr_row_next;

  always @(*) begin
    age_clr_en_next  = age_clr_en_q;
    age_clr_row_next = age_clr_row_q;
    if (age_step_q == AGE_STEP_CLR) begin
      age_clr_en_next  = 1'b1;
      age_clr_row_next = {ASL_FLT_ROW_W{1'b0}};
    end else if (age_clr_en_q) begin
      age_clr_en_next  = (age_clr_row_q != AGE_ROW_LAST);
      age_clr_row_next = age_clr_row_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_clr_en_q  <= 1'b0;
      age_clr_row_q <= {ASL_FLT_ROW_W{1'b0}};
    end else begin
      age_clr_en_q  <= age_clr_en_next;
      age_clr_row_q <= age_clr_row_next;
    end
  end

  // ---------------------------------------------------------------- clear copies
  // The clear enable reaches the address, data and enable pins of every
  // flowlet bank, so each bank has its own copy and each lane its own copy
  // for the write buffer, the sweeper and the row address. All copies load
  // with the register above, and the keep attribute stops synthesis from
  // merging them.
  reg [ASL_LANES-1:0] age_clr_lane_q;
  reg [ASL_LANES*ASL_FLT_BANKS-1:0] age_clr_bank_q;
  reg [ASL_LANES*ASL_FLT_ROW_W-1:0] age_clr_lane_row_q;

  genvar copy;
  generate
    for (copy = 0; copy < ASL_LANES; copy = copy + 1) begin : g_clr_lane
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_clr_lane_q[copy] <= 1'b0;
          age_clr_lane_row_q[copy*ASL_FLT_ROW_W+:ASL_FLT_ROW_W] <= {ASL_FLT_ROW_W{1'b0}};
        end else begin
          age_clr_lane_q[copy] <= age_clr_en_next;
          age_clr_lane_row_q[copy*ASL_FLT_ROW_W+:ASL_FLT_ROW_W] <= age_clr_row_next;
        end
      end
    end

    for (copy = 0; copy < ASL_LANES * ASL_FLT_BANKS; copy = copy + 1) begin : g_clr_bank
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) age_clr_bank_q[copy] <= 1'b0;
        else age_clr_bank_q[copy] <= age_clr_en_next;
      end
    end
  endgenerate

  // ---------------------------------------------------------------- post-init window
  // The flag is low from the init start and is set when the tables open.
  reg                 age_win_q;
  reg  [ASL_TS_W-1:0] age_win_t0_q;
  wire [ASL_TS_W-1:0] age_win_age;
  wire                age_window_next;

  // The flush forces the flag low in its own cycle, so the age is taken
  // from the registered quantum, which keeps the flush and the new quantum
  // off the compare.
  assign age_win_age = age_ts(age_quant_q, age_ns[AGE_TS_NS_W-1:0]) - age_win_t0_q;
  assign age_window_next = ~age_start & (age_done_q | (age_win_q & (age_win_age <= csr_gap)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_win_q    <= 1'b0;
      age_win_t0_q <= {ASL_TS_W{1'b0}};
    end else begin
      age_win_q <= age_window_next;
      if (age_done_q) age_win_t0_q <= age_now;
    end
  end

  // ---------------------------------------------------------------- age ticks and epoch
  // A tick in cycle c moves the epoch seen from cycle c+1. The tick count
  // compares against the AGE_PERIOD of the tick cycle, so a period lowered
  // below the running count advances the epoch on the next tick. Ticks are
  // not counted while AGE_PERIOD is 0.
  reg  [ASL_AGE_PERIOD_W-1:0] age_tick_cnt_q;
  reg  [ ASL_RMT_STAMP_W-1:0] age_epoch_q;
  wire                        age_tick;
  wire                        age_tick_live;
  wire                        age_epoch_step;

  assign age_tick = age_time_next[AGE_TICK_BIT] ^ age_time_q[AGE_TICK_BIT];
  assign age_tick_live = age_tick & (csr_age_period != {ASL_AGE_PERIOD_W{1'b0}});
  assign age_epoch_step = age_tick_live & (age_tick_cnt_q >= csr_age_period - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_tick_cnt_q <= {ASL_AGE_PERIOD_W{1'b0}};
      age_epoch_q    <= {ASL_RMT_STAMP_W{1'b0}};
    end else if (age_epoch_step) begin
      age_tick_cnt_q <= {ASL_AGE_PERIOD_W{1'b0}};
      age_epoch_q    <= age_epoch_q + 1'b1;
    end else if (age_tick_live) begin
      age_tick_cnt_q <= age_tick_cnt_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign age_now_q        = age_now;
  assign age_init_busy    = age_start | age_busy_q;
  assign age_window       = age_window_next;
  assign age_seed_load    = age_start;
  assign age_clr_en       = age_clr_en_q;
  assign age_clr_row      = age_clr_row_q;
  assign age_clr_lane     = age_clr_lane_q;
  assign age_clr_bank     = age_clr_bank_q;
  assign age_clr_lane_row = age_clr_lane_row_q;
  assign age_rmt_epoch    = age_epoch_q;
  assign age_ev_init_done = age_done_q;

  // ---------------------------------------------------------------- stamps
  // A stamp counts units of 2^(q+s) ns, so it is the integer ns count from
  // bit 6 shifted down by q - 6 + s, 0 to 13 places.
  localparam AGE_STAMP_SHIFT_W = 4;
  localparam AGE_STAMP_STAGES = ASL_LATENCY;

  wire [AGE_STAMP_SHIFT_W-1:0] age_stamp_shift =
      age_quant - ASL_QUANT_MIN[AGE_STAMP_SHIFT_W-1:0] + {1'b0, csr_stamp_shift};
  wire [AGE_NS_W-1:0] age_stamp_ns = age_ns >> age_stamp_shift;

  assign age_stamp = age_stamp_ns[ASL_STAMP_W-1:0];

  // The stamp reaches 13 places up and the timestamp 6, so both leave
  // high bits of the count unused.
  wire unused_stamp_ns = ^age_stamp_ns[AGE_NS_W-1:ASL_STAMP_W];

  // decision stamps, the stamp of the cycle 16 cycles back; data only, so
  // no reset, as the lane's own delay lines
  reg [ASL_STAMP_W-1:0] age_dec_stamp_q[1:AGE_STAMP_STAGES];
  integer stamp_stage;

  always @(posedge clk) begin
    age_dec_stamp_q[1] <= age_stamp;
    for (stamp_stage = 2; stamp_stage <= AGE_STAMP_STAGES; stamp_stage = stamp_stage + 1) begin
      age_dec_stamp_q[stamp_stage] <= age_dec_stamp_q[stamp_stage-1];
    end
  end

  assign age_dec_stamp = age_dec_stamp_q[AGE_STAMP_STAGES];

  // ---------------------------------------------------------------- skew windows
  // Counted from the age ticks whatever AGE_PERIOD, so windows keep closing
  // with the remote ageing off. The register holds the tick count plus one,
  // so that SKEW_WINDOW reaches the window step through a compare alone.
  localparam [ASL_SKEW_WINDOW_W-1:0] AGE_WIN_FIRST = 1;

  reg  [ASL_SKEW_WINDOW_W-1:0] age_win_cnt_q;
  reg  [  ASL_SKEW_WNUM_W-1:0] age_win_num_q;
  wire                         age_win_next;

  assign age_win_next = age_tick & (age_win_cnt_q >= csr_skew_window);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_win_cnt_q <= AGE_WIN_FIRST;
      age_win_num_q <= {ASL_SKEW_WNUM_W{1'b0}};
    end else if (age_win_next) begin
      age_win_cnt_q <= AGE_WIN_FIRST;
      age_win_num_q <= age_win_num_q + 1'b1;
    end else if (age_tick) begin
      age_win_cnt_q <= age_win_cnt_q + 1'b1;
    end
  end

  assign age_win_step = age_win_next;
  assign age_win_num  = age_win_num_q;

  // skew table clear, cycles F+1 to F+135 of an init
  localparam [AGE_STEP_W-1:0] AGE_STEP_TBL_LAST = 12'd135;

  assign age_tbl_clear = (age_step_q != {AGE_STEP_W{1'b0}}) & (age_step_q <= AGE_STEP_TBL_LAST);

endmodule
