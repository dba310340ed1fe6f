// ============================================================================
// asl_dre.v : uplink byte-rate estimators and quantizers
// ============================================================================

module asl_dre (
    clk,
    rst_n,
    tx_valid,
    tx_uplink,
    tx_bytes,
    csr_dre_shift,
    csr_dre_thr,
    csr_speed,
    dre_metric
);

  `include "asl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [ASL_LANES-1:0] tx_valid;
  input wire [ASL_LANES*ASL_UPLINK_W-1:0] tx_uplink;
  input wire [ASL_LANES*ASL_LEN_W-1:0] tx_bytes;
  input wire [ASL_DRE_SHIFT_W-1:0] csr_dre_shift;
  input wire [ASL_DRE_THRESHOLDS*ASL_DRE_THR_W-1:0] csr_dre_thr;
  input wire [ASL_UPLINKS*ASL_SPEED_W-1:0] csr_speed;
  output wire [ASL_UPLINKS*ASL_METRIC_W-1:0] dre_metric;

  // STUB
  assign dre_metric = {ASL_UPLINKS * ASL_METRIC_W{1'b0}};

endmodule
