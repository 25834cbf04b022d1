// CW and PN test modes

module al_test_modes
  import al_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  test_mode_e                i_mode,
    input  logic       [SAMPLE_W-1:0] i_cw_sample,
    input  logic       [   SCR_W-1:0] i_pn_seed,
    input  logic                      i_pn_shape,
    input  logic       [  GAIN_W-1:0] i_pn_gain,
    input  logic                      i_abort,
    input  chip_word_t                i_fc_cw,
    input  logic                      i_fc_cw_valid,
    output logic                      o_fc_cw_ready,
    output chip_word_t                o_cw,
    output logic                      o_cw_valid,
    input  logic                      i_cw_ready,
    input  logic                      i_sched_go,
    input  logic       [  LANE_W-1:0] i_sched_go_lane,
    output logic                      o_go,
    output logic       [  LANE_W-1:0] o_go_lane,
    output logic                      o_gear_abort,
    input  logic                      i_sched_load,
    input  logic       [ PHASE_W-1:0] i_sched_phase,
    input  logic                      i_sched_shape,
    input  logic       [  GAIN_W-1:0] i_sched_gain,
    output logic                      o_load,
    output logic       [ PHASE_W-1:0] o_phase,
    output logic                      o_shape,
    output logic       [  GAIN_W-1:0] o_gain,
    input  logic                      i_last_tap,
    input  logic                      i_last_tap_parity,
    output logic                      o_frame_done,
    output logic                      o_frame_done_parity,
    output logic                      o_cw_en,
    output logic       [SAMPLE_W-1:0] o_cw_sample,
    output logic                      o_afe_force,
    output logic                      o_hold,
    output logic                      o_active
);

  localparam int WORD_CHIPS = 4;
  localparam int WAIT_W = $clog2(PN_START_DELAY);
  localparam logic [PHASE_W-1:0] PN_PHASE = '0;
  localparam logic [LANE_W-1:0] PN_LANE = '0;

  // The mode register shows the entering write one cycle late, and the
  // countdown starts one cycle after that, so two cycles come off the wait.
  localparam logic [WAIT_W-1:0] GO_WAIT = WAIT_W'(PN_START_DELAY - PIPE - 2);

  typedef enum logic [1:0] {
    PN_IDLE,
    PN_WAIT,
    PN_RUN,
    PN_DRAIN
  } pn_state_e;

  // PN sequence state
  pn_state_e               state_r;
  pn_state_e               state_nxt;
  logic       [WAIT_W-1:0] wait_r;
  logic       [WAIT_W-1:0] wait_nxt;
  logic       [ SCR_W-1:0] lfsr_r;
  logic       [ SCR_W-1:0] lfsr_nxt;
  logic                    first_r;
  logic                    first_nxt;
  logic                    last_r;
  logic                    last_nxt;
  logic                    stop_r;
  logic                    stop_nxt;

  // CW tail, one cycle past the mode
  logic                    cw_tail_r;

  // Mode decode and the head word
  logic                    cw_on;
  logic                    pn_enter;
  logic                    pn_busy;
  logic                    pn_on;
  logic                    leaving;
  logic                    pn_go;
  logic                    pn_valid;
  logic                    pn_take;
  logic                    pn_last_tap;
  chip_word_t              pn_cw;
  logic       [ SCR_W-1:0] lfsr_step;

  // Decode the mode
  always_comb begin
    cw_on       = i_mode == TEST_CW;
    pn_busy     = state_r != PN_IDLE;
    pn_enter    = !pn_busy && (i_mode == TEST_PN);
    pn_on       = pn_enter || pn_busy;
    leaving     = stop_r || (i_mode != TEST_PN);
    pn_go       = (state_r == PN_WAIT) && (wait_r == '0);
    pn_valid    = pn_go || (state_r == PN_RUN);
    pn_take     = pn_valid && i_cw_ready;
    pn_last_tap = (state_r == PN_DRAIN) && i_last_tap;
  end

  // Form the head word, one scrambler output per chip
  always_comb begin
    logic [SCR_W-1:0] scrambler;
    scrambler = lfsr_r;
    pn_cw = '0;
    for (int k = 0; k < WORD_CHIPS; k++) begin
      logic s;
      s = scrambler[SCR_W-2] ^ scrambler[SCR_W-1];
      pn_cw.chips[k] = s ? CHIP_NEG : CHIP_POS;
      scrambler = {scrambler[SCR_W-2:0], s};
    end
    pn_cw.first = first_r;
    pn_cw.last  = last_r;
    lfsr_step   = scrambler;
  end

  // Step the PN sequence
  always_comb begin
    state_nxt = state_r;
    wait_nxt  = wait_r;
    lfsr_nxt  = lfsr_r;
    first_nxt = first_r;
    last_nxt  = last_r;
    stop_nxt  = stop_r;

    case (state_r)
      PN_IDLE: begin
        if (pn_enter) begin
          state_nxt = PN_WAIT;
          wait_nxt  = GO_WAIT;
          lfsr_nxt  = i_pn_seed;
          first_nxt = 1'b1;
          last_nxt  = 1'b0;
          stop_nxt  = 1'b0;
        end
      end

      // Word 0 is offered only in the go cycle, so a leave before go can
      // still turn it into the last word without changing an offered word.
      PN_WAIT: begin
        if (wait_r != '0) begin
          wait_nxt = wait_r - 1'b1;
        end
        stop_nxt = leaving;
        last_nxt = leaving;
      end

      PN_RUN: begin
        stop_nxt = leaving;
      end

      default: begin
        if (i_last_tap) begin
          state_nxt = PN_IDLE;
        end
      end
    endcase

    // Load the next word behind every taken word
    if (pn_take) begin
      lfsr_nxt  = lfsr_step;
      first_nxt = 1'b0;
      last_nxt  = leaving;
      state_nxt = last_r ? PN_DRAIN : PN_RUN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= PN_IDLE;
      wait_r    <= '0;
      lfsr_r    <= '0;
      first_r   <= 1'b0;
      last_r    <= 1'b0;
      stop_r    <= 1'b0;
      cw_tail_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      wait_r    <= wait_nxt;
      lfsr_r    <= lfsr_nxt;
      first_r   <= first_nxt;
      last_r    <= last_nxt;
      stop_r    <= stop_nxt;
      cw_tail_r <= cw_on;
    end
  end

  // Select the chip path and the shaper load
  always_comb begin
    if (pn_on) begin
      o_cw          = pn_cw;
      o_cw_valid    = pn_valid;
      o_fc_cw_ready = 1'b0;
      o_go          = pn_go;
      o_go_lane     = PN_LANE;
      o_load        = pn_enter;
      o_phase       = PN_PHASE;
      o_shape       = i_pn_shape;
      o_gain        = i_pn_gain;
    end else begin
      o_cw          = i_fc_cw;
      o_cw_valid    = i_fc_cw_valid;
      o_fc_cw_ready = i_cw_ready;
      o_go          = i_sched_go;
      o_go_lane     = i_sched_go_lane;
      o_load        = i_sched_load;
      o_phase       = i_sched_phase;
      o_shape       = i_sched_shape;
      o_gain        = i_sched_gain;
    end
  end

  // Keep the abort and the PN frame end away from the frame path
  always_comb begin
    o_gear_abort        = i_abort && !pn_on;
    o_frame_done        = i_last_tap && !pn_on;
    o_frame_done_parity = i_last_tap_parity;
  end

  // Drive the CW override, the enables and the status
  always_comb begin
    o_cw_en     = cw_on;
    o_cw_sample = i_cw_sample;
    o_afe_force = cw_on || (pn_on && !pn_last_tap);
    o_active    = cw_tail_r || pn_busy;
    o_hold      = cw_on || cw_tail_r || pn_on;
  end

`ifndef SYNTHESIS
  localparam int STOP_AGE = PN_STOP_BOUND - PIPE - 1;
  localparam int AGE_W = $clog2(PN_STOP_BOUND + 1);
  localparam int DRAIN_MAX = PIPE + WORD_CHIPS + (LANES - 1 + TAPS - 1) / LANES;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Count cycles since the mode left PN, and the gos of one PN run
  logic [AGE_W-1:0] leave_age_r;
  logic             pn_went_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !pn_busy || !leaving) begin
      leave_age_r <= '0;
    end else if (leave_age_r != AGE_MAX) begin
      leave_age_r <= leave_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !pn_busy) begin
      pn_went_r <= 1'b0;
    end else if (o_go) begin
      pn_went_r <= 1'b1;
    end
  end

  // Flag a PN run from its entry up to its last tap
  logic pn_open_r;
  logic pn_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_last_tap) begin
      pn_open_r <= 1'b0;
    end else if (pn_enter) begin
      pn_open_r <= 1'b1;
    end
  end

  assign pn_open = pn_enter || pn_open_r;

  // Mode entry with nothing in the frame path and a usable seed
  a_cw_pn_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cw_on && pn_busy));
  a_enter_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cw_on || pn_on) |-> !i_fc_cw_valid);
  a_enter_seed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pn_enter |-> i_pn_seed != '0);

  // No frame go or load while PN owns the chip path
  a_no_sched_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pn_on |-> !i_sched_go);
  a_no_sched_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pn_on |-> !i_sched_load);

  // One go per PN run, at the fixed delay, with word 0 at the head
  a_pn_go_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pn_enter |-> ##(PN_START_DELAY - PIPE - 1) o_go && o_go_lane == PN_LANE);
  a_pn_go_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pn_busy && o_go |-> o_cw_valid && o_cw.first && i_cw_ready);
  a_pn_go_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pn_went_r |-> !o_go);

  // Words held until taken, and never missing when the gearbox asks
  a_pn_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pn_busy && o_cw_valid && !i_cw_ready |=> o_cw_valid && $stable(
      o_cw
  ));
  a_pn_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pn_busy && i_cw_ready |-> o_cw_valid);
  a_pn_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pn_busy && o_cw_valid |-> !o_cw.rmarker && !o_cw.parity && (o_cw.first == !pn_went_r));

  // Last word within the stop bound, then the tail drains
  a_pn_stop_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == PN_RUN && leaving |-> int'(leave_age_r) <= STOP_AGE);
  a_pn_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pn_take && o_cw.last |-> ##[1:DRAIN_MAX] i_last_tap);
  a_pn_tap_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pn_busy && i_last_tap |-> state_r == PN_DRAIN && !i_last_tap_parity);

  // Hold and status cover PN up to its last tap and fall right after it. The run is
  // tracked by a flag, not with until, because the simulator takes a far slower engine
  // for an unbounded consequent.
  a_pn_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pn_open |-> o_hold);
  a_pn_force :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pn_open && !i_last_tap |-> o_afe_force);
  a_pn_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pn_busy && i_last_tap |=> !o_active && !o_afe_force && !o_hold);

  // CW status outlasts a leaving write by one cycle. A reset also ends CW, in the cycle after
  // its last reset cycle, and clears the tail with it.
  a_cw_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(cw_on) && $past(i_rst_n) |-> o_active && o_hold);
`endif

endmodule
