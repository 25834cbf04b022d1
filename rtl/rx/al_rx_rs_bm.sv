// RS key equation solver

module al_rx_rs_bm
  import al_pkg::*;
  import al_rx_rs_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_abort,
    input  logic       i_start,
    input  syndromes_t i_syndromes,
    output logic       o_busy,
    output logic       o_done,
    output locator_t   o_locator,
    output evaluator_t o_evaluator,
    output len_t       o_length
);

  localparam int ITER_W = $clog2(RS_PARITY);

  typedef logic [ITER_W-1:0] iter_t;
  localparam iter_t ITER_LAST = iter_t'(RS_PARITY - 1);

  typedef enum logic [1:0] {
    BM_IDLE,
    BM_DELTA,
    BM_UPDATE,
    BM_OMEGA
  } bm_state_e;

  bm_state_e state_r;
  bm_state_e state_nxt;
  iter_t iter_r;
  iter_t iter_nxt;
  logic done_r;
  logic done_nxt;
  syndromes_t syn_r;
  syndromes_t syn_nxt;
  locator_t lambda_r;
  locator_t lambda_nxt;
  gf_t [RS_T-1:0] corr_r;
  gf_t [RS_T-1:0] corr_nxt;
  gf_t gamma_r;
  gf_t gamma_nxt;
  gf_t delta_r;
  gf_t delta_nxt;
  len_t length_r;
  len_t length_nxt;
  evaluator_t omega_r;
  evaluator_t omega_nxt;

  gf_t delta_sum;
  gf_t [RS_T:0] window;
  evaluator_t omega_sum;
  logic grow;
  len_t length_next_iter;
  logic [LEN_W:0] twice_length;

  // Syndrome window S_{r+1-i} for the discrepancy, zero below S_1
  always_comb begin
    window = '0;
    for (int i = 0; i <= RS_T; i++) begin
      for (int j = 0; j < RS_PARITY; j++) begin
        if (int'(iter_r) == i + j) window[i] = syn_r[j];
      end
    end
  end

  // Discrepancy of iteration r
  always_comb begin
    delta_sum = '0;
    for (int i = 0; i <= RS_T; i++) delta_sum = delta_sum ^ gf_mul(lambda_r[i], window[i]);
  end

  // Length change when the discrepancy is nonzero and 2L <= r
  assign twice_length = {length_r, 1'b0};
  assign grow = (delta_r != '0) && (twice_length <= (LEN_W + 1)'(iter_r));
  assign length_next_iter = len_t'(iter_r) + len_t'(1) - length_r;

  // Evaluator Omega = Lambda S mod x^4
  always_comb begin
    for (int m = 0; m < RS_T; m++) begin
      omega_sum[m] = '0;
      for (int i = 0; i <= m; i++) omega_sum[m] = omega_sum[m] ^ gf_mul(lambda_r[i], syn_r[m-i]);
    end
  end

  always_comb begin
    state_nxt = state_r;
    iter_nxt = iter_r;
    done_nxt = 1'b0;
    syn_nxt = syn_r;
    lambda_nxt = lambda_r;
    corr_nxt = corr_r;
    gamma_nxt = gamma_r;
    delta_nxt = delta_r;
    length_nxt = length_r;
    omega_nxt = omega_r;

    case (state_r)
      BM_IDLE: begin
        if (i_start) begin
          syn_nxt = i_syndromes;
          lambda_nxt = '0;
          lambda_nxt[0] = GF_ONE;
          corr_nxt = '0;
          corr_nxt[0] = GF_ONE;
          gamma_nxt = GF_ONE;
          length_nxt = '0;
          iter_nxt = '0;
          state_nxt = BM_DELTA;
        end
      end

      BM_DELTA: begin
        delta_nxt = delta_sum;
        state_nxt = BM_UPDATE;
      end

      // Lambda <- gamma Lambda + delta x B
      BM_UPDATE: begin
        lambda_nxt[0] = gf_mul(gamma_r, lambda_r[0]);
        for (int i = 1; i <= RS_T; i++) begin
          lambda_nxt[i] = gf_mul(gamma_r, lambda_r[i]) ^ gf_mul(delta_r, corr_r[i-1]);
        end
        if (grow) begin
          corr_nxt   = lambda_r[RS_T-1:0];
          gamma_nxt  = delta_r;
          length_nxt = length_next_iter;
        end else begin
          corr_nxt = {corr_r[RS_T-2:0], gf_t'(0)};
        end
        iter_nxt  = iter_r + 1'b1;
        state_nxt = (iter_r == ITER_LAST) ? BM_OMEGA : BM_DELTA;
      end

      BM_OMEGA: begin
        omega_nxt = omega_sum;
        done_nxt  = 1'b1;
        state_nxt = BM_IDLE;
      end

      default: state_nxt = BM_IDLE;
    endcase

    if (i_abort) begin
      state_nxt = BM_IDLE;
      done_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BM_IDLE;
      iter_r  <= '0;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      iter_r  <= iter_nxt;
      done_r  <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    syn_r <= syn_nxt;
    lambda_r <= lambda_nxt;
    corr_r <= corr_nxt;
    gamma_r <= gamma_nxt;
    delta_r <= delta_nxt;
    length_r <= length_nxt;
    omega_r <= omega_nxt;
  end

  assign o_busy = (state_r != BM_IDLE);
  assign o_done = done_r;
  assign o_locator = lambda_r;
  assign o_evaluator = omega_r;
  assign o_length = length_r;

`ifndef SYNTHESIS
  // Control rules
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_start |-> state_r == BM_IDLE);
  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> state_r == BM_IDLE);

  // Lambda(0) is a product of nonzero discrepancies
  a_lambda0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    (state_r != BM_IDLE) || done_r |-> lambda_r[0] != '0);
  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    state_r != BM_IDLE |-> length_r <= len_t'(RS_PARITY));
`endif

endmodule
