// Receiver demodulator

module al_rx_demod
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
  import al_rx_demod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Window configuration, stable while the window is open
    input logic        [SCR_W-1:0] i_scr_seed,
    input sym_len_e                i_sym_len,
    input burst_mode_e             i_burst_mode,

    // ADC words as the bank takes them
    input logic                      i_word_valid,
    input logic [SAMPLE_INDEX_W-1:0] i_word_index,

    // Channel estimate
    input logic                 i_cir_valid,
    input logic [CIR_TAP_W-1:0] i_cir_tap,
    input cir_t                 i_cir,

    // Candidate PHR symbol 0 of each preamble symbol in the SFD search
    input logic                      i_cand_valid,
    input logic [SAMPLE_INDEX_W-1:0] i_cand_start,

    // SFD found
    input logic                              i_sfd_valid,
    input logic        [ SAMPLE_INDEX_W-1:0] i_sfd_start,
    input logic        [     PHASE_IN_W-1:0] i_sfd_phase,
    input logic signed [CARRIER_PHASE_W-1:0] i_sfd_cfo,
    input logic        [      CIR_TAP_W-1:0] i_sfd_fp_tap,
    input logic signed [     DRIFT_IN_W-1:0] i_sfd_drift,
    input logic signed [    TIMING_IN_W-1:0] i_sfd_timing,

    // Correlator bank
    output logic         o_burst_valid,
    input  logic         i_burst_ready,
    output bank_burst_t  o_burst,
    input  logic         i_bank_valid,
    input  bank_result_t i_bank,

    // Decode path
    output logic                               o_pair_valid,
    output soft_pair_t                         o_pair,
    input  logic                               i_phr_valid,
    input  logic                               i_phr_ok,
    input  logic       [RX_SECTION_BITS_W-1:0] i_phr_payload_bits,

    // Window control
    output logic o_phr_end,
    output logic o_air_end,
    output logic o_busy,
    output logic o_error
);

  localparam int INFO_PTR_W = $clog2(INFO_DEPTH);
  localparam int INFO_COUNT_W = $clog2(INFO_DEPTH + 1);

  typedef logic [RX_SECTION_BITS_W-1:0] count_t;
  typedef logic [SAMPLE_INDEX_W-1:0] index_t;
  typedef logic [BANK_SYMBOL_W-1:0] number_t;
  typedef logic [INFO_PTR_W-1:0] info_ptr_t;
  typedef logic [INFO_COUNT_W-1:0] info_count_t;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SEARCH = 3'd1,
    ST_DATA   = 3'd2,
    ST_TAIL   = 3'd3,
    ST_DONE   = 3'd4
  } state_e;

  localparam count_t PHR_COUNT = count_t'(PHR_DATA_SYMBOLS);
  localparam count_t PHR_LAST = count_t'(PHR_DATA_SYMBOLS - 1);
  localparam info_count_t INFO_FULL = info_count_t'(INFO_DEPTH);
  localparam index_t LONG_STEP = index_t'(LONG_SYMBOL_SAMPLES);
  localparam index_t SHORT_STEP = index_t'(SHORT_SYMBOL_SAMPLES);
  localparam index_t LAST_LANE = index_t'(ADC_LANES - 1);
  localparam index_t PEAK_OFFSET = index_t'(PULSE_PEAK_SAMPLES + 1);
  localparam index_t HOLD_LEAD = index_t'(16);

  state_e state_r;
  state_e state_nxt;

  // SFD search and claim
  logic cand_pending_r;
  logic cand_pending_nxt;
  index_t cand_start_r;
  number_t last_cand_r;
  number_t claimed_r;
  logic claim_wait_r;
  logic claim_wait_nxt;
  logic held_valid_r;
  logic held_valid_nxt;
  number_t held_number_r;
  logic [PHASE_IN_W-1:0] init_phase_r;
  logic signed [CARRIER_PHASE_W-1:0] init_cfo_r;
  logic signed [DRIFT_IN_W-1:0] init_drift_r;
  logic signed [TIMING_IN_W-1:0] init_timing_r;
  logic signed [TIMING_IN_W-1:0] timing_limited;
  index_t end_long_r;
  index_t phr_hold_r;
  index_t end_short_r;

  // Symbols issued
  number_t desc_number_r;
  index_t last_start_r;
  logic last_long_r;
  count_t issued_r;
  count_t issued_nxt;
  index_t phr_last_start_r;

  // Frame length and end
  logic total_known_r;
  logic total_known_nxt;
  count_t total_r;
  count_t total_nxt;
  logic end_known_r;
  logic end_known_nxt;
  index_t end_sample_r;
  index_t end_sample_nxt;
  logic air_end_r;
  logic air_end_nxt;
  logic last_issue_r;
  logic last_issue_nxt;
  logic phr_issue_r;
  logic phr_end_armed_r;
  logic phr_end_armed_nxt;
  index_t phr_end_sample_r;
  logic phr_end_r;
  logic phr_end_nxt;

  // Symbols processed and pairs given
  count_t started_r;
  count_t pair_index_r;
  logic pairs_open_r;
  logic pairs_open_nxt;
  logic error_r;
  logic error_nxt;

  // Descriptors waiting for their results
  sym_info_t info_r[INFO_DEPTH];
  info_ptr_t info_write_r;
  info_ptr_t info_read_r;
  info_count_t info_count_r;
  sym_info_t info_head;

  rake_sums_t half0_r;
  number_t half0_number_r;

  // Issue
  logic req_valid;
  logic req_ready;
  logic req_candidate;
  logic req_data;
  logic req_fire;
  logic req_long;
  logic req_hop;
  index_t req_start;
  index_t data_start;
  slip_e data_slip;
  logic issue_stop;
  logic slip_take;
  sym_info_t push_info;

  // Rake and post
  logic cir_ready;
  logic rake_valid;
  logic rake_half;
  number_t rake_number;
  rake_sums_t rake_sums;
  logic rake_fresh;
  logic rake_unready;
  logic complete;
  logic post_load;
  logic post_go;
  logic post_first;
  logic post_busy;
  logic post_pair_valid;
  logic signed [SOFT_W-1:0] post_g0;
  logic signed [SOFT_W-1:0] post_g1;
  logic slip_req;
  logic slip_late;

  // SFD claim
  logic sfd_take;
  number_t claim_number;
  index_t claim_start;
  logic claim_complete_now;
  logic claim_held;
  logic cand_load;
  logic cand_claimed_now;
  logic data_complete;

  logic pop;
  logic push;
  logic phr_take;
  logic word_reaches_end;
  index_t end_distance;
  logic word_reaches_phr_end;
  index_t phr_end_distance;
  logic cand_accept;
  logic pair_allowed;

  al_rx_demod_bursts u_bursts (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_seed       (i_scr_seed),
      .i_burst_mode (i_burst_mode),
      .i_req_valid  (req_valid),
      .o_req_ready  (req_ready),
      .i_req_start  (req_start),
      .i_req_long   (req_long),
      .i_req_reseed (req_candidate),
      .o_req_hop    (req_hop),
      .o_burst_valid(o_burst_valid),
      .i_burst_ready(i_burst_ready),
      .o_burst      (o_burst)
  );

  al_rx_demod_rake u_rake (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_cir_valid (i_cir_valid),
      .i_cir_tap   (i_cir_tap),
      .i_cir       (i_cir),
      .o_cir_ready (cir_ready),
      .i_bank_valid(i_bank_valid),
      .i_bank      (i_bank),
      .o_valid     (rake_valid),
      .o_half      (rake_half),
      .o_number    (rake_number),
      .o_sums      (rake_sums),
      .o_fresh     (rake_fresh),
      .o_unready   (rake_unready)
  );

  al_rx_demod_post u_post (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_abort        (i_abort),
      .i_burst_mode   (i_burst_mode),
      .i_load         (post_load),
      .i_sums         ({rake_sums, half0_r}),
      .i_long         (info_head.long_symbol),
      .i_hop          (info_head.hop),
      .i_slip         (info_head.slip),
      .i_new_weights  (rake_fresh),
      .i_go           (post_go),
      .i_first        (post_first),
      .i_payload_first(started_r == PHR_COUNT),
      .i_init_phase   (init_phase_r),
      .i_init_cfo     (init_cfo_r),
      .i_init_drift   (init_drift_r),
      .i_init_timing  (init_timing_r),
      .o_busy         (post_busy),
      .o_pair_valid   (post_pair_valid),
      .o_g0           (post_g0),
      .o_g1           (post_g1),
      .o_slip_req     (slip_req),
      .o_slip_late    (slip_late),
      .i_slip_take    (slip_take)
  );

  // Place the next data symbol on the grid, with any pending slip
  assign data_slip = slip_req ? (slip_late ? SLIP_LATE : SLIP_EARLY) : SLIP_NONE;
  always_comb begin
    data_start = last_start_r + (last_long_r ? LONG_STEP : SHORT_STEP);
    if (data_slip == SLIP_LATE) data_start = data_start + 1'b1;
    if (data_slip == SLIP_EARLY) data_start = data_start - 1'b1;
  end

  // Choose the request: a candidate first, then the frame's data symbols
  assign issue_stop = total_known_r && (issued_r >= total_r);
  assign req_candidate = cand_pending_r;
  assign req_data = (state_r == ST_DATA) && !cand_pending_r && !issue_stop;
  assign req_valid = (req_candidate || req_data) && (info_count_r != INFO_FULL) && !i_abort;
  assign req_fire = req_valid && req_ready;
  assign req_start = req_candidate ? cand_start_r : data_start;
  assign req_long = req_candidate || (issued_r < PHR_COUNT) || (i_sym_len == SYM_512);
  assign slip_take = req_fire && !req_candidate && slip_req;

  assign push = req_fire;
  assign push_info = '{
          number: desc_number_r,
          candidate: req_candidate,
          long_symbol: req_long,
          hop: req_hop,
          slip: req_candidate ? SLIP_NONE : data_slip
      };

  // Complete a descriptor with its second half
  assign info_head = info_r[info_read_r];
  assign complete = rake_valid && rake_half;
  assign pop = complete && (info_count_r != '0);
  assign data_complete = pop && !info_head.candidate;

  // Take candidates until the SFD is found
  assign cand_accept = i_cand_valid && (state_r == ST_IDLE || state_r == ST_SEARCH) && !i_abort;

  // Let the SFD claim the last candidate requested
  assign sfd_take = i_sfd_valid && (state_r == ST_SEARCH) && !i_abort;
  assign claim_number = cand_pending_r ? desc_number_r : last_cand_r;
  assign claim_start = cand_pending_r ? cand_start_r : last_start_r;
  assign claim_complete_now = pop && info_head.candidate && (info_head.number == claim_number);
  assign claim_held = held_valid_r && (held_number_r == claim_number);
  assign cand_claimed_now = pop && info_head.candidate && (state_r == ST_DATA) && claim_wait_r
      && (info_head.number == claimed_r);
  assign cand_load = pop && info_head.candidate && ((state_r == ST_SEARCH) || cand_claimed_now);

  assign post_load = (cand_load || (data_complete && state_r != ST_SEARCH)) && !i_abort;
  assign post_first = sfd_take || cand_claimed_now;
  assign post_go = ((sfd_take && (claim_held || claim_complete_now)) || cand_claimed_now
                   || (data_complete && state_r != ST_SEARCH)) && !i_abort;

  // Take the PHR outcome, and watch the words for the frame's end
  assign phr_take = i_phr_valid && (state_r == ST_DATA || state_r == ST_TAIL) && !i_abort;
  assign end_distance = i_word_index + LAST_LANE - end_sample_r;
  assign word_reaches_end = i_word_valid && ($signed(end_distance) >= 0);
  assign phr_end_distance = i_word_index + LAST_LANE - phr_end_sample_r;
  assign word_reaches_phr_end = i_word_valid && ($signed(phr_end_distance) >= 0);

  always_comb begin
    state_nxt = state_r;
    cand_pending_nxt = cand_pending_r;
    claim_wait_nxt = claim_wait_r;
    held_valid_nxt = held_valid_r;
    issued_nxt = issued_r;
    total_known_nxt = total_known_r;
    total_nxt = total_r;
    end_known_nxt = end_known_r;
    end_sample_nxt = end_sample_r;
    air_end_nxt = 1'b0;
    last_issue_nxt = 1'b0;
    phr_end_armed_nxt = phr_end_armed_r;
    phr_end_nxt = 1'b0;
    pairs_open_nxt = pairs_open_r;
    error_nxt = error_r;

    // Queue candidate requests during the search
    if (req_fire && req_candidate) cand_pending_nxt = 1'b0;
    if (cand_accept) begin
      cand_pending_nxt = 1'b1;
      state_nxt = ST_SEARCH;
      if (cand_pending_r && !req_fire) error_nxt = 1'b1;
    end

    // Hold candidates that complete in the search for a claim
    if (cand_load) held_valid_nxt = 1'b1;

    // Start on the claimed candidate now or when it completes
    if (sfd_take) begin
      state_nxt = ST_DATA;
      pairs_open_nxt = 1'b1;
      claim_wait_nxt = !(claim_held || claim_complete_now);
      if (claim_start != i_sfd_start) error_nxt = 1'b1;
    end
    if (cand_claimed_now) claim_wait_nxt = 1'b0;

    // Count the frame's symbols from the candidate
    if (req_fire) issued_nxt = req_candidate ? count_t'(1) : issued_r + 1'b1;

    // Take the frame length from the PHR
    if (phr_take) begin
      if (!i_phr_ok) begin
        state_nxt = ST_DONE;
        pairs_open_nxt = 1'b0;
      end else begin
        total_known_nxt = 1'b1;
        total_nxt = PHR_COUNT + i_phr_payload_bits;
        if (i_phr_payload_bits == '0) begin
          end_known_nxt  = 1'b1;
          end_sample_nxt = phr_last_start_r + end_long_r;
        end else if (issued_r >= PHR_COUNT + i_phr_payload_bits) begin
          error_nxt = 1'b1;
        end
      end
    end

    // Note the last symbol's end in the cycle after it is issued, from its registered start
    last_issue_nxt = req_fire && !req_candidate && total_known_r && issued_r == total_r - 1'b1;
    if (last_issue_r) begin
      end_known_nxt = 1'b1;
      end_sample_nxt = last_start_r + (last_long_r ? end_long_r : end_short_r);
    end

    // Tell the control once the grid passes eight chips before the end of the PHR's last symbol.
    // Those are guard chips at every burst position. The path can sit up to two samples off the
    // first-path tap on the grid (tap rounding and the timing offset), and the front passes a
    // sample on up to five cycles after its ADC word, so a lead of four chips could bring the
    // event more than four cycles after the word that holds the PHR's last chip.
    if (phr_issue_r) phr_end_armed_nxt = 1'b1;
    if (phr_end_armed_r && word_reaches_phr_end) begin
      phr_end_armed_nxt = 1'b0;
      phr_end_nxt = 1'b1;
    end
    if (phr_take && !i_phr_ok) begin
      phr_end_armed_nxt = 1'b0;
      phr_end_nxt = 1'b0;
    end

    // Stop issuing, then tell the control when the grid passes the end
    if (state_r == ST_DATA && issue_stop && end_known_r) state_nxt = ST_TAIL;
    if (state_r == ST_TAIL && word_reaches_end) begin
      air_end_nxt = 1'b1;
      state_nxt   = ST_DONE;
    end

    // Flag protocol faults
    if (rake_unready) error_nxt = 1'b1;
    if (complete && info_count_r == '0) error_nxt = 1'b1;
    if (pop && (info_head.number != rake_number || half0_number_r != rake_number)) error_nxt = 1'b1;
    if (post_load && post_busy) error_nxt = 1'b1;

    if (i_abort) begin
      state_nxt = ST_IDLE;
      cand_pending_nxt = 1'b0;
      claim_wait_nxt = 1'b0;
      held_valid_nxt = 1'b0;
      issued_nxt = '0;
      total_known_nxt = 1'b0;
      end_known_nxt = 1'b0;
      air_end_nxt = 1'b0;
      last_issue_nxt = 1'b0;
      phr_end_armed_nxt = 1'b0;
      phr_end_nxt = 1'b0;
      pairs_open_nxt = 1'b0;
      error_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      cand_pending_r <= 1'b0;
      claim_wait_r <= 1'b0;
      held_valid_r <= 1'b0;
      issued_r <= '0;
      total_known_r <= 1'b0;
      total_r <= '0;
      end_known_r <= 1'b0;
      end_sample_r <= '0;
      air_end_r <= 1'b0;
      last_issue_r <= 1'b0;
      phr_issue_r <= 1'b0;
      phr_end_armed_r <= 1'b0;
      phr_end_r <= 1'b0;
      pairs_open_r <= 1'b0;
      error_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      cand_pending_r <= cand_pending_nxt;
      claim_wait_r <= claim_wait_nxt;
      held_valid_r <= held_valid_nxt;
      issued_r <= issued_nxt;
      total_known_r <= total_known_nxt;
      total_r <= total_nxt;
      end_known_r <= end_known_nxt;
      end_sample_r <= end_sample_nxt;
      air_end_r <= air_end_nxt;
      last_issue_r <= last_issue_nxt;
      phr_issue_r <= req_fire && !req_candidate && issued_r == PHR_LAST && !i_abort;
      phr_end_armed_r <= phr_end_armed_nxt;
      phr_end_r <= phr_end_nxt;
      pairs_open_r <= pairs_open_nxt;
      error_r <= error_nxt;
    end
  end

  // Number descriptors as the bank does, from reset or abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) desc_number_r <= '0;
    else if (req_fire) desc_number_r <= desc_number_r + 1'b1;
  end

  // Limit the handed-over timing offset to one sample
  always_comb begin
    timing_limited = i_sfd_timing;
    if (i_sfd_timing > TIMING_IN_ONE) timing_limited = TIMING_IN_ONE;
    if (i_sfd_timing < -TIMING_IN_ONE) timing_limited = -TIMING_IN_ONE;
  end

  // Keep the grid of the symbols issued, and the SFD's values
  always_ff @(posedge i_clk) begin
    if (req_fire) begin
      last_start_r <= req_start;
      last_long_r  <= req_long;
      if (req_candidate) last_cand_r <= desc_number_r;
      if (!req_candidate && issued_r == PHR_LAST) phr_last_start_r <= req_start;
    end
    if (cand_accept) cand_start_r <= i_cand_start;
    if (sfd_take) begin
      claimed_r <= claim_number;
      init_phase_r <= i_sfd_phase;
      init_cfo_r <= i_sfd_cfo;
      init_drift_r <= i_sfd_drift;
      init_timing_r <= timing_limited;
      end_long_r <= LONG_STEP + index_t'(i_sfd_fp_tap) - PEAK_OFFSET;
      phr_hold_r <= LONG_STEP + index_t'(i_sfd_fp_tap) - PEAK_OFFSET - HOLD_LEAD;
      end_short_r <= SHORT_STEP + index_t'(i_sfd_fp_tap) - PEAK_OFFSET;
    end
    if (phr_issue_r) phr_end_sample_r <= phr_last_start_r + phr_hold_r;
    if (cand_load) held_number_r <= info_head.number;
  end

  // Hold half 0 sums for their second half
  always_ff @(posedge i_clk) begin
    if (rake_valid && !rake_half) begin
      half0_r <= rake_sums;
      half0_number_r <= rake_number;
    end
  end

  // Move the descriptor FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      info_write_r <= '0;
      info_read_r  <= '0;
      info_count_r <= '0;
    end else begin
      if (push) info_write_r <= info_write_r + 1'b1;
      if (pop) info_read_r <= info_read_r + 1'b1;
      info_count_r <= info_count_r + info_count_t'(push) - info_count_t'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) info_r[info_write_r] <= push_info;
  end

  // Count symbols started and pairs given from PHR symbol 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      started_r <= '0;
      pair_index_r <= '0;
    end else begin
      if (post_go) started_r <= post_first ? count_t'(1) : started_r + 1'b1;
      if (post_pair_valid && pairs_open_r) pair_index_r <= pair_index_r + 1'b1;
    end
  end

  // Drop pairs beyond the frame
  assign pair_allowed = pairs_open_r && (!total_known_r || pair_index_r < total_r);
  assign o_pair_valid = post_pair_valid && pair_allowed;
  assign o_pair.g0 = post_g0;
  assign o_pair.g1 = post_g1;
  assign o_pair.last = (pair_index_r == PHR_LAST)
      || (total_known_r && pair_index_r == total_r - 1'b1);

  assign o_phr_end = phr_end_r;
  assign o_air_end = air_end_r;
  assign o_busy = (state_r != ST_IDLE);
  assign o_error = error_r;

`ifndef SYNTHESIS
  // Descriptor FIFO bounds
  a_info_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push |-> info_count_r != INFO_FULL || pop);
  a_info_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   complete |-> info_count_r != '0);
  a_info_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   info_write_r - info_read_r == info_ptr_t'(info_count_r));

  // Results come in descriptor order, both halves of a descriptor together
  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   pop |-> info_head.number == rake_number && half0_number_r == rake_number);

  // The post stage takes one symbol at a time
  a_post_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) post_load |-> !post_busy);

  // One candidate waits at most, and the SFD claims the one given last
  a_cand_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   cand_accept |-> !cand_pending_r || req_fire);
  a_claim_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sfd_take |-> claim_start == i_sfd_start);
  a_sfd_after_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   i_sfd_valid |-> state_r == ST_SEARCH);

  // Pairs stay within the frame, and the end is told once
  a_pair_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pair_valid && total_known_r |-> pair_index_r < total_r);
  a_air_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_air_end |=> !o_air_end);
  a_phr_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phr_end |=> !o_phr_end);
  a_phr_end_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_air_end |-> !phr_end_armed_r);
  a_payload_not_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   phr_take && i_phr_ok && i_phr_payload_bits != '0
                   |-> issued_r < PHR_COUNT + i_phr_payload_bits);

  // Burst requests only with a channel estimate
  a_cir_before_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_fire |-> cir_ready);
`endif

endmodule
