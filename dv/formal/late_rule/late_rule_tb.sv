// Late rule proof harness

module late_rule_tb
  import al_pkg::*;
#(
    // Time, lead and enable count widths of the scaled design
    parameter int TIME_BITS = 16,
    parameter int LEAD_BITS = 5,
    parameter int LEAD_FIXED_CYCLES = 8,
    // Timing modes armed, one bit each: immediate, at time, at slot, response
    parameter logic [3:0] FRAME_MODES = 4'b1111
) (
    input logic                                    i_clk,
    input logic                                    i_load,
    input logic [    TIME_BITS-1:0]                i_load_value,
    input logic                                    i_arm,
    input logic [              1:0]                i_timing,
    input logic [    TIME_BITS-1:0]                i_sched_time,
    input logic [    TIME_BITS-1:0]                i_poll_time,
    input logic                                    i_cancel,
    input logic [SLOT_OFFSET_W-1:0]                i_slot_offset,
    input logic [              1:0][TIME_BITS-1:0] i_slot_start,
    input logic [              1:0][ JITTER_W-1:0] i_slot_jitter,
    input logic [       ANTD_W-1:0]                i_antd,
    input logic [   PREAMBLE_W-1:0]                i_preamble_len,
    input logic [        AFE_N-1:0][LEAD_BITS-1:0] i_lead,
    input logic [        AFE_N-1:0]                i_afe_high,
    input logic [        AFE_N-1:0][LEAD_BITS-1:0] i_afe_high_cycles,
    input logic                                    i_abort
);

  localparam logic [TIME_BITS-1:0] CYCLE = TIME_BITS'(UNITS_PER_CYCLE);
  localparam logic [TIME_BITS-1:0] PIPE_UNITS = TIME_BITS'(PIPE * UNITS_PER_CYCLE);
  localparam logic [TIME_BITS-1:0] FIXED_UNITS = TIME_BITS'(LEAD_FIXED_CYCLES * UNITS_PER_CYCLE);
  localparam logic [TIME_BITS-1:0] HALF = TIME_BITS'(1) << (TIME_BITS - 1);
  localparam logic [TIME_BITS-1:0] SYMBOL_UNITS = TIME_BITS'(PREAMBLE_SYMBOL_UNITS);
  localparam logic [LEAD_BITS-1:0] HIGH_MAX = '1;
  localparam int THR_BITS = $clog2((2 ** LEAD_BITS - 1 + LEAD_FIXED_CYCLES) * UNITS_PER_CYCLE + 1);
  localparam int LOW_BITS = THR_BITS + 1;

  // Reset in the first cycle only
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // Design under proof
  desc_t                      arm_desc;
  slot_cand_t [          1:0] slot_cand;
  logic       [TIME_BITS-1:0] sys_time;
  logic                       decide;
  logic                       late;
  logic       [TIME_BITS-1:0] t_r;
  logic       [  PHASE_W-1:0] phase;
  logic                       busy;
  logic                       go;
  logic       [   LANE_W-1:0] go_lane;
  logic       [    AFE_N-1:0] rise;

  always_comb begin
    arm_desc              = '0;
    arm_desc.timing       = timing_mode_e'(i_timing);
    arm_desc.sched_time   = TIME_W'(i_sched_time);
    arm_desc.slot_offset  = i_slot_offset;
    arm_desc.antd         = i_antd;
    arm_desc.preamble_len = i_preamble_len;
    for (int e = 0; e < AFE_N; e++) begin
      arm_desc.afe[e].lead = AFE_CNT_W'(i_lead[e]);
    end
    for (int x = 0; x < 2; x++) begin
      slot_cand[x].start  = TIME_W'(i_slot_start[x]);
      slot_cand[x].jitter = i_slot_jitter[x];
    end
  end

  al_timebase #(
      .TIME_W(TIME_BITS)
  ) u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_load      (i_load),
      .i_load_value(i_load_value),
      .o_time      (sys_time)
  );

  al_scheduler #(
      .LEAD_FIXED_CYCLES(LEAD_FIXED_CYCLES),
      .TIME_W           (TIME_BITS),
      .NEED_W           (LEAD_BITS)
  ) u_scheduler (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_time           (sys_time),
      .i_arm            (i_arm),
      .i_arm_desc       (arm_desc),
      .i_arm_poll_time  (i_poll_time),
      .i_arm_cancel     (i_cancel),
      .i_slot_cand      (slot_cand),
      .i_afe_high       (i_afe_high),
      .i_afe_high_cycles(i_afe_high_cycles),
      .i_abort          (i_abort),
      .o_decide         (decide),
      .o_late           (late),
      .o_t_r            (t_r),
      .o_phase          (phase),
      .o_busy           (busy),
      .o_go             (go),
      .o_go_lane        (go_lane),
      .o_afe_rise       (rise)
  );

  // Reference state: arm pipeline, descriptor, and the first chip of the frame counting down
  logic [DECIDE_LATENCY-1:0]                pend_r = '0;
  logic                                     ref_immediate_r;
  logic                                     ref_slot_r;
  logic                                     ref_response_r;
  logic                                     ref_cancel_r;
  logic [     TIME_BITS-1:0]                ref_poll_r;
  logic [     TIME_BITS-1:0]                ref_sched_time_r;
  logic [ SLOT_OFFSET_W-1:0]                ref_offset_r;
  logic [               1:0][TIME_BITS-1:0] ref_start_r;
  logic [               1:0][ JITTER_W-1:0] ref_jitter_r;
  logic [        ANTD_W-1:0]                ref_antd_r;
  logic [    PREAMBLE_W-1:0]                ref_preamble_r;
  logic [         AFE_N-1:0][LEAD_BITS-1:0] ref_lead_r;
  logic                                     live_r = 1'b0;
  logic                                     go_seen_r = 1'b0;
  logic [     TIME_BITS-1:0]                first_r;
  logic [         AFE_N-1:0][LEAD_BITS-1:0] prev_cycles_r = '0;
  logic [         AFE_N-1:0]                prev_high_r = '0;

  // History for the cover statements
  logic                                     started_r = 1'b0;
  logic                                     late_seen_r = 1'b0;
  logic                                     aborted_r = 1'b0;
  logic                                     second_r = 1'b0;
  logic [     TIME_BITS-1:0]                dec_time_r;
  logic                                     follow_r = 1'b0;
  logic                                     ref_follow_r = 1'b0;

  // Decision from the specification's formulas
  logic                                     want_decide;
  logic [     LEAD_BITS-1:0]                need;
  logic [     TIME_BITS-1:0]                span;
  logic [     TIME_BITS-1:0]                min_units;
  logic [               1:0][TIME_BITS-1:0] cand_t_r;
  logic [               1:0][TIME_BITS-1:0] cand_first;
  logic [               1:0][TIME_BITS-1:0] cand_distance;
  logic [               1:0]                cand_late;
  logic                                     second;
  logic [     TIME_BITS-1:0]                resp_marker;
  logic [     TIME_BITS-1:0]                want_t_r;
  logic [     TIME_BITS-1:0]                t_first;
  logic [     TIME_BITS-1:0]                distance;
  logic                                     want_late;

  // Countdown from the system time
  logic [     TIME_BITS-1:0]                to_first;
  logic [     TIME_BITS-1:0]                go_offset;
  logic                                     want_go;
  logic [         AFE_N-1:0]                want_rise;

  assign want_decide = rst_n && pend_r[DECIDE_LATENCY-1] && !i_abort;
  assign span = TIME_BITS'(32'(ref_preamble_r) + SFD_SYMBOLS) * SYMBOL_UNITS;

  // Need of each enable from its state and count in the decision cycle
  always_comb begin
    need = '0;
    for (int e = 0; e < AFE_N; e++) begin
      logic [LEAD_BITS-1:0] need_e;
      if (!i_afe_high[e]) begin
        need_e = ref_lead_r[e];
      end else if (ref_lead_r[e] > i_afe_high_cycles[e]) begin
        need_e = ref_lead_r[e] - i_afe_high_cycles[e];
      end else begin
        need_e = '0;
      end
      if (need_e > need) begin
        need = need_e;
      end
    end
  end

  // Judge both slot candidates. Sum the short terms first, because the solver is slow to
  // prove that addition reassociates and the order does not change the result.
  always_comb begin
    min_units = TIME_BITS'(LEAD_FIXED_CYCLES + 32'(need)) * CYCLE;
    for (int x = 0; x < 2; x++) begin
      cand_t_r[x] = ref_start_r[x] + (TIME_BITS'(ref_offset_r) + TIME_BITS'(ref_jitter_r[x]) +
          TIME_BITS'(ref_antd_r));
      cand_first[x] = cand_t_r[x] - span;
      cand_distance[x] = cand_first[x] - sys_time;
      cand_late[x] = cand_distance[x] >= HALF || cand_distance[x] < min_units;
    end
    second = cand_late[0];
  end

  // Response RMARKER on the lane bus, the transmit path ahead of the antenna
  assign resp_marker = ref_poll_r + ref_sched_time_r - TIME_BITS'(ref_antd_r);

  always_comb begin
    if (ref_immediate_r) begin
      t_first  = sys_time + min_units;
      want_t_r = t_first + span;
    end else if (ref_slot_r) begin
      want_t_r = cand_t_r[second];
      t_first  = cand_first[second];
    end else if (ref_response_r) begin
      want_t_r = ref_poll_r + ref_sched_time_r;
      t_first  = resp_marker - span;
    end else begin
      want_t_r = ref_sched_time_r + TIME_BITS'(ref_antd_r);
      t_first  = want_t_r - span;
    end
    distance = t_first - sys_time;
    if (ref_immediate_r) begin
      want_late = 1'b0;
    end else if (ref_cancel_r) begin
      want_late = 1'b1;
    end else if (ref_slot_r) begin
      want_late = cand_late[0] && cand_late[1];
    end else begin
      want_late = distance >= HALF || distance < min_units;
    end
  end

  // Candidates as armed, with no offset and no jitter outside a slot frame
  logic [              1:0][TIME_BITS-1:0] arm_start;
  logic [              1:0][ JITTER_W-1:0] arm_jitter;
  logic [SLOT_OFFSET_W-1:0]                arm_offset;
  logic [              1:0][TIME_BITS-1:0] arm_t_r;

  always_comb begin
    arm_offset = ref_slot_r ? ref_offset_r : '0;
    for (int x = 0; x < 2; x++) begin
      arm_start[x] = ref_slot_r ? ref_start_r[x] : ref_sched_time_r;
      arm_jitter[x] = ref_slot_r ? ref_jitter_r[x] : '0;
      arm_t_r[x] = arm_start[x] + (TIME_BITS'(arm_offset) + TIME_BITS'(arm_jitter[x]) +
          TIME_BITS'(ref_antd_r));
    end
  end

  // Low part of the immediate base, below the scheduler's carry select
  logic [LOW_BITS-1:0] imm_base_low;

  assign imm_base_low = u_scheduler.imm_base_r[LOW_BITS-1:0];

  // Start and rises due in this cycle, measured from the system time
  assign to_first = first_r - sys_time;
  assign go_offset = to_first - PIPE_UNITS;
  assign want_go = rst_n && live_r && !i_abort && go_offset < CYCLE;

  always_comb begin
    for (int e = 0; e < AFE_N; e++) begin
      logic [TIME_BITS-1:0] low;
      logic [TIME_BITS-1:0] high;
      low  = TIME_BITS'(32'(ref_lead_r[e]) + 1) * CYCLE;
      high = low + CYCLE;
      if (want_decide && !want_late) begin
        want_rise[e] = distance < high;
      end else begin
        want_rise[e] = rst_n && live_r && !i_abort && to_first >= low && to_first < high;
      end
    end
  end

  // Step the reference
  always_ff @(posedge i_clk) begin
    prev_high_r   <= i_afe_high;
    prev_cycles_r <= i_afe_high_cycles;
    if (!rst_n || i_abort) begin
      pend_r    <= '0;
      live_r    <= 1'b0;
      go_seen_r <= 1'b0;
    end else begin
      pend_r <= {pend_r[DECIDE_LATENCY-2:0], i_arm};
      if (i_arm) begin
        ref_immediate_r  <= i_timing == TIMING_IMMEDIATE;
        ref_slot_r       <= i_timing == TIMING_AT_SLOT;
        ref_response_r   <= i_timing == TIMING_RESPONSE;
        ref_cancel_r     <= i_timing == TIMING_RESPONSE && i_cancel;
        ref_poll_r       <= i_poll_time;
        ref_sched_time_r <= i_sched_time;
        ref_offset_r     <= i_slot_offset;
        ref_start_r      <= i_slot_start;
        ref_jitter_r     <= i_slot_jitter;
        ref_antd_r       <= i_antd;
        ref_preamble_r   <= i_preamble_len;
        ref_lead_r       <= i_lead;
      end
      if (want_decide) begin
        live_r    <= !want_late;
        go_seen_r <= 1'b0;
        first_r   <= t_first;
      end else if (live_r) begin
        if (go) begin
          go_seen_r <= 1'b1;
        end
        if (to_first < CYCLE) begin
          live_r <= 1'b0;
        end
      end
    end
  end

  // Record what the cover statements ask about
  always_ff @(posedge i_clk) begin
    if (rst_n && go) begin
      started_r <= 1'b1;
    end
    if (want_decide && want_late) begin
      late_seen_r <= 1'b1;
    end
    if (rst_n && i_abort && (pend_r != '0 || live_r)) begin
      aborted_r <= 1'b1;
    end
    if (want_decide) begin
      second_r   <= ref_slot_r && second;
      dec_time_r <= sys_time;
    end
    follow_r <= rst_n && live_r && !i_abort && to_first < CYCLE;
    if (i_arm) begin
      ref_follow_r <= follow_r;
    end
  end

  // Inputs as the rest of the block drives them
  always_comb begin
    if (init_r) begin
      assume (!i_arm && !i_load && !i_abort && i_afe_high == '0);
    end
    assume (i_preamble_len >= 11'(PREAMBLE_MIN) && i_preamble_len <= 11'(PREAMBLE_MAX));
    assume (FRAME_MODES[i_timing]);

    // Arm and load only while idle, and never load in an arm cycle
    assume (!i_arm || (pend_r == '0 && !live_r));
    assume (!i_load || (pend_r == '0 && !live_r && !i_arm));

    // Enable counts as the AFE sequencer drives them
    for (int e = 0; e < AFE_N; e++) begin
      if (!i_afe_high[e]) begin
        assume (i_afe_high_cycles[e] == '0);
      end else if (!init_r) begin
        if (!prev_high_r[e]) begin
          assume (i_afe_high_cycles[e] == LEAD_BITS'(1));
        end else if (prev_cycles_r[e] == HIGH_MAX) begin
          assume (i_afe_high_cycles[e] == HIGH_MAX);
        end else begin
          assume (i_afe_high_cycles[e] == prev_cycles_r[e] + 1'b1);
        end
      end
    end
  end

  // Decision, start and rises exactly as specified
  always_comb begin
    if (rst_n) begin
      assert (decide == want_decide);
      if (want_decide) begin
        assert (late == want_late);

        // Skip the timestamp of a cancel, because frame control writes 0 for it
        if (!ref_cancel_r) begin
          assert (t_r == want_t_r);
          assert (phase == t_first[PHASE_W-1:0]);
        end
      end
      assert (go == want_go);
      if (want_go) begin
        assert (32'(go_lane) == 32'(go_offset >> 4));
        assert (go_lane < LANE_W'(LANES));
        assert (!go_seen_r);
      end
      assert (rise == want_rise);
      assert (busy == (i_arm || pend_r != '0 || live_r));
    end
  end

  // Invariants that make the properties inductive, each proved with them
  always_comb begin
    if (rst_n) begin
      assert (sys_time[PHASE_W-1:0] == '0);
      assert ((pend_r & (pend_r - 1'b1)) == '0);
      assert (pend_r == '0 || !live_r);
      assert (u_scheduler.stage_r == pend_r);
      assert (u_scheduler.count_r == live_r);

      // Arm stage: fields as taken, and the decision time ahead
      if (pend_r != '0 || live_r) begin
        assert (!(ref_immediate_r && ref_slot_r));
        assert (!(ref_response_r && (ref_immediate_r || ref_slot_r)));
        assert (ref_response_r || !ref_cancel_r);
        assert (FRAME_MODES[TIMING_IMMEDIATE] || !ref_immediate_r);
        assert (FRAME_MODES[TIMING_AT_TIME] || ref_immediate_r || ref_slot_r || ref_response_r);
        assert (FRAME_MODES[TIMING_AT_SLOT] || !ref_slot_r);
        assert (FRAME_MODES[TIMING_RESPONSE] || !ref_response_r);
        assert (u_scheduler.immediate_r == ref_immediate_r);
        assert (u_scheduler.slot_r == ref_slot_r);
        assert (u_scheduler.response_r == ref_response_r);
        assert (u_scheduler.cancel_r == ref_cancel_r);
        assert (u_scheduler.lead_r == ref_lead_r);
      end
      if (live_r) begin
        assert (!ref_cancel_r);
      end
      for (int k = 0; k < DECIDE_LATENCY; k++) begin
        if (pend_r[k]) begin
          assert (u_scheduler.t_dec_r ==
                  sys_time + TIME_BITS'((DECIDE_LATENCY - 1 - k) * UNITS_PER_CYCLE));
        end
      end
      if (pend_r != '0) begin
        assert (u_scheduler.poll_time_r == ref_poll_r);
        assert (u_scheduler.offset_r == arm_offset);
        assert (u_scheduler.antd_r == ref_antd_r);
        assert (32'(u_scheduler.r8_r) == 32'(ref_preamble_r) + SFD_SYMBOLS);
        for (int x = 0; x < 2; x++) begin
          assert (u_scheduler.start_r[x] == arm_start[x]);
          assert (u_scheduler.jitter_r[x] == arm_jitter[x]);
        end
      end

      // Stage 1: short sums, span and thresholds
      if (pend_r[DECIDE_LATENCY-1:1] != '0) begin
        assert (TIME_BITS'(u_scheduler.span_r) == span);
        assert (u_scheduler.imm_first_r == u_scheduler.t_dec_r + FIXED_UNITS);
        for (int x = 0; x < 2; x++) begin
          assert (64'(u_scheduler.addend_r[x]) ==
                  64'(arm_offset) + 64'(arm_jitter[x]) + 64'(ref_antd_r));
          assert (u_scheduler.start_rel_r[x] == arm_start[x] - u_scheduler.t_dec_r);
        end
        for (int e = 0; e < AFE_N; e++) begin
          int rise_need;
          rise_need = int'($signed(u_scheduler.rise_need_r[e]));
          assert (rise_need == int'(ref_lead_r[e]) - (LEAD_FIXED_CYCLES - 2));
          assert (32'(u_scheduler.thr_low_r[e]) ==
                  (32'(ref_lead_r[e]) + LEAD_FIXED_CYCLES) * UNITS_PER_CYCLE);
          assert (32'(u_scheduler.lead_units_r[e]) == 32'(ref_lead_r[e]) * UNITS_PER_CYCLE);
        end
        if (ref_response_r) begin
          assert (u_scheduler.resp_t_r_r == ref_poll_r + ref_sched_time_r);
          assert (u_scheduler.path_rel_r == ref_poll_r - TIME_BITS'(ref_antd_r));
        end
      end

      // Stage 2: RMARKER times and their distances
      if (pend_r[DECIDE_LATENCY-1:2] != '0) begin
        assert (u_scheduler.imm_base_r == u_scheduler.t_dec_r + FIXED_UNITS + span);
        for (int x = 0; x < 2; x++) begin
          assert (u_scheduler.t_r_r[x] == arm_t_r[x]);
          assert (u_scheduler.diff_r[x] == arm_t_r[x] - u_scheduler.t_dec_r);
        end
        if (ref_response_r) begin
          assert (u_scheduler.resp_phase_r == resp_marker[PHASE_W-1:0]);
          assert (u_scheduler.resp_diff_r == resp_marker - u_scheduler.t_dec_r);
        end
      end

      // Stage 3: distances to the first chip, and needs and immediate sums of each enable
      if (pend_r[DECIDE_LATENCY-1]) begin
        for (int x = 0; x < 2; x++) begin
          if (ref_response_r) begin
            assert (u_scheduler.d_dec_r[x] == resp_marker - span - sys_time);
          end else begin
            assert (u_scheduler.d_dec_r[x] == arm_t_r[x] - span - sys_time);
          end
        end
        for (int e = 0; e < AFE_N; e++) begin
          if (32'(ref_lead_r[e]) > 32'(prev_cycles_r[e]) + 1) begin
            assert (32'(u_scheduler.need_high_r[e]) ==
                    32'(ref_lead_r[e]) - 32'(prev_cycles_r[e]) - 1);
          end else begin
            assert (u_scheduler.need_high_r[e] == '0);
          end
          assert (32'(u_scheduler.thr_high_r[e]) ==
                  (32'(u_scheduler.need_high_r[e]) + LEAD_FIXED_CYCLES) * UNITS_PER_CYCLE);
          assert (32'(u_scheduler.imm_start_low_r[e]) ==
                  (32'(ref_lead_r[e]) + LEAD_FIXED_CYCLES - 1) * UNITS_PER_CYCLE);
          assert (32'(u_scheduler.imm_start_high_r[e]) ==
                  (32'(u_scheduler.need_high_r[e]) + LEAD_FIXED_CYCLES - 1) * UNITS_PER_CYCLE);
          assert (32'(u_scheduler.imm_low_low_r[e]) ==
                  32'(imm_base_low) + 32'(ref_lead_r[e]) * UNITS_PER_CYCLE);
          assert (32'(u_scheduler.imm_low_high_r[e]) ==
                  32'(imm_base_low) + 32'(u_scheduler.need_high_r[e]) * UNITS_PER_CYCLE);
        end
      end

      // Rise windows and the countdown
      if (pend_r[DECIDE_LATENCY-1:1] != '0 || live_r) begin
        for (int e = 0; e < AFE_N; e++) begin
          assert (32'(u_scheduler.rise_lo_r[e]) == (32'(ref_lead_r[e]) + 1) * UNITS_PER_CYCLE);
          assert (32'(u_scheduler.rise_hi_r[e]) == (32'(ref_lead_r[e]) + 2) * UNITS_PER_CYCLE);
        end
      end
      if (live_r) begin
        assert (u_scheduler.d_r == to_first);
        assert (go_seen_r == (to_first < PIPE_UNITS));
      end
    end
  end

  // Reachability of the cases above, out of reset only because the first state is free
  if (FRAME_MODES[TIMING_IMMEDIATE] && FRAME_MODES[TIMING_AT_SLOT]) begin : g_frame_cover
    always_comb begin
      if (rst_n) begin
        cover (want_decide && want_late && distance >= HALF && !ref_slot_r);
        cover (want_decide && want_late && distance < HALF && !ref_slot_r);
        cover (go && go_lane == LANE_W'(LANES - 1) && !ref_immediate_r);
        cover (go && ref_immediate_r);
        cover (go && sys_time < dec_time_r);
        cover (rise != '0 && want_decide);
        cover (want_decide && ref_slot_r && !want_late && !second);
        cover (want_decide && ref_slot_r && !want_late && second);
        cover (want_decide && ref_slot_r && want_late);
        cover (go && ref_slot_r && second_r);
        cover (go && started_r);
        cover (go && late_seen_r);
        cover (go && aborted_r);
        cover (i_abort && live_r);
      end
    end
  end

  // Response cases, the last one armed in the first idle cycle after a start
  if (FRAME_MODES[TIMING_RESPONSE]) begin : g_response_cover
    always_comb begin
      if (rst_n) begin
        cover (go && ref_response_r);
        cover (want_decide && want_late && ref_response_r && !ref_cancel_r);
        cover (want_decide && ref_cancel_r);
        cover (go && ref_response_r && sys_time < dec_time_r);
        cover (go && ref_response_r && ref_follow_r);
      end
    end
  end

endmodule
