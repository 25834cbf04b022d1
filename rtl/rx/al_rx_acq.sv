// Preamble acquisition by non-coherent energy integration

module al_rx_acq
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    localparam int SYMBOL_W = SAMPLE_INDEX_W - 9,
    localparam int PEAK_W   = ENERGY_W + 2,
    localparam int SUM_W    = ENERGY_W + $clog2(HYP_COUNT)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_abort,
    input  logic                             i_restart,
    input  logic         [ACQ_SYMBOLS_W-1:0] i_acq_symbols,
    input  logic         [ACQ_SYMBOLS_W-1:0] i_verify_symbols,
    input  logic         [  THRESHOLD_W-1:0] i_threshold,
    input  logic                             i_valid,
    input  search_beat_t [  PULSE_CHIPS-1:0] i_beats,
    input  logic         [     SYMBOL_W-1:0] i_symbol,
    output logic                             o_test_valid,
    output logic                             o_test_verify,
    output logic                             o_test_pass,
    output logic         [        HYP_W-1:0] o_test_hyp,
    output logic         [       PEAK_W-1:0] o_test_peak,
    output logic         [        SUM_W-1:0] o_test_sum,
    output logic                             o_lock,
    output logic         [        HYP_W-1:0] o_lock_hyp,
    output logic         [     SYMBOL_W-1:0] o_lock_symbol,
    output logic         [     SYMBOL_W-1:0] o_detect_symbol,
    output logic         [       PEAK_W-1:0] o_lock_peak
);

  localparam int SHIFT_W = HYP_W - $clog2(PULSE_CHIPS);
  localparam int OFFSET_W = $clog2(PULSE_CHIPS);
  localparam int PARITIES = 2;
  localparam int BANK_DEPTH = (CODE_LEN + 1) / PARITIES;
  localparam int BANK_AW = $clog2(BANK_DEPTH);
  localparam int ENERGY_MEMORY_BITS = PULSE_CHIPS * PARITIES * BANK_DEPTH * ENERGY_W;
  localparam int MAG_W = CORR_W;
  localparam int TEST_SCALE = HYP_COUNT << THRESHOLD_FRAC;
  localparam int SCALED_W = PEAK_W + $clog2(TEST_SCALE);
  localparam int BOUND_W = SUM_W + THRESHOLD_W;
  localparam int LOW_W = BOUND_W / 2;
  localparam int HIGH_W = BOUND_W - LOW_W;
  localparam int STEP_W = $clog2(2 * THRESHOLD_W + 2);
  localparam int VERIFY_DISTANCE = 2;
  localparam int CANDIDATES = PULSE_CHIPS;

  localparam logic signed [HYP_W:0] NEAR_LIMIT = (HYP_W + 1)'(VERIFY_DISTANCE);
  localparam logic signed [HYP_W:0] FAR_LIMIT = (HYP_W + 1)'(HYP_COUNT - VERIFY_DISTANCE);
  localparam logic [ENERGY_W-1:0] ENERGY_MAX = '1;
  localparam logic [STEP_W-1:0] LOAD_STEP = STEP_W'(2 * THRESHOLD_W + 1);

  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [MAG_W-1:0] magnitude_t;

  typedef struct packed {
    logic              valid;
    logic [PEAK_W-1:0] peak;
    logic [HYP_W-1:0]  hyp;
  } candidate_t;

  typedef enum logic [1:0] {
    ST_IDLE      = 2'd0,
    ST_INTEGRATE = 2'd1,
    ST_DECIDE    = 2'd2
  } state_e;

  // Absolute value of a correlation, the negative limit included
  function automatic magnitude_t abs_value(logic signed [CORR_W-1:0] value);
    abs_value = value[CORR_W-1] ? magnitude_t'(-value) : magnitude_t'(value);
  endfunction

  // Larger metric first, then the lower hypothesis
  function automatic candidate_t better(candidate_t a, candidate_t b);
    logic take_a;
    take_a = a.valid && (!b.valid || (a.peak > b.peak) || ((a.peak == b.peak) && (a.hyp < b.hyp)));
    better = take_a ? a : b;
  endfunction

  // Test the verify distance across the wrap
  function automatic logic near_to(logic [HYP_W-1:0] hyp, logic [HYP_W-1:0] centre);
    logic signed [HYP_W:0] distance;
    distance = $signed({1'b0, hyp}) - $signed({1'b0, centre});
    near_to = ((distance <= NEAR_LIMIT) && (distance >= -NEAR_LIMIT)) || (distance >= FAR_LIMIT) ||
              (distance <= -FAR_LIMIT);
  endfunction

  logic        [ACQ_SYMBOLS_W-1:0] acq_symbols_r;
  logic        [ACQ_SYMBOLS_W-1:0] verify_symbols_r;
  logic        [  THRESHOLD_W-1:0] threshold_r;
  state_e                          state_r;
  state_e                          state_nxt;
  logic                            verify_r;
  logic                            verify_nxt;
  logic        [ACQ_SYMBOLS_W-1:0] count_r;
  logic        [ACQ_SYMBOLS_W-1:0] count_nxt;
  logic                            in_symbol_r;
  logic                            in_symbol_nxt;
  logic        [     SYMBOL_W-1:0] start_symbol_r;
  logic        [     SYMBOL_W-1:0] end_symbol_r;
  logic        [        HYP_W-1:0] detect_hyp_r;
  logic        [     SYMBOL_W-1:0] detect_symbol_r;

  logic                            abs_valid_r;
  logic                            abs_first_r;
  logic                            abs_final_r;
  logic                            abs_last_r;
  logic        [      SHIFT_W-1:0] abs_shift_r;
  magnitude_t                      abs_re_r         [PULSE_CHIPS];
  magnitude_t                      abs_im_r         [PULSE_CHIPS];
  logic                            mag_valid_r;
  logic                            mag_first_r;
  logic                            mag_final_r;
  logic                            mag_last_r;
  logic        [      SHIFT_W-1:0] mag_shift_r;
  magnitude_t                      mag_r            [PULSE_CHIPS];
  logic                            metric_valid_r;
  logic                            metric_last_r;
  logic        [      SHIFT_W-1:0] metric_shift_r;
  energy_t                         metric_energy_r  [PULSE_CHIPS];
  candidate_t                      cand_r           [ CANDIDATES];
  logic                            cand_last_r;
  logic                            sum_pair_valid_r;
  logic        [       ENERGY_W:0] sum_pair_r       [          2];
  candidate_t                      pair_best_r      [          2];
  logic                            pair_last_r;
  logic                            beat_sum_valid_r;
  logic        [     ENERGY_W+1:0] beat_sum_r;
  candidate_t                      beat_best_r;
  logic                            beat_last_r;
  candidate_t                      best_r;
  logic        [        SUM_W-1:0] sum_r;
  logic        [       STEP_W-1:0] step_r;
  logic                            compare_r;
  logic                            decide_r;
  logic        [  THRESHOLD_W-1:0] digits_r;
  logic        [     SCALED_W-1:0] scaled_r;
  logic        [        SUM_W-1:0] total_r;
  logic        [      BOUND_W-1:0] bound_r;
  logic        [        LOW_W-1:0] low_r;
  logic                            low_carry_r;
  logic                            above_high_r;
  logic                            equal_high_r;
  logic                            above_low_r;

  logic                            test_valid_r;
  logic                            test_verify_r;
  logic                            test_pass_r;
  logic        [        HYP_W-1:0] test_hyp_r;
  logic        [       PEAK_W-1:0] test_peak_r;
  logic        [        SUM_W-1:0] test_sum_r;
  logic                            lock_r;
  logic        [        HYP_W-1:0] lock_hyp_r;
  logic        [       PEAK_W-1:0] lock_peak_r;
  logic        [     SYMBOL_W-1:0] lock_symbol_r;

  logic                            clear;
  logic                            take;
  logic                            symbol_first;
  logic                            symbol_final;
  logic        [ACQ_SYMBOLS_W-1:0] target;
  logic                            test_load;
  logic        [      BOUND_W-1:0] addend;
  logic                            decide;
  logic                            pass;
  energy_t                         rdata            [PULSE_CHIPS] [PARITIES];
  energy_t                         energy_new       [PULSE_CHIPS];
  candidate_t                      cand             [ CANDIDATES];
  logic        [  PULSE_CHIPS-1:0] bank_conflict    [   PARITIES];

  // Take the window's settings at the restart
  always_ff @(posedge i_clk) begin
    if (i_restart) begin
      acq_symbols_r    <= i_acq_symbols;
      verify_symbols_r <= i_verify_symbols;
      threshold_r      <= i_threshold;
    end
  end

  // Accept whole symbols while integrating
  always_comb begin
    clear = i_abort || i_restart;
    target = verify_r ? verify_symbols_r : acq_symbols_r;
    take         = i_valid && (state_r == ST_INTEGRATE) && !clear && (in_symbol_r || (i_beats[0].hyp == '0));
    symbol_first = count_r == '0;
    symbol_final = count_r == (target - 1'b1);
  end

  // Magnitude inputs
  always_ff @(posedge i_clk) begin
    abs_first_r <= symbol_first;
    abs_final_r <= symbol_final;
    abs_last_r  <= i_beats[0].last;
    abs_shift_r <= i_beats[0].hyp[HYP_W-1:OFFSET_W];
    for (int o = 0; o < PULSE_CHIPS; o++) begin
      abs_re_r[o] <= abs_value(i_beats[o].re);
      abs_im_r[o] <= abs_value(i_beats[o].im);
    end
  end

  // Larger part plus half the smaller part, rounded down
  always_ff @(posedge i_clk) begin
    mag_first_r <= abs_first_r;
    mag_final_r <= abs_final_r;
    mag_last_r  <= abs_last_r;
    mag_shift_r <= abs_shift_r;
    for (int o = 0; o < PULSE_CHIPS; o++) begin
      if (abs_re_r[o] >= abs_im_r[o]) begin
        mag_r[o] <= abs_re_r[o] + (abs_im_r[o] >> 1);
      end else begin
        mag_r[o] <= abs_im_r[o] + (abs_re_r[o] >> 1);
      end
    end
  end

  // Energy memory, a row of four offsets per code shift, in two banks by shift parity
  for (genvar o = 0; o < PULSE_CHIPS; o++) begin : g_offset
    for (genvar h = 0; h < PARITIES; h++) begin : g_parity
      logic               read;
      logic               write;
      logic [BANK_AW-1:0] addr;

      assign read  = abs_valid_r && !abs_first_r && (abs_shift_r[0] == 1'(h));
      assign write = mag_valid_r && (mag_shift_r[0] == 1'(h));
      assign addr  = write ? mag_shift_r[SHIFT_W-1:1] : abs_shift_r[SHIFT_W-1:1];

      al_ram_sp #(
          .WIDTH      (ENERGY_W),
          .DEPTH      (BANK_DEPTH),
          .MEMORY_BITS(ENERGY_MEMORY_BITS)
      ) u_bank (
          .i_clk  (i_clk),
          .i_en   (read || write),
          .i_we   (write),
          .i_addr (addr),
          .i_wdata(energy_new[o]),
          .o_rdata(rdata[o][h])
      );

      assign bank_conflict[h][o] = read && write;
    end
  end

  // Add the magnitude to the stored energy, or start afresh on the first symbol
  always_comb begin
    logic [ENERGY_W:0] total;

    for (int o = 0; o < PULSE_CHIPS; o++) begin
      total = {1'b0, rdata[o][mag_shift_r[0]]} + (ENERGY_W + 1)'(mag_r[o]);
      if (mag_first_r) begin
        energy_new[o] = ENERGY_W'(mag_r[o]);
      end else if (total[ENERGY_W]) begin
        energy_new[o] = ENERGY_MAX;
      end else begin
        energy_new[o] = total[ENERGY_W-1:0];
      end
    end
  end

  // Final energies of the last symbol
  always_ff @(posedge i_clk) begin
    if (mag_valid_r && mag_final_r) begin
      metric_last_r   <= mag_last_r;
      metric_shift_r  <= mag_shift_r;
      metric_energy_r <= energy_new;
    end
  end

  // Rank every hypothesis in acquisition, and only the detected one's neighbours in a verify
  always_comb begin
    for (int o = 0; o < CANDIDATES; o++) begin
      cand[o].peak  = PEAK_W'(metric_energy_r[o]);
      cand[o].hyp   = {metric_shift_r, OFFSET_W'(o)};
      cand[o].valid = metric_valid_r && (!verify_r || near_to(cand[o].hyp, detect_hyp_r));
    end
  end

  // Candidate and total pipelines
  always_ff @(posedge i_clk) begin
    sum_pair_r[0] <= (ENERGY_W + 1)'(metric_energy_r[0]) + (ENERGY_W + 1)'(metric_energy_r[1]);
    sum_pair_r[1] <= (ENERGY_W + 1)'(metric_energy_r[2]) + (ENERGY_W + 1)'(metric_energy_r[3]);
    beat_sum_r    <= (ENERGY_W + 2)'(sum_pair_r[0]) + (ENERGY_W + 2)'(sum_pair_r[1]);
  end

  // Reduce the four metrics to one, then keep the best of the symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r      <= '{default: '0};
      pair_best_r <= '{default: '0};
      beat_best_r <= '0;
      best_r      <= '0;
      cand_last_r <= 1'b0;
      pair_last_r <= 1'b0;
      beat_last_r <= 1'b0;
    end else begin
      for (int i = 0; i < CANDIDATES; i++) begin
        cand_r[i]       <= cand[i];
        cand_r[i].valid <= cand[i].valid && !clear;
      end
      pair_best_r[0]       <= better(cand_r[0], cand_r[1]);
      pair_best_r[1]       <= better(cand_r[2], cand_r[3]);
      pair_best_r[0].valid <= (cand_r[0].valid || cand_r[1].valid) && !clear;
      pair_best_r[1].valid <= (cand_r[2].valid || cand_r[3].valid) && !clear;
      beat_best_r          <= better(pair_best_r[0], pair_best_r[1]);
      beat_best_r.valid    <= (pair_best_r[0].valid || pair_best_r[1].valid) && !clear;
      cand_last_r          <= metric_valid_r && metric_last_r && !clear;
      pair_last_r          <= cand_last_r && !clear;
      beat_last_r          <= pair_last_r && !clear;
      if (clear || decide) begin
        best_r.valid <= 1'b0;
      end else if (beat_best_r.valid) begin
        best_r <= better(beat_best_r, best_r);
      end
    end
  end

  // Test 16 * 508 * P > threshold * sum. The product is formed by shift and add from the threshold's
  // top bit, and every wide addition and comparison is split in halves to keep the carry chains short.
  always_comb begin
    addend = digits_r[THRESHOLD_W-1] ? BOUND_W'(total_r) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (step_r == LOAD_STEP) begin
      scaled_r <= SCALED_W'(best_r.peak) * SCALED_W'(TEST_SCALE);
      total_r  <= sum_r;
      bound_r  <= '0;
      digits_r <= threshold_r;
    end else if (step_r[0]) begin
      bound_r <= {
        bound_r[BOUND_W-2:LOW_W-1] + addend[BOUND_W-1:LOW_W] + HIGH_W'(low_carry_r), low_r
      };
      digits_r <= {digits_r[THRESHOLD_W-2:0], 1'b0};
    end else if (step_r != '0) begin
      {low_carry_r, low_r} <= {1'b0, bound_r[LOW_W-2:0], 1'b0} + {1'b0, addend[LOW_W-1:0]};
    end
    if (compare_r) begin
      above_high_r <= (BOUND_W'(scaled_r) >> LOW_W) > (bound_r >> LOW_W);
      equal_high_r <= (BOUND_W'(scaled_r) >> LOW_W) == (bound_r >> LOW_W);
      above_low_r  <= scaled_r[LOW_W-1:0] > bound_r[LOW_W-1:0];
    end
  end

  // Decision rules
  always_comb begin
    test_load = beat_last_r;
    decide    = decide_r;
    pass      = above_high_r || (equal_high_r && above_low_r);
  end

  // Integration and decision control
  always_comb begin
    state_nxt     = state_r;
    verify_nxt    = verify_r;
    count_nxt     = count_r;
    in_symbol_nxt = in_symbol_r;

    if (take) begin
      in_symbol_nxt = !i_beats[0].last;
      if (i_beats[0].last) begin
        if (symbol_final) begin
          state_nxt = ST_DECIDE;
        end else begin
          count_nxt = count_r + 1'b1;
        end
      end
    end

    if (decide) begin
      state_nxt = ST_INTEGRATE;
      count_nxt = '0;
      if (!verify_r) begin
        verify_nxt = pass;
      end else begin
        verify_nxt = 1'b0;
        if (pass) begin
          state_nxt = ST_IDLE;
        end
      end
    end

    if (i_restart) begin
      state_nxt     = ST_INTEGRATE;
      verify_nxt    = 1'b0;
      count_nxt     = '0;
      in_symbol_nxt = 1'b0;
    end

    if (i_abort) begin
      state_nxt     = ST_IDLE;
      verify_nxt    = 1'b0;
      in_symbol_nxt = 1'b0;
    end
  end

  // Control state and pipeline valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= ST_IDLE;
      verify_r         <= 1'b0;
      count_r          <= '0;
      in_symbol_r      <= 1'b0;
      abs_valid_r      <= 1'b0;
      mag_valid_r      <= 1'b0;
      metric_valid_r   <= 1'b0;
      sum_pair_valid_r <= 1'b0;
      beat_sum_valid_r <= 1'b0;
      step_r           <= '0;
      compare_r        <= 1'b0;
      decide_r         <= 1'b0;
      test_valid_r     <= 1'b0;
      lock_r           <= 1'b0;
    end else begin
      state_r          <= state_nxt;
      verify_r         <= verify_nxt;
      count_r          <= count_nxt;
      in_symbol_r      <= in_symbol_nxt;
      abs_valid_r      <= take;
      mag_valid_r      <= abs_valid_r && !clear;
      metric_valid_r   <= mag_valid_r && mag_final_r && !clear;
      sum_pair_valid_r <= metric_valid_r && !clear;
      beat_sum_valid_r <= sum_pair_valid_r && !clear;
      compare_r        <= (step_r == STEP_W'(1)) && !clear;
      decide_r         <= compare_r && !clear;
      if (clear) begin
        step_r <= '0;
      end else if (test_load) begin
        step_r <= LOAD_STEP;
      end else if (step_r != '0) begin
        step_r <= step_r - 1'b1;
      end
      test_valid_r <= decide && !clear;
      lock_r       <= decide && verify_r && pass && !clear;
    end
  end

  // Running total of the last symbol
  always_ff @(posedge i_clk) begin
    if (clear || decide) begin
      sum_r <= '0;
    end else if (beat_sum_valid_r) begin
      sum_r <= sum_r + SUM_W'(beat_sum_r);
    end
  end

  // Symbols of the integration and of the detection
  always_ff @(posedge i_clk) begin
    if (take && symbol_first && (i_beats[0].hyp == '0)) begin
      start_symbol_r <= i_symbol;
    end
    if (take && symbol_final && i_beats[0].last) begin
      end_symbol_r <= i_symbol;
    end
    if (decide && !verify_r && pass) begin
      detect_hyp_r    <= best_r.hyp;
      detect_symbol_r <= start_symbol_r;
    end
  end

  // Reports of every decision and of the lock
  always_ff @(posedge i_clk) begin
    if (decide) begin
      test_verify_r <= verify_r;
      test_pass_r   <= pass;
      test_hyp_r    <= best_r.hyp;
      test_peak_r   <= best_r.peak;
      test_sum_r    <= sum_r;
    end
    if (decide && verify_r && pass) begin
      lock_hyp_r    <= best_r.hyp;
      lock_peak_r   <= best_r.peak;
      lock_symbol_r <= end_symbol_r + 1'b1;
    end
  end

  always_comb begin
    o_test_valid    = test_valid_r;
    o_test_verify   = test_verify_r;
    o_test_pass     = test_pass_r;
    o_test_hyp      = test_hyp_r;
    o_test_peak     = test_peak_r;
    o_test_sum      = test_sum_r;
    o_lock          = lock_r;
    o_lock_hyp      = lock_hyp_r;
    o_lock_peak     = lock_peak_r;
    o_lock_symbol   = lock_symbol_r;
    o_detect_symbol = detect_symbol_r;
  end

`ifndef SYNTHESIS
  logic [SYMBOL_W-1:0] taken_symbol_r;

  always_ff @(posedge i_clk) begin
    if (take && i_beats[0].last) begin
      taken_symbol_r <= i_symbol;
    end
  end

  // Lanes of a beat hold one code shift
  a_beat_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_beats[0].hyp[OFFSET_W-1:0] == '0 && i_beats[1].hyp == i_beats[0].hyp + HYP_W'(1) &&
                i_beats[2].hyp == i_beats[0].hyp + HYP_W'(2) && i_beats[3].hyp == i_beats[0].hyp + HYP_W'(3));

  // Beats of a symbol follow one another, so a bank is never read and written at once
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_beats[0].last |=> !i_valid || i_beats[0].hyp == $past(
      i_beats[0].hyp
  ) + HYP_W'(PULSE_CHIPS));

  a_memory_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bank_conflict[0] == '0 && bank_conflict[1] == '0);

  // The decision ends before the next symbol's beats arrive
  a_decide_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !clear |-> state_r != ST_DECIDE);

  // Symbols of an integration are consecutive
  a_symbol_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && !symbol_first && i_beats[0].hyp == '0 && !in_symbol_r |-> i_symbol == taken_symbol_r + 1'b1);

  // Integration lengths of at least one symbol
  a_symbols_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_restart |=> acq_symbols_r != '0 && verify_symbols_r != '0);

  // A verify's peak lies near the detected hypothesis
  a_verify_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && verify_r && best_r.valid |-> near_to(best_r.hyp, detect_hyp_r));

  // Every decision has a peak
  a_verify_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> best_r.valid);

  // A lock is a single pulse after a verify
  a_lock_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lock |-> o_test_valid && o_test_verify && o_test_pass ##1 !o_lock);

  // Abort leaves nothing in flight
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |=> state_r == ST_IDLE && !abs_valid_r && !mag_valid_r && !metric_valid_r && step_r == '0 && !compare_r && !decide_r && !o_lock &&
                !o_test_valid);

  // No report out of reset
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_lock && !o_test_valid && state_r == ST_IDLE);
`endif

endmodule
