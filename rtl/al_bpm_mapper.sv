// BPM-BPSK data symbol mapper

module al_bpm_mapper
  import al_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic                    i_abort,
    input  sym_len_e                i_sym_len,
    input  burst_mode_e             i_burst_mode,
    input  logic        [SCR_W-1:0] i_scr_seed,
    input  logic                    i_blink,
    input  coded_beat_t             i_coded,
    input  logic                    i_valid,
    output logic                    o_ready,
    output chip_t       [      3:0] o_chips,
    output logic                    o_valid,
    output logic                    o_last,
    input  logic                    i_ready
);

  localparam int CHIPS_PER_WORD = 4;
  localparam int WORD_W = 7;
  localparam int MAX_DRAWS = CHIPS_PER_WORD + 1;

  typedef logic [SCR_W-1:0] scr_t;
  typedef logic [WORD_W-1:0] word_idx_t;

  // Coded pair waiting for the current symbol to finish
  coded_beat_t hold_r;
  logic hold_valid_r;
  logic hold_valid_nxt;

  // Symbol being mapped
  coded_beat_t work_r;
  coded_beat_t work_nxt;
  logic work_valid_r;
  logic work_valid_nxt;
  word_idx_t word_r;
  word_idx_t word_nxt;
  word_idx_t word_last_r;
  word_idx_t word_last_nxt;
  word_idx_t half_r;
  word_idx_t half_nxt;
  word_idx_t slot_r;
  word_idx_t slot_nxt;
  word_idx_t quarter_r;
  word_idx_t quarter_nxt;
  logic hop_r;
  logic hop_nxt;

  scr_t scr_r;
  scr_t scr_nxt;
  chip_t [CHIPS_PER_WORD-1:0] chips_r;
  chip_t [CHIPS_PER_WORD-1:0] chips_nxt;
  logic out_valid_r;
  logic out_valid_nxt;
  logic out_last_r;
  logic out_last_nxt;

  scr_t [MAX_DRAWS:0] scr_run;
  logic [MAX_DRAWS-1:0] scr_out;
  logic [10:0] hold_chips;
  logic advance;
  logic first_word;
  logic draw_hop;
  logic hop;
  word_idx_t burst_start;
  logic [WORD_W:0] burst_end;
  logic in_burst;
  logic sym_done;

  // Unroll the scrambler over the most draws a word can need
  function automatic scr_t [MAX_DRAWS:0] scr_unroll(scr_t seed);
    scr_t [MAX_DRAWS:0] run;
    run[0] = seed;
    for (int k = 0; k < MAX_DRAWS; k++) run[k+1] = {run[k][13:0], run[k][13] ^ run[k][14]};
    return run;
  endfunction

  assign scr_run = scr_unroll(scr_r);
  always_comb begin
    for (int k = 0; k < MAX_DRAWS; k++) scr_out[k] = scr_run[k+1][0];
  end

  // Words per symbol of the held pair
  assign hold_chips = hold_r.phr ? 11'(phr_sym_chips(i_sym_len)) : 11'(sym_chips(i_sym_len));

  assign advance = work_valid_r && (!out_valid_r || i_ready);
  assign first_word = (word_r == '0);
  assign draw_hop = first_word && (i_burst_mode == BURST_PRF62);
  assign hop = first_word ? scr_out[0] : hop_r;
  assign sym_done = advance && (word_r == word_last_r);

  // Locate the burst in the symbol
  always_comb begin
    burst_start = work_r.g0 ? half_r : '0;
    if (i_burst_mode == BURST_PRF62) begin
      if (hop) burst_start = burst_start + slot_r;
      burst_end = {1'b0, burst_start} + {1'b0, slot_r};
    end else begin
      burst_end = {1'b0, burst_start} + {1'b0, quarter_r};
    end
    in_burst = (word_r >= burst_start) && ({1'b0, word_r} < burst_end);
  end

  always_comb begin
    hold_valid_nxt = hold_valid_r;
    work_nxt = work_r;
    work_valid_nxt = work_valid_r;
    word_nxt = word_r;
    word_last_nxt = word_last_r;
    half_nxt = half_r;
    slot_nxt = slot_r;
    quarter_nxt = quarter_r;
    hop_nxt = hop_r;
    scr_nxt = scr_r;
    chips_nxt = chips_r;
    out_last_nxt = out_last_r;
    out_valid_nxt = out_valid_r && !i_ready;

    // Emit one chip word
    if (advance) begin
      for (int j = 0; j < CHIPS_PER_WORD; j++) begin
        if (!in_burst) chips_nxt[j] = CHIP_ZERO;
        else if (work_r.g1 ^ (draw_hop ? scr_out[j+1] : scr_out[j])) chips_nxt[j] = CHIP_NEG;
        else chips_nxt[j] = CHIP_POS;
      end
      unique case ({
        draw_hop, in_burst
      })
        2'b00: scr_nxt = scr_r;
        2'b10: scr_nxt = scr_run[1];
        2'b01: scr_nxt = scr_run[CHIPS_PER_WORD];
        2'b11: scr_nxt = scr_run[CHIPS_PER_WORD+1];
      endcase
      hop_nxt = hop;
      out_last_nxt = sym_done && work_r.section_last && (!work_r.phr || i_blink);
      out_valid_nxt = 1'b1;
      word_nxt = word_r + 1'b1;
    end

    // Take the next coded pair
    if ((!work_valid_r || sym_done) && hold_valid_r) begin
      work_nxt = hold_r;
      work_valid_nxt = 1'b1;
      word_nxt = '0;
      word_last_nxt = WORD_W'((hold_chips >> 2) - 11'd1);
      half_nxt = WORD_W'(hold_chips >> 3);
      quarter_nxt = WORD_W'(hold_chips >> 4);
      slot_nxt = WORD_W'(hold_chips >> 5);
      hold_valid_nxt = 1'b0;
    end else if (sym_done) begin
      work_valid_nxt = 1'b0;
    end

    if (i_valid && o_ready) hold_valid_nxt = 1'b1;

    // Seed the scrambler at the first PHR symbol
    if (i_start) scr_nxt = i_scr_seed;

    if (i_abort) begin
      hold_valid_nxt = 1'b0;
      work_valid_nxt = 1'b0;
      out_valid_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      work_valid_r <= 1'b0;
      word_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
      work_valid_r <= work_valid_nxt;
      word_r <= word_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && o_ready) hold_r <= i_coded;
    work_r <= work_nxt;
    word_last_r <= word_last_nxt;
    half_r <= half_nxt;
    slot_r <= slot_nxt;
    quarter_r <= quarter_nxt;
    hop_r <= hop_nxt;
    scr_r <= scr_nxt;
    chips_r <= chips_nxt;
    out_last_r <= out_last_nxt;
  end

  assign o_ready = !hold_valid_r;
  assign o_chips = chips_r;
  assign o_last  = out_last_r;

  // Drop the word in the abort cycle so that frame control never takes it
  assign o_valid = out_valid_r && !i_abort;

`ifndef SYNTHESIS
  // Handshake rules
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_valid && !o_ready |=> i_valid && $stable(
      i_coded
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_valid && !i_ready |=> o_valid && $stable(
      o_chips
  ) && $stable(
      o_last
  ));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !work_valid_r && !hold_valid_r);

  // Scrambler never locks up
  a_scrambler_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> scr_r != '0);
  a_word_in_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) work_valid_r |-> word_r <= word_last_r);
  a_burst_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> burst_end <= {1'b0, word_last_r} + 1'b1);
`endif

endmodule
