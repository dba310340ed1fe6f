// ============================================================================
// asl_sel_tie.v : per-group tie state of one selector tile
// ============================================================================

module asl_sel_tie (
    clk,
    rst_n,
    sel_rd_group_s11,
    sel_rd_entry_s11,
    sel_wr_en_s12,
    sel_wr_group_s12,
    sel_wr_entry_s12
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_GROUP_W-1:0] sel_rd_group_s11;
  output wire [ASL_TIE_W-1:0] sel_rd_entry_s11;
  input wire sel_wr_en_s12;
  input wire [ASL_GROUP_W-1:0] sel_wr_group_s12;
  input wire [ASL_TIE_W-1:0] sel_wr_entry_s12;

  // ---------------------------------------------------------------- widths
  localparam SEL_TABLE_W = ASL_GROUPS * ASL_TIE_W;

  // ---------------------------------------------------------------- write decode
  wire [ASL_GROUPS-1:0] sel_wr_hot_s12 =
      {{(ASL_GROUPS - 1) {1'b0}}, sel_wr_en_s12} << sel_wr_group_s12;

  // ---------------------------------------------------------------- entries
  // One clock gate per entry, enabled by its decoded write. The gates also
  // open while reset is held, so the entries clear when reset is low from
  // power-up with no falling edge.
  wire [SEL_TABLE_W-1:0] sel_table;

  genvar group;
  generate
    for (group = 0; group < ASL_GROUPS; group = group + 1) begin : g_entry
      wire sel_enable = sel_wr_hot_s12[group] | ~rst_n;
      wire sel_gclk;
      reg [ASL_TIE_W-1:0] sel_entry_q;

      asl_cg u_cg (
          .clk    (clk),
          .en     (sel_enable),
          .test_en(1'b0),
          .gclk   (sel_gclk)
      );

      always @(posedge sel_gclk or negedge rst_n) begin
        if (!rst_n) sel_entry_q <= {ASL_TIE_W{1'b0}};
        else sel_entry_q <= sel_wr_entry_s12;
      end

      assign sel_table[group*ASL_TIE_W+:ASL_TIE_W] = sel_entry_q;
    end
  endgenerate

  // ---------------------------------------------------------------- read
  assign sel_rd_entry_s11 = sel_table[sel_rd_group_s11*ASL_TIE_W+:ASL_TIE_W];

endmodule
