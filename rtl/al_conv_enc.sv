// Convolutional encoder, K=7, rate 1/2

module al_conv_enc
  import al_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_abort,
    input  sym_beat_t   i_sym,
    input  logic        i_valid,
    output logic        o_ready,
    output coded_beat_t o_coded,
    output logic        o_valid,
    input  logic        i_ready
);

  localparam int MEMORY = 6;
  localparam int BIT_CNT_W = 3;

  typedef logic [BIT_CNT_W-1:0] bit_cnt_t;
  localparam bit_cnt_t BIT_LAST = bit_cnt_t'(1);
  localparam bit_cnt_t BITS_SYMBOL = bit_cnt_t'(RS_SYM_W);
  localparam bit_cnt_t BITS_TAIL = bit_cnt_t'(CONV_TAIL);

  // Input symbol held while the current one is serialised
  logic [RS_SYM_W-1:0] hold_data_r;
  logic hold_phr_r;
  logic hold_section_r;
  logic hold_valid_r;
  logic hold_valid_nxt;

  // Symbol or tail being serialised
  logic [RS_SYM_W-1:0] work_bits_r;
  logic [RS_SYM_W-1:0] work_bits_nxt;
  bit_cnt_t work_cnt_r;
  bit_cnt_t work_cnt_nxt;
  logic work_phr_r;
  logic work_phr_nxt;
  logic work_section_r;
  logic work_section_nxt;
  logic work_tail_r;
  logic work_tail_nxt;

  logic [MEMORY-1:0] state_r;
  logic [MEMORY-1:0] state_nxt;
  coded_beat_t out_r;
  coded_beat_t out_nxt;
  logic out_valid_r;
  logic out_valid_nxt;

  logic in_fire;
  logic step;
  logic work_done;
  logic [MEMORY:0] window;

  assign o_ready = !hold_valid_r;
  assign in_fire = i_valid && o_ready;
  assign step = (work_cnt_r != '0) && (!out_valid_r || i_ready);
  assign work_done = (work_cnt_r == '0) || (step && work_cnt_r == BIT_LAST);
  assign window = {work_bits_r[0], state_r};

  always_comb begin
    hold_valid_nxt = hold_valid_r;
    work_bits_nxt = work_bits_r;
    work_cnt_nxt = work_cnt_r;
    work_phr_nxt = work_phr_r;
    work_section_nxt = work_section_r;
    work_tail_nxt = work_tail_r;
    state_nxt = state_r;
    out_nxt = out_r;
    out_valid_nxt = out_valid_r && !i_ready;

    // Encode one bit, LSB of the symbol first
    if (step) begin
      out_nxt.g0 = ^(window & CONV_G0);
      out_nxt.g1 = ^(window & CONV_G1);
      out_nxt.phr = work_phr_r;
      out_nxt.section_last = work_tail_r && (work_cnt_r == BIT_LAST);
      out_valid_nxt = 1'b1;
      state_nxt = window[MEMORY:1];
      work_bits_nxt = work_bits_r >> 1;
      work_cnt_nxt = work_cnt_r - 1'b1;
    end

    // Start the tail after a section's last symbol, else the next symbol
    if (work_done) begin
      if (work_section_r && !work_tail_r && work_cnt_r == BIT_LAST) begin
        work_bits_nxt = '0;
        work_cnt_nxt  = BITS_TAIL;
        work_tail_nxt = 1'b1;
      end else if (hold_valid_r) begin
        work_bits_nxt = hold_data_r;
        work_cnt_nxt = BITS_SYMBOL;
        work_phr_nxt = hold_phr_r;
        work_section_nxt = hold_section_r;
        work_tail_nxt = 1'b0;
        hold_valid_nxt = 1'b0;
      end
    end

    if (in_fire) hold_valid_nxt = 1'b1;

    if (i_abort) begin
      hold_valid_nxt = 1'b0;
      work_cnt_nxt = '0;
      work_tail_nxt = 1'b0;
      work_section_nxt = 1'b0;
      state_nxt = '0;
      out_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      work_cnt_r <= '0;
      work_section_r <= 1'b0;
      work_tail_r <= 1'b0;
      state_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
      work_cnt_r <= work_cnt_nxt;
      work_section_r <= work_section_nxt;
      work_tail_r <= work_tail_nxt;
      state_r <= state_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_fire) begin
      hold_data_r <= i_sym.data;
      hold_phr_r <= i_sym.phr;
      hold_section_r <= i_sym.section_last;
    end
    work_bits_r <= work_bits_nxt;
    work_phr_r <= work_phr_nxt;
    out_r <= out_nxt;
  end

  assign o_coded = out_r;
  assign o_valid = out_valid_r;

`ifndef SYNTHESIS
  // Handshake rules
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_valid && !o_ready |=> i_valid && $stable(
      i_sym
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_valid && !i_ready |=> o_valid && $stable(
      o_coded
  ));

  // Tail returns the encoder to state zero
  a_tail_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    step && work_tail_r && work_cnt_r == BIT_LAST |-> window[MEMORY:1] == '0);
  a_work_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) work_cnt_r <= BITS_SYMBOL);
`endif

endmodule
