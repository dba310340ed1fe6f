// ============================================================================
// gate_top_harness.vh : block ports, instance and clock for the benches
// ============================================================================

  reg                               clk;
  reg                               rst_n;
  reg  [             ASL_LANES-1:0] desc_valid;
  reg  [   ASL_LANES*ASL_KEY_W-1:0] desc_key;
  reg  [ ASL_LANES*ASL_GROUP_W-1:0] desc_group;
  reg  [  ASL_LANES*ASL_LEAF_W-1:0] desc_leaf;
  reg  [   ASL_LANES*ASL_LEN_W-1:0] desc_len;
  wire [             ASL_LANES-1:0] dec_valid;
  wire [ASL_LANES*ASL_UPLINK_W-1:0] dec_uplink;
  wire [  ASL_LANES*ASL_KIND_W-1:0] dec_kind;
  wire [ ASL_LANES*ASL_STAMP_W-1:0] dec_stamp;
  reg  [           ASL_UPLINKS-1:0] uplink_up;
  reg  [             ASL_LANES-1:0] tx_valid;
  reg  [ASL_LANES*ASL_UPLINK_W-1:0] tx_uplink;
  reg  [   ASL_LANES*ASL_LEN_W-1:0] tx_bytes;
  reg  [             ASL_LANES-1:0] arr_valid;
  reg  [  ASL_LANES*ASL_SHIM_W-1:0] arr_shim;
  reg  [             ASL_LANES-1:0] pick_valid;
  wire [             ASL_LANES-1:0] pick_ready;
  reg  [  ASL_LANES*ASL_LEAF_W-1:0] pick_leaf;
  reg  [ASL_LANES*ASL_UPLINK_W-1:0] pick_uplink;
  reg  [ ASL_LANES*ASL_STAMP_W-1:0] pick_stamp;
  wire [             ASL_LANES-1:0] rsp_valid;
  wire [  ASL_LANES*ASL_SHIM_W-1:0] rsp_shim;
  reg                               psel;
  reg                               penable;
  reg                               pwrite;
  reg  [        ASL_APB_ADDR_W-1:0] paddr;
  reg  [                      31:0] pwdata;
  reg  [                       3:0] pstrb;
  reg  [                       2:0] pprot;
  wire                              pready;
  wire [                      31:0] prdata;
  wire                              pslverr;
  wire                              irq;

  asl_top u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .desc_valid (desc_valid),
      .desc_key   (desc_key),
      .desc_group (desc_group),
      .desc_leaf  (desc_leaf),
      .desc_len   (desc_len),
      .dec_valid  (dec_valid),
      .dec_uplink (dec_uplink),
      .dec_kind   (dec_kind),
      .dec_stamp  (dec_stamp),
      .uplink_up  (uplink_up),
      .tx_valid   (tx_valid),
      .tx_uplink  (tx_uplink),
      .tx_bytes   (tx_bytes),
      .arr_valid  (arr_valid),
      .arr_shim   (arr_shim),
      .pick_valid (pick_valid),
      .pick_ready (pick_ready),
      .pick_leaf  (pick_leaf),
      .pick_uplink(pick_uplink),
      .pick_stamp (pick_stamp),
      .rsp_valid  (rsp_valid),
      .rsp_shim   (rsp_shim),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .pready     (pready),
      .prdata     (prdata),
      .pslverr    (pslverr),
      .irq        (irq)
  );

  // A bench that sends no pick request leaves pick_stamp at 0.
  initial pick_stamp = {ASL_LANES * ASL_STAMP_W{1'b0}};

  // ---------------------------------------------------------------- clock
  // The cell models have no delays, so the period only orders events.
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end
