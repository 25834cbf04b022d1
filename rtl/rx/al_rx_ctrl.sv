// Receive window control

module al_rx_ctrl
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    localparam int WINDOW_PHASE_W = 3,
    localparam int SYMBOL_W = SAMPLE_INDEX_W - 9,
    localparam int STATUS_W = 3,
    localparam int PEAK_W = 16,
    localparam int CORRECTIONS_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // System time and the transmitter's enable
    input logic [TIME_W-1:0] i_time,
    input logic              i_tx_en,

    // Commands and the values taken at start
    input logic                     i_start,
    input logic                     i_start_at,
    input logic [       TIME_W-1:0] i_start_time,
    input logic [ RX_TIMEOUT_W-1:0] i_timeout,
    input logic [    RX_LEAD_W-1:0] i_lead,
    input logic [       ANTD_W-1:0] i_antd,
    input logic                     i_buffer,
    input logic [ACQ_SYMBOLS_W-1:0] i_acq_symbols,
    input logic                     i_stop,

    // Window state
    output logic                      o_busy,
    output logic [WINDOW_PHASE_W-1:0] o_phase,
    output logic                      o_rx_en,
    output logic [        TIME_W-1:0] o_open_time,
    output logic                      o_unit_abort,

    // Words leaving the front
    input logic                      i_word_valid,
    input logic [SAMPLE_INDEX_W-1:0] i_word_index,

    // Signal-processing events
    input logic                              i_lock,
    input logic        [       SYMBOL_W-1:0] i_lock_detect_symbol,
    input logic                              i_lost,
    input logic                              i_sfd,
    input logic        [         TIME_W-1:0] i_sfd_arrival,
    input logic        [     BANK_TAP_W-1:0] i_sfd_fp_index,
    input logic        [         PEAK_W-1:0] i_sfd_peak,
    input logic signed [CARRIER_PHASE_W-1:0] i_sfd_cfo,
    input logic                              i_phr,
    input logic                              i_phr_ok,
    input logic        [     PSDU_LEN_W-1:0] i_phr_psdu_len,
    input logic                              i_phr_end,
    input logic                              i_air_end,
    input logic                              i_done,
    input logic                              i_done_crc_ok,
    input logic        [  CORRECTIONS_W-1:0] i_done_corrections,
    input logic                              i_done_poll,

    // Record of the ended window
    output logic                              o_rec_write,
    output logic        [       STATUS_W-1:0] o_rec_status,
    output logic                              o_rec_buffer,
    output logic                              o_rec_held,
    output logic                              o_rec_poll,
    output logic        [     PSDU_LEN_W-1:0] o_rec_psdu_len,
    output logic        [         TIME_W-1:0] o_rec_timestamp,
    output logic        [     BANK_TAP_W-1:0] o_rec_fp_index,
    output logic        [         PEAK_W-1:0] o_rec_peak,
    output logic signed [CARRIER_PHASE_W-1:0] o_rec_cfo,
    output logic        [  CORRECTIONS_W-1:0] o_rec_corrections,

    // Outcome of the ended window, in the cycle of its record
    output poll_event_t o_poll
);

  typedef enum logic [WINDOW_PHASE_W-1:0] {
    PHASE_IDLE    = 3'd0,
    PHASE_PENDING = 3'd1,
    PHASE_LEAD    = 3'd2,
    PHASE_SEARCH  = 3'd3,
    PHASE_SFD     = 3'd4,
    PHASE_DATA    = 3'd5,
    PHASE_DECODE  = 3'd6
  } window_phase_e;

  // Start pipeline and time arithmetic
  // The first rise decision is made START_LATENCY - 1 cycles after the start command's data
  // phase, once the reference times below are registered. The compares read the system time
  // registered once more, so the timeout's reference is set three cycles ahead. The rise and
  // open compares are registered as well, so their references are set four cycles ahead.
  localparam int START_LATENCY = 5;
  localparam int SETUP_W = 2;
  localparam logic [SETUP_W-1:0] SETUP_READY = 2'd2;
  localparam int LEAD_UNITS_W = RX_LEAD_W + 8;
  localparam logic [TIME_W-1:0] NOW_UNITS = TIME_W'(unsigned'(START_LATENCY * UNITS_PER_CYCLE));
  localparam logic [TIME_W-1:0] LOOKAHEAD_UNITS = TIME_W'(unsigned'(3 * UNITS_PER_CYCLE));
  localparam logic [TIME_W-1:0] HIT_LOOKAHEAD_UNITS = TIME_W'(unsigned'(4 * UNITS_PER_CYCLE));
  localparam int UNITS_SHIFT_HIGH = 6;
  localparam int UNITS_SHIFT_LOW = 4;
  localparam int CLOSE_LOW_W = TIME_W / 2;
  localparam int CLOSE_HIGH_W = TIME_W - CLOSE_LOW_W;

  // SFD limit in window samples, 1016 = 1024 - 8
  localparam logic [SYMBOL_W-1:0] SFD_LIMIT = SYMBOL_W'(unsigned'(SFD_LIMIT_SYMBOLS));
  localparam int SYMBOL_SHIFT_HIGH = 10;
  localparam int SYMBOL_SHIFT_LOW = 3;
  localparam logic [SAMPLE_INDEX_W-1:0] LAST_LANE = SAMPLE_INDEX_W'(unsigned'(ADC_LANES - 1));

  // At or past a reference time, within half the 40-bit range
  localparam logic [TIME_W-1:0] TIME_HALF = TIME_W'(1) << (TIME_W - 1);
  function automatic logic reached(logic [TIME_W-1:0] now, logic [TIME_W-1:0] reference);
    return TIME_W'(now - reference) < TIME_HALF;
  endfunction

  window_phase_e                       phase_r;
  window_phase_e                       phase_nxt;
  logic                                rx_en_r;
  logic                                rx_en_nxt;
  logic                                end_r;
  logic                                end_nxt;
  rx_status_e                          status_r;
  rx_status_e                          status_nxt;
  logic          [        SETUP_W-1:0] setup_r;
  logic                                ready;

  // Reference times, datapath only
  logic          [         TIME_W-1:0] time_r;
  logic          [         TIME_W-1:0] now_r;
  logic          [   LEAD_UNITS_W-1:0] lead_units;
  logic          [   LEAD_UNITS_W-1:0] lead_units_r;
  logic          [   LEAD_UNITS_W-1:0] lead_ahead_r;
  logic          [         TIME_W-1:0] timeout_units_r;
  logic          [         TIME_W-1:0] open_time_r;
  logic          [         TIME_W-1:0] rise_ref_r;
  logic          [         TIME_W-1:0] open_ref_r;
  logic          [         TIME_W-1:0] close_ref_r;
  logic          [      CLOSE_LOW_W:0] close_low_r;
  logic          [   CLOSE_HIGH_W-1:0] open_high_r;
  logic          [   CLOSE_HIGH_W-1:0] timeout_high_r;
  logic                                rise_hit_r;
  logic                                open_hit_r;
  logic                                close_hit;

  // SFD limit
  logic          [       SYMBOL_W-1:0] limit_span_r;
  logic          [       SYMBOL_W-1:0] limit_symbol_r;
  logic          [ SAMPLE_INDEX_W-1:0] limit_index_r;
  logic          [                1:0] limit_stage_r;
  logic          [                1:0] limit_stage_nxt;
  logic                                limit_hit;

  // Window results
  logic                                buffer_r;
  logic          [     PSDU_LEN_W-1:0] psdu_len_r;
  logic          [         TIME_W-1:0] timestamp_r;
  logic          [         TIME_W-1:0] timestamp_nxt;
  logic          [     BANK_TAP_W-1:0] fp_index_r;
  logic          [         PEAK_W-1:0] peak_r;
  logic signed   [CARRIER_PHASE_W-1:0] cfo_r;
  logic signed   [CARRIER_PHASE_W-1:0] cfo_nxt;
  logic                                poll_r;
  logic                                poll_nxt;
  poll_event_t                         poll_event_r;
  logic          [  CORRECTIONS_W-1:0] corrections_r;
  logic                                take_lock;
  logic                                take_sfd;
  logic                                take_phr;
  logic                                take_done;

  // PHR outcome against the PHR's last chip, and a transmitter request held in between
  logic                                phr_end_seen_r;
  logic                                phr_decided_r;
  logic                                phr_only_r;
  logic                                tx_held_r;
  logic                                tx_held_nxt;
  logic                                phr_passed;
  logic                                phr_only_now;
  logic                                payload_now;
  logic                                phr_gap;

  // Decisions of the current cycle
  assign ready = phase_r == PHASE_PENDING && setup_r == SETUP_READY;
  assign close_hit = reached(time_r, close_ref_r);
  assign limit_hit = limit_stage_r == 2'd2 && i_word_valid && i_word_index >= limit_index_r;

  // The PHR's last chip is taken, and the PHR is decided
  assign phr_passed = phr_end_seen_r || i_phr_end;
  assign phr_only_now = i_phr && i_phr_ok && i_phr_psdu_len == '0;
  assign payload_now = i_phr && i_phr_ok && i_phr_psdu_len != '0;
  assign phr_gap = phr_passed && !phr_decided_r;
  assign tx_held_nxt = phase_r == PHASE_DATA && !i_phr && !i_done && !i_stop && !i_air_end
      && (tx_held_r || (i_tx_en && phr_gap));

  // Window phases, own outcome first, then a stop, then the transmitter
  always_comb begin
    phase_nxt = phase_r;
    rx_en_nxt = rx_en_r;
    end_nxt = 1'b0;
    status_nxt = status_r;

    case (phase_r)
      PHASE_IDLE: begin
        if (i_start) begin
          phase_nxt = PHASE_PENDING;
        end
      end

      PHASE_PENDING: begin
        if (i_stop) begin
          end_nxt = 1'b1;
          status_nxt = RX_ABORTED;
        end else if (ready && rise_hit_r) begin
          if (i_tx_en) begin
            end_nxt = 1'b1;
            status_nxt = RX_BLOCKED;
          end else begin
            rx_en_nxt = 1'b1;
            phase_nxt = open_hit_r ? PHASE_SEARCH : PHASE_LEAD;
          end
        end
      end

      PHASE_LEAD, PHASE_SEARCH: begin
        if (close_hit && !take_lock) begin
          end_nxt = 1'b1;
          status_nxt = RX_TIMEOUT;
        end else if (i_stop) begin
          end_nxt = 1'b1;
          status_nxt = RX_ABORTED;
        end else if (i_tx_en) begin
          end_nxt = 1'b1;
          status_nxt = RX_BLOCKED;
        end else if (take_lock) begin
          phase_nxt = PHASE_SFD;
        end else if (open_hit_r) begin
          phase_nxt = PHASE_SEARCH;
        end
      end

      PHASE_SFD: begin
        if (!i_sfd && (limit_hit || i_lost)) begin
          end_nxt = 1'b1;
          status_nxt = RX_SFD_TIMEOUT;
        end else if (i_stop) begin
          end_nxt = 1'b1;
          status_nxt = RX_ABORTED;
        end else if (i_tx_en) begin
          end_nxt = 1'b1;
          status_nxt = RX_BLOCKED;
        end else if (i_sfd) begin
          phase_nxt = PHASE_DATA;
        end
      end

      // The control learns that a frame has no payload only from its PHR, so o_rx_en falls with
      // that decision. A transmitter request after the PHR's last chip is held until the PHR
      // tells whether a payload follows.
      PHASE_DATA: begin
        if (i_phr && !i_phr_ok) begin
          end_nxt = 1'b1;
          status_nxt = RX_PHR_ERROR;
        end else if (i_done) begin
          end_nxt = 1'b1;
          status_nxt = i_done_crc_ok ? RX_OK : RX_CRC_ERROR;
        end else if (i_stop) begin
          end_nxt = 1'b1;
          status_nxt = RX_ABORTED;
        end else if (i_air_end || phr_only_now) begin
          rx_en_nxt = 1'b0;
          phase_nxt = PHASE_DECODE;
        end else if (payload_now && (tx_held_r || i_tx_en)) begin
          end_nxt = 1'b1;
          status_nxt = RX_BLOCKED;
        end else if (i_tx_en && !phr_gap) begin
          end_nxt = 1'b1;
          status_nxt = RX_BLOCKED;
        end
      end

      PHASE_DECODE: begin
        if (i_done) begin
          end_nxt = 1'b1;
          status_nxt = i_done_crc_ok ? RX_OK : RX_CRC_ERROR;
        end else if (i_stop) begin
          end_nxt = 1'b1;
          status_nxt = RX_ABORTED;
        end
      end

      default: ;
    endcase

    if (end_nxt) begin
      phase_nxt = PHASE_IDLE;
      rx_en_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_IDLE;
      rx_en_r <= 1'b0;
      end_r <= 1'b0;
      status_r <= RX_OK;
      setup_r <= '0;
      tx_held_r <= 1'b0;
    end else begin
      phase_r  <= phase_nxt;
      rx_en_r  <= rx_en_nxt;
      end_r    <= end_nxt;
      status_r <= status_nxt;
      tx_held_r <= tx_held_nxt;
      if (phase_r == PHASE_IDLE) begin
        setup_r <= '0;
      end else if (setup_r != SETUP_READY) begin
        setup_r <= setup_r + 1'b1;
      end
    end
  end

  // Reference times, registered in the setup cycles
  // Sampling starts at T_open, and o_rx_en rises in the first cycle whose time plus the lead is
  // at or past it. Each decision looks one cycle ahead, so the outputs switch in the cycle named.
  // The rise reference is formed from the start's own values, so its registered compare is ready
  // for the first decision. The open reference of an immediate window is a cycle later, and there
  // T_open is reached at the first decision exactly when the lead is 0. The timeout reference is
  // added in two halves over two cycles, because it is first compared in LEAD, a cycle after the
  // rise decision.
  assign lead_units = (LEAD_UNITS_W'(i_lead) << UNITS_SHIFT_HIGH) + (LEAD_UNITS_W'(i_lead) << UNITS_SHIFT_LOW);

  always_ff @(posedge i_clk) begin
    time_r <= i_time;
    if (phase_r == PHASE_IDLE && i_start) begin
      now_r <= i_time + NOW_UNITS;
    end
    lead_units_r <= lead_units;
    lead_ahead_r <= lead_units + LEAD_UNITS_W'(HIT_LOOKAHEAD_UNITS);
    timeout_units_r <= TIME_W'(i_timeout) - LOOKAHEAD_UNITS;
    open_time_r <= i_start_at ? i_start_time : now_r + TIME_W'(lead_units_r);
    rise_ref_r <= i_start_at ? i_start_time - TIME_W'(lead_ahead_r) : now_r - HIT_LOOKAHEAD_UNITS;
    open_ref_r <= (i_start_at ? i_start_time : open_time_r) - HIT_LOOKAHEAD_UNITS;
    rise_hit_r <= reached(time_r, rise_ref_r);
    if (!i_start_at && setup_r == SETUP_W'(1)) begin
      open_hit_r <= i_lead == '0;
    end else begin
      open_hit_r <= reached(time_r, open_ref_r);
    end
    close_low_r <= (CLOSE_LOW_W + 1)'(open_time_r[CLOSE_LOW_W-1:0])
        + (CLOSE_LOW_W + 1)'(timeout_units_r[CLOSE_LOW_W-1:0]);
    open_high_r <= open_time_r[TIME_W-1:CLOSE_LOW_W];
    timeout_high_r <= timeout_units_r[TIME_W-1:CLOSE_LOW_W];
    close_ref_r <= {
      open_high_r + timeout_high_r + CLOSE_HIGH_W'(close_low_r[CLOSE_LOW_W]),
      close_low_r[CLOSE_LOW_W-1:0]
    };
  end

  // Follow the PHR in the data phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || phase_r == PHASE_IDLE) begin
      phr_end_seen_r <= 1'b0;
      phr_decided_r <= 1'b0;
      phr_only_r <= 1'b0;
    end else if (phase_r == PHASE_DATA) begin
      if (i_phr_end) begin
        phr_end_seen_r <= 1'b1;
      end
      if (i_phr) begin
        phr_decided_r <= 1'b1;
      end
      if (phr_only_now) begin
        phr_only_r <= 1'b1;
      end
    end
  end

  // SFD limit from the end of the detecting integration
  assign take_lock = phase_r == PHASE_SEARCH && i_lock;

  always_comb begin
    limit_stage_nxt = limit_stage_r;
    if (take_lock) begin
      limit_stage_nxt = 2'd1;
    end else if (limit_stage_r == 2'd1) begin
      limit_stage_nxt = 2'd2;
    end
    if (phase_r == PHASE_IDLE) begin
      limit_stage_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_stage_r <= '0;
    end else begin
      limit_stage_r <= limit_stage_nxt;
    end
  end

  // Add N to the limit ahead of the lock, so the lock cycle adds only d
  always_ff @(posedge i_clk) begin
    limit_span_r <= SYMBOL_W'(i_acq_symbols) + SFD_LIMIT;
    if (take_lock) begin
      limit_symbol_r <= i_lock_detect_symbol + limit_span_r;
    end
    limit_index_r <= (SAMPLE_INDEX_W'(limit_symbol_r) << SYMBOL_SHIFT_HIGH)
        - (SAMPLE_INDEX_W'(limit_symbol_r) << SYMBOL_SHIFT_LOW) - LAST_LANE;
  end

  // Capture the results of the units
  assign take_sfd  = phase_r == PHASE_SFD && i_sfd;
  assign take_phr  = phase_r == PHASE_DATA && i_phr && i_phr_ok;
  assign take_done = (phase_r == PHASE_DATA || phase_r == PHASE_DECODE) && i_done;

  always_comb begin
    timestamp_nxt = timestamp_r;
    cfo_nxt = cfo_r;
    poll_nxt = poll_r;
    if (take_sfd) begin
      timestamp_nxt = i_sfd_arrival - TIME_W'(i_antd);
      cfo_nxt = i_sfd_cfo;
    end

    // A poll matches only in an OK record, and the decoders' end is the only way to one
    if (take_done) begin
      poll_nxt = i_done_poll && end_nxt && status_nxt == RX_OK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_r <= 1'b0;
      psdu_len_r <= '0;
      timestamp_r <= '0;
      fp_index_r <= '0;
      peak_r <= '0;
      cfo_r <= '0;
      corrections_r <= '0;
      poll_r <= 1'b0;
    end else if (phase_r == PHASE_IDLE && i_start) begin
      buffer_r <= i_buffer;
      psdu_len_r <= '0;
      timestamp_r <= '0;
      fp_index_r <= '0;
      peak_r <= '0;
      cfo_r <= '0;
      corrections_r <= '0;
      poll_r <= 1'b0;
    end else begin
      timestamp_r <= timestamp_nxt;
      cfo_r <= cfo_nxt;
      poll_r <= poll_nxt;
      if (take_sfd) begin
        fp_index_r <= i_sfd_fp_index;
        peak_r <= i_sfd_peak;
      end
      if (take_phr) begin
        psdu_len_r <= i_phr_psdu_len;
      end
      if (take_done) begin
        corrections_r <= i_done_corrections;
      end
    end
  end

  // Event port, loaded with the record's values in the cycle before the record is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !end_nxt) begin
      poll_event_r <= '0;
    end else begin
      poll_event_r <= '{valid: 1'b1, match: poll_nxt, timestamp: timestamp_nxt, cfo: cfo_nxt};
    end
  end

  assign o_busy = phase_r != PHASE_IDLE;
  assign o_phase = phase_r;
  assign o_rx_en = rx_en_r;
  assign o_open_time = open_time_r;
  assign o_unit_abort = end_r;

  assign o_rec_write = end_r;
  assign o_rec_status = status_r;
  assign o_rec_buffer = buffer_r;
  assign o_rec_held = status_r == RX_OK || status_r == RX_CRC_ERROR;
  assign o_rec_poll = poll_r;
  assign o_rec_psdu_len = psdu_len_r;
  assign o_rec_timestamp = timestamp_r;
  assign o_rec_fp_index = fp_index_r;
  assign o_rec_peak = peak_r;
  assign o_rec_cfo = cfo_r;
  assign o_rec_corrections = corrections_r;
  assign o_poll = poll_event_r;

`ifndef SYNTHESIS
  // A start meets an idle window
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> phase_r == PHASE_IDLE);

  // o_rx_en is high exactly in the receiving phases
  a_rx_en_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_en_r == (phase_r inside {
      PHASE_LEAD, PHASE_SEARCH, PHASE_SFD, PHASE_DATA}));

  // Every window ends in one record, and the units hear of it
  a_end_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_r |-> phase_r == PHASE_IDLE);
  a_end_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_r |=> !end_r);

  // Events come in their phase, or in the cycle the units are told to stop
  a_lock_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lock |-> phase_r == PHASE_SEARCH || end_r);
  a_sfd_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sfd || i_lost |-> phase_r == PHASE_SFD || end_r);
  a_phr_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_phr |-> phase_r == PHASE_DATA || end_r);
  a_air_end_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_air_end || i_phr_end
                   |-> phase_r == PHASE_DATA || end_r || (phase_r == PHASE_DECODE && phr_only_r));

  // A request is held only between the PHR's last chip and its decision, with o_rx_en high
  a_held_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tx_held_r |-> phase_r == PHASE_DATA && phr_end_seen_r && !phr_decided_r && rx_en_r);
  a_phr_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_phr && phase_r == PHASE_DATA |-> !phr_decided_r);
  a_done_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_done |-> phase_r inside {PHASE_DATA, PHASE_DECODE} || end_r);

  // The timeout reference is complete before its first compare
  a_close_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   phase_r inside {PHASE_LEAD, PHASE_SEARCH}
                   |-> close_ref_r == TIME_W'(open_time_r + timeout_units_r));

  // The registered compares are those of the open time, a cycle late
  a_rise_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ready |-> rise_hit_r == reached($past(time_r),
                                                   TIME_W'(open_time_r - TIME_W'(lead_units_r) - HIT_LOOKAHEAD_UNITS)));
  a_open_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ready || phase_r == PHASE_LEAD
                   |-> open_hit_r == reached($past(time_r), TIME_W'(open_time_r - HIT_LOOKAHEAD_UNITS)));

  // One event with every record, carrying its values, and nothing between records
  a_poll_with_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) poll_event_r.valid == end_r);
  a_poll_values :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   poll_event_r.valid |-> poll_event_r.match == poll_r
                   && poll_event_r.timestamp == timestamp_r && poll_event_r.cfo == cfo_r);
  a_poll_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !poll_event_r.valid |-> poll_event_r == '0);
  a_poll_quiet_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> poll_event_r == '0);

  // A match comes only with an OK record
  a_poll_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   poll_event_r.match |-> status_r == RX_OK);

  // The limit is counted only while the SFD is searched
  a_limit_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   phase_r == PHASE_SFD |-> limit_stage_r != '0);
`endif

endmodule
