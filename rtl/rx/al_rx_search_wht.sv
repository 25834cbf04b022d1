// Streaming 128-point Walsh-Hadamard transform

module al_rx_search_wht
  import al_rx_pkg::*;
#(
    parameter  int TICK_W  = 9,
    parameter  int LATENCY = 71,
    localparam int STAGES  = $clog2(WHT_POINTS),
    localparam int IN_W    = CHIPSUM_W,
    localparam int OUT_W   = IN_W + STAGES
) (
    input  logic                     i_clk,
    input  logic                     i_enable,
    input  logic        [TICK_W-1:0] i_tick,
    input  chipsum_t                 i_upper,
    input  chipsum_t                 i_lower,
    output logic signed [ OUT_W-1:0] o_upper_re,
    output logic signed [ OUT_W-1:0] o_upper_im,
    output logic signed [ OUT_W-1:0] o_lower_re,
    output logic signed [ OUT_W-1:0] o_lower_im
);

  localparam int HALF = WHT_POINTS / 2;

  // Butterfly registers of stage k hold pair number tick - stage_latency(k) of the stream
  function automatic int stage_latency(int k);
    stage_latency = 2 + k + WHT_POINTS / 2 - (WHT_POINTS / 2 >> k);
  endfunction

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    localparam int W = IN_W + k;
    localparam int DELAY = (k == STAGES - 1) ? 0 : (HALF / 2) >> k;
    localparam int SWAP_BIT = (k == STAGES - 1) ? 0 : $clog2(HALF) - 1 - k;
    localparam logic [TICK_W-1:0] LATENCY_K = TICK_W'(stage_latency(k));

    logic signed [W-1:0] upper_re;
    logic signed [W-1:0] upper_im;
    logic signed [W-1:0] lower_re;
    logic signed [W-1:0] lower_im;
    logic signed [  W:0] out_upper_re;
    logic signed [  W:0] out_upper_im;
    logic signed [  W:0] out_lower_re;
    logic signed [  W:0] out_lower_im;
    logic                swap;

    // Stage 0 takes the memory pair, every later stage the previous commutator
    if (k == 0) begin : g_input
      assign upper_re = i_upper.re;
      assign upper_im = i_upper.im;
      assign lower_re = i_lower.re;
      assign lower_im = i_lower.im;
    end else begin : g_chain
      assign upper_re = g_stage[k-1].out_upper_re;
      assign upper_im = g_stage[k-1].out_upper_im;
      assign lower_re = g_stage[k-1].out_lower_re;
      assign lower_im = g_stage[k-1].out_lower_im;
    end

    // Switch on the position of the pair at the commutator input
    if (DELAY == 0) begin : g_no_switch
      assign swap = 1'b0;
    end else begin : g_switch
      assign swap = 1'((i_tick - LATENCY_K) >> SWAP_BIT);
    end

    al_rx_search_stage #(
        .IN_W (W),
        .DELAY(DELAY)
    ) u_stage (
        .i_clk     (i_clk),
        .i_enable  (i_enable),
        .i_swap    (swap),
        .i_upper_re(upper_re),
        .i_upper_im(upper_im),
        .i_lower_re(lower_re),
        .i_lower_im(lower_im),
        .o_upper_re(out_upper_re),
        .o_upper_im(out_upper_im),
        .o_lower_re(out_lower_re),
        .o_lower_im(out_lower_im)
    );
  end

  assign o_upper_re = g_stage[STAGES-1].out_upper_re;
  assign o_upper_im = g_stage[STAGES-1].out_upper_im;
  assign o_lower_re = g_stage[STAGES-1].out_lower_re;
  assign o_lower_im = g_stage[STAGES-1].out_lower_im;

  // Check the widths and the schedule at elaboration
  if (OUT_W != CORR_W) begin : g_width_error
    $error("al_rx_search_wht: output width %0d", OUT_W);
  end
  if (LATENCY != stage_latency(STAGES - 1)) begin : g_latency_error
    $error("al_rx_search_wht: latency %0d", stage_latency(STAGES - 1));
  end

`ifndef SYNTHESIS
  // Tick known whenever the pipeline moves
  a_tick_known :
  assert property (@(posedge i_clk) i_enable |-> !$isunknown(i_tick));
`endif

endmodule
