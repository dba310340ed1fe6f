// ============================================================================
// asl_chg_bank.v : one bank of member replica macros
// ============================================================================

module asl_chg_bank (
    clk,
    chg_rd_en_s8,
    lane_group_s8,
    chg_buf_group_q,
    chg_buf_slots_q,
    chg_buf_mask_q,
    chg_wr_pend,
    chg_wr_done,
    chg_bank_macro_s9,
    chg_bank_word_s9
);

  `include "asl_defs.vh"

  localparam MACROS = ASL_MEM_BANK_MACROS;
  localparam INDEX_W = ASL_MEM_BANK_MACRO_W;
  localparam SLOTS_W = ASL_MEM_SLOTS * ASL_UPLINK_W;

  input wire clk;

  // lane reads
  input wire [MACROS-1:0] chg_rd_en_s8;
  input wire [ASL_GROUP_W-1:0] lane_group_s8;

  // replica writes
  input wire [ASL_GROUP_W-1:0] chg_buf_group_q;
  input wire [MACROS*SLOTS_W-1:0] chg_buf_slots_q;
  input wire [ASL_UPLINKS-1:0] chg_buf_mask_q;
  input wire [MACROS-1:0] chg_wr_pend;
  output wire [MACROS-1:0] chg_wr_done;

  // read word of the macro named by the lane's s9 slot
  input wire [INDEX_W-1:0] chg_bank_macro_s9;
  output wire [ASL_MEM_WORD_W-1:0] chg_bank_word_s9;

  // ---------------------------------------------------------------- replicas
  // A pending write takes its macro in every cycle that the lane does not read it.
  wire [ASL_MEM_WORD_W*MACROS-1:0] chg_rdata_s9;

  genvar m;
  generate
    for (m = 0; m < MACROS; m = m + 1) begin : g_macro
      assign chg_wr_done[m] = chg_wr_pend[m] & ~chg_rd_en_s8[m];

      asl_ram_sp #(
          .DEPTH (ASL_GROUPS),
          .WIDTH (ASL_MEM_WORD_W),
          .ADDR_W(ASL_GROUP_W)
      ) u_replica (
          .clk  (clk),
          .ce   (chg_rd_en_s8[m] | chg_wr_done[m]),
          .we   (chg_wr_done[m]),
          .addr (chg_wr_done[m] ? chg_buf_group_q : lane_group_s8),
          .wdata({chg_buf_mask_q, chg_buf_slots_q[m*SLOTS_W+:SLOTS_W]}),
          .rdata(chg_rdata_s9[m*ASL_MEM_WORD_W+:ASL_MEM_WORD_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- read select
  assign chg_bank_word_s9 = chg_rdata_s9[chg_bank_macro_s9*ASL_MEM_WORD_W+:ASL_MEM_WORD_W];

endmodule
