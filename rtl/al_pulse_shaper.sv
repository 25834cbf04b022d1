// Pulse shaper

module al_pulse_shaper
  import al_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Next frame configuration
    input logic               i_load,
    input logic [PHASE_W-1:0] i_phase,
    input logic               i_shape,
    input logic [ GAIN_W-1:0] i_gain,

    // Test-mode override of every lane
    input logic                i_cw_en,
    input logic [SAMPLE_W-1:0] i_cw_sample,

    // Gearbox
    input chip_t [ LANES-1:0] i_slots,
    input logic               i_frame_start,
    input logic               i_rmarker,
    input logic  [LANE_W-1:0] i_rmarker_lane,
    input logic               i_last,
    input logic  [LANE_W-1:0] i_last_lane,
    input logic               i_last_parity,

    // Lane bus
    output logic [ LANES-1:0][SAMPLE_W-1:0] o_dac,
    output logic                            o_rmarker,
    output logic [LANE_W-1:0]               o_rmarker_lane,
    output logic                            o_last_tap,
    output logic                            o_last_tap_parity
);

  // Size the trees and the datapath
  localparam int READ_TAPS = 4;
  localparam int GROUPS = TAPS / READ_TAPS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int TERMS = TAPS / SAMPLES_PER_CHIP;
  localparam int PAIRS = TERMS / 2;
  localparam int PAIR_W = COEF_W + 1;
  localparam int NEG_W = $clog2(TERMS + 1);
  localparam int ACC_W = COEF_W + $clog2(TERMS) + 1;
  localparam int PROD_W = ACC_W + GAIN_W + 1;
  localparam int ROUND = 1 << (SHAPER_SHIFT - 1);
  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);
  localparam logic [SAMPLE_W-1:0] DAC_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic [SAMPLE_W-1:0] DAC_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Size the last-tap delay line
  localparam int LAST_DELAY_MAX = SHAPER_LATENCY + (LANES - 1 + TAPS - 1) / LANES;

  typedef logic [COEF_W-1:0] coef_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // Count cycles from a last chip on lane l to its tap 31 on the lane bus
  function automatic int last_delay(int lane);
    return SHAPER_LATENCY + (lane + TAPS - 1) / LANES;
  endfunction

  // Copy the next row from the ROM, a group of taps per cycle

  logic                              load_busy_r;
  logic                              load_busy_nxt;
  logic                              next_ready_r;
  logic                              next_ready_nxt;
  logic  [  GROUP_W-1:0]             load_group_r;
  logic  [  GROUP_W-1:0]             load_group_nxt;
  logic  [   GROUPS-1:0]             write_group_r;
  logic  [   GROUPS-1:0]             write_group_nxt;
  logic  [  PHASE_W-1:0]             next_phase_r;
  logic                              next_shape_r;
  logic  [   GAIN_W-1:0]             next_gain_r;
  logic  [   GAIN_W-1:0]             next_gain_nxt;
  coef_t [     TAPS-1:0]             next_coef_r;
  logic  [READ_TAPS-1:0][COEF_W-1:0] rom_coef;
  logic  [READ_TAPS-1:0][COEF_W-1:0] rom_coef_r;

  al_coef_rom #(
      .READ_TAPS(READ_TAPS)
  ) u_coef_rom (
      .i_shape(next_shape_r),
      .i_phase(next_phase_r),
      .i_group(load_group_r),
      .o_coef (rom_coef)
  );

  always_comb begin
    load_busy_nxt   = load_busy_r;
    next_ready_nxt  = next_ready_r;
    load_group_nxt  = load_group_r;
    write_group_nxt = '0;
    next_gain_nxt   = next_gain_r;

    // Read one group a cycle, write it the cycle after
    if (load_busy_r) begin
      load_group_nxt = load_group_r + 1'b1;
      write_group_nxt[load_group_r] = 1'b1;
      if (load_group_r == LAST_GROUP) begin
        load_busy_nxt = 1'b0;
      end
    end
    if (write_group_r[GROUPS-1]) begin
      next_ready_nxt = 1'b1;
    end

    // Hand the completed row to the frame
    if (i_frame_start) begin
      next_ready_nxt = 1'b0;
    end

    // Restart on every load and drop a write in flight, so a later load
    // replaces an unused one
    if (i_load) begin
      load_busy_nxt   = 1'b1;
      next_ready_nxt  = 1'b0;
      load_group_nxt  = '0;
      write_group_nxt = '0;
      next_gain_nxt   = i_gain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_busy_r   <= 1'b0;
      next_ready_r  <= 1'b0;
      load_group_r  <= '0;
      write_group_r <= '0;
      next_gain_r   <= '0;
      next_phase_r  <= '0;
      next_shape_r  <= 1'b0;
    end else begin
      load_busy_r   <= load_busy_nxt;
      next_ready_r  <= next_ready_nxt;
      load_group_r  <= load_group_nxt;
      write_group_r <= write_group_nxt;
      next_gain_r   <= next_gain_nxt;
      if (i_load) begin
        next_phase_r <= i_phase;
        next_shape_r <= i_shape;
      end
    end
  end

  // Coefficient rows hold data only and are not reset. A zero chip masks
  // every coefficient, so an unloaded row never reaches the output.
  always_ff @(posedge i_clk) begin
    rom_coef_r <= rom_coef;
    for (int g = 0; g < GROUPS; g++) begin
      if (write_group_r[g]) begin
        for (int m = 0; m < READ_TAPS; m++) begin
          next_coef_r[g*READ_TAPS+m] <= rom_coef_r[m];
        end
      end
    end
  end

  // Swap in the next row with the first chip of a frame. The trees read the
  // new row from the next cycle on, so the previous frame's chips must have
  // left the window by then, which the lead time of a frame guarantees.

  coef_t [  TAPS-1:0] active_coef_r;
  logic  [GAIN_W-1:0] active_gain_r;

  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      active_coef_r <= next_coef_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_gain_r <= '0;
    end else if (i_frame_start) begin
      active_gain_r <= next_gain_r;
    end
  end

  // Shift the chip window, slot 0 latest

  chip_t [WINDOW_SLOTS-1:0] window_r;
  chip_t [WINDOW_SLOTS-1:0] window_nxt;

  always_comb begin
    for (int i = 0; i < WINDOW_SLOTS; i++) begin
      if (i < LANES) begin
        window_nxt[i] = i_slots[LANES-1-i];
      end else begin
        window_nxt[i] = window_r[i-LANES];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
    end else begin
      window_r <= window_nxt;
    end
  end

  // Form one term per chip position and add pairs

  pair_t [ LANES-1:0][PAIRS-1:0] pair_nxt;
  pair_t [ LANES-1:0][PAIRS-1:0] pair_r;
  logic  [ LANES-1:0][NEG_W-1:0] neg_count_nxt;
  logic  [ LANES-1:0][NEG_W-1:0] neg_count_r;
  logic  [GAIN_W-1:0]            gain_s2_r;

  // Taps 4k to 4k+3 of lane l read window slots 4-l+4k to 7-l+4k. Exactly
  // one of these four can hold a chip, so the group's term is an AND-OR of
  // its four candidates instead of a mux on the frame's grid offset.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      coef_t [TERMS-1:0] term;
      logic  [TERMS-1:0] neg;
      for (int k = 0; k < TERMS; k++) begin
        coef_t magnitude;
        magnitude = '0;
        neg[k]    = 1'b0;
        for (int m = 0; m < SAMPLES_PER_CHIP; m++) begin
          chip_t chip;
          chip = window_r[LANES-1-l+SAMPLES_PER_CHIP*k+m];
          magnitude = magnitude | (active_coef_r[SAMPLES_PER_CHIP*k+m] & {COEF_W{chip[0]}});
          neg[k] = neg[k] | chip[1];
        end

        // Negate as ones' complement, the missing ones come in the count
        term[k] = magnitude ^ {COEF_W{neg[k]}};
      end

      // Add neighbours and count negatives
      neg_count_nxt[l] = '0;
      for (int k = 0; k < TERMS; k++) begin
        neg_count_nxt[l] = neg_count_nxt[l] + NEG_W'(neg[k]);
      end
      for (int k = 0; k < PAIRS; k++) begin
        pair_nxt[l][k] = PAIR_W'($signed(term[2*k])) + PAIR_W'($signed(term[2*k+1]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r      <= '0;
      neg_count_r <= '0;
      gain_s2_r   <= '0;
    end else begin
      pair_r      <= pair_nxt;
      neg_count_r <= neg_count_nxt;
      // Carry the gain with its samples past the swap
      gain_s2_r   <= active_gain_r;
    end
  end

  // Sum the pairs of each lane

  acc_t [ LANES-1:0] acc_nxt;
  acc_t [ LANES-1:0] acc_r;
  logic [GAIN_W-1:0] gain_s3_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      acc_t negatives;
      negatives = ACC_W'($signed({1'b0, neg_count_r[l]}));
      acc_nxt[l] = (ACC_W'(pair_r[l][0]) + ACC_W'(pair_r[l][1]))
                 + (ACC_W'(pair_r[l][2]) + ACC_W'(pair_r[l][3]) + negatives);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r     <= '0;
      gain_s3_r <= '0;
    end else begin
      acc_r     <= acc_nxt;
      gain_s3_r <= gain_s2_r;
    end
  end

  // Apply the gain

  prod_t [LANES-1:0] prod_nxt;
  prod_t [LANES-1:0] prod_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      prod_nxt[l] = PROD_W'(acc_r[l]) * PROD_W'($signed({1'b0, gain_s3_r}));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_r <= '0;
    end else begin
      prod_r <= prod_nxt;
    end
  end

  // Round, saturate and drive the lane bus

  logic [LANES-1:0][SAMPLE_W-1:0] dac_nxt;
  logic [LANES-1:0][SAMPLE_W-1:0] dac_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      prod_t rounded;
      rounded = (prod_r[l] + PROD_W'(ROUND)) >>> SHAPER_SHIFT;
      if (rounded > PROD_W'(SAMPLE_MAX)) begin
        dac_nxt[l] = DAC_MAX;
      end else if (rounded < PROD_W'(SAMPLE_MIN)) begin
        dac_nxt[l] = DAC_MIN;
      end else begin
        dac_nxt[l] = unsigned'(rounded[SAMPLE_W-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dac_r <= '0;
    end else if (i_cw_en) begin
      dac_r <= {LANES{i_cw_sample}};
    end else begin
      dac_r <= dac_nxt;
    end
  end

  assign o_dac = dac_r;

  // Delay the RMARKER flag

  logic [SHAPER_LATENCY-1:0]             rmarker_r;
  logic [SHAPER_LATENCY-1:0][LANE_W-1:0] rmarker_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmarker_r      <= '0;
      rmarker_lane_r <= '0;
    end else begin
      rmarker_r         <= {rmarker_r[SHAPER_LATENCY-2:0], i_rmarker};
      rmarker_lane_r[0] <= i_rmarker ? i_rmarker_lane : '0;
      for (int s = 1; s < SHAPER_LATENCY; s++) begin
        rmarker_lane_r[s] <= rmarker_lane_r[s-1];
      end
    end
  end

  assign o_rmarker      = rmarker_r[SHAPER_LATENCY-1];
  assign o_rmarker_lane = rmarker_lane_r[SHAPER_LATENCY-1];

  // A last chip enters the delay line at the stage that leaves the delay
  // of its lane, so every lane needs no more than one line.
  logic [LAST_DELAY_MAX-1:0] last_r;
  logic [LAST_DELAY_MAX-1:0] last_nxt;
  logic [LAST_DELAY_MAX-1:0] last_parity_r;
  logic [LAST_DELAY_MAX-1:0] last_parity_nxt;

  always_comb begin
    for (int s = 0; s < LAST_DELAY_MAX; s++) begin
      if (s == 0) begin
        last_nxt[s]        = 1'b0;
        last_parity_nxt[s] = 1'b0;
      end else begin
        last_nxt[s]        = last_r[s-1];
        last_parity_nxt[s] = last_parity_r[s-1];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      if (i_last && int'(i_last_lane) == l) begin
        last_nxt[LAST_DELAY_MAX-last_delay(l)]        = 1'b1;
        last_parity_nxt[LAST_DELAY_MAX-last_delay(l)] = i_last_parity;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r        <= '0;
      last_parity_r <= '0;
    end else begin
      last_r        <= last_nxt;
      last_parity_r <= last_parity_nxt;
    end
  end

  assign o_last_tap        = last_r[LAST_DELAY_MAX-1];
  assign o_last_tap_parity = last_parity_r[LAST_DELAY_MAX-1];

`ifndef SYNTHESIS

  // Check chip spacing in the window
  logic window_spacing_ok;

  always_comb begin
    window_spacing_ok = 1'b1;
    for (int i = 0; i + SAMPLES_PER_CHIP <= WINDOW_SLOTS; i++) begin
      int count;
      count = 0;
      for (int m = 0; m < SAMPLES_PER_CHIP; m++) begin
        count += int'(window_r[i+m] != CHIP_ZERO);
      end
      if (count > 1) begin
        window_spacing_ok = 1'b0;
      end
    end
  end

  // Window slots that the trees read after a swap
  localparam int PENDING_SLOTS = TAPS - 1;

  // Check chip codes from the gearbox
  logic slot_codes_ok;

  always_comb begin
    slot_codes_ok = !$isunknown(i_slots);
    for (int l = 0; l < LANES; l++) begin
      if (i_slots[l] == 2'b10) begin
        slot_codes_ok = 1'b0;
      end
    end
  end

  a_window_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_spacing_ok)
  else $error("two chips closer than four samples in the window");

  a_slot_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_codes_ok)
  else $error("invalid chip code in the gearbox slots");

  a_start_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start |-> next_ready_r)
  else $error("frame start without a completed configuration load");

  a_start_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_start |-> (window_r[PENDING_SLOTS-1:0] == '0))
  else $error("frame start while the previous frame still has taps in the window");

  a_load_not_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_frame_start))
  else $error("load and frame start in one cycle");

  a_rmarker_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rmarker |-> int'(i_rmarker_lane) < LANES)
  else $error("RMARKER lane out of range");

  a_last_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_last |-> int'(i_last_lane) < LANES)
  else $error("last-chip lane out of range");

  // Count the cycles left of the latest last chip's span, in place of a repetition
  localparam int SPAN_W = $clog2(LAST_DELAY_MAX);
  localparam logic [SPAN_W-1:0] SPAN_LOAD = SPAN_W'(LAST_DELAY_MAX - 1);

  logic [SPAN_W-1:0] last_span_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_span_r <= '0;
    end else if (i_last) begin
      last_span_r <= SPAN_LOAD;
    end else if (last_span_r != '0) begin
      last_span_r <= last_span_r - 1'b1;
    end
  end

  a_last_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_span_r != '0 |-> !i_last)
  else $error("two last chips inside one delay line span");

`endif

endmodule
