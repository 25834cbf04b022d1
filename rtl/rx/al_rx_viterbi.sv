// Viterbi decoder, K=7, rate 1/2, soft input

module al_rx_viterbi
  import al_pkg::*;
  import al_rx_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_abort,
    input  logic                               i_start,
    input  logic       [RX_SECTION_BITS_W-1:0] i_bits,
    output logic                               o_idle,
    input  logic                               i_pair_valid,
    output logic                               o_pair_ready,
    input  soft_pair_t                         i_pair,
    output logic                               o_sym_valid,
    input  logic                               i_sym_ready,
    output rx_sym_t                            o_sym
);

  localparam int SURVIVOR_BITS = 42;
  localparam int DECISION_DEPTH = SURVIVOR_BITS + CONV_TAIL - 1;
  localparam int FLUSH_SYMBOLS = SURVIVOR_BITS / RS_SYM_W;
  localparam int FLUSH_CNT_W = $clog2(FLUSH_SYMBOLS + 1);
  localparam int BRANCH_METRIC_W = SOFT_W + 1;
  localparam int CODES = 4;
  localparam int OUT_DEPTH = 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int SYM_BIT_W = $clog2(RS_SYM_W);

  typedef logic [RX_SECTION_BITS_W-1:0] bit_index_t;
  typedef logic [FLUSH_CNT_W-1:0] flush_cnt_t;
  typedef logic [OUT_CNT_W-1:0] out_cnt_t;
  typedef logic [SYM_BIT_W-1:0] sym_bit_t;
  typedef logic signed [SOFT_W-1:0] soft_t;
  typedef logic signed [BRANCH_METRIC_W-1:0] branch_t;

  localparam bit_index_t FIRST_DECISION = bit_index_t'(DECISION_DEPTH);
  localparam sym_bit_t SYM_BIT_LAST = sym_bit_t'(RS_SYM_W - 1);
  localparam out_cnt_t OUT_FULL = out_cnt_t'(OUT_DEPTH);
  localparam soft_t SOFT_FLOOR = soft_t'(-SOFT_MAX);

  // Section control
  logic active_r;
  logic active_nxt;
  logic pairs_done_r;
  logic pairs_done_nxt;
  bit_index_t last_index_r;
  bit_index_t pair_index_r;
  bit_index_t pair_index_nxt;
  sym_bit_t decide_phase_r;
  sym_bit_t decide_phase_nxt;
  flush_cnt_t flush_symbols_r;

  // Step into the trellis
  logic step_r;
  logic step_decide_r;
  logic step_last_r;
  logic [CODES-1:0][BRANCH_METRIC_W-1:0] branch_r;
  logic [CODES-1:0][BRANCH_METRIC_W-1:0] branch_nxt;

  // Packing and flush
  logic [RS_SYM_W-1:0] pack_r;
  logic [RS_SYM_W-1:0] pack_nxt;
  sym_bit_t pack_count_r;
  sym_bit_t pack_count_nxt;
  logic flushing_r;
  logic flushing_nxt;
  flush_cnt_t flush_left_r;
  flush_cnt_t flush_left_nxt;

  // Output buffer, with places held for symbols still in the pipeline
  rx_sym_t out_data_r[OUT_DEPTH];
  logic out_write_ptr_r;
  logic out_read_ptr_r;
  out_cnt_t out_count_r;
  out_cnt_t out_count_nxt;
  out_cnt_t committed_r;
  out_cnt_t committed_nxt;

  logic start_fire;
  logic pair_fire;
  logic sym_fire;
  logic pair_last;
  logic pair_decide;
  logic pair_completes;
  logic out_place_free;
  logic bit_valid;
  logic decided_bit;
  logic trellis_end;
  logic [SURVIVOR_BITS-1:0] final_path;
  logic trellis_busy;
  logic pack_write;
  logic flush_write;
  logic out_write;
  rx_sym_t out_write_data;
  rx_sym_t pack_sym;
  rx_sym_t flush_sym;
  soft_t soft_g0;
  soft_t soft_g1;
  flush_cnt_t start_flush_symbols;

  // Pair acceptance
  assign start_fire = i_start && !active_r && !i_abort;
  assign pair_last = (pair_index_r == last_index_r);
  assign pair_decide = (pair_index_r >= FIRST_DECISION) && !pair_last;
  assign pair_completes = pair_decide && (decide_phase_r == SYM_BIT_LAST);
  assign out_place_free = (committed_r != OUT_FULL);
  assign o_pair_ready = i_rst_n && active_r && !pairs_done_r && (!pair_completes || out_place_free);
  assign pair_fire = i_pair_valid && o_pair_ready && !i_abort;
  assign sym_fire = o_sym_valid && i_sym_ready && !i_abort;

  // Read -8 as -7 to keep every branch metric within 5 bits
  assign soft_g0 = (i_pair.g0 < SOFT_FLOOR) ? SOFT_FLOOR : i_pair.g0;
  assign soft_g1 = (i_pair.g1 < SOFT_FLOOR) ? SOFT_FLOOR : i_pair.g1;

  // Branch metric of every coded pair {c1, c0}
  always_comb begin
    for (int code = 0; code < CODES; code++) begin
      branch_t term0;
      branch_t term1;
      term0 = code[0] ? branch_t'(soft_g0) : -branch_t'(soft_g0);
      term1 = code[1] ? branch_t'(soft_g1) : -branch_t'(soft_g1);
      branch_nxt[code] = term0 + term1;
    end
  end

  // Count the flush symbols, min(7, S) for N = 6 S + 6
  always_comb begin
    start_flush_symbols = '0;
    for (int count = 1; count <= FLUSH_SYMBOLS; count++) begin
      if (i_bits >= bit_index_t'(RS_SYM_W * count + CONV_TAIL)) begin
        start_flush_symbols = flush_cnt_t'(count);
      end
    end
  end

  al_rx_viterbi_trellis #(
      .SURVIVOR_BITS  (SURVIVOR_BITS),
      .BRANCH_METRIC_W(BRANCH_METRIC_W)
  ) u_trellis (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_init       (start_fire),
      .i_step       (step_r),
      .i_step_decide(step_decide_r),
      .i_step_last  (step_last_r),
      .i_branch     (branch_r),
      .o_bit_valid  (bit_valid),
      .o_bit        (decided_bit),
      .o_end        (trellis_end),
      .o_final_path (final_path),
      .o_busy       (trellis_busy)
  );

  // Flush symbol, oldest bits of the state 0 survivor first
  always_comb begin
    flush_sym = '0;
    for (int count = 1; count <= FLUSH_SYMBOLS; count++) begin
      if (flush_left_r == flush_cnt_t'(count)) begin
        for (int bit_index = 0; bit_index < RS_SYM_W; bit_index++) begin
          flush_sym.data[bit_index] = final_path[RS_SYM_W*count-1-bit_index];
        end
      end
    end
    flush_sym.last = (flush_left_r == flush_cnt_t'(1));
  end

  assign pack_write = bit_valid && (pack_count_r == SYM_BIT_LAST);
  assign flush_write = flushing_r && (flush_left_r != '0) && out_place_free;
  assign out_write = pack_write || flush_write;
  assign pack_sym.last = 1'b0;
  assign pack_sym.data = {decided_bit, pack_r[RS_SYM_W-1:1]};
  assign out_write_data = flush_write ? flush_sym : pack_sym;

  always_comb begin
    active_nxt = active_r;
    pairs_done_nxt = pairs_done_r;
    pair_index_nxt = pair_index_r;
    decide_phase_nxt = decide_phase_r;
    pack_nxt = pack_r;
    pack_count_nxt = pack_count_r;
    flushing_nxt = flushing_r;
    flush_left_nxt = flush_left_r;
    out_count_nxt = out_count_r;
    committed_nxt = committed_r;

    // Count pairs and the decisions they will make
    if (pair_fire) begin
      pair_index_nxt = pair_index_r + 1'b1;
      if (pair_last) pairs_done_nxt = 1'b1;
      if (pair_decide) decide_phase_nxt = pair_completes ? '0 : decide_phase_r + 1'b1;
    end

    // Pack decided bits, first in time into bit 0
    if (bit_valid) begin
      pack_nxt = pack_sym.data;
      pack_count_nxt = (pack_count_r == SYM_BIT_LAST) ? '0 : pack_count_r + 1'b1;
    end

    // Read the state 0 survivor once the pipeline is empty
    if (trellis_end) begin
      flushing_nxt   = 1'b1;
      flush_left_nxt = flush_symbols_r;
      if (flush_symbols_r == '0) active_nxt = 1'b0;
    end
    if (flush_write) flush_left_nxt = flush_left_r - 1'b1;

    // Buffer occupancy and held places
    if (out_write && !sym_fire) out_count_nxt = out_count_r + 1'b1;
    if (!out_write && sym_fire) out_count_nxt = out_count_r - 1'b1;
    if ((pair_fire && pair_completes) || flush_write) committed_nxt = committed_nxt + 1'b1;
    if (sym_fire) committed_nxt = committed_nxt - 1'b1;

    if (sym_fire && o_sym.last) begin
      active_nxt   = 1'b0;
      flushing_nxt = 1'b0;
    end

    if (start_fire) begin
      active_nxt = 1'b1;
      pairs_done_nxt = 1'b0;
      pair_index_nxt = '0;
      decide_phase_nxt = '0;
      pack_count_nxt = '0;
      flushing_nxt = 1'b0;
      flush_left_nxt = '0;
    end

    if (i_abort) begin
      active_nxt = 1'b0;
      pairs_done_nxt = 1'b0;
      flushing_nxt = 1'b0;
      flush_left_nxt = '0;
      out_count_nxt = '0;
      committed_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      pairs_done_r <= 1'b0;
      pair_index_r <= '0;
      decide_phase_r <= '0;
      pack_count_r <= '0;
      flushing_r <= 1'b0;
      flush_left_r <= '0;
      step_r <= 1'b0;
      out_write_ptr_r <= 1'b0;
      out_read_ptr_r <= 1'b0;
      out_count_r <= '0;
      committed_r <= '0;
    end else begin
      active_r <= active_nxt;
      pairs_done_r <= pairs_done_nxt;
      pair_index_r <= pair_index_nxt;
      decide_phase_r <= decide_phase_nxt;
      pack_count_r <= pack_count_nxt;
      flushing_r <= flushing_nxt;
      flush_left_r <= flush_left_nxt;
      step_r <= pair_fire;
      out_count_r <= out_count_nxt;
      committed_r <= committed_nxt;
      if (i_abort) begin
        out_write_ptr_r <= 1'b0;
        out_read_ptr_r  <= 1'b0;
      end else begin
        if (out_write) out_write_ptr_r <= !out_write_ptr_r;
        if (sym_fire) out_read_ptr_r <= !out_read_ptr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_fire) begin
      last_index_r <= i_bits - 1'b1;
      flush_symbols_r <= start_flush_symbols;
    end
    if (pair_fire) begin
      branch_r <= branch_nxt;
      step_decide_r <= pair_decide;
      step_last_r <= pair_last;
    end
    if (out_write) out_data_r[out_write_ptr_r] <= out_write_data;
    pack_r <= pack_nxt;
  end

  assign o_idle = !active_r;
  assign o_sym_valid = i_rst_n && (out_count_r != '0);
  assign o_sym = out_data_r[out_read_ptr_r];

`ifndef SYNTHESIS
  localparam int SECTION_BITS_MIN = RS_SYM_W + CONV_TAIL;
  localparam int SECTION_BITS_MAX = 9390;

  // Handshake rules
  a_pair_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_pair_valid && !o_pair_ready |=> i_pair_valid && $stable(
      i_pair
  ));
  a_sym_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_sym_valid && !i_sym_ready |=> o_sym_valid && $stable(
      o_sym
  ));
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pair_ready && !o_sym_valid);

  // Section shape
  a_section_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_fire |-> int'(i_bits) >= SECTION_BITS_MIN && int'(i_bits) <= SECTION_BITS_MAX
      && (int'(i_bits) - CONV_TAIL) % RS_SYM_W == 0);
  a_pair_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_fire |-> i_pair.last == pair_last);

  // Buffer and pipeline invariants
  a_committed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    committed_r <= OUT_FULL && out_count_r <= committed_r);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    out_write |-> out_count_r != OUT_FULL || sym_fire);
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pack_write && flush_write));
  a_flush_after_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flushing_r |-> !bit_valid && pack_count_r == '0);
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle |-> out_count_r == '0 && !trellis_busy && !step_r);
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> o_idle && !o_sym_valid);
  a_steps_in_section :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_fire |-> active_r && !flushing_r);
`endif

endmodule
