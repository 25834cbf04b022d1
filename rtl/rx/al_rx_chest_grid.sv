// Symbol grid of the bank's preamble engine

module al_rx_chest_grid
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    localparam int SYMBOL_W = SAMPLE_INDEX_W - 9
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Lock and the newest word of the window
    input logic                      i_lock,
    input logic [         HYP_W-1:0] i_lock_hyp,
    input logic [      SYMBOL_W-1:0] i_lock_symbol,
    input logic [  CODE_INDEX_W-1:0] i_code_index,
    input logic                      i_word_valid,
    input logic [SAMPLE_INDEX_W-1:0] i_word_index,

    // First beat of each preamble group
    input logic                     i_group_first,
    input logic [BANK_SYMBOL_W-1:0] i_group_symbol,

    // Requests: the first symbol after lock, the rake window, steps and stop
    input  logic                  i_place,
    output logic                  o_placed,
    input  logic                  i_switch,
    input  logic [BANK_TAP_W-1:0] i_window,
    output logic                  o_switched,
    input  logic                  i_tracking,
    input  logic                  i_step_valid,
    input  logic                  i_step_late,
    input  logic                  i_stop,

    // Preamble engine
    output logic                      o_pre_start,
    output logic [SAMPLE_INDEX_W-1:0] o_pre_base,
    output logic                      o_pre_wide,
    output logic [  CODE_INDEX_W-1:0] o_pre_code,
    output logic                      o_pre_stop,

    // Grid seen by the channel estimate
    output logic [SAMPLE_INDEX_W-1:0] o_cur_base,
    output logic [ BANK_SYMBOL_W-1:0] o_rake_symbol,
    output logic [SAMPLE_INDEX_W-1:0] o_rake_base
);

  localparam int ACQ_TAP = 32;
  localparam int LOW_W = 12;
  localparam int HIGH_W = SAMPLE_INDEX_W - LOW_W;
  localparam int BASE_MARGIN = 20;
  localparam int SWITCH_ROOM = 24;

  localparam logic [SAMPLE_INDEX_W-1:0] SYMBOL_STEP = SAMPLE_INDEX_W'(SYMBOL_SAMPLES);
  localparam logic [SAMPLE_INDEX_W-1:0] LAST_LANE = SAMPLE_INDEX_W'(ADC_LANES - 1);
  localparam logic [SAMPLE_INDEX_W-1:0] ACQ_OFFSET = SAMPLE_INDEX_W'(ACQ_TAP);
  localparam logic [SAMPLE_INDEX_W-1:0] MARGIN = SAMPLE_INDEX_W'(BASE_MARGIN);
  localparam logic [SAMPLE_INDEX_W-1:0] ROOM = SAMPLE_INDEX_W'(SWITCH_ROOM);

  logic [  CODE_INDEX_W-1:0] code_r;
  logic [         HYP_W-1:0] lock_hyp_r;
  logic [      SYMBOL_W-1:0] lock_symbol_r;
  logic                      place_first_r;
  logic [SAMPLE_INDEX_W-1:0] newest_r;
  logic [SAMPLE_INDEX_W-1:0] place_r;
  logic [SAMPLE_INDEX_W-1:0] place_next;
  logic                      place_ready_r;
  logic                      place_late_r;
  logic                      placed;
  logic [SAMPLE_INDEX_W-1:0] cur_base_r;
  logic [SAMPLE_INDEX_W-1:0] next_base_r;
  logic [ BANK_SYMBOL_W-1:0] inflight_r;
  logic                      room_ok;
  logic                      room_ok_r;
  logic                      switched;
  logic                      step_valid_r;
  logic                      step_late_r;
  logic                      step_now;
  logic [        HIGH_W-1:0] high_now;
  logic [        HIGH_W-1:0] high_up;
  logic [        HIGH_W-1:0] high_down;
  logic [           LOW_W:0] low_step;
  logic [           LOW_W:0] low_window;
  logic [           LOW_W:0] low_late;
  logic [           LOW_W:0] low_early;
  logic [SAMPLE_INDEX_W-1:0] step_base;
  logic [SAMPLE_INDEX_W-1:0] window_base;
  logic [SAMPLE_INDEX_W-1:0] moved_base;
  logic                      pre_start_r;
  logic [SAMPLE_INDEX_W-1:0] pre_base_r;
  logic                      pre_wide_r;
  logic                      pre_stop_r;
  logic [ BANK_SYMBOL_W-1:0] rake_symbol_r;
  logic [SAMPLE_INDEX_W-1:0] rake_base_r;

  // Newest sample of the window
  always_ff @(posedge i_clk) begin
    if (i_word_valid) begin
      newest_r <= i_word_index + LAST_LANE;
    end
  end

  // Put the acquired chip at tap 32 of the first symbol that starts after the newest sample
  always_ff @(posedge i_clk) begin
    if (i_lock) begin
      code_r        <= i_code_index;
      lock_hyp_r    <= i_lock_hyp;
      lock_symbol_r <= i_lock_symbol;
    end
    if (i_place && place_first_r) begin
      place_r <= (SAMPLE_INDEX_W'(lock_symbol_r) << 10) - (SAMPLE_INDEX_W'(lock_symbol_r) << 3)
          + (SAMPLE_INDEX_W'(lock_hyp_r) << 1) - ACQ_OFFSET;
    end else if (i_place) begin
      place_r <= place_next;
    end
  end

  // Judge each candidate base a cycle after it is formed, so the decision reads a register
  assign place_next = (place_ready_r && place_late_r) ? place_r + SYMBOL_STEP : place_r;
  assign placed = i_place && place_ready_r && !place_late_r;

  always_ff @(posedge i_clk) begin
    place_first_r <= !i_place;
    place_ready_r <= i_place && !place_first_r && !placed;
    place_late_r  <= $signed(place_next - newest_r - MARGIN) < 0;
  end

  // Room before the end of the symbol in flight for a held start, registered. The room shrinks by
  // at most five samples a cycle, so a start still leaves the 8 samples the bank needs.
  assign room_ok = $signed(cur_base_r + SYMBOL_STEP - newest_r - ROOM) >= 0;

  always_ff @(posedge i_clk) begin
    room_ok_r <= room_ok;
  end

  assign switched = i_switch && room_ok_r && !i_group_first;

  // Steps from the SFD unit, registered on entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= i_step_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    step_late_r <= i_step_late;
  end

  assign step_now = i_tracking && step_valid_r;

  // Move the next base by one symbol, the rake window or one sample. Each move adds its low
  // bits and takes the high bits kept, incremented or decremented, so the choices come late.
  assign high_now = next_base_r[SAMPLE_INDEX_W-1:LOW_W];
  assign high_up = high_now + 1'b1;
  assign high_down = high_now - 1'b1;
  assign low_step = {1'b0, next_base_r[LOW_W-1:0]} + SYMBOL_STEP[LOW_W:0];
  assign low_window = {1'b0, next_base_r[LOW_W-1:0]} + (LOW_W + 1)'(i_window);
  assign low_late = {1'b0, next_base_r[LOW_W-1:0]} + 1'b1;
  assign low_early = {1'b0, next_base_r[LOW_W-1:0]} - 1'b1;

  assign step_base = {low_step[LOW_W] ? high_up : high_now, low_step[LOW_W-1:0]};
  assign window_base = {low_window[LOW_W] ? high_up : high_now, low_window[LOW_W-1:0]};
  always_comb begin
    if (step_late_r) begin
      moved_base = {low_late[LOW_W] ? high_up : high_now, low_late[LOW_W-1:0]};
    end else begin
      moved_base = {low_early[LOW_W] ? high_down : high_now, low_early[LOW_W-1:0]};
    end
  end

  // Follow the symbol in flight and hand the engine its starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      pre_start_r <= 1'b0;
      pre_stop_r  <= 1'b0;
    end else begin
      pre_start_r <= placed || switched || step_now;
      pre_stop_r  <= i_tracking && i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (placed) begin
      pre_base_r  <= place_r;
      pre_wide_r  <= 1'b1;
      cur_base_r  <= place_r;
      next_base_r <= place_r + SYMBOL_STEP;
      inflight_r  <= '0;
    end else if (i_group_first) begin
      cur_base_r  <= next_base_r;
      next_base_r <= step_base;
      inflight_r  <= i_group_symbol + 1'b1;
    end else if (switched) begin
      pre_base_r  <= window_base;
      pre_wide_r  <= 1'b0;
      next_base_r <= window_base;
    end else if (step_now) begin
      pre_base_r  <= moved_base;
      pre_wide_r  <= 1'b0;
      next_base_r <= moved_base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (switched) begin
      rake_base_r   <= window_base;
      rake_symbol_r <= inflight_r + 1'b1;
    end
  end

  assign o_placed = placed;
  assign o_switched = switched;
  assign o_pre_start = pre_start_r;
  assign o_pre_base = pre_base_r;
  assign o_pre_wide = pre_wide_r;
  assign o_pre_code = code_r;
  assign o_pre_stop = pre_stop_r;
  assign o_cur_base = cur_base_r;
  assign o_rake_symbol = rake_symbol_r;
  assign o_rake_base = rake_base_r;

`ifndef SYNTHESIS
  // The split additions equal the whole ones
  a_moves_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   step_base == next_base_r + SYMBOL_STEP
                   && window_base == next_base_r + SAMPLE_INDEX_W'(i_window)
                   && moved_base == (step_late_r ? next_base_r + 1'b1 : next_base_r - 1'b1));

  // Held starts leave room before the end of the symbol in flight
  a_step_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) step_now |-> room_ok);

  // Steps come while tracking, away from the first beat of a group
  a_step_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) step_valid_r |-> i_tracking && !i_group_first);

  // Each start is a single pulse
  a_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) pre_start_r |=> !pre_start_r);

  // Requests do not overlap
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) $onehot0({i_place, i_switch, i_tracking}));
`endif

endmodule
