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

  // ---------------------------------------------------------------- widths
  localparam DRE_ADD_W = ASL_LEN_W + $clog2(ASL_LANES);
  localparam DRE_SUM_W = ASL_DRE_X_W + 1;
  localparam DRE_SPEED_MAX = (1 << ASL_SPEED_W) - 1;
  localparam DRE_SCALED_W = ASL_DRE_X_W + DRE_SPEED_MAX;
  localparam DRE_LEVEL_W = ASL_METRIC_W;
  localparam [ASL_DRE_X_W-1:0] DRE_X_MAX = {ASL_DRE_X_W{1'b1}};

  // ---------------------------------------------------------------- decay port
  // The port number drives the small selects, and a one-hot copy of it drives
  // the per-port enables and the wide count mux, so neither waits for a
  // 64-way decode.
  reg  [ASL_UPLINK_W-1:0] dre_port_q;
  wire [ASL_UPLINK_W-1:0] dre_port_next = dre_port_q + 1'b1;
  reg  [ ASL_UPLINKS-1:0] dre_turn_q;
  wire [ ASL_UPLINKS-1:0] dre_turn_next = {dre_turn_q[ASL_UPLINKS-2:0], dre_turn_q[ASL_UPLINKS-1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dre_port_q <= {ASL_UPLINK_W{1'b0}};
      dre_turn_q <= {{ASL_UPLINKS - 1{1'b0}}, 1'b1};
    end else begin
      dre_port_q <= dre_port_next;
      dre_turn_q <= dre_turn_next;
    end
  end

  // ---------------------------------------------------------------- merged events
  // Events of one cycle to one uplink are summed once, on the lowest lane that
  // names the uplink, so a port needs no adder of its own for them. The merge
  // works on the transmit inputs, ahead of the event register.
  reg [ASL_LANES*DRE_ADD_W-1:0] dre_merge_in;
  reg [ASL_LANES-1:0] dre_first_in;
  reg [DRE_ADD_W-1:0] dre_merge_sum;
  reg dre_same;
  integer merge_lane;
  integer other_lane;

  always @(*) begin
    for (merge_lane = 0; merge_lane < ASL_LANES; merge_lane = merge_lane + 1) begin
      dre_first_in[merge_lane] = tx_valid[merge_lane];
      dre_merge_sum = {DRE_ADD_W{1'b0}};
      for (other_lane = 0; other_lane < ASL_LANES; other_lane = other_lane + 1) begin
        dre_same = tx_valid[other_lane]
            && tx_uplink[other_lane*ASL_UPLINK_W+:ASL_UPLINK_W]
               == tx_uplink[merge_lane*ASL_UPLINK_W+:ASL_UPLINK_W];
        if (dre_same) begin
          dre_merge_sum = dre_merge_sum
              + {{DRE_ADD_W-ASL_LEN_W{1'b0}}, tx_bytes[other_lane*ASL_LEN_W+:ASL_LEN_W]};
        end
        if (dre_same && other_lane < merge_lane) dre_first_in[merge_lane] = 1'b0;
      end
      dre_merge_in[merge_lane*DRE_ADD_W+:DRE_ADD_W] = dre_merge_sum;
    end
  end

  // ---------------------------------------------------------------- transmit events
  reg [ASL_LANES-1:0] dre_tx_valid_s1;
  reg [ASL_LANES-1:0] dre_first_s1;
  reg [ASL_LANES*ASL_UPLINK_W-1:0] dre_tx_uplink_s1;
  reg [ASL_LANES*DRE_ADD_W-1:0] dre_merge_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dre_tx_valid_s1 <= {ASL_LANES{1'b0}};
      dre_first_s1    <= {ASL_LANES{1'b0}};
    end else begin
      dre_tx_valid_s1 <= tx_valid;
      dre_first_s1    <= dre_first_in;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < ASL_LANES; lane = lane + 1) begin : g_tx
      always @(posedge clk) begin
        if (tx_valid[lane]) begin
          dre_tx_uplink_s1[lane*ASL_UPLINK_W+:ASL_UPLINK_W] <=
              tx_uplink[lane*ASL_UPLINK_W+:ASL_UPLINK_W];
          dre_merge_s1[lane*DRE_ADD_W+:DRE_ADD_W] <= dre_merge_in[lane*DRE_ADD_W+:DRE_ADD_W];
        end
      end
    end
  endgenerate

  // Merged bytes for one port
  function [DRE_ADD_W-1:0] dre_port_add;
    input [ASL_UPLINK_W-1:0] port_number;
    input [ASL_LANES-1:0] first;
    input [ASL_LANES*ASL_UPLINK_W-1:0] uplinks;
    input [ASL_LANES*DRE_ADD_W-1:0] merged;
    integer lane_index;
    begin
      dre_port_add = {DRE_ADD_W{1'b0}};
      for (lane_index = 0; lane_index < ASL_LANES; lane_index = lane_index + 1) begin
        if (first[lane_index]
            && uplinks[lane_index*ASL_UPLINK_W+:ASL_UPLINK_W] == port_number) begin
          dre_port_add = dre_port_add | merged[lane_index*DRE_ADD_W+:DRE_ADD_W];
        end
      end
    end
  endfunction

  // Any event for one port. The clock-gate enable takes this and not the
  // merged sum, so it does not wait for the adders.
  function dre_port_hit;
    input [ASL_UPLINK_W-1:0] port_number;
    input [ASL_LANES-1:0] valid;
    input [ASL_LANES*ASL_UPLINK_W-1:0] uplinks;
    integer lane_index;
    begin
      dre_port_hit = 1'b0;
      for (lane_index = 0; lane_index < ASL_LANES; lane_index = lane_index + 1) begin
        if (valid[lane_index] && uplinks[lane_index*ASL_UPLINK_W+:ASL_UPLINK_W] == port_number) begin
          dre_port_hit = 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------- decaying port
  // Count of the decaying port, kept as a copy so that the decay and the
  // quantizer start from a register and not from the 64-way count mux. The
  // copy is loaded with the next port's updated count, which never decays in
  // the same cycle.
  reg [ASL_DRE_X_W-1:0] dre_cur_q;
  wire [ASL_DRE_X_W-1:0] dre_decay = dre_cur_q >> csr_dre_shift;
  wire [ASL_DRE_X_W-1:0] dre_left = dre_cur_q - dre_decay;

  // Bytes for the decaying port and for the port after it, taken from the
  // transmit inputs one cycle ahead so that neither sum waits for a port
  // compare.
  reg [DRE_ADD_W-1:0] dre_cur_add;
  reg [DRE_ADD_W-1:0] dre_next_add;
  wire [ASL_UPLINK_W-1:0] dre_port_after = dre_port_q + 6'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dre_cur_add  <= {DRE_ADD_W{1'b0}};
      dre_next_add <= {DRE_ADD_W{1'b0}};
    end else begin
      dre_cur_add  <= dre_port_add(dre_port_next, dre_first_in, tx_uplink, dre_merge_in);
      dre_next_add <= dre_port_add(dre_port_after, dre_first_in, tx_uplink, dre_merge_in);
    end
  end

  wire [  DRE_SUM_W-1:0] dre_cur_sum = {1'b0, dre_left}
      + {{DRE_SUM_W-DRE_ADD_W{1'b0}}, dre_cur_add};
  wire [ASL_DRE_X_W-1:0] dre_cur_next =
      dre_cur_sum[ASL_DRE_X_W] ? DRE_X_MAX : dre_cur_sum[ASL_DRE_X_W-1:0];

  // ---------------------------------------------------------------- per-port counts
  wire [ASL_UPLINKS*ASL_DRE_X_W-1:0] dre_bytes_all;
  wire [ASL_UPLINKS*DRE_LEVEL_W-1:0] dre_metric_all;
  wire [ASL_UPLINKS-1:0] dre_settle = {dre_turn_q[0], dre_turn_q[ASL_UPLINKS-1:1]};
  reg [DRE_LEVEL_W-1:0] dre_level;

  genvar port;
  generate
    for (port = 0; port < ASL_UPLINKS; port = port + 1) begin : g_port
      localparam [ASL_UPLINK_W-1:0] DRE_PORT = port;

      wire [DRE_ADD_W-1:0] dre_add_s1 = dre_port_add(
          DRE_PORT, dre_first_s1, dre_tx_uplink_s1, dre_merge_s1
      );
      wire dre_hit_s1 = dre_port_hit(DRE_PORT, dre_tx_valid_s1, dre_tx_uplink_s1);
      wire dre_decaying = dre_turn_q[port];
      reg [ASL_DRE_X_W-1:0] dre_bytes_q;
      wire [DRE_SUM_W-1:0] dre_sum = {1'b0, dre_bytes_q}
          + {{DRE_SUM_W-DRE_ADD_W{1'b0}}, dre_add_s1};

      // The gate also opens while reset is held, so the count clears even when
      // reset is low from power-up with no falling edge to trigger it.
      wire dre_enable = dre_decaying | dre_hit_s1 | ~rst_n;
      wire dre_gclk;

      asl_cg u_cg (
          .clk    (clk),
          .en     (dre_enable),
          .test_en(1'b0),
          .gclk   (dre_gclk)
      );

      always @(posedge dre_gclk or negedge rst_n) begin
        if (!rst_n) dre_bytes_q <= {ASL_DRE_X_W{1'b0}};
        else if (dre_decaying) dre_bytes_q <= dre_cur_next;
        else if (dre_sum[ASL_DRE_X_W]) dre_bytes_q <= DRE_X_MAX;
        else dre_bytes_q <= dre_sum[ASL_DRE_X_W-1:0];
      end

      // The port that decayed in the last cycle shows the level straight
      // from the threshold register and stores it in the same cycle.
      reg [DRE_LEVEL_W-1:0] dre_metric_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) dre_metric_q <= {DRE_LEVEL_W{1'b0}};
        else if (dre_settle[port]) dre_metric_q <= dre_level;
      end

      assign dre_bytes_all[port*ASL_DRE_X_W+:ASL_DRE_X_W]  = dre_bytes_q;
      assign dre_metric_all[port*DRE_LEVEL_W+:DRE_LEVEL_W] =
          dre_settle[port] ? dre_level : dre_metric_q;
    end
  endgenerate

  assign dre_metric = dre_metric_all;

  // ---------------------------------------------------------------- next decaying port
  reg [ASL_DRE_X_W-1:0] dre_next_bytes;
  integer next_port;

  always @(*) begin
    dre_next_bytes = {ASL_DRE_X_W{1'b0}};
    for (next_port = 0; next_port < ASL_UPLINKS; next_port = next_port + 1) begin
      if (dre_turn_next[next_port]) begin
        dre_next_bytes = dre_next_bytes | dre_bytes_all[next_port*ASL_DRE_X_W+:ASL_DRE_X_W];
      end
    end
  end

  wire [  DRE_SUM_W-1:0] dre_next_sum = {1'b0, dre_next_bytes}
      + {{DRE_SUM_W-DRE_ADD_W{1'b0}}, dre_next_add};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dre_cur_q <= {ASL_DRE_X_W{1'b0}};
    else if (dre_next_sum[ASL_DRE_X_W]) dre_cur_q <= DRE_X_MAX;
    else dre_cur_q <= dre_next_sum[ASL_DRE_X_W-1:0];
  end

  // ---------------------------------------------------------------- quantizer
  // The threshold compares are registered and counted in the next cycle, so
  // the compares do not also carry the count and its fan-out to 64 ports.
  // The decaying port's metric still reads the new level from the next
  // cycle on.
  wire [ASL_SPEED_W-1:0] dre_speed = csr_speed[dre_port_q*ASL_SPEED_W+:ASL_SPEED_W];
  wire [ASL_DRE_THR_W-1:0] dre_scaled = {
    {ASL_DRE_THR_W - DRE_SCALED_W{1'b0}}, {{DRE_SPEED_MAX{1'b0}}, dre_left} << dre_speed
  };
  reg [ASL_DRE_THRESHOLDS-1:0] dre_reached;
  reg [ASL_DRE_THRESHOLDS-1:0] dre_reached_q;
  integer thr;

  always @(*) begin
    for (thr = 0; thr < ASL_DRE_THRESHOLDS; thr = thr + 1) begin
      dre_reached[thr] = csr_dre_thr[thr*ASL_DRE_THR_W+:ASL_DRE_THR_W] <= dre_scaled;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dre_reached_q <= {ASL_DRE_THRESHOLDS{1'b0}};
    else dre_reached_q <= dre_reached;
  end

  always @(*) begin
    dre_level = {DRE_LEVEL_W{1'b0}};
    for (thr = 0; thr < ASL_DRE_THRESHOLDS; thr = thr + 1) begin
      dre_level = dre_level + {{DRE_LEVEL_W - 1{1'b0}}, dre_reached_q[thr]};
    end
  end

endmodule
