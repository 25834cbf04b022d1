// TDMA slot sequence

module al_slot_seq
  import al_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_enable,
    input  logic                          i_disable,
    input  slot_cfg_t                     i_cfg,
    input  logic                          i_step,
    output logic                          o_ready,
    output slot_cand_t [             1:0] o_cand,
    output logic       [SLOT_COUNT_W-1:0] o_count
);

  // Step multiply widths: period times (2^32 + correction)
  localparam int MULT_W = SLOT_CORR_W + 1;
  localparam int PRODUCT_W = SLOT_PERIOD_W + MULT_W;
  localparam int STEP_INT_W = PRODUCT_W - SLOT_FRAC_W;

  // Warm-up schedule in cycles after the enable cycle
  localparam int WARM_W = $clog2(SLOT_READY_LATENCY + 1);
  localparam int FRAC_LOAD_AT = MULT_W + 1;
  localparam int FILL_FIRST_AT = FRAC_LOAD_AT + 1;
  localparam int FILL_LAST_AT = FILL_FIRST_AT + 1;
  localparam logic [WARM_W-1:0] MULT_FIRST = WARM_W'(1);
  localparam logic [WARM_W-1:0] MULT_LAST = WARM_W'(MULT_W);
  localparam logic [WARM_W-1:0] FRAC_LOAD = WARM_W'(FRAC_LOAD_AT);
  localparam logic [WARM_W-1:0] FILL_FIRST = WARM_W'(FILL_FIRST_AT);
  localparam logic [WARM_W-1:0] FILL_LAST = WARM_W'(FILL_LAST_AT);
  localparam logic [WARM_W-1:0] READY_LAST = WARM_W'(SLOT_READY_LATENCY - 1);

  // Control
  logic       [       WARM_W-1:0] warm_r;
  logic       [       WARM_W-1:0] warm_nxt;
  logic                           ready_r;
  logic                           ready_nxt;
  logic                           mult_busy;
  logic                           frac_load;
  logic                           fill;
  logic                           advance;

  // Step multiply
  logic       [SLOT_PERIOD_W-1:0] period_r;
  logic       [    PRODUCT_W-1:0] product_r;
  logic       [  SLOT_PERIOD_W:0] partial;
  logic       [   STEP_INT_W-1:0] step_int;
  logic       [  SLOT_FRAC_W-1:0] step_frac;

  // Slot generator, one slot beyond the offered pair
  logic       [       TIME_W-1:0] start_r;
  logic       [  SLOT_FRAC_W-1:0] frac_r;
  logic                           carry_r;
  logic       [  SLOT_FRAC_W-1:0] frac_sum;
  logic                           frac_carry;
  logic       [     JITTER_W-1:0] lfsr_r;
  logic       [     JITTER_W-1:0] lfsr_next;
  logic       [     JITTER_W-1:0] jitter_mask_r;

  // Offered pair and slot count
  slot_cand_t [              1:0] cand_r;
  logic       [ SLOT_COUNT_W-1:0] count_r;

  // Warm-up phases
  assign mult_busy = (warm_r >= MULT_FIRST) && (warm_r <= MULT_LAST);
  assign frac_load = (warm_r == FRAC_LOAD);
  assign fill      = (warm_r == FILL_FIRST) || (warm_r == FILL_LAST);
  assign advance   = fill || (ready_r && i_step);

  // Count the warm-up and raise ready at its end
  always_comb begin
    warm_nxt  = warm_r;
    ready_nxt = ready_r;
    if (i_disable) begin
      warm_nxt  = '0;
      ready_nxt = 1'b0;
    end else if (i_enable) begin
      warm_nxt  = WARM_W'(1);
      ready_nxt = 1'b0;
    end else if ((warm_r != '0) && !ready_r) begin
      warm_nxt  = warm_r + 1'b1;
      ready_nxt = (warm_r == READY_LAST);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r  <= '0;
      ready_r <= 1'b0;
    end else begin
      warm_r  <= warm_nxt;
      ready_r <= ready_nxt;
    end
  end

  // Add the period for one multiplier bit, then shift right
  assign partial   = {1'b0, product_r[PRODUCT_W-1-:SLOT_PERIOD_W]} +
      (product_r[0] ? {1'b0, period_r} : '0);
  assign step_int = product_r[PRODUCT_W-1-:STEP_INT_W];
  assign step_frac = product_r[SLOT_FRAC_W-1:0];

  // The multiplier 2^32 + c is positive for every signed c, so its top bit is the inverted sign.
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      period_r  <= i_cfg.period;
      product_r <= {{SLOT_PERIOD_W{1'b0}}, ~i_cfg.corr[SLOT_CORR_W-1], i_cfg.corr};
    end else if (mult_busy) begin
      product_r <= {partial, product_r[MULT_W-1:1]};
    end
  end

  // Split the slot add, fraction one slot ahead of the integer part
  assign {frac_carry, frac_sum} = {1'b0, frac_r} + {1'b0, step_frac};
  assign lfsr_next = {lfsr_r[JITTER_W-2:0], ^(lfsr_r & JITTER_TAPS)};

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      start_r       <= i_cfg.start;
      lfsr_r        <= i_cfg.jitter_seed;
      jitter_mask_r <= i_cfg.jitter_en ? ~({JITTER_W{1'b1}} << i_cfg.jitter_width) : '0;
    end else if (frac_load) begin
      frac_r  <= step_frac;
      carry_r <= 1'b0;
    end else if (advance) begin
      start_r <= start_r + TIME_W'(step_int) + TIME_W'(carry_r);
      frac_r  <= frac_sum;
      carry_r <= frac_carry;
      lfsr_r  <= lfsr_next;
    end
  end

  // Shift the generator into the offered pair
  always_ff @(posedge i_clk) begin
    if (!i_enable && advance) begin
      cand_r[0]        <= cand_r[1];
      cand_r[1].start  <= start_r;
      cand_r[1].jitter <= lfsr_r & jitter_mask_r;
    end
  end

  // Clear the count in the first warm-up cycle rather than on the enable, which
  // arrives late from the register file's start check. The count is read only
  // while ready, so the cycle's delay is not visible.
  always_ff @(posedge i_clk) begin
    if (warm_r == WARM_W'(1)) begin
      count_r <= '0;
    end else if (advance && ready_r) begin
      count_r <= count_r + 1'b1;
    end
  end

  assign o_ready = ready_r;
  assign o_cand  = ready_r ? cand_r : '0;
  assign o_count = ready_r ? count_r : '0;

  // The pair must be filled before ready rises
  if (FILL_LAST_AT >= SLOT_READY_LATENCY) begin : g_latency_check
    $error("slot sequence warm-up does not fit SLOT_READY_LATENCY");
  end

`ifndef SYNTHESIS
  // One command at a time
  a_enable_disable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_enable && i_disable));

  // Configuration the sequence relies on, the width only where jitter is on
  a_jitter_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && i_cfg.jitter_en |-> i_cfg.jitter_width <= JITTER_WIDTH_W'(JITTER_WIDTH_MAX));

  a_jitter_seed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && i_cfg.jitter_en |-> i_cfg.jitter_seed != '0);

  // Ready rises only at the fixed latency after an enable.
  // The deep $past costs only a one-bit history in simulation.
  /* verilator lint_off TICKCOUNT */
  a_ready_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      ready_r
  ) |-> $past(
      i_enable, SLOT_READY_LATENCY
  ));
  /* verilator lint_on TICKCOUNT */

  // Ready holds until a command
  a_ready_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r && !i_enable && !i_disable |=> ready_r);

  // A step moves the pair on by one slot
  a_step_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r && i_step && !i_enable && !i_disable |=>
      o_cand[0] == $past(
      o_cand[1]
  ) && o_count == $past(
      o_count
  ) + 1'b1);

  // Without a step the pair holds
  a_pair_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r && !i_step && !i_enable && !i_disable |=>
      o_cand == $past(
      o_cand
  ) && o_count == $past(
      o_count
  ));

  // Jitter stays inside its mask
  a_jitter_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r |-> ((o_cand[0].jitter | o_cand[1].jitter) & ~jitter_mask_r) == '0);
`endif

endmodule
