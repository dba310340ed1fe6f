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
    age_now_q,
    age_init_busy,
    age_window,
    age_seed_load,
    age_clr_en,
    age_clr_row,
    age_rmt_epoch,
    age_ev_init_done
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_PERIOD_W-1:0] csr_clk_period;
  input wire [ASL_QUANT_W-1:0] csr_quantum;
  input wire [ASL_TS_W-1:0] csr_gap;
  input wire [ASL_AGE_PERIOD_W-1:0] csr_age_period;
  input wire csr_flush;
  output wire [ASL_TS_W-1:0] age_now_q;
  output wire age_init_busy;
  output wire age_window;
  output wire age_seed_load;
  output wire age_clr_en;
  output wire [ASL_FLT_ROW_W-1:0] age_clr_row;
  output wire [ASL_RMT_STAMP_W-1:0] age_rmt_epoch;
  output wire age_ev_init_done;

  // STUB
  assign age_now_q        = {ASL_TS_W{1'b0}};
  assign age_init_busy    = 1'b0;
  assign age_window       = 1'b0;
  assign age_seed_load    = 1'b0;
  assign age_clr_en       = 1'b0;
  assign age_clr_row      = {ASL_FLT_ROW_W{1'b0}};
  assign age_rmt_epoch    = {ASL_RMT_STAMP_W{1'b0}};
  assign age_ev_init_done = 1'b0;

endmodule
