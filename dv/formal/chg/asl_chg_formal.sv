// ============================================================================
// asl_chg_formal.sv : live select and modulo properties at 4 paths
// ============================================================================

module asl_chg_formal (
    input wire        clk,
    input wire [ 3:0] live_in,
    input wire [ 1:0] rank_in,
    input wire [15:0] div_in,
    input wire [ 2:0] count_in
);

  localparam PATHS = 4;

  function [2:0] ones;
    input [3:0] bits;
    begin
      ones = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
    end
  endfunction

  function [3:0] below;
    input [1:0] bit_index;
    begin
      below = (4'b0001 << bit_index) - 4'b0001;
    end
  endfunction

  // ---------------------------------------------------------------- history
  reg [2:0] primed = 3'b000;

  always @(posedge clk) primed <= {primed[1:0], 1'b1};

  // ---------------------------------------------------------------- k-th select alone
  wire [1:0] kth_path;
  wire       kth_found;
  reg  [3:0] kth_live_q;
  reg  [1:0] kth_rank_q;

  asl_chg_kth #(
      .PATHS(PATHS)
  ) u_kth (
      .clk          (clk),
      .chg_live_s13 (live_in),
      .chg_rank_s13 (rank_in),
      .chg_path_s14 (kth_path),
      .chg_found_s14(kth_found)
  );

  always @(posedge clk) begin
    kth_live_q <= live_in;
    kth_rank_q <= rank_in;
  end

  wire kth_in_range = {1'b0, kth_rank_q} < ones(kth_live_q);

  // ---------------------------------------------------------------- modulo alone
  wire [1:0] mod_rank;
  reg [15:0] mod_div_q[0:1];
  reg [2:0] mod_count_q[0:1];

  asl_chg_mod #(
      .PATHS(PATHS)
  ) u_mod (
      .clk          (clk),
      .chg_div_s11  (div_in),
      .chg_count_s11(count_in),
      .chg_rank_s13 (mod_rank)
  );

  always @(posedge clk) begin
    mod_div_q[0]   <= div_in;
    mod_div_q[1]   <= mod_div_q[0];
    mod_count_q[0] <= count_in;
    mod_count_q[1] <= mod_count_q[0];
  end

  wire [2:0] mod_count = mod_count_q[1];
  wire       mod_in_range = mod_count != 3'd0 && mod_count <= PATHS;

  // ---------------------------------------------------------------- modulo into k-th select
  // The lane chain: the live count of a vector sets the modulo, whose result
  // selects from the same vector two cycles later.
  wire [1:0] chain_rank;
  wire [1:0] chain_path;
  wire       chain_found;
  reg  [3:0] chain_live_q                                           [0:2];

  asl_chg_mod #(
      .PATHS(PATHS)
  ) u_chain_mod (
      .clk          (clk),
      .chg_div_s11  (div_in),
      .chg_count_s11(ones(live_in)),
      .chg_rank_s13 (chain_rank)
  );

  asl_chg_kth #(
      .PATHS(PATHS)
  ) u_chain_kth (
      .clk          (clk),
      .chg_live_s13 (chain_live_q[1]),
      .chg_rank_s13 (chain_rank),
      .chg_path_s14 (chain_path),
      .chg_found_s14(chain_found)
  );

  always @(posedge clk) begin
    chain_live_q[0] <= live_in;
    chain_live_q[1] <= chain_live_q[0];
    chain_live_q[2] <= chain_live_q[1];
  end

  wire [3:0] chain_live = chain_live_q[2];

  // ---------------------------------------------------------------- properties
  always @(*) begin
    if (primed[0] && kth_in_range) begin
      a_kth_found : assert (kth_found);
      a_kth_live : assert (kth_live_q[kth_path]);
      a_kth_rank : assert (ones(kth_live_q & below(kth_path)) == {1'b0, kth_rank_q});
    end
    if (primed[0] && !kth_in_range) begin
      a_kth_none : assert (!kth_found);
    end
    if (primed[1] && mod_in_range) begin
      a_mod_below : assert ({1'b0, mod_rank} < mod_count);
      a_mod_exact : assert ({14'd0, mod_rank} == mod_div_q[1] % {13'd0, mod_count});
    end
    if (primed[2] && chain_live != 4'd0) begin
      a_chain_found : assert (chain_found);
      a_chain_live : assert (chain_live[chain_path]);
    end
  end

endmodule
