// Preamble search over every chip hypothesis

module al_rx_search
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    localparam int SYMBOL_W = SAMPLE_INDEX_W - 9
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_abort,
    input  logic                            i_restart,
    input  logic         [CODE_INDEX_W-1:0] i_code_index,
    input  logic                            i_word_valid,
    input  adc_word_t                       i_word,
    output logic                            o_valid,
    output search_beat_t [ PULSE_CHIPS-1:0] o_beats,
    output logic         [    SYMBOL_W-1:0] o_symbol
);

  localparam int DEGREE = 7;
  localparam int POSITION_W = $clog2(SYMBOL_SAMPLES);
  localparam int CHIP_W = $clog2(SYMBOL_CHIPS + ADC_LANES);
  localparam int OFFSET_W = $clog2(PULSE_CHIPS);
  localparam int COUNT_W = OFFSET_W + 1;
  localparam int HALF_DEPTH = WHT_POINTS / 2;
  localparam int HALF_AW = $clog2(HALF_DEPTH);
  localparam int WHT_STAGES = $clog2(WHT_POINTS);
  localparam int WHT_LATENCY = 2 + WHT_STAGES - 1 + HALF_DEPTH - 1;
  localparam int PIPES = 2;
  localparam int GROUPS = PULSE_CHIPS / PIPES;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int READ_PAIRS = GROUPS * HALF_DEPTH;
  localparam int TICK_W = $clog2(WHT_LATENCY + READ_PAIRS);
  localparam int SHIFT_W = DEGREE;
  localparam int BUFFERS = 2;
  localparam int HALVES = 2;
  localparam int CHIP_WORD_W = 2 * CHIPSUM_W;
  localparam int CORR_WORD_W = 2 * CORR_W;
  localparam int CHIP_MEMORY_BITS = PULSE_CHIPS * WHT_POINTS * CHIP_WORD_W;
  localparam int RESULT_MEMORY_BITS = PULSE_CHIPS * WHT_POINTS * CORR_WORD_W;

  localparam logic [POSITION_W:0] WORD_STEP = (POSITION_W + 1)'(ADC_LANES);
  localparam logic [POSITION_W:0] SYMBOL_STEP = (POSITION_W + 1)'(SYMBOL_SAMPLES);
  localparam logic [CHIP_W-1:0] SYMBOL_CHIP_COUNT = CHIP_W'(SYMBOL_CHIPS);
  localparam logic [TICK_W-1:0] LAST_READ_TICK = TICK_W'(READ_PAIRS - 1);
  localparam logic [TICK_W-1:0] FIRST_WRITE_TICK = TICK_W'(WHT_LATENCY);
  localparam logic [TICK_W-1:0] LAST_TICK = TICK_W'(WHT_LATENCY + READ_PAIRS - 1);
  localparam logic [SHIFT_W-1:0] LAST_SHIFT = SHIFT_W'(CODE_LEN - 1);
  localparam logic [DEGREE-1:0] CODE_START = '1;
  localparam logic [DEGREE-1:0] OUTPUT_START = DEGREE'(1);
  localparam logic [CODE_INDEX_W-1:0] CODE_LIMIT = CODE_INDEX_W'(CODE_COUNT);

  typedef logic [DEGREE-1:0] lfsr_t;
  typedef logic signed [CORR_W-1:0] corr_t;

  // Chip sum of two samples
  function automatic chipsum_t chip_sum(adc_sample_t first, adc_sample_t second);
    chip_sum.re = CHIPSUM_W'(first.re) + CHIPSUM_W'(second.re);
    chip_sum.im = CHIPSUM_W'(first.im) + CHIPSUM_W'(second.im);
  endfunction

  // Sequence state of the next chip group, as the transmitter runs it
  function automatic lfsr_t code_step(lfsr_t state, lfsr_t taps);
    code_step = {^(taps & state), state[DEGREE-1:1]};
  endfunction

  // Output index of the next code shift, the dual recurrence run backwards, with taps above x^0
  function automatic lfsr_t shift_step(lfsr_t index, logic [DEGREE-1:1] taps);
    shift_step = {index[0], index[DEGREE-1:1] ^ (index[0] ? taps : '0)};
  endfunction

  logic                               running_r;
  logic                               running_nxt;
  lfsr_t                              taps_r;
  lfsr_t                              taps_nxt;
  logic         [     POSITION_W-1:0] position_r;
  logic         [     POSITION_W-1:0] position_nxt;
  logic         [       SYMBOL_W-1:0] symbol_r;
  logic         [       SYMBOL_W-1:0] symbol_nxt;
  lfsr_t                              group_r;
  lfsr_t                              group_nxt;
  adc_sample_t                        leftover_r;

  logic         [    PULSE_CHIPS-1:0] chip_valid_r;
  logic         [    PULSE_CHIPS-1:0] chip_valid_nxt;
  logic                               row_buffer_r;
  lfsr_t                              row_addr_r;
  chipsum_t                           chip_value_r       [PULSE_CHIPS];
  chipsum_t                           chip_value_nxt     [PULSE_CHIPS];
  logic         [    PULSE_CHIPS-1:0] chip_next_r;
  logic         [    PULSE_CHIPS-1:0] chip_next_nxt;
  chipsum_t                           row_r              [PULSE_CHIPS];
  logic                               done_r;
  logic                               done_nxt;
  logic         [       SYMBOL_W-1:0] done_symbol_r;

  logic                               transform_r;
  logic                               transform_nxt;
  logic         [         TICK_W-1:0] tick_r;
  logic         [         TICK_W-1:0] tick_nxt;
  logic                               transform_buffer_r;
  logic         [       SYMBOL_W-1:0] transform_symbol_r;
  logic         [        GROUP_W-1:0] read_group_r;
  logic                               read_zero_r;

  logic                               readout_r;
  logic                               readout_nxt;
  logic         [        SHIFT_W-1:0] readout_shift_r;
  logic         [        SHIFT_W-1:0] readout_shift_nxt;
  lfsr_t                              readout_index_r;
  lfsr_t                              readout_index_nxt;
  logic         [       SYMBOL_W-1:0] readout_symbol_r;
  logic                               beat_pending_r;
  logic         [        SHIFT_W-1:0] beat_shift_r;
  logic                               beat_half_r;
  logic         [       SYMBOL_W-1:0] beat_symbol_r;
  logic                               out_valid_r;
  search_beat_t [    PULSE_CHIPS-1:0] out_beats_r;
  logic         [       SYMBOL_W-1:0] out_symbol_r;

  logic         [           DEGREE:0] poly;
  logic                               take_word;
  logic                               start;
  logic         [         CHIP_W-1:0] first_chip;
  logic         [        COUNT_W-1:0] chip_count;
  logic         [       POSITION_W:0] position_step;
  logic                               symbol_wrap;
  logic                               reading;
  logic         [        GROUP_W-1:0] read_group;
  logic         [        HALF_AW-1:0] read_addr;
  logic                               row_write;
  logic                               row_buffer;
  lfsr_t                              row_addr;
  chipsum_t     [    PULSE_CHIPS-1:0] row_wdata;
  chipsum_t     [          PIPES-1:0] in_rdata           [    BUFFERS] [GROUPS] [HALVES];
  chipsum_t                           pair_upper         [      PIPES];
  chipsum_t                           pair_lower         [      PIPES];
  corr_t                              wht_upper_re       [      PIPES];
  corr_t                              wht_upper_im       [      PIPES];
  corr_t                              wht_lower_re       [      PIPES];
  corr_t                              wht_lower_im       [      PIPES];
  logic                               writing;
  logic         [GROUP_W+HALF_AW-1:0] out_count;
  logic         [        GROUP_W-1:0] out_group;
  logic         [        HALF_AW-1:0] out_addr;
  logic         [    CORR_WORD_W-1:0] out_wdata          [      PIPES] [HALVES];
  logic         [          PIPES-1:0] negative_limit;
  logic         [    CORR_WORD_W-1:0] out_rdata          [PULSE_CHIPS] [HALVES];
  logic         [         GROUPS-1:0] in_conflict        [    BUFFERS] [HALVES];
  logic         [    PULSE_CHIPS-1:0] out_conflict       [     HALVES];

  // Word position in the symbol grid
  always_comb begin
    take_word     = running_r && i_word_valid && !i_restart && !i_abort;
    first_chip    = CHIP_W'(position_r >> 1);
    chip_count    = position_r[0] ? COUNT_W'(3) : COUNT_W'(2);
    position_step = {1'b0, position_r} + WORD_STEP;
    symbol_wrap   = position_step >= SYMBOL_STEP;
  end

  // Sort the chip sums of a word by chip offset
  always_comb begin
    logic [OFFSET_W-1:0] slot;
    logic                next_group;

    for (int o = 0; o < PULSE_CHIPS; o++) begin
      slot = OFFSET_W'(o) - first_chip[OFFSET_W-1:0];
      next_group = ({1'b0, first_chip[OFFSET_W-1:0]} + {1'b0, slot}) >= COUNT_W'(PULSE_CHIPS);

      chip_valid_nxt[o] = take_word && (COUNT_W'(slot) < chip_count);
      chip_next_nxt[o] = next_group;

      case ({
        position_r[0], slot
      })
        {1'b0, 2'd0} : chip_value_nxt[o] = chip_sum(i_word.samples[0], i_word.samples[1]);
        {1'b0, 2'd1} : chip_value_nxt[o] = chip_sum(i_word.samples[2], i_word.samples[3]);
        {1'b1, 2'd0} : chip_value_nxt[o] = chip_sum(leftover_r, i_word.samples[0]);
        {1'b1, 2'd1} : chip_value_nxt[o] = chip_sum(i_word.samples[1], i_word.samples[2]);
        default:       chip_value_nxt[o] = chip_sum(i_word.samples[3], i_word.samples[4]);
      endcase
    end
  end

  // Advance the grid, the code state and the symbol count
  always_comb begin
    running_nxt  = running_r;
    taps_nxt     = taps_r;
    position_nxt = position_r;
    symbol_nxt   = symbol_r;
    group_nxt    = group_r;
    done_nxt     = 1'b0;
    poly         = code_poly(i_code_index);

    if (take_word) begin
      position_nxt = symbol_wrap ? POSITION_W'(position_step - SYMBOL_STEP) : POSITION_W'(position_step);
      symbol_nxt = symbol_r + SYMBOL_W'(symbol_wrap);
      done_nxt = (first_chip + CHIP_W'(chip_count)) >= SYMBOL_CHIP_COUNT;
      if (({1'b0, first_chip[OFFSET_W-1:0]} + chip_count) >= COUNT_W'(PULSE_CHIPS)) begin
        group_nxt = code_step(group_r, taps_r);
      end
    end

    if (i_restart) begin
      running_nxt  = 1'b1;
      taps_nxt     = poly[DEGREE-1:0];
      position_nxt = '0;
      symbol_nxt   = '0;
      group_nxt    = CODE_START;
    end

    if (i_abort) begin
      running_nxt = 1'b0;
    end
  end

  // Grid and chip registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r    <= 1'b0;
      chip_valid_r <= '0;
      done_r       <= 1'b0;
    end else begin
      running_r    <= running_nxt;
      chip_valid_r <= chip_valid_nxt;
      done_r       <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    taps_r       <= taps_nxt;
    position_r   <= position_nxt;
    symbol_r     <= symbol_nxt;
    group_r      <= group_nxt;
    row_buffer_r <= symbol_r[0];
    row_addr_r   <= group_r;
    chip_value_r <= chip_value_nxt;
    chip_next_r  <= chip_next_nxt;
    if (take_word) begin
      leftover_r    <= i_word.samples[ADC_LANES-1];
      done_symbol_r <= symbol_r;
    end
  end

  // Start the transform once the symbol's last chip is written
  always_comb begin
    start         = done_r && running_r;
    transform_nxt = transform_r;
    tick_nxt      = tick_r;

    if (transform_r) begin
      tick_nxt = tick_r + 1'b1;
      if (tick_r == LAST_TICK) begin
        transform_nxt = 1'b0;
      end
    end

    if (start) begin
      transform_nxt = 1'b1;
      tick_nxt      = '0;
    end

    if (i_restart || i_abort) begin
      transform_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transform_r <= 1'b0;
    end else begin
      transform_r <= transform_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    tick_r <= tick_nxt;
    if (start) begin
      transform_buffer_r <= done_symbol_r[0];
      transform_symbol_r <= done_symbol_r;
    end
  end

  // Read a pair of two chip offsets at once, offsets 0 and 1 first
  always_comb begin
    reading    = transform_r && (tick_r <= LAST_READ_TICK);
    read_group = tick_r[HALF_AW+:GROUP_W];
    read_addr  = tick_r[HALF_AW-1:0];
  end

  always_ff @(posedge i_clk) begin
    read_group_r <= read_group;
    read_zero_r  <= read_addr == '0;
  end

  // Complete a group's row with the chips of this word. The chip at offset 3 always closes the
  // word's first group and never lies past the symbol's end, so the row takes that group's symbol
  // and code state.
  always_comb begin
    row_write  = chip_valid_r[PULSE_CHIPS-1];
    row_buffer = row_buffer_r;
    row_addr   = row_addr_r;
    for (int o = 0; o < PULSE_CHIPS; o++) begin
      row_wdata[o] = (chip_valid_r[o] && !chip_next_r[o]) ? chip_value_r[o] : row_r[o];
    end
  end

  // Hold the chips of the open group
  always_ff @(posedge i_clk) begin
    for (int o = 0; o < PULSE_CHIPS; o++) begin
      if (chip_valid_r[o]) begin
        row_r[o] <= chip_value_r[o];
      end
    end
  end

  // Chip memories, two symbols in two halves by index bit 6, each row split by offset pair
  for (genvar b = 0; b < BUFFERS; b++) begin : g_in_buffer
    for (genvar h = 0; h < HALVES; h++) begin : g_in_half
      for (genvar g = 0; g < GROUPS; g++) begin : g_in_group
        logic                             write;
        logic                             read;
        logic     [          HALF_AW-1:0] addr;
        chipsum_t [            PIPES-1:0] wdata;
        logic     [PIPES*CHIP_WORD_W-1:0] rdata;

        assign write = row_write && (row_buffer == 1'(b)) && (row_addr[HALF_AW] == 1'(h));
        assign read  = reading && (transform_buffer_r == 1'(b)) && (read_group == GROUP_W'(g));
        assign addr  = write ? row_addr[HALF_AW-1:0] : read_addr;
        assign wdata = row_wdata[g*PIPES+:PIPES];

        al_ram_sp #(
            .WIDTH      (PIPES * CHIP_WORD_W),
            .DEPTH      (HALF_DEPTH),
            .MEMORY_BITS(CHIP_MEMORY_BITS)
        ) u_bank (
            .i_clk  (i_clk),
            .i_en   (write || read),
            .i_we   (write),
            .i_addr (addr),
            .i_wdata(wdata),
            .o_rdata(rdata)
        );

        assign in_rdata[b][g][h]    = rdata;
        assign in_conflict[b][h][g] = write && read;
      end
    end
  end

  // One transform pipeline per offset of a group, where index zero holds no chip and reads as zero
  for (genvar l = 0; l < PIPES; l++) begin : g_pipe
    always_comb begin
      pair_upper[l] = in_rdata[transform_buffer_r][read_group_r][0][l];
      pair_lower[l] = in_rdata[transform_buffer_r][read_group_r][1][l];
      if (read_zero_r) begin
        pair_upper[l] = '0;
      end
    end

    al_rx_search_wht #(
        .TICK_W (TICK_W),
        .LATENCY(WHT_LATENCY)
    ) u_wht (
        .i_clk     (i_clk),
        .i_enable  (transform_r),
        .i_tick    (tick_r),
        .i_upper   (pair_upper[l]),
        .i_lower   (pair_lower[l]),
        .o_upper_re(wht_upper_re[l]),
        .o_upper_im(wht_upper_im[l]),
        .o_lower_re(wht_lower_re[l]),
        .o_lower_im(wht_lower_im[l])
    );

    // Store the negated transform, whose pairs leave in descending index order
    assign out_wdata[l][0] = {-wht_upper_re[l], -wht_upper_im[l]};
    assign out_wdata[l][1] = {-wht_lower_re[l], -wht_lower_im[l]};

    assign negative_limit[l] = (wht_upper_re[l] == corr_t'(1 << (CORR_W - 1))) ||
                               (wht_upper_im[l] == corr_t'(1 << (CORR_W - 1))) ||
                               (wht_lower_re[l] == corr_t'(1 << (CORR_W - 1))) ||
                               (wht_lower_im[l] == corr_t'(1 << (CORR_W - 1)));
  end

  always_comb begin
    writing   = transform_r && (tick_r >= FIRST_WRITE_TICK);
    out_count = (GROUP_W + HALF_AW)'(tick_r - FIRST_WRITE_TICK);
    out_group = out_count[HALF_AW+:GROUP_W];
    out_addr  = ~out_count[HALF_AW-1:0];
  end

  // Result memories, four offsets in two halves by index bit 0
  for (genvar o = 0; o < PULSE_CHIPS; o++) begin : g_out_offset
    for (genvar h = 0; h < HALVES; h++) begin : g_out_half
      logic               write;
      logic               read;
      logic [HALF_AW-1:0] addr;

      assign write = writing && (out_group == GROUP_W'(o / PIPES));
      assign read  = readout_r && (readout_index_r[0] == 1'(h));
      assign addr  = write ? out_addr : readout_index_r[DEGREE-1:1];

      al_ram_sp #(
          .WIDTH      (CORR_WORD_W),
          .DEPTH      (HALF_DEPTH),
          .MEMORY_BITS(RESULT_MEMORY_BITS)
      ) u_bank (
          .i_clk  (i_clk),
          .i_en   (write || read),
          .i_we   (write),
          .i_addr (addr),
          .i_wdata(out_wdata[o%PIPES][h]),
          .o_rdata(out_rdata[o][h])
      );

      assign out_conflict[h][o] = write && read;
    end
  end

  // Read the results in code-shift order once the last pair is stored
  always_comb begin
    readout_nxt       = readout_r;
    readout_shift_nxt = readout_shift_r;
    readout_index_nxt = readout_index_r;

    if (readout_r) begin
      readout_shift_nxt = readout_shift_r + 1'b1;
      readout_index_nxt = shift_step(readout_index_r, taps_r[DEGREE-1:1]);
      if (readout_shift_r == LAST_SHIFT) begin
        readout_nxt = 1'b0;
      end
    end

    if (transform_r && (tick_r == LAST_TICK)) begin
      readout_nxt       = 1'b1;
      readout_shift_nxt = '0;
      readout_index_nxt = OUTPUT_START;
    end

    if (i_restart || i_abort) begin
      readout_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_r      <= 1'b0;
      beat_pending_r <= 1'b0;
      out_valid_r    <= 1'b0;
    end else begin
      readout_r      <= readout_nxt;
      beat_pending_r <= readout_r && !i_restart && !i_abort;
      out_valid_r    <= beat_pending_r && !i_restart && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    readout_shift_r <= readout_shift_nxt;
    readout_index_r <= readout_index_nxt;
    beat_shift_r    <= readout_shift_r;
    beat_half_r     <= readout_index_r[0];
    beat_symbol_r   <= readout_symbol_r;
    if (transform_r && (tick_r == LAST_TICK)) begin
      readout_symbol_r <= transform_symbol_r;
    end
  end

  // Output beat, one code shift with its four chip offsets
  always_ff @(posedge i_clk) begin
    for (int o = 0; o < PULSE_CHIPS; o++) begin
      out_beats_r[o].last                    <= beat_shift_r == LAST_SHIFT;
      out_beats_r[o].hyp                     <= {beat_shift_r, OFFSET_W'(o)};
      {out_beats_r[o].re, out_beats_r[o].im} <= out_rdata[o][beat_half_r];
    end
    out_symbol_r <= beat_symbol_r;
  end

  always_comb begin
    o_valid  = out_valid_r;
    o_beats  = out_beats_r;
    o_symbol = out_symbol_r;
  end

`ifndef SYNTHESIS
  logic [SAMPLE_INDEX_W-1:0] expected_index_r;

  // Window index the next word must carry
  always_ff @(posedge i_clk) begin
    if (i_restart) begin
      expected_index_r <= '0;
    end else if (take_word) begin
      expected_index_r <= expected_index_r + SAMPLE_INDEX_W'(ADC_LANES);
    end
  end

  // Words come at most every second cycle
  a_word_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_valid |=> !i_word_valid);

  // Words follow one another in the window without a gap
  a_word_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_word |-> i_word.index == expected_index_r);

  // Code index within the table, and a polynomial of full degree
  a_code_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_restart |-> i_code_index < CODE_LIMIT && poly[DEGREE]);

  // A symbol's transform ends before the next symbol is complete
  a_transform_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !transform_r);

  // Results are read out before the next symbol overwrites them
  a_results_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writing |-> !readout_r);

  // One access per memory and cycle
  a_memory_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(|{in_conflict[0][0], in_conflict[0][1], in_conflict[1][0], in_conflict[1][1],
        out_conflict[0], out_conflict[1]}));

  // Offsets of the open group received so far
  logic [PULSE_CHIPS-1:0] row_filled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_abort) begin
      row_filled_r <= '0;
    end else if (row_write) begin
      row_filled_r <= chip_valid_r & chip_next_r;
    end else begin
      row_filled_r <= row_filled_r | chip_valid_r;
    end
  end

  // A row is written only with all four chips of its group, because the macro has no write mask
  a_row_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_write && !i_restart && !i_abort |-> (row_filled_r | (chip_valid_r & ~chip_next_r)) == '1);

  // A transform output never reaches the negative limit, so negation is exact
  a_negate_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writing |-> negative_limit == '0);

  // Beats of a symbol run back to back in hypothesis order
  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !o_beats[0].last && !i_restart && !i_abort |=>
      o_valid && o_beats[0].hyp == $past(
      o_beats[0].hyp
  ) + HYP_W'(PULSE_CHIPS) && $stable(
      o_symbol
  ));

  // Every lane of a beat belongs to the same code shift
  a_beat_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_beats[1].hyp == o_beats[0].hyp + 1'b1 && o_beats[2].hyp == o_beats[0].hyp + HYP_W'(2) &&
                o_beats[3].hyp == o_beats[0].hyp + HYP_W'(3) && o_beats[0].hyp[OFFSET_W-1:0] == '0 &&
                o_beats[3].last == o_beats[0].last);

  // Abort and restart leave nothing in flight
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort || i_restart |=> !o_valid && !transform_r && !readout_r && !beat_pending_r && chip_valid_r == '0);

  // No valid beat out of reset
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !transform_r && !readout_r);
`endif

endmodule
