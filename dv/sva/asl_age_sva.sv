// ============================================================================
// asl_age_sva.sv : bound checker for the timebase and init sequencer
// ============================================================================

module asl_age_sva (
    input wire        clk,
    input wire        rst_n,
    input wire [ 3:0] csr_quantum,
    input wire        csr_flush,
    input wire        age_init_busy,
    input wire        age_window,
    input wire        age_seed_load,
    input wire        age_clr_en,
    input wire [10:0] age_clr_row,
    input wire [ 3:0] age_clr_lane,
    input wire [31:0] age_clr_bank,
    input wire [43:0] age_clr_lane_row,
    input wire [ 3:0] age_rmt_epoch,
    input wire        age_ev_init_done
);

  `include "asl_defs.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------- init window
  a_flush_not_busy :
  assert property (csr_flush |-> !$past(age_init_busy));

  a_flush_quantum :
  assert property (csr_flush |-> csr_quantum >= ASL_QUANT_MIN && csr_quantum <= ASL_QUANT_MAX);

  a_seed_load_busy :
  assert property (age_seed_load |-> age_init_busy);

  a_busy_ends_done :
  assert property ($fell(age_init_busy) |-> age_ev_init_done);

  a_done_after_busy :
  assert property (age_ev_init_done |-> $past(age_init_busy) && !age_init_busy);

  a_done_pulse :
  assert property (age_ev_init_done |=> !age_ev_init_done);

  // ---------------------------------------------------------------- row clear
  a_clr_first_row :
  assert property ($rose(age_clr_en) |-> age_clr_row == 11'd0);

  a_clr_next_row :
  assert property (age_clr_en && $past(age_clr_en) |-> age_clr_row == $past(age_clr_row) + 11'd1);

  a_clr_copies :
  assert property (age_clr_lane == {ASL_LANES{age_clr_en}}
      && age_clr_bank == {ASL_LANES * ASL_FLT_BANKS{age_clr_en}}
      && age_clr_lane_row == {ASL_LANES{age_clr_row}});

  a_clr_last_row :
  assert property ($fell(age_clr_en) |-> $past(age_clr_row) == {ASL_FLT_ROW_W{1'b1}});

  // ---------------------------------------------------------------- window and epoch
  a_window_idle :
  assert property (age_window |-> !age_init_busy);

  a_window_opens :
  assert property ($rose(age_window) |-> age_ev_init_done);

  a_epoch_step :
  assert property (age_rmt_epoch == $past(
      age_rmt_epoch
  ) || age_rmt_epoch == $past(
      age_rmt_epoch
  ) + 4'd1);

endmodule

bind asl_age asl_age_sva u_age_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .csr_quantum     (csr_quantum),
    .csr_flush       (csr_flush),
    .age_init_busy   (age_init_busy),
    .age_window      (age_window),
    .age_seed_load   (age_seed_load),
    .age_clr_en      (age_clr_en),
    .age_clr_row     (age_clr_row),
    .age_clr_lane    (age_clr_lane),
    .age_clr_bank    (age_clr_bank),
    .age_clr_lane_row(age_clr_lane_row),
    .age_rmt_epoch   (age_rmt_epoch),
    .age_ev_init_done(age_ev_init_done)
);
