// TDMA slot timer

module al_slot_timer
  import al_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic       [      TIME_W-1:0] i_time,
    input  logic                          i_enable,
    input  logic                          i_disable,
    input  slot_cfg_t                     i_cfg,
    output logic                          o_ready,
    output slot_cand_t [             1:0] o_cand,
    output logic       [SLOT_COUNT_W-1:0] o_count
);

  localparam logic [TIME_W-1:0] CYCLE_UNITS = TIME_W'(UNITS_PER_CYCLE);
  localparam logic [TIME_W-1:0] HALF_RANGE = TIME_W'(1) << (TIME_W - 1);

  slot_cand_t [       1:0] cand;
  logic                    seq_ready;
  logic       [       1:0] ready_hist_r;
  logic       [TIME_W-1:0] target_r;
  logic                    reach_r;
  logic                    reach_nxt;
  logic                    step_r;
  logic                    step_nxt;
  logic       [       1:0] step_hist_r;
  logic                    compare_valid;

  al_slot_seq u_slot_seq (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (i_enable),
      .i_disable(i_disable),
      .i_cfg    (i_cfg),
      .i_step   (step_r),
      .o_ready  (seq_ready),
      .o_cand   (cand),
      .o_count  (o_count)
  );

  // Compare a cycle early against the start less one cycle's units, because the
  // time advances by exactly that much while the timer runs. The registered
  // result then belongs to the current cycle's time.
  assign reach_nxt = (i_time - target_r) < HALF_RANGE;

  always_ff @(posedge i_clk) begin
    target_r <= cand[0].start - CYCLE_UNITS;
  end

  // Skip results taken from a stale slot, up to two cycles after ready or a step
  assign compare_valid = seq_ready && ready_hist_r[1] && !step_r && (step_hist_r == '0);
  assign step_nxt = compare_valid && reach_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_hist_r <= '0;
      reach_r      <= 1'b0;
      step_r       <= 1'b0;
      step_hist_r  <= '0;
    end else begin
      ready_hist_r <= {ready_hist_r[0], seq_ready};
      reach_r      <= reach_nxt;
      step_r       <= step_nxt;
      step_hist_r  <= {step_hist_r[0], step_r};
    end
  end

  assign o_ready = seq_ready;
  assign o_cand  = cand;

  // Check the fixed two-cycle step
  if (SLOT_STEP_LATENCY != 2) begin : g_latency_check
    $error("slot timer compare pipeline does not match SLOT_STEP_LATENCY");
  end

`ifndef SYNTHESIS
  // Time that the compare predicts
  a_time_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_ready && ready_hist_r[0] |-> i_time == $past(
      i_time
  ) + CYCLE_UNITS);

  // Periods the register file accepts
  a_period_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable |-> i_cfg.period >= SLOT_PERIOD_W'(SLOT_PERIOD_MIN));

  // Steps only while the pair is valid
  a_step_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r |-> seq_ready || $past(
      i_enable || i_disable
  ));

  // A step never leaves the new slot already reached
  a_next_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r && seq_ready && !i_enable && !i_disable |=>
      (i_time - cand[0].start) >= HALF_RANGE);
`endif

endmodule
