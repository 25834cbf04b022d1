// Frame scheduler

module al_scheduler #(
    parameter int LEAD_FIXED_CYCLES = al_pkg::LEAD_FIXED,
    parameter int TIME_W = al_pkg::TIME_W,
    parameter int NEED_W = al_pkg::AFE_CNT_W
) (
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic               [         TIME_W-1:0]             i_time,
    input  logic                                                 i_arm,
    // The scheduler reads only the timing fields of the descriptor.
    /* verilator lint_off UNUSEDSIGNAL */
    input  al_pkg::desc_t                                        i_arm_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [         TIME_W-1:0]             i_arm_poll_time,
    input  logic                                                 i_arm_cancel,
    input  al_pkg::slot_cand_t [                1:0]             i_slot_cand,
    input  logic               [  al_pkg::AFE_N-1:0]             i_afe_high,
    input  logic               [  al_pkg::AFE_N-1:0][NEED_W-1:0] i_afe_high_cycles,
    input  logic                                                 i_abort,
    output logic                                                 o_decide,
    output logic                                                 o_late,
    output logic               [         TIME_W-1:0]             o_t_r,
    output logic               [al_pkg::PHASE_W-1:0]             o_phase,
    output logic                                                 o_busy,
    output logic                                                 o_go,
    output logic               [ al_pkg::LANE_W-1:0]             o_go_lane,
    output logic               [  al_pkg::AFE_N-1:0]             o_afe_rise
);

  import al_pkg::*;

  // Widths of the short threshold arithmetic
  localparam int THR_W = $clog2((2 ** NEED_W - 1 + LEAD_FIXED_CYCLES) * UNITS_PER_CYCLE + 1);
  localparam int LOW_W = THR_W + 1;
  localparam int SPAN_W = 26;
  localparam int R8_W = PREAMBLE_W;
  localparam int SPAN_SHIFT_HI = 15;
  localparam int SPAN_SHIFT_LO = 8;
  localparam int ADDEND_W = SLOT_OFFSET_W + 2;
  localparam int HALF_W = TIME_W / 2;

  // Slot candidates, the first one also carrying an at-time frame
  localparam int CANDIDATES = 2;
  localparam int CAND_A = 0;
  localparam int CAND_B = 1;

  // Short constants
  localparam logic [R8_W-1:0] SFD_LEN = R8_W'(SFD_SYMBOLS);
  localparam logic [THR_W-1:0] FIXED_CYCLES = THR_W'(LEAD_FIXED_CYCLES);
  localparam logic [THR_W-1:0] ONE_CYCLE = THR_W'(1);
  localparam logic [THR_W-1:0] TWO_CYCLES = THR_W'(2);
  localparam logic [NEED_W:0] RISE_NEED_OFFSET = (NEED_W + 1)'(LEAD_FIXED_CYCLES - 2);

  // Time constants in units
  localparam logic [TIME_W-1:0] CYCLE_UNITS = TIME_W'(UNITS_PER_CYCLE);
  localparam logic [TIME_W-1:0] DECIDE_UNITS = TIME_W'(DECIDE_LATENCY * UNITS_PER_CYCLE);
  localparam logic [TIME_W-1:0] PIPE_UNITS = TIME_W'(PIPE * UNITS_PER_CYCLE);
  localparam logic [TIME_W-1:0] FIXED_UNITS = TIME_W'(LEAD_FIXED_CYCLES * UNITS_PER_CYCLE);
  localparam logic [THR_W-1:0] FIXED_THR = THR_W'(LEAD_FIXED_CYCLES * UNITS_PER_CYCLE);
  localparam logic [THR_W-1:0] START_THR = THR_W'((LEAD_FIXED_CYCLES - 1) * UNITS_PER_CYCLE);
  localparam logic [THR_W-1:0] GO_LO = THR_W'(PIPE * UNITS_PER_CYCLE);
  localparam logic [THR_W-1:0] GO_HI = THR_W'((PIPE + 1) * UNITS_PER_CYCLE);
  localparam logic [THR_W-1:0] END_HI = THR_W'(UNITS_PER_CYCLE);

  // Multiply a cycle count by 80 units
  function automatic logic [THR_W-1:0] cycles_to_units(logic [THR_W-1:0] cycles);
    cycles_to_units = (cycles << 6) + (cycles << 4);
  endfunction

  // Add in two halves with a carry select, because a full-width ripple add misses the clock
  function automatic logic [TIME_W-1:0] add_split(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [HALF_W:0] low;
    logic [TIME_W-HALF_W-1:0] high;
    logic [TIME_W-HALF_W-1:0] high_carry;
    low = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]};
    high = a[TIME_W-1:HALF_W] + b[TIME_W-1:HALF_W];
    high_carry = a[TIME_W-1:HALF_W] + b[TIME_W-1:HALF_W] + 1'b1;
    add_split = {low[HALF_W] ? high_carry : high, low[HALF_W-1:0]};
  endfunction

  // Compare a long distance against a short threshold
  function automatic logic below(logic [TIME_W-1:0] distance, logic [THR_W-1:0] threshold);
    below = (distance[TIME_W-1:THR_W] == '0) && (distance[THR_W-1:0] < threshold);
  endfunction

  // Arm stage valid bits, one per cycle up to the decision
  logic [DECIDE_LATENCY-1:0]               stage_r;
  logic [DECIDE_LATENCY-1:0]               stage_nxt;
  logic                                    arm_take;
  logic                                    dec_valid;

  // Descriptor fields held from arm
  logic                                    immediate_r;
  logic                                    slot_r;
  logic                                    response_r;
  logic                                    cancel_r;
  logic [    CANDIDATES-1:0][  TIME_W-1:0] start_nxt;
  logic [    CANDIDATES-1:0][  TIME_W-1:0] start_r;
  logic [    CANDIDATES-1:0][JITTER_W-1:0] jitter_nxt;
  logic [    CANDIDATES-1:0][JITTER_W-1:0] jitter_r;
  logic [ SLOT_OFFSET_W-1:0]               offset_r;
  logic [        ANTD_W-1:0]               antd_r;
  logic [          R8_W-1:0]               r8_r;
  logic [         AFE_N-1:0][  NEED_W-1:0] lead_r;
  logic [        TIME_W-1:0]               t_dec_r;

  // Stage 1 results
  logic [    CANDIDATES-1:0][ADDEND_W-1:0] addend_r;
  logic [        TIME_W-1:0]               poll_time_r;
  logic [        TIME_W-1:0]               path_rel_r;
  logic [        TIME_W-1:0]               resp_t_r_r;
  logic [       PHASE_W-1:0]               resp_phase_r;
  logic [        TIME_W-1:0]               resp_diff_r;
  logic [    CANDIDATES-1:0][  TIME_W-1:0] start_rel_r;
  logic [        SPAN_W-1:0]               span_r;
  logic [        TIME_W-1:0]               imm_first_r;
  logic [         AFE_N-1:0][   THR_W-1:0] thr_low_r;
  logic [         AFE_N-1:0][   THR_W-1:0] lead_units_r;
  logic [         AFE_N-1:0][   THR_W-1:0] rise_lo_r;
  logic [         AFE_N-1:0][   THR_W-1:0] rise_hi_r;
  logic [         AFE_N-1:0][    NEED_W:0] rise_need_r;

  // Stage 2 results
  logic [    CANDIDATES-1:0][  TIME_W-1:0] t_r_r;
  logic [    CANDIDATES-1:0][  TIME_W-1:0] diff_r;
  logic [        TIME_W-1:0]               imm_base_r;

  // Stage 3 results
  logic [    CANDIDATES-1:0][  TIME_W-1:0] d_dec_r;
  logic [  TIME_W-LOW_W-1:0]               imm_hi_inc_r;
  logic [         AFE_N-1:0][  NEED_W-1:0] need_high_r;
  logic [         AFE_N-1:0][     LOW_W:0] imm_low_high_r;
  logic [         AFE_N-1:0][     LOW_W:0] imm_low_low_r;
  logic [         AFE_N-1:0][   THR_W-1:0] imm_start_high_r;
  logic [         AFE_N-1:0][   THR_W-1:0] imm_start_low_r;
  logic [         AFE_N-1:0][   THR_W-1:0] thr_high_r;
  logic [         AFE_N-1:0][  NEED_W-1:0] need_high_nxt;
  logic [         AFE_N-1:0][     LOW_W:0] imm_low_high_nxt;
  logic [         AFE_N-1:0][     LOW_W:0] imm_low_low_nxt;
  logic [         AFE_N-1:0][   THR_W-1:0] imm_start_high_nxt;
  logic [         AFE_N-1:0][   THR_W-1:0] imm_start_low_nxt;
  logic [         AFE_N-1:0][   THR_W-1:0] thr_high_nxt;

  // Decision cycle
  logic [         AFE_N-1:0][  NEED_W-1:0] need_sel;
  logic [         AFE_N-1:0][     LOW_W:0] imm_low_sel;
  logic [         AFE_N-1:0][   THR_W-1:0] imm_start_sel;
  logic [        NEED_W-1:0]               need_max;
  logic [           LOW_W:0]               imm_low;
  logic [        TIME_W-1:0]               imm_t_r;
  logic [         THR_W-1:0]               imm_start;
  logic [    CANDIDATES-1:0][   AFE_N-1:0] late_e;
  logic [    CANDIDATES-1:0][   AFE_N-1:0] rise_at;
  logic [    CANDIDATES-1:0]               late_cand;
  logic [    CANDIDATES-1:0][  TIME_W-1:0] d_less;
  logic                                    pick;
  logic [         AFE_N-1:0]               rise_now;
  logic                                    late;
  logic                                    start_count;
  logic [        TIME_W-1:0]               d_start;

  // Countdown
  logic                                    count_r;
  logic                                    count_nxt;
  logic [        TIME_W-1:0]               d_r;
  logic [        TIME_W-1:0]               d_nxt;
  logic                                    go_hit;
  logic                                    end_hit;
  logic [         AFE_N-1:0]               rise_hit;
  logic [         THR_W-1:0]               lane_offset;

  // Arm pipeline
  assign arm_take  = i_arm && !i_abort;
  assign dec_valid = stage_r[DECIDE_LATENCY-1] && !i_abort;

  always_comb begin
    stage_nxt = {stage_r[DECIDE_LATENCY-2:0], arm_take};
    if (i_abort) begin
      stage_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= stage_nxt;
    end
  end

  // Take the slot starts, or the scheduled time twice with no jitter
  always_comb begin
    for (int x = 0; x < CANDIDATES; x++) begin
      if (i_arm_desc.timing == TIMING_AT_SLOT) begin
        start_nxt[x]  = i_slot_cand[x].start[TIME_W-1:0];
        jitter_nxt[x] = i_slot_cand[x].jitter;
      end else begin
        start_nxt[x]  = i_arm_desc.sched_time[TIME_W-1:0];
        jitter_nxt[x] = '0;
      end
    end
  end

  // Capture the descriptor, the candidates, the decision time and R + 8
  always_ff @(posedge i_clk) begin
    if (i_arm) begin
      immediate_r <= (i_arm_desc.timing == TIMING_IMMEDIATE);
      slot_r      <= (i_arm_desc.timing == TIMING_AT_SLOT);
      response_r  <= (i_arm_desc.timing == TIMING_RESPONSE);
      cancel_r    <= (i_arm_desc.timing == TIMING_RESPONSE) && i_arm_cancel;
      poll_time_r <= i_arm_poll_time;
      start_r     <= start_nxt;
      jitter_r    <= jitter_nxt;
      offset_r    <= (i_arm_desc.timing == TIMING_AT_SLOT) ? i_arm_desc.slot_offset : '0;
      antd_r      <= i_arm_desc.antd;
      r8_r        <= i_arm_desc.preamble_len + SFD_LEN;
      t_dec_r     <= i_time + DECIDE_UNITS;
      for (int e = 0; e < AFE_N; e++) begin
        lead_r[e] <= i_arm_desc.afe[e].lead[NEED_W-1:0];
      end
    end
  end

  // Stage 1: short sums, starts against the decision time, span and fixed thresholds
  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      for (int x = 0; x < CANDIDATES; x++) begin
        addend_r[x] <= ADDEND_W'(offset_r) + ADDEND_W'(jitter_r[x]) + ADDEND_W'(antd_r);
        start_rel_r[x] <= start_r[x] - t_dec_r;
      end
      span_r      <= (SPAN_W'(r8_r) << SPAN_SHIFT_HI) - (SPAN_W'(r8_r) << SPAN_SHIFT_LO);
      imm_first_r <= t_dec_r + FIXED_UNITS;
      for (int e = 0; e < AFE_N; e++) begin
        thr_low_r[e] <= cycles_to_units(THR_W'(lead_r[e]) + FIXED_CYCLES);
        lead_units_r[e] <= cycles_to_units(THR_W'(lead_r[e]));
        rise_lo_r[e] <= cycles_to_units(THR_W'(lead_r[e]) + ONE_CYCLE);
        rise_hi_r[e] <= cycles_to_units(THR_W'(lead_r[e]) + TWO_CYCLES);
        rise_need_r[e] <= (NEED_W + 1)'(lead_r[e]) - RISE_NEED_OFFSET;
      end
    end
  end

  // Response: antenna time T_p + D and T_p less the transmit path in stage 1, then the phase and
  // distance of the lane-bus RMARKER time in stage 2, on registers of their own
  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      resp_t_r_r <= add_split(start_r[CAND_A], poll_time_r);
      path_rel_r <= poll_time_r - TIME_W'(antd_r);
    end
    if (stage_r[1]) begin
      resp_phase_r <= start_r[CAND_A][PHASE_W-1:0] + path_rel_r[PHASE_W-1:0];
      resp_diff_r  <= add_split(start_rel_r[CAND_A], path_rel_r);
    end
  end

  // Stage 2: RMARKER times, their distances and the immediate base
  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      for (int x = 0; x < CANDIDATES; x++) begin
        t_r_r[x]  <= start_r[x] + TIME_W'(addend_r[x]);
        diff_r[x] <= start_rel_r[x] + TIME_W'(addend_r[x]);
      end
      imm_base_r <= imm_first_r + TIME_W'(span_r);
    end
  end

  // Need of a high enable, from its count one cycle before the decision.
  // A high enable in the decision cycle has count min(h + 1, 4095) there, and
  // h + 1 unsaturated gives the same need because a lead is at most 4095.
  // The immediate RMARKER sum and start distance are formed here for each
  // enable and state, so that the decision cycle only selects and carries no
  // adder behind the enable states.
  always_comb begin
    for (int e = 0; e < AFE_N; e++) begin
      logic [ NEED_W:0] covered;
      logic [THR_W-1:0] covered_units;
      covered = (NEED_W + 1)'(i_afe_high_cycles[e]) + 1'b1;
      covered_units = cycles_to_units(THR_W'(covered));
      imm_low_low_nxt[e] = (LOW_W + 1)'(imm_base_r[LOW_W-1:0]) + (LOW_W + 1)'(lead_units_r[e]);
      imm_start_low_nxt[e] = START_THR + lead_units_r[e];
      if ((NEED_W + 1)'(lead_r[e]) > covered) begin
        need_high_nxt[e]      = NEED_W'((NEED_W + 1)'(lead_r[e]) - covered);
        imm_low_high_nxt[e]   = imm_low_low_nxt[e] - (LOW_W + 1)'(covered_units);
        imm_start_high_nxt[e] = imm_start_low_nxt[e] - covered_units;
        thr_high_nxt[e]       = thr_low_r[e] - covered_units;
      end else begin
        need_high_nxt[e]      = '0;
        imm_low_high_nxt[e]   = (LOW_W + 1)'(imm_base_r[LOW_W-1:0]);
        imm_start_high_nxt[e] = START_THR;
        thr_high_nxt[e]       = FIXED_THR;
      end
    end
  end

  // Stage 3: distances to the first chip and the needs of high enables
  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      for (int x = 0; x < CANDIDATES; x++) begin
        d_dec_r[x] <= (response_r ? resp_diff_r : diff_r[x]) - TIME_W'(span_r);
      end
      imm_hi_inc_r     <= imm_base_r[TIME_W-1:LOW_W] + 1'b1;
      need_high_r      <= need_high_nxt;
      imm_low_high_r   <= imm_low_high_nxt;
      imm_low_low_r    <= imm_low_low_nxt;
      imm_start_high_r <= imm_start_high_nxt;
      imm_start_low_r  <= imm_start_low_nxt;
      thr_high_r       <= thr_high_nxt;
    end
  end

  // Select each need by the enable state of the decision cycle
  always_comb begin
    for (int e = 0; e < AFE_N; e++) begin
      need_sel[e]      = i_afe_high[e] ? need_high_r[e] : lead_r[e];
      imm_low_sel[e]   = i_afe_high[e] ? imm_low_high_r[e] : imm_low_low_r[e];
      imm_start_sel[e] = i_afe_high[e] ? imm_start_high_r[e] : imm_start_low_r[e];
    end
  end

  // Take the largest need, compared pairwise in parallel
  always_comb begin
    logic tx_ge_pa;
    logic tx_ge_lo;
    logic pa_ge_lo;
    tx_ge_pa = need_sel[AFE_TX] >= need_sel[AFE_PA];
    tx_ge_lo = need_sel[AFE_TX] >= need_sel[AFE_LO];
    pa_ge_lo = need_sel[AFE_PA] >= need_sel[AFE_LO];
    if (tx_ge_pa && tx_ge_lo) begin
      need_max  = need_sel[AFE_TX];
      imm_low   = imm_low_sel[AFE_TX];
      imm_start = imm_start_sel[AFE_TX];
    end else if (!tx_ge_pa && pa_ge_lo) begin
      need_max  = need_sel[AFE_PA];
      imm_low   = imm_low_sel[AFE_PA];
      imm_start = imm_start_sel[AFE_PA];
    end else begin
      need_max  = need_sel[AFE_LO];
      imm_low   = imm_low_sel[AFE_LO];
      imm_start = imm_start_sel[AFE_LO];
    end
  end

  // Immediate RMARKER time, with a carry select on the upper bits
  assign imm_t_r = {imm_low[LOW_W] ? imm_hi_inc_r : imm_base_r[TIME_W-1:LOW_W], imm_low[LOW_W-1:0]};

  // Late rule and rises due at the decision, for both candidates in parallel
  always_comb begin
    for (int x = 0; x < CANDIDATES; x++) begin
      for (int e = 0; e < AFE_N; e++) begin
        late_e[x][e] = i_afe_high[e] ? below(d_dec_r[x], thr_high_r[e]) :
            below(d_dec_r[x], thr_low_r[e]);
        rise_at[x][e] = below(d_dec_r[x], rise_hi_r[e]);
      end
      late_cand[x] = d_dec_r[x][TIME_W-1] || (|late_e[x]);
      d_less[x]    = d_dec_r[x] - CYCLE_UNITS;
    end
  end

  // Take the second slot candidate when the first is late
  assign pick = slot_r && late_cand[CAND_A];
  assign late = cancel_r || (!immediate_r && late_cand[CAND_A] && (!slot_r || late_cand[CAND_B]));

  always_comb begin
    for (int e = 0; e < AFE_N; e++) begin
      if (immediate_r) begin
        rise_now[e] = $signed({1'b0, need_max}) < $signed(rise_need_r[e]);
      end else begin
        rise_now[e] = rise_at[pick][e];
      end
    end
  end

  // Decision outputs
  assign o_decide    = dec_valid;
  assign o_late      = late;
  assign o_t_r       = response_r ? resp_t_r_r : immediate_r ? imm_t_r : t_r_r[pick];
  assign o_phase     = response_r ? resp_phase_r : immediate_r ? '0 : t_r_r[pick][PHASE_W-1:0];

  // Countdown from the cycle after the decision
  assign start_count = dec_valid && !late;
  assign d_start     = immediate_r ? TIME_W'(imm_start) : d_less[pick];
  assign go_hit      = count_r && !below(d_r, GO_LO) && below(d_r, GO_HI);
  assign end_hit     = count_r && below(d_r, END_HI);
  assign lane_offset = d_r[THR_W-1:0] - GO_LO;

  always_comb begin
    for (int e = 0; e < AFE_N; e++) begin
      rise_hit[e] = count_r && !below(d_r, rise_lo_r[e]) && below(d_r, rise_hi_r[e]);
    end
  end

  always_comb begin
    count_nxt = count_r;
    d_nxt     = d_r - CYCLE_UNITS;
    if (start_count) begin
      count_nxt = 1'b1;
      d_nxt     = d_start;
    end else if (end_hit) begin
      count_nxt = 1'b0;
    end
    if (i_abort) begin
      count_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    d_r <= d_nxt;
  end

  // Start and enable outputs
  assign o_go       = go_hit && !i_abort;
  assign o_go_lane  = go_hit ? LANE_W'(lane_offset >> 4) : '0;
  assign o_afe_rise = i_abort ? '0 : (rise_hit | ({AFE_N{start_count}} & rise_now));
  assign o_busy     = i_arm || (|stage_r) || count_r;

`ifndef SYNTHESIS
  localparam logic [LANE_W-1:0] LANE_COUNT = LANE_W'(LANES);

  // Shadow of the first-chip distance, kept apart from the countdown
  logic              shadow_live_r;
  logic              shadow_go_seen_r;
  logic [TIME_W-1:0] shadow_d_r;
  logic [TIME_W-1:0] shadow_go_d;
  logic              shadow_go_due;

  assign shadow_go_d   = shadow_d_r - PIPE_UNITS;
  assign shadow_go_due = shadow_live_r && (shadow_go_d < CYCLE_UNITS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_live_r    <= 1'b0;
      shadow_go_seen_r <= 1'b0;
    end else if (i_abort) begin
      shadow_live_r    <= 1'b0;
      shadow_go_seen_r <= 1'b0;
    end else if (o_decide) begin
      shadow_live_r <= !o_late;
      shadow_go_seen_r <= 1'b0;
      shadow_d_r <= (immediate_r ? TIME_W'(imm_start) + CYCLE_UNITS : d_dec_r[pick]) - CYCLE_UNITS;
    end else begin
      shadow_d_r <= shadow_d_r - CYCLE_UNITS;
      if (o_go) begin
        shadow_go_seen_r <= 1'b1;
      end
      if (shadow_live_r && shadow_d_r < CYCLE_UNITS) begin
        shadow_live_r <= 1'b0;
      end
    end
  end

  // Candidate RMARKER times on the lane bus in plain arithmetic, and a response's antenna time
  logic [CANDIDATES-1:0][TIME_W-1:0] shadow_t_r_r;
  logic [    TIME_W-1:0]             shadow_report_r;
  logic                              shadow_response_r;
  logic                              shadow_cancel_r;

  always_ff @(posedge i_clk) begin
    if (i_arm) begin
      shadow_response_r <= i_arm_desc.timing == TIMING_RESPONSE;
      shadow_cancel_r   <= i_arm_desc.timing == TIMING_RESPONSE && i_arm_cancel;
      shadow_report_r   <= i_arm_desc.sched_time[TIME_W-1:0] + i_arm_poll_time;
      for (int x = 0; x < CANDIDATES; x++) begin
        if (i_arm_desc.timing == TIMING_RESPONSE) begin
          shadow_t_r_r[x] <= i_arm_desc.sched_time[TIME_W-1:0] + i_arm_poll_time - TIME_W'(i_arm_desc.antd);
        end else if (i_arm_desc.timing == TIMING_AT_SLOT) begin
          shadow_t_r_r[x] <= i_slot_cand[x].start[TIME_W-1:0] + TIME_W'(i_arm_desc.slot_offset) +
              TIME_W'(i_slot_cand[x].jitter) + TIME_W'(i_arm_desc.antd);
        end else begin
          shadow_t_r_r[x] <= i_arm_desc.sched_time[TIME_W-1:0] + TIME_W'(i_arm_desc.antd);
        end
      end
    end
  end

  // Frame mode, span and leads as armed
  logic                                  shadow_immediate_r;
  logic                                  shadow_slot_r;
  logic [        TIME_W-1:0]             shadow_span_r;
  logic [         AFE_N-1:0][NEED_W-1:0] shadow_lead_r;
  logic [DECIDE_LATENCY-1:0]             shadow_pend_r;

  always_ff @(posedge i_clk) begin
    if (i_arm) begin
      shadow_immediate_r <= i_arm_desc.timing == TIMING_IMMEDIATE;
      shadow_slot_r <= i_arm_desc.timing == TIMING_AT_SLOT;
      shadow_span_r      <= TIME_W'(32'(i_arm_desc.preamble_len) + SFD_SYMBOLS) *
          TIME_W'(PREAMBLE_SYMBOL_UNITS);
      for (int e = 0; e < AFE_N; e++) begin
        shadow_lead_r[e] <= i_arm_desc.afe[e].lead[NEED_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      shadow_pend_r <= '0;
    end else begin
      shadow_pend_r <= {shadow_pend_r[DECIDE_LATENCY-2:0], i_arm};
    end
  end

  // Late rule by the formulas of the specification
  logic [    NEED_W-1:0]             shadow_need;
  logic [    TIME_W-1:0]             shadow_min;
  logic [CANDIDATES-1:0][TIME_W-1:0] shadow_first;
  logic [CANDIDATES-1:0][TIME_W-1:0] shadow_ahead;
  logic [CANDIDATES-1:0]             shadow_cand_late;
  logic                              shadow_second;
  logic                              shadow_late;
  logic [    TIME_W-1:0]             shadow_taken_first;
  logic [    TIME_W-1:0]             shadow_taken_t_r;

  always_comb begin
    shadow_need = '0;
    for (int e = 0; e < AFE_N; e++) begin
      logic [NEED_W-1:0] need_e;
      need_e = shadow_lead_r[e];
      if (i_afe_high[e]) begin
        need_e = shadow_lead_r[e] > i_afe_high_cycles[e] ?
            shadow_lead_r[e] - i_afe_high_cycles[e] : '0;
      end
      if (need_e > shadow_need) begin
        shadow_need = need_e;
      end
    end
    shadow_min = TIME_W'(LEAD_FIXED_CYCLES + 32'(shadow_need)) * CYCLE_UNITS;
    for (int x = 0; x < CANDIDATES; x++) begin
      shadow_first[x] = shadow_t_r_r[x] - shadow_span_r;
      shadow_ahead[x] = shadow_first[x] - i_time;
      shadow_cand_late[x] = shadow_ahead[x][TIME_W-1] || shadow_ahead[x] < shadow_min;
    end
    shadow_second = shadow_slot_r && shadow_cand_late[CAND_A];
    shadow_late = shadow_cancel_r || (!shadow_immediate_r && shadow_cand_late[CAND_A] &&
        (!shadow_slot_r || shadow_cand_late[CAND_B]));
    if (shadow_immediate_r) begin
      shadow_taken_first = i_time + shadow_min;
      shadow_taken_t_r   = shadow_taken_first + shadow_span_r;
    end else begin
      shadow_taken_first = shadow_first[shadow_second];
      shadow_taken_t_r   = shadow_response_r ? shadow_report_r : shadow_t_r_r[shadow_second];
    end
  end

  // First chip of the frame counting down, against the system time
  logic              shadow_counting_r;
  logic [TIME_W-1:0] shadow_first_r;
  logic [TIME_W-1:0] shadow_to_first;
  logic [TIME_W-1:0] shadow_go_offset;
  logic [ AFE_N-1:0] shadow_rise;

  assign shadow_to_first  = shadow_first_r - i_time;
  assign shadow_go_offset = shadow_to_first - PIPE_UNITS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      shadow_counting_r <= 1'b0;
    end else if (o_decide) begin
      shadow_counting_r <= !shadow_late;
      shadow_first_r    <= shadow_taken_first;
    end else if (shadow_to_first < CYCLE_UNITS) begin
      shadow_counting_r <= 1'b0;
    end
  end

  // Each rise one cycle before the enable's lead, or in the decision cycle once that has passed
  always_comb begin
    for (int e = 0; e < AFE_N; e++) begin
      logic [TIME_W-1:0] low;
      logic [TIME_W-1:0] high;
      low  = TIME_W'(32'(shadow_lead_r[e]) + 1) * CYCLE_UNITS;
      high = low + CYCLE_UNITS;
      if (o_decide) begin
        shadow_rise[e] = !shadow_late && (shadow_taken_first - i_time) < high;
      end else begin
        shadow_rise[e] = shadow_counting_r && shadow_to_first >= low && shadow_to_first < high;
      end
    end
    if (i_abort) begin
      shadow_rise = '0;
    end
  end

  // Arm only while idle, and decide exactly DECIDE_LATENCY cycles later
  a_arm_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> !(|stage_r) && !count_r);

  a_decide_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arm_take ##1 !i_abort [* DECIDE_LATENCY] |-> o_decide);

  a_decide_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_decide |-> $past(
      stage_r[DECIDE_LATENCY-2]
  ) && !i_abort);

  // Go only for a frame that is armed and not late, once, on its cycle
  a_go_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go |-> shadow_live_r);

  a_go_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go |-> !shadow_go_seen_r);

  a_go_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go == (shadow_go_due && !i_abort));

  a_go_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_go |-> o_go_lane < LANE_COUNT && o_go_lane == LANE_W'(shadow_go_d >> 4));

  // Timestamp of the candidate taken, the second one for a late slot frame
  a_t_r_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decide && !immediate_r && !pick && !response_r |-> o_t_r == shadow_t_r_r[CAND_A]);

  // A response reports its antenna time, and a cancelled one is always late
  a_t_r_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decide && response_r |-> o_t_r == shadow_report_r
      && o_phase == PHASE_W'(shadow_report_r - TIME_W'(antd_r)));

  a_cancel_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_decide && cancel_r |-> o_late);

  a_t_r_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decide && pick |-> slot_r && o_t_r == shadow_t_r_r[CAND_B]);

  a_late_slot_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_decide && o_late && slot_r |-> pick);

  // A timed frame that starts has its first chip at least LEAD_FIXED ahead
  a_start_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decide && !o_late && !immediate_r |->
      !d_dec_r[pick][TIME_W-1] && d_dec_r[pick] >= FIXED_UNITS);

  // Rises only for a frame that is not late
  a_rise_not_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |o_afe_rise |-> (o_decide && !o_late) || count_r);

  a_late_no_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decide && o_late |-> o_afe_rise == '0 && !o_go);

  // Idle after an abort
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !(|stage_r) && !count_r);

  // System time runs without a load while a frame is deciding
  a_time_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |stage_r |-> i_time == $past(
      i_time
  ) + CYCLE_UNITS || $past(
      !i_rst_n
  ));

  // Enable counts follow the enable states
  for (genvar e = 0; e < AFE_N; e++) begin : g_high_check
    a_high_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r[DECIDE_LATENCY-1] && !$past(
        !i_rst_n
    ) |-> i_afe_high[e] ? i_afe_high_cycles[e] == ($past(
        i_afe_high_cycles[e]
    ) == '1 ? '1 : $past(
        i_afe_high_cycles[e]
    ) + 1'b1) : i_afe_high_cycles[e] == '0);
  end

  // Late rule, timestamp and phase by the formulas of the specification
  a_late_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_decide |-> o_late == shadow_late);

  a_t_r_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_decide |-> o_t_r == shadow_taken_t_r);

  a_phase_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_decide |-> o_phase == shadow_taken_first[PHASE_W-1:0]);

  // Start, lane and rises against the system time
  a_go_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_go == (shadow_counting_r && !i_abort && shadow_go_offset < CYCLE_UNITS));

  a_go_lane_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_go |-> o_go_lane == LANE_W'(shadow_go_offset >> 4));

  a_rise_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_afe_rise == shadow_rise);

  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy == (i_arm || (|shadow_pend_r) || shadow_counting_r));

  // System time runs without a load while a frame counts down
  a_time_counting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r |-> i_time == $past(
      i_time
  ) + CYCLE_UNITS || $past(
      !i_rst_n
  ));

  initial begin
    assert (DECIDE_LATENCY == 4)
    else $error("arm pipeline is built for DECIDE_LATENCY of 4");
    assert (LEAD_FIXED_CYCLES > PIPE + 1)
    else $error("LEAD_FIXED_CYCLES must exceed PIPE + 1");
    assert (LEAD_FIXED_CYCLES - 2 <= 2 ** NEED_W)
    else $error("LEAD_FIXED_CYCLES - 2 must fit the signed rise need of NEED_W + 1 bits");
    assert (LOW_W < TIME_W)
    else $error("TIME_W must exceed the threshold width by two bits");
  end
`endif

endmodule
