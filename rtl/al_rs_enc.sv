// Reed-Solomon RS(63,55) encoder

module al_rs_enc
  import al_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_abort,
    input  sym_beat_t i_sym,
    input  logic      i_valid,
    output logic      o_ready,
    output sym_beat_t o_sym,
    output logic      o_valid,
    input  logic      i_ready
);

  typedef logic [RS_SYM_W-1:0] gf_t;
  localparam gf_t GF_POLY_LOW = 6'b000011;
  localparam int PARITY_CNT_W = $clog2(RS_PARITY + 1);

  typedef logic [PARITY_CNT_W-1:0] parity_cnt_t;
  localparam parity_cnt_t PARITY_LAST = parity_cnt_t'(1);
  localparam parity_cnt_t PARITY_FULL = parity_cnt_t'(RS_PARITY);

  // Multiply in GF(64) with x^6+x+1
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t acc;
    gf_t shifted;
    acc = '0;
    shifted = a;
    for (int i = 0; i < RS_SYM_W; i++) begin
      if (b[i]) acc = acc ^ shifted;
      shifted = shifted[RS_SYM_W-1] ? ({shifted[RS_SYM_W-2:0], 1'b0} ^ GF_POLY_LOW) :
          {shifted[RS_SYM_W-2:0], 1'b0};
    end
    return acc;
  endfunction

  // Build g(x) from its roots alpha^1 .. alpha^8, low coefficient first
  function automatic gf_t [RS_PARITY:0] generator();
    gf_t [RS_PARITY:0] g;
    gf_t root;
    g = '0;
    g[0] = gf_t'(1);
    root = gf_t'(1);
    for (int r = 1; r <= RS_PARITY; r++) begin
      root = gf_mul(root, gf_t'(2));
      for (int i = RS_PARITY; i > 0; i--) g[i] = g[i-1] ^ gf_mul(g[i], root);
      g[0] = gf_mul(g[0], root);
    end
    return g;
  endfunction

  localparam gf_t [RS_PARITY:0] GEN = generator();

  gf_t [RS_PARITY-1:0] parity_r;
  gf_t [RS_PARITY-1:0] parity_nxt;
  parity_cnt_t flush_cnt_r;
  parity_cnt_t flush_cnt_nxt;
  logic flush_phr_r;
  logic flush_phr_nxt;
  logic flush_section_r;
  logic flush_section_nxt;
  sym_beat_t out_r;
  sym_beat_t out_nxt;
  logic out_valid_r;
  logic out_valid_nxt;

  logic out_load;
  logic flushing;
  logic in_fire;
  gf_t feedback;

  assign flushing = (flush_cnt_r != '0);
  assign out_load = !out_valid_r || i_ready;
  assign o_ready  = out_load && !flushing;
  assign in_fire  = i_valid && o_ready;
  assign feedback = i_sym.data ^ parity_r[RS_PARITY-1];

  always_comb begin
    parity_nxt = parity_r;
    flush_cnt_nxt = flush_cnt_r;
    flush_phr_nxt = flush_phr_r;
    flush_section_nxt = flush_section_r;
    out_nxt = out_r;
    out_valid_nxt = out_valid_r && !i_ready;

    // Shift out parity, r7 first
    if (flushing && out_load) begin
      out_nxt = '0;
      out_nxt.phr = flush_phr_r;
      out_nxt.data = parity_r[RS_PARITY-1];
      out_nxt.block_last = (flush_cnt_r == PARITY_LAST);
      out_nxt.section_last = (flush_cnt_r == PARITY_LAST) && flush_section_r;
      out_valid_nxt = 1'b1;
      parity_nxt[0] = '0;
      for (int i = 1; i < RS_PARITY; i++) parity_nxt[i] = parity_r[i-1];
      flush_cnt_nxt = flush_cnt_r - 1'b1;
    end

    // Pass data through and divide by g(x)
    if (in_fire) begin
      out_nxt = i_sym;
      out_nxt.block_last = 1'b0;
      out_nxt.section_last = 1'b0;
      out_valid_nxt = 1'b1;
      parity_nxt[0] = gf_mul(feedback, GEN[0]);
      for (int i = 1; i < RS_PARITY; i++) parity_nxt[i] = parity_r[i-1] ^ gf_mul(feedback, GEN[i]);
      if (i_sym.block_last) begin
        flush_cnt_nxt = PARITY_FULL;
        flush_phr_nxt = i_sym.phr;
        flush_section_nxt = i_sym.section_last;
      end
    end

    if (i_abort) begin
      parity_nxt = '0;
      flush_cnt_nxt = '0;
      out_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_r <= '0;
      flush_cnt_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      parity_r <= parity_nxt;
      flush_cnt_r <= flush_cnt_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    flush_phr_r <= flush_phr_nxt;
    flush_section_r <= flush_section_nxt;
    out_r <= out_nxt;
  end

  assign o_sym   = out_r;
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
      o_sym
  ));
  a_no_input_while_flushing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flushing |-> !o_ready);
  a_flush_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_cnt_r <= PARITY_FULL);

  // Check that every emitted codeword has zero syndromes
  gf_t [RS_PARITY-1:0] syndrome_r;
  gf_t [RS_PARITY-1:0] syndrome_step;
  int block_len_r;

  // Powers alpha^1 .. alpha^8 of the generator roots
  function automatic gf_t [RS_PARITY-1:0] root_powers();
    gf_t [RS_PARITY-1:0] powers;
    powers[0] = gf_t'(2);
    for (int j = 1; j < RS_PARITY; j++) powers[j] = gf_mul(powers[j-1], gf_t'(2));
    return powers;
  endfunction

  localparam gf_t [RS_PARITY-1:0] ROOTS = root_powers();

  always_comb begin
    for (int j = 0; j < RS_PARITY; j++)
    syndrome_step[j] = gf_mul(syndrome_r[j], ROOTS[j]) ^ o_sym.data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      syndrome_r  <= '0;
      block_len_r <= 0;
    end else if (o_valid && i_ready) begin
      if (o_sym.block_last) begin
        a_zero_syndrome :
        assert (syndrome_step == '0)
        else
          $error("rs_enc: nonzero syndrome %h after %0d symbols", syndrome_step, block_len_r + 1);
        a_block_length :
        assert (block_len_r + 1 >= RS_PARITY + 1 && block_len_r + 1 <= RS_K + RS_PARITY)
        else $error("rs_enc: codeword of %0d symbols", block_len_r + 1);
        syndrome_r  <= '0;
        block_len_r <= 0;
      end else begin
        syndrome_r  <= syndrome_step;
        block_len_r <= block_len_r + 1;
      end
    end
  end
`endif

endmodule
