// ============================================================================
// asl_chg.v : group tables, commit engine and live select
// ============================================================================

module asl_chg (
    clk,
    rst_n,
    uplink_up,
    csr_admin_down,
    chg_snap,
    lane_mem_valid_s8,
    lane_group_s8,
    lane_slot_s8,
    lane_div_s8,
    chg_live_s10,
    chg_live_s15,
    chg_mask_s15,
    chg_hash_path_s15,
    chg_hash_kind_s15,
    chg_grp_ok_s15,
    csr_win_req,
    csr_win_write,
    csr_win_group,
    csr_win_quad,
    csr_win_wdata,
    csr_win_strb,
    chg_win_ack,
    chg_win_rdata,
    csr_commit_req,
    csr_commit_op,
    csr_commit_group,
    chg_commit_busy,
    chg_grp_valid,
    chg_ev_commit
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;

  // status snapshot
  input wire [ASL_UPLINKS-1:0] uplink_up;
  input wire [ASL_UPLINKS-1:0] csr_admin_down;
  output wire [ASL_UPLINKS-1:0] chg_snap;

  // lane member reads
  input wire [ASL_LANES-1:0] lane_mem_valid_s8;
  input wire [ASL_LANES*ASL_GROUP_W-1:0] lane_group_s8;
  input wire [ASL_LANES*ASL_SLOT_W-1:0] lane_slot_s8;
  input wire [ASL_LANES*ASL_DIV_W-1:0] lane_div_s8;
  output wire [ASL_LANES*ASL_UPLINKS-1:0] chg_live_s10;
  output wire [ASL_LANES*ASL_UPLINKS-1:0] chg_live_s15;
  output wire [ASL_LANES*ASL_UPLINKS-1:0] chg_mask_s15;
  output wire [ASL_LANES*ASL_UPLINK_W-1:0] chg_hash_path_s15;
  output wire [ASL_LANES*ASL_KIND_W-1:0] chg_hash_kind_s15;
  output wire [ASL_LANES-1:0] chg_grp_ok_s15;

  // shadow window
  input wire csr_win_req;
  input wire csr_win_write;
  input wire [ASL_GROUP_W-1:0] csr_win_group;
  input wire [5:0] csr_win_quad;
  input wire [31:0] csr_win_wdata;
  input wire [3:0] csr_win_strb;
  output wire chg_win_ack;
  output wire [31:0] chg_win_rdata;

  // commit
  input wire csr_commit_req;
  input wire [1:0] csr_commit_op;
  input wire [ASL_GROUP_W-1:0] csr_commit_group;
  output wire chg_commit_busy;
  output wire [ASL_GROUPS-1:0] chg_grp_valid;
  output wire chg_ev_commit;

  // STUB
  assign chg_snap          = {ASL_UPLINKS{1'b0}};
  assign chg_live_s10      = {ASL_LANES * ASL_UPLINKS{1'b0}};
  assign chg_live_s15      = {ASL_LANES * ASL_UPLINKS{1'b0}};
  assign chg_mask_s15      = {ASL_LANES * ASL_UPLINKS{1'b0}};
  assign chg_hash_path_s15 = {ASL_LANES * ASL_UPLINK_W{1'b0}};
  assign chg_hash_kind_s15 = {ASL_LANES{ASL_KIND_NOPATH}};
  assign chg_grp_ok_s15    = {ASL_LANES{1'b0}};
  assign chg_win_ack       = csr_win_req;
  assign chg_win_rdata     = 32'd0;
  assign chg_commit_busy   = 1'b0;
  assign chg_grp_valid     = {ASL_GROUPS{1'b0}};
  assign chg_ev_commit     = 1'b0;

endmodule
