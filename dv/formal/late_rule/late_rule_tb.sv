// Late rule proof harness

module late_rule_tb
  import al_pkg::*;
#(
    parameter int LEAD_FIXED_CYCLES = 8,
    // Frames armed: 0 immediate and at time, 1 at slot, 2 all
    parameter int FRAME_SET = 2
) (
    input logic                                    i_clk,
    input logic                                    i_load,
    input logic [       TIME_W-1:0]                i_load_value,
    input logic                                    i_arm,
    input logic [              1:0]                i_timing,
    input logic [       TIME_W-1:0]                i_sched_time,
    input logic [SLOT_OFFSET_W-1:0]                i_slot_offset,
    input logic [              1:0][   TIME_W-1:0] i_slot_start,
    input logic [              1:0][ JITTER_W-1:0] i_slot_jitter,
    input logic [       ANTD_W-1:0]                i_antd,
    input logic [   PREAMBLE_W-1:0]                i_preamble_len,
    input logic [        AFE_N-1:0][AFE_CNT_W-1:0] i_lead,
    input logic [        AFE_N-1:0]                i_afe_high,
    input logic [        AFE_N-1:0][AFE_CNT_W-1:0] i_afe_high_cycles,
    input logic                                    i_abort
);

  localparam logic [TIME_W-1:0] CYCLE = TIME_W'(UNITS_PER_CYCLE);
  localparam logic [TIME_W-1:0] PIPE_UNITS = TIME_W'(PIPE * UNITS_PER_CYCLE);
  localparam logic [TIME_W-1:0] HALF = TIME_W'(1) << (TIME_W - 1);
  localparam logic [AFE_CNT_W-1:0] HIGH_MAX = '1;
  localparam int FRAMES_TIMED = 0;
  localparam int FRAMES_SLOT = 1;
  localparam int NEAR_W = 27;
  localparam int ARM_LAST = (FRAME_SET == FRAMES_SLOT) ? 2 : 4;
  localparam logic [AFE_CNT_W-1:0] LEAD_LIMIT = AFE_CNT_W'(31);

  // Reset in the first cycle only
  logic       init_r = 1'b1;
  logic       rst_n;

  // Cycle count and arm flag for the input constraints
  logic [7:0] cycle_r = '0;
  logic       armed_r = 1'b0;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (cycle_r != '1) begin
      cycle_r <= cycle_r + 1'b1;
    end
    if (i_arm) begin
      armed_r <= 1'b1;
    end
  end

  assign rst_n = !init_r;

  // Design under proof
  desc_t                    arm_desc;
  slot_cand_t [        1:0] slot_cand;
  logic       [ TIME_W-1:0] sys_time;
  logic                     decide;
  logic                     late;
  logic       [ TIME_W-1:0] t_r;
  logic       [PHASE_W-1:0] phase;
  logic                     busy;
  logic                     go;
  logic       [ LANE_W-1:0] go_lane;
  logic       [  AFE_N-1:0] rise;

  always_comb begin
    arm_desc              = '0;
    arm_desc.timing       = timing_mode_e'(i_timing);
    arm_desc.sched_time   = i_sched_time;
    arm_desc.slot_offset  = i_slot_offset;
    arm_desc.antd         = i_antd;
    arm_desc.preamble_len = i_preamble_len;
    for (int e = 0; e < AFE_N; e++) begin
      arm_desc.afe[e].lead = i_lead[e];
    end
    for (int x = 0; x < 2; x++) begin
      slot_cand[x].start  = i_slot_start[x];
      slot_cand[x].jitter = i_slot_jitter[x];
    end
  end

  al_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_load      (i_load),
      .i_load_value(i_load_value),
      .o_time      (sys_time)
  );

  al_scheduler #(
      .LEAD_FIXED_CYCLES(LEAD_FIXED_CYCLES)
  ) u_scheduler (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_time           (sys_time),
      .i_arm            (i_arm),
      .i_arm_desc       (arm_desc),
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

  // Reference state: arm pipeline, descriptor and the live countdown
  logic [DECIDE_LATENCY-1:0]                pend_r = '0;
  logic                                     ref_immediate_r;
  logic                                     ref_slot_r;
  logic [        TIME_W-1:0]                ref_sched_time_r;
  logic [ SLOT_OFFSET_W-1:0]                ref_offset_r;
  logic [               1:0][   TIME_W-1:0] ref_start_r;
  logic [               1:0][ JITTER_W-1:0] ref_jitter_r;
  logic [        ANTD_W-1:0]                ref_antd_r;
  logic [    PREAMBLE_W-1:0]                ref_preamble_r;
  logic [         AFE_N-1:0][AFE_CNT_W-1:0] ref_lead_r;
  logic                                     live_r = 1'b0;
  logic                                     decided_high_r = 1'b0;
  logic                                     decided_second_r = 1'b0;
  logic                                     go_seen_r = 1'b0;
  logic [        TIME_W-1:0]                distance_r;
  logic [         AFE_N-1:0][AFE_CNT_W-1:0] prev_cycles_r = '0;
  logic [         AFE_N-1:0]                prev_high_r = '0;

  // Decision from the specification's formulas
  logic                                     want_decide;
  logic [     AFE_CNT_W-1:0]                need;
  logic [        TIME_W-1:0]                span;
  logic [        TIME_W-1:0]                want_t_r;
  logic [        TIME_W-1:0]                t_first;
  logic [        TIME_W-1:0]                distance;
  logic                                     want_late;
  logic [               1:0][   TIME_W-1:0] cand_t_r;
  logic [               1:0][   TIME_W-1:0] cand_first;
  logic [               1:0]                cand_late;
  logic                                     second;
  logic [        TIME_W-1:0]                min_units;
  logic [         AFE_N-1:0]                want_rise;
  logic                                     want_go;
  logic [        TIME_W-1:0]                go_offset;

  assign want_decide = rst_n && pend_r[DECIDE_LATENCY-1] && !i_abort;
  assign span = TIME_W'(ref_preamble_r + 11'd8) * TIME_W'(PREAMBLE_SYMBOL_UNITS);

  always_comb begin
    need = '0;
    for (int e = 0; e < AFE_N; e++) begin
      logic [AFE_CNT_W-1:0] need_e;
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
    min_units = TIME_W'(LEAD_FIXED_CYCLES + 32'(need)) * CYCLE;
    for (int x = 0; x < 2; x++) begin
      cand_t_r[x] = ref_start_r[x] + (TIME_W'(ref_offset_r) + TIME_W'(ref_jitter_r[x]) +
          TIME_W'(ref_antd_r));
      cand_first[x] = cand_t_r[x] - span;
      cand_late[x] = (cand_first[x] - sys_time) >= HALF || (cand_first[x] - sys_time) < min_units;
    end
    second = cand_late[0];
  end

  always_comb begin
    if (ref_immediate_r) begin
      t_first  = sys_time + min_units;
      want_t_r = t_first + span;
    end else if (ref_slot_r) begin
      want_t_r = cand_t_r[second];
      t_first  = cand_first[second];
    end else begin
      want_t_r = ref_sched_time_r + TIME_W'(ref_antd_r);
      t_first  = want_t_r - span;
    end
    distance = t_first - sys_time;
    if (ref_immediate_r) begin
      want_late = 1'b0;
    end else if (ref_slot_r) begin
      want_late = cand_late[0] && cand_late[1];
    end else begin
      want_late = distance >= HALF || distance < min_units;
    end
  end

  // Go and rises due in this cycle
  assign go_offset = distance_r - PIPE_UNITS;
  assign want_go   = rst_n && live_r && !i_abort && go_offset < CYCLE;

  always_comb begin
    for (int e = 0; e < AFE_N; e++) begin
      logic [TIME_W-1:0] low;
      logic [TIME_W-1:0] high;
      low  = TIME_W'(32'(ref_lead_r[e]) + 1) * CYCLE;
      high = low + CYCLE;
      if (want_decide && !want_late) begin
        want_rise[e] = distance < high;
      end else begin
        want_rise[e] = rst_n && live_r && !i_abort && distance_r >= low && distance_r < high;
      end
    end
  end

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
        decided_high_r <= sys_time[TIME_W-1:NEAR_W] == '1;
        decided_second_r <= ref_slot_r && second;
        go_seen_r <= 1'b0;
        distance_r    <= distance - CYCLE;
      end else if (live_r) begin
        distance_r <= distance_r - CYCLE;
        if (distance_r < CYCLE) begin
          live_r <= 1'b0;
        end
        if (go) begin
          go_seen_r <= 1'b1;
        end
      end
    end
  end

  // Inputs as the rest of the block drives them
  always_comb begin
    if (init_r) begin
      assume (!i_arm && !i_load && !i_abort && i_afe_high == '0);
    end
    assume (i_preamble_len >= 11'(PREAMBLE_MIN) && i_preamble_len <= 11'(PREAMBLE_MAX));

    // One arm early in the trace, with short leads, so that its start falls within the depth
    assume (!i_arm || (!armed_r && cycle_r <= ARM_LAST));
    for (int e = 0; e < AFE_N; e++) begin
      assume (i_lead[e] <= LEAD_LIMIT);
    end

    // Keep the times within 2^NEAR_W units of zero, on either side of the wrap
    assume (i_load_value[TIME_W-1:NEAR_W] == '0 || i_load_value[TIME_W-1:NEAR_W] == '1);
    assume (i_sched_time[TIME_W-1:NEAR_W] == '0 || i_sched_time[TIME_W-1:NEAR_W] == '1);
    case (FRAME_SET)
      FRAMES_TIMED: assume (i_timing == TIMING_IMMEDIATE || i_timing == TIMING_AT_TIME);
      FRAMES_SLOT: assume (i_timing == TIMING_AT_SLOT);
      default: assume (i_timing != 2'd3);
    endcase
    for (int x = 0; x < 2; x++) begin
      assume (i_slot_start[x][TIME_W-1:NEAR_W] == '0 || i_slot_start[x][TIME_W-1:NEAR_W] == '1);
    end
    assume (!i_arm || (pend_r == '0 && !live_r));
    assume (!i_load || (pend_r == '0 && !i_arm));
    for (int e = 0; e < AFE_N; e++) begin
      if (!i_afe_high[e]) begin
        assume (i_afe_high_cycles[e] == '0);
      end else if (!init_r) begin
        if (!prev_high_r[e]) begin
          assume (i_afe_high_cycles[e] == AFE_CNT_W'(1));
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
        assert (t_r == want_t_r);
        assert (phase == t_first[PHASE_W-1:0]);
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

  // Reachability of the cases above, out of reset only because the first state is free
  always_comb begin
    if (rst_n) begin
      cover (want_decide && want_late && distance >= HALF);
      cover (want_decide && want_late && distance < HALF);
      cover (go && go_lane == LANE_W'(LANES - 1) && ref_immediate_r == 1'b0);
      cover (go && ref_immediate_r);
      cover (go && decided_high_r && sys_time[TIME_W-1:NEAR_W] == '0);
      cover (rise != '0 && want_decide);
      cover (want_decide && ref_slot_r && !want_late && !second);
      cover (want_decide && ref_slot_r && !want_late && second);
      cover (want_decide && ref_slot_r && want_late);
      cover (go && ref_slot_r && decided_second_r);
    end
  end

endmodule
