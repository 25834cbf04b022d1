// Correlator bank

module al_rx_corr_bank
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    parameter bit EDGE_TAPS = 1'b0
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_abort,
    input  logic                              i_word_valid,
    input  adc_word_t                         i_word,
    input  logic                              i_pre_start,
    input  logic         [SAMPLE_INDEX_W-1:0] i_pre_base,
    input  logic                              i_pre_wide,
    input  logic         [  CODE_INDEX_W-1:0] i_pre_code,
    input  logic                              i_pre_stop,
    input  logic                              i_burst_valid,
    output logic                              o_burst_ready,
    input  bank_burst_t                       i_burst,
    output logic                              o_valid,
    output bank_result_t                      o_result,
    output logic                              o_error
);

  localparam int ENTRIES = 2;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int POINTER_W = ENTRY_W + 1;
  localparam int READERS = 3;
  localparam int POS_W = 4;
  localparam int GROUPS = 3;
  localparam int FILL_W = BURST_BEATS_W;
  localparam int HALF_LONG = 512;
  localparam int HALF_SHORT = 128;
  localparam logic [BLOCKS-1:0] WIDE_BLOCKS = '1;
  localparam logic [BLOCKS-1:0] RAKE_BLOCKS = EDGE_TAPS ? BLOCKS'(3) : BLOCKS'(1);
  localparam logic [BLOCKS-1:0] HALF0_BLOCKS = BLOCKS'(1) << HALF0_BLOCK;
  localparam logic [BLOCKS-1:0] HALF1_BLOCKS = BLOCKS'(1) << HALF1_BLOCK;
  localparam logic [BANK_TAP_W-1:0] WIDE_LAST = BANK_TAP_W'(BANK_TAPS - 1);
  localparam logic [BANK_TAP_W-1:0] BLOCK_LAST = BANK_TAP_W'(BLOCK_TAPS - 1);
  localparam logic [BANK_TAP_W-1:0] RAKE_LAST = BANK_TAP_W'(RAKE_TAPS - 1 + (EDGE_TAPS ? 2 : 0));
  localparam logic [POINTER_W-1:0] ENTRIES_FULL = POINTER_W'(ENTRIES);
  localparam int BLOCK_TAP_W = $clog2(BLOCK_TAPS);

  // Group order in the pending flags
  localparam int G_PRE = 0;
  localparam int G_HALF0 = 1;
  localparam int G_HALF1 = 2;

  // Header of a held descriptor
  typedef struct packed {
    logic [SAMPLE_INDEX_W-1:0] start;
    logic [SAMPLE_INDEX_W-1:0] second;
    logic [HALF_LEN_W-1:0]     half_len;
    logic [BURST_PAIR_W-1:0]   pairs;
    logic [BANK_SYMBOL_W-1:0]  symbol;
  } desc_t;

  // Meta data of a completed group
  typedef struct packed {
    logic [BANK_SYMBOL_W-1:0]  symbol;
    logic [SAMPLE_INDEX_W-1:0] start;
    logic                      wide;
  } meta_t;

  logic                               have;
  logic         [ SAMPLE_INDEX_W-1:0] head;
  logic         [ SAMPLE_INDEX_W-1:0] head_next;
  logic         [ SAMPLE_INDEX_W-1:0] low;
  logic         [          POS_W-1:0] read_pos        [READERS];
  adc_sample_t  [   BEAT_SAMPLES-1:0] read_data       [READERS];

  pre_beat_t                          pre_beat;
  logic                               pre_wide_active;
  logic                               pre_late;
  burst_beat_t                        half_beat       [      2];
  logic                               half_busy       [      2];
  logic                               half_done       [      2];
  logic                               half_late       [      2];
  logic                               half_arm        [      2];
  logic         [ SAMPLE_INDEX_W-1:0] half_start      [      2];

  desc_t                              desc_r          [ENTRIES];
  logic         [BURST_CHIPS_MAX-1:0] chips_r         [ENTRIES];
  logic         [      POINTER_W-1:0] write_r;
  logic         [      POINTER_W-1:0] write_nxt;
  logic         [      POINTER_W-1:0] arm_r           [      2];
  logic         [      POINTER_W-1:0] arm_nxt         [      2];
  logic         [      POINTER_W-1:0] free_r;
  logic         [      POINTER_W-1:0] free_nxt;
  logic         [         FILL_W-1:0] fill_r;
  logic         [         FILL_W-1:0] fill_nxt;
  logic         [         FILL_W-1:0] fill_last_r;
  logic         [  BANK_SYMBOL_W-1:0] desc_count_r;
  logic                               ready_r;
  logic                               take_beat;
  logic                               first_beat;
  logic                               final_beat;
  logic         [         FILL_W-1:0] beat_count_last;
  desc_t                              header;

  logic         [         GROUPS-1:0] pending_r;
  logic         [         GROUPS-1:0] pending_nxt;
  meta_t                              meta_r          [ GROUPS];
  logic         [         BLOCKS-1:0] full_r;
  logic         [         BLOCKS-1:0] full_nxt;
  logic                               reading_r;
  logic                               reading_nxt;
  bank_kind_e                         group_r;
  bank_kind_e                         group_nxt;
  logic         [     BANK_TAP_W-1:0] tap_r;
  logic         [     BANK_TAP_W-1:0] tap_nxt;
  logic         [     BANK_TAP_W-1:0] tap_last_r;
  logic         [     BANK_TAP_W-1:0] tap_last_nxt;
  meta_t                              group_meta_r;
  meta_t                              group_meta_nxt;
  logic                               out_valid_r;
  bank_result_t                       out_r;
  bank_result_t                       out_nxt;
  logic                               error_r;
  logic                               error_nxt;

  logic         [     BANK_TAP_W-1:0] read_tap;
  logic signed  [     BANK_ACC_W-1:0] read_re;
  logic signed  [     BANK_ACC_W-1:0] read_im;
  logic         [         GROUPS-1:0] capture;
  logic         [         BLOCKS-1:0] capture_blocks;
  logic         [         BLOCKS-1:0] released;
  logic                               overrun;

  // Sample window shared by the three engines
  al_rx_corr_bank_samples #(
      .PORTS(READERS)
  ) u_samples (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_word_valid(i_word_valid),
      .i_word      (i_word),
      .o_have      (have),
      .o_head      (head),
      .o_head_next (head_next),
      .o_low       (low),
      .i_read_pos  (read_pos),
      .o_read      (read_data)
  );

  al_rx_corr_bank_preamble #(
      .EDGE_TAPS(EDGE_TAPS)
  ) u_preamble (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_start      (i_pre_start),
      .i_stop       (i_pre_stop),
      .i_base       (i_pre_base),
      .i_wide       (i_pre_wide),
      .i_code       (i_pre_code),
      .i_have       (have),
      .i_head       (head),
      .i_head_next  (head_next),
      .i_low        (low),
      .o_read_pos   (read_pos[0]),
      .i_read       (read_data[0]),
      .o_beat       (pre_beat),
      .o_wide_active(pre_wide_active),
      .o_late       (pre_late)
  );

  // Decode the first beat of a descriptor
  always_comb begin
    logic [HALF_LEN_W-1:0] slot_offset;

    take_beat = i_burst_valid && o_burst_ready;
    first_beat = fill_r == '0;

    header.half_len = (i_burst.len == SYM_512) ? HALF_LEN_W'(HALF_LONG) : HALF_LEN_W'(HALF_SHORT);
    if (i_burst.mode == BURST_PRF62) begin
      header.pairs = BURST_PAIR_W'(header.half_len >> 4);
      slot_offset  = (i_burst.len == SYM_512) ? HALF_LEN_W'({i_burst.slot, 7'd0}) : HALF_LEN_W'({i_burst.slot, 5'd0});
    end else begin
      header.pairs = BURST_PAIR_W'(header.half_len >> 3);
      slot_offset  = '0;
    end
    header.start    = i_burst.start + SAMPLE_INDEX_W'(slot_offset);
    header.second   = '0;
    header.symbol   = desc_count_r;
    beat_count_last = FILL_W'((header.pairs >> 2) - 1'b1);
    final_beat      = first_beat ? (beat_count_last == '0) : (fill_r == fill_last_r);
  end

  // Hold up to two descriptors until their second half is done
  always_comb begin
    write_nxt = write_r;
    fill_nxt  = fill_r;
    free_nxt  = free_r;

    if (take_beat) begin
      fill_nxt = fill_r + 1'b1;
      if (final_beat) begin
        fill_nxt  = '0;
        write_nxt = write_r + 1'b1;
      end
    end

    if (half_done[1]) begin
      free_nxt = free_r + 1'b1;
    end

    for (int h = 0; h < 2; h++) begin
      half_arm[h] = !half_busy[h] && (arm_r[h] != write_r);
      arm_nxt[h]  = arm_r[h] + POINTER_W'(half_arm[h]);
    end

    if (i_abort) begin
      write_nxt = '0;
      fill_nxt  = '0;
      free_nxt  = '0;
      arm_nxt   = '{default: '0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r      <= '0;
      fill_r       <= '0;
      free_r       <= '0;
      arm_r        <= '{default: '0};
      desc_count_r <= '0;
    end else begin
      write_r <= write_nxt;
      fill_r  <= fill_nxt;
      free_r  <= free_nxt;
      arm_r   <= arm_nxt;
      if (i_abort) begin
        desc_count_r <= '0;
      end else if (take_beat && final_beat) begin
        desc_count_r <= desc_count_r + 1'b1;
      end
    end
  end

  // Store the chips and the header. The second half's start is added on the second beat, which
  // every descriptor has, to keep that adder off the input path.
  always_ff @(posedge i_clk) begin
    if (take_beat) begin
      chips_r[write_r[ENTRY_W-1:0]][fill_r*BURST_BEAT_CHIPS+:BURST_BEAT_CHIPS] <= i_burst.chips;
      if (first_beat) begin
        desc_r[write_r[ENTRY_W-1:0]] <= header;
        fill_last_r                  <= beat_count_last;
      end else if (fill_r == FILL_W'(1)) begin
        desc_r[write_r[ENTRY_W-1:0]].second <= desc_r[write_r[ENTRY_W-1:0]].start +
                                               SAMPLE_INDEX_W'(desc_r[write_r[ENTRY_W-1:0]].half_len);
      end
    end
  end

  // Ready from the next count, so it is low in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= (write_nxt - free_nxt) != ENTRIES_FULL;
    end
  end

  assign o_burst_ready = ready_r;

  // Burst engines, first half and second half
  always_comb begin
    half_start[0] = desc_r[arm_r[0][ENTRY_W-1:0]].start;
    half_start[1] = desc_r[arm_r[1][ENTRY_W-1:0]].second;
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    al_rx_corr_bank_burst #(
        .ENTRIES(ENTRIES)
    ) u_burst (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_abort     (i_abort),
        .i_arm       (half_arm[h]),
        .i_arm_start (half_start[h]),
        .i_arm_pairs (desc_r[arm_r[h][ENTRY_W-1:0]].pairs),
        .i_arm_symbol(desc_r[arm_r[h][ENTRY_W-1:0]].symbol),
        .i_arm_entry (arm_r[h][ENTRY_W-1:0]),
        .i_chips     (chips_r),
        .o_busy      (half_busy[h]),
        .i_have      (have),
        .i_head      (head),
        .i_head_next (head_next),
        .i_low       (low),
        .o_read_pos  (read_pos[h+1]),
        .i_read      (read_data[h+1]),
        .o_beat      (half_beat[h]),
        .o_done      (half_done[h]),
        .o_late      (half_late[h])
    );
  end

  al_rx_corr_bank_taps #(
      .EDGE_TAPS(EDGE_TAPS)
  ) u_taps (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_pre     (pre_beat),
      .i_half0   (half_beat[0]),
      .i_half1   (half_beat[1]),
      .i_read_tap(read_tap),
      .o_read_re (read_re),
      .o_read_im (read_im)
  );

  // Groups completing into the holding registers
  always_comb begin
    capture[G_PRE] = pre_beat.valid && pre_beat.last;
    capture[G_HALF0] = half_beat[0].valid && half_beat[0].last;
    capture[G_HALF1] = half_beat[1].valid && half_beat[1].last;
    capture_blocks   = (capture[G_PRE] ? (pre_beat.wide ? WIDE_BLOCKS : RAKE_BLOCKS) : '0) |
                       (capture[G_HALF0] ? HALF0_BLOCKS : '0) |
                       (capture[G_HALF1] ? HALF1_BLOCKS : '0);
  end

  // Read the next group in order preamble, first half, second half
  always_comb begin
    read_tap       = tap_r;
    released       = '0;
    pending_nxt    = pending_r | capture;
    reading_nxt    = reading_r;
    group_nxt      = group_r;
    tap_nxt        = tap_r;
    tap_last_nxt   = tap_last_r;
    group_meta_nxt = group_meta_r;

    case (group_r)
      BANK_HALF0: read_tap = tap_r + BANK_TAP_W'(HALF0_BLOCK * BLOCK_TAPS);
      BANK_HALF1: read_tap = tap_r + BANK_TAP_W'(HALF1_BLOCK * BLOCK_TAPS);
      default:    read_tap = tap_r;
    endcase

    if (reading_r) begin
      tap_nxt = tap_r + 1'b1;
      if (tap_r[BLOCK_TAP_W-1:0] == BLOCK_LAST[BLOCK_TAP_W-1:0] || tap_r == tap_last_r) begin
        released[read_tap[BANK_TAP_W-1-:BLOCK_W]] = 1'b1;
      end
      if (tap_r == tap_last_r) begin
        reading_nxt = 1'b0;
      end
    end else if (pending_r != '0) begin
      reading_nxt = 1'b1;
      tap_nxt     = '0;
      if (pending_r[G_PRE]) begin
        group_nxt          = BANK_PREAMBLE;
        group_meta_nxt     = meta_r[G_PRE];
        tap_last_nxt       = meta_r[G_PRE].wide ? WIDE_LAST : RAKE_LAST;
        pending_nxt[G_PRE] = capture[G_PRE];
      end else if (pending_r[G_HALF0]) begin
        group_nxt            = BANK_HALF0;
        group_meta_nxt       = meta_r[G_HALF0];
        tap_last_nxt         = BLOCK_LAST;
        pending_nxt[G_HALF0] = capture[G_HALF0];
      end else begin
        group_nxt            = BANK_HALF1;
        group_meta_nxt       = meta_r[G_HALF1];
        tap_last_nxt         = BLOCK_LAST;
        pending_nxt[G_HALF1] = capture[G_HALF1];
      end
    end

    full_nxt       = (full_r & ~released) | capture_blocks;
    overrun        = (capture_blocks & full_r & ~released) != '0;
    error_nxt      = error_r || overrun || pre_late || half_late[0] || half_late[1];

    out_nxt        = out_r;
    out_nxt.kind   = group_r;
    out_nxt.last   = tap_r == tap_last_r;
    out_nxt.tap    = tap_r;
    out_nxt.symbol = group_meta_r.symbol;
    out_nxt.start  = group_meta_r.start;
    out_nxt.re     = read_re;
    out_nxt.im     = read_im;

    if (i_abort) begin
      pending_nxt = '0;
      reading_nxt = 1'b0;
      full_nxt    = '0;
      error_nxt   = 1'b0;
    end
  end

  // Control state of the result stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r   <= '0;
      full_r      <= '0;
      reading_r   <= 1'b0;
      out_valid_r <= 1'b0;
      error_r     <= 1'b0;
    end else begin
      pending_r   <= pending_nxt;
      full_r      <= full_nxt;
      reading_r   <= reading_nxt;
      out_valid_r <= reading_r && !i_abort;
      error_r     <= error_nxt;
    end
  end

  // Group meta data, taken as each group completes
  always_ff @(posedge i_clk) begin
    if (capture[G_PRE]) begin
      meta_r[G_PRE] <= '{symbol: pre_beat.symbol, start: pre_beat.start, wide: pre_beat.wide};
    end
    for (int h = 0; h < 2; h++) begin
      if (capture[G_HALF0+h]) begin
        meta_r[G_HALF0+h] <= '{
            symbol: half_beat[h].symbol,
            start: half_beat[h].start,
            wide: 1'b0
        };
      end
    end
    group_r      <= group_nxt;
    tap_r        <= tap_nxt;
    tap_last_r   <= tap_last_nxt;
    group_meta_r <= group_meta_nxt;
    out_r        <= out_nxt;
  end

  always_comb begin
    o_valid  = out_valid_r;
    o_result = out_r;
    o_error  = error_r;
  end

`ifndef SYNTHESIS
  // Descriptor beats hold until taken
  a_burst_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_valid && !o_burst_ready && !i_abort |=> i_burst_valid && $stable(
      i_burst
  ));

  // The last flag marks exactly the final beat of a descriptor
  a_burst_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_beat |-> i_burst.last == final_beat);

  // Symbol lengths of the receiver, and a hop slot only in 62.4 MHz mode
  a_burst_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_beat && first_beat |-> (i_burst.len == SYM_512 || i_burst.len == SYM_128) &&
                                (i_burst.mode == BURST_PRF62 || i_burst.slot == '0));

  // Descriptors held never exceed the entries, and the halves keep their order
  a_entry_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write_r - free_r) <= ENTRIES_FULL && (arm_r[1] - free_r) <= (write_r - free_r) &&
    (arm_r[0] - free_r) <= (write_r - free_r));

  // A second half ends only after its first half has ended
  a_half_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    half_done[1] |-> arm_r[0] != free_r && !(half_busy[0] && arm_r[0] == free_r + 1'b1));

  // Bursts stay off the shared taps while a wide symbol runs
  a_wide_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    half_beat[0].valid || half_beat[1].valid |-> !pre_wide_active && !(pre_beat.valid && pre_beat.wide));

  // A group completes only into holding registers already read
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overrun);

  // Engines never read a sample that has left the window
  a_samples_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pre_late && !half_late[0] && !half_late[1]);

  // Taps of a group leave in order without a gap
  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !o_result.last && !i_abort |=> o_valid && o_result.tap == $past(
      o_result.tap
  ) + 1'b1 && o_result.kind == $past(
      o_result.kind
  ));

  // A group ends on tap 31, on the last edge tap of a rake symbol or, for a wide symbol, on tap 127
  a_result_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (!o_result.last || o_result.tap == BLOCK_LAST || o_result.tap == RAKE_LAST
                 || o_result.tap == WIDE_LAST) &&
                (o_result.tap != WIDE_LAST || o_result.last) &&
                (o_result.kind == BANK_PREAMBLE || o_result.tap <= BLOCK_LAST));

  // Abort leaves nothing to read
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |=> !o_valid && !reading_r && pending_r == '0 && o_burst_ready && !o_error);

  // Nothing leaves out of reset
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_burst_ready);
`endif

endmodule
