// ADC word capture and window grid

module al_rx_front
  import al_pkg::*;
  import al_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Window gate
    input logic              i_arm,
    input logic [TIME_W-1:0] i_open_time,
    input logic [TIME_W-1:0] i_time,

    // ADC bus, lane 0 earliest
    input logic                            i_adc_valid,
    input logic [ADC_LANES-1:0][ADC_W-1:0] i_adc_i,
    input logic [ADC_LANES-1:0][ADC_W-1:0] i_adc_q,

    // Words on the window grid
    output logic                   o_word_valid,
    output adc_word_t              o_word,
    output logic                   o_origin_valid,
    output logic      [TIME_W-1:0] o_origin_time
);

  localparam int LANE_SEL_W = 3;
  localparam int JOINED = 2 * ADC_LANES - 1;
  localparam logic [LANE_SEL_W-1:0] SHIFT_WHOLE = LANE_SEL_W'(unsigned'(ADC_LANES));
  localparam logic [TIME_W-1:0] TIME_OFFSET = TIME_W'(unsigned'(RX_TIME_OFFSET_UNITS));
  localparam logic [TIME_W-1:0] TIME_HALF = TIME_W'(1) << (TIME_W - 1);
  localparam logic [TIME_W-1:0] SAMPLE_UNITS = TIME_W'(unsigned'(RX_SAMPLE_UNITS));
  localparam logic [SAMPLE_INDEX_W-1:0] WORD_STEP = SAMPLE_INDEX_W'(unsigned'(ADC_LANES));

  adc_sample_t [     ADC_LANES-1:0] samples_in;

  // Stage 1, the word and its time
  logic                             valid_1_r;
  adc_sample_t [     ADC_LANES-1:0] samples_1_r;
  logic        [        TIME_W-1:0] time_1_r;
  logic        [        TIME_W-1:0] lane_ref_r   [ADC_LANES];

  // Stage 2, lanes at or after T_open
  logic                             valid_2_r;
  adc_sample_t [     ADC_LANES-1:0] samples_2_r;
  logic        [        TIME_W-1:0] time_2_r;
  logic        [     ADC_LANES-1:0] late_2_r;

  // Stage 3, grid alignment
  logic                             started_r;
  logic        [    LANE_SEL_W-1:0] shift_r;
  adc_sample_t [     ADC_LANES-1:1] prev_r;
  logic        [SAMPLE_INDEX_W-1:0] index_r;
  logic        [        TIME_W-1:0] origin_r;
  logic                             start_now;
  logic        [    LANE_SEL_W-1:0] first_lane;
  logic        [    LANE_SEL_W-1:0] shift;
  logic                             emit;
  adc_sample_t [        JOINED-1:0] joined;
  adc_sample_t [     ADC_LANES-1:0] aligned;
  logic                             word_valid_r;
  adc_word_t                        word_r;

  // Pair the I and Q lanes
  always_comb begin
    for (int l = 0; l < ADC_LANES; l++) begin
      samples_in[l].re = i_adc_i[l];
      samples_in[l].im = i_adc_q[l];
    end
  end

  // Register the word, and the time each lane must reach to lie at or after T_open
  always_ff @(posedge i_clk) begin
    samples_1_r <= samples_in;
    time_1_r <= i_time;
    for (int l = 0; l < ADC_LANES; l++) begin
      lane_ref_r[l] <= i_open_time - TIME_OFFSET - TIME_W'(l) * SAMPLE_UNITS;
    end
  end

  // Flag the lanes at or after T_open
  always_ff @(posedge i_clk) begin
    samples_2_r <= samples_1_r;
    time_2_r <= time_1_r;
    for (int l = 0; l < ADC_LANES; l++) begin
      late_2_r[l] <= TIME_W'(time_1_r - lane_ref_r[l]) < TIME_HALF;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
    end else begin
      valid_1_r <= i_adc_valid && i_arm;
      valid_2_r <= valid_1_r;
    end
  end

  // Find the window's first sample
  always_comb begin
    first_lane = '0;
    for (int l = ADC_LANES - 1; l >= 0; l--) begin
      if (late_2_r[l]) begin
        first_lane = LANE_SEL_W'(l);
      end
    end
  end

  // Shift by five lanes when the window starts on lane 0, so the word leaves at once
  assign start_now = valid_2_r && !started_r && late_2_r != '0;
  assign shift = started_r ? shift_r : (first_lane == '0 ? SHIFT_WHOLE : first_lane);
  assign emit = valid_2_r && (started_r || (start_now && first_lane == '0));
  assign joined = {samples_2_r, prev_r};

  always_comb begin
    case (shift)
      3'd1: aligned = joined[0+:ADC_LANES];
      3'd2: aligned = joined[1+:ADC_LANES];
      3'd3: aligned = joined[2+:ADC_LANES];
      3'd4: aligned = joined[3+:ADC_LANES];
      default: aligned = joined[4+:ADC_LANES];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      started_r <= 1'b0;
      shift_r <= SHIFT_WHOLE;
      index_r <= '0;
      word_valid_r <= 1'b0;
    end else begin
      if (start_now) begin
        started_r <= 1'b1;
        shift_r   <= shift;
      end
      if (emit) begin
        index_r <= index_r + WORD_STEP;
      end
      word_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_2_r) begin
      prev_r <= samples_2_r[ADC_LANES-1:1];
    end
    if (start_now) begin
      origin_r <= time_2_r + TIME_OFFSET + TIME_W'(first_lane) * SAMPLE_UNITS;
    end
    if (emit) begin
      word_r.index   <= index_r;
      word_r.samples <= aligned;
    end
  end

  assign o_word_valid = word_valid_r;
  assign o_word = word_r;
  assign o_origin_valid = started_r;
  assign o_origin_time = origin_r;

`ifndef SYNTHESIS
  // The ADC delivers a word at most every second cycle
  a_adc_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adc_valid |=> !i_adc_valid);
  a_word_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_valid |=> !o_word_valid);

  // Words leave only inside a window, on a grid of whole words from index 0
  a_word_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_valid |-> o_origin_valid);
  a_index_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_word_valid |-> o_word.index % WORD_STEP == '0);
  a_start_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !started_r |-> index_r == '0);

  // An abort leaves nothing behind
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_abort |=> !o_word_valid && !started_r && !valid_1_r && !valid_2_r);

  // Shift codes 1 to 5 only
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   started_r |-> shift_r != '0 && shift_r <= SHIFT_WHOLE);
`endif

endmodule
