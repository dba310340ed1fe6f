// ============================================================================
// asl_csr_cnt.v : saturating event counter with clear
// ============================================================================

module asl_csr_cnt (
    clk,
    rst_n,
    cnt_clear,
    cnt_inc,
    cnt_value
);

  parameter CNT_W = 32;
  parameter INC_W = 14;

  input wire clk;
  input wire rst_n;
  input wire cnt_clear;
  input wire [INC_W-1:0] cnt_inc;
  output wire [CNT_W-1:0] cnt_value;

  localparam SUM_W = (CNT_W > INC_W ? CNT_W : INC_W) + 1;

  reg  [CNT_W-1:0] csr_cnt_q;
  wire [SUM_W-1:0] csr_cnt_sum;
  wire             csr_cnt_ovf;

  assign csr_cnt_sum = {{(SUM_W - CNT_W) {1'b0}}, csr_cnt_q} + {{(SUM_W - INC_W) {1'b0}}, cnt_inc};
  assign csr_cnt_ovf = |csr_cnt_sum[SUM_W-1:CNT_W];

  // clear wins over an increment of the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) csr_cnt_q <= {CNT_W{1'b0}};
    else if (cnt_clear) csr_cnt_q <= {CNT_W{1'b0}};
    else if (csr_cnt_ovf) csr_cnt_q <= {CNT_W{1'b1}};
    else csr_cnt_q <= csr_cnt_sum[CNT_W-1:0];
  end

  assign cnt_value = csr_cnt_q;

endmodule
