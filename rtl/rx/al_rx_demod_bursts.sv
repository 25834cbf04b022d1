// Demodulator burst descriptors

module al_rx_demod_bursts
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
  import al_rx_demod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Window configuration
    input logic        [SCR_W-1:0] i_seed,
    input burst_mode_e             i_burst_mode,

    // One symbol per request
    input  logic                      i_req_valid,
    output logic                      o_req_ready,
    input  logic [SAMPLE_INDEX_W-1:0] i_req_start,
    input  logic                      i_req_long,
    input  logic                      i_req_reseed,
    output logic                      o_req_hop,

    // Descriptor beats to the bank
    output logic        o_burst_valid,
    input  logic        i_burst_ready,
    output bank_burst_t o_burst
);

  localparam int BEAT_COUNT_W = BURST_BEATS_W + 1;

  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;

  localparam beat_count_t BEATS_LONG_PRF62 = beat_count_t'(8);
  localparam beat_count_t BEATS_LONG_PRF124 = beat_count_t'(16);
  localparam beat_count_t BEATS_SHORT_PRF62 = beat_count_t'(2);
  localparam beat_count_t BEATS_SHORT_PRF124 = beat_count_t'(4);

  logic busy_r;
  logic busy_nxt;
  beat_count_t beat_r;
  beat_count_t beat_nxt;
  beat_count_t beats_r;
  logic [SCR_W-1:0] state_r;
  logic [SCR_W-1:0] state_nxt;
  logic [SAMPLE_INDEX_W-1:0] start_r;
  logic long_r;
  logic hop_r;

  logic req_fire;
  logic beat_fire;
  logic beat_last;
  logic [SCR_W-1:0] source_state;
  logic [SCR_W-1:0] after_hop;
  logic hop;
  logic [BURST_BEAT_CHIPS-1:0] chips;
  logic [SCR_W-1:0] after_beat;
  beat_count_t beats;

  assign o_req_ready = i_rst_n && !busy_r;
  assign req_fire = i_req_valid && o_req_ready && !i_abort;
  assign beat_fire = o_burst_valid && i_burst_ready && !i_abort;
  assign beat_last = (beat_r == beats_r - 1'b1);

  // Draw the hop bit in 62.4 MHz mode
  assign source_state = i_req_reseed ? i_seed : state_r;
  assign hop = (i_burst_mode == BURST_PRF62) && scrambler_out(source_state[SCR_W-1-:2]);
  assign after_hop = (i_burst_mode == BURST_PRF62) ? scrambler_step(source_state) : source_state;
  assign o_req_hop = hop;

  // Count the beats of a descriptor, Nb / 8
  always_comb begin
    if (i_req_long) beats = (i_burst_mode == BURST_PRF62) ? BEATS_LONG_PRF62 : BEATS_LONG_PRF124;
    else beats = (i_burst_mode == BURST_PRF62) ? BEATS_SHORT_PRF62 : BEATS_SHORT_PRF124;
  end

  // Draw eight chip polarities a beat, first output in bit 0
  always_comb begin
    logic [SCR_W-1:0] walk;
    walk = state_r;
    for (int chip = 0; chip < BURST_BEAT_CHIPS; chip++) begin
      chips[chip] = scrambler_out(walk[SCR_W-1-:2]);
      walk = scrambler_step(walk);
    end
    after_beat = walk;
  end

  always_comb begin
    busy_nxt  = busy_r;
    beat_nxt  = beat_r;
    state_nxt = state_r;

    // Take a request
    if (req_fire) begin
      busy_nxt  = 1'b1;
      beat_nxt  = '0;
      state_nxt = after_hop;
    end

    // Advance a beat
    if (beat_fire) begin
      beat_nxt  = beat_r + 1'b1;
      state_nxt = after_beat;
      if (beat_last) busy_nxt = 1'b0;
    end

    if (i_abort) busy_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      beat_r  <= '0;
      beats_r <= BEATS_SHORT_PRF62;
    end else begin
      busy_r <= busy_nxt;
      beat_r <= beat_nxt;
      if (req_fire) beats_r <= beats;
    end
  end

  // Keep the scrambler state and the symbol's header, datapath only
  always_ff @(posedge i_clk) begin
    state_r <= state_nxt;
    if (req_fire) begin
      start_r <= i_req_start;
      long_r  <= i_req_long;
      hop_r   <= hop;
    end
  end

  assign o_burst_valid = busy_r;
  assign o_burst.start = start_r;
  assign o_burst.len   = long_r ? SYM_512 : SYM_128;
  assign o_burst.mode  = i_burst_mode;
  assign o_burst.slot  = HOP_SLOT_W'(hop_r);
  assign o_burst.chips = chips;
  assign o_burst.last  = beat_last;

`ifndef SYNTHESIS
  // Descriptor handshake
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_burst_valid && !i_burst_ready |=> o_burst_valid && $stable(
      o_burst
  ));
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_burst_valid);
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_fire |-> !busy_r);
  a_beat_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> beat_r < beats_r);
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !busy_r);
`endif

endmodule
