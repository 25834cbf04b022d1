// RS root search and error values

module al_rx_rs_chien
  import al_pkg::*;
  import al_rx_rs_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_abort,
    input  logic       i_start,
    input  locator_t   i_locator,
    input  evaluator_t i_evaluator,
    input  len_t       i_length,
    input  pos_t       i_last_pos,
    output logic       o_busy,
    output logic       o_fix_valid,
    output rs_fix_t    o_fix,
    input  logic       i_fix_take
);

  typedef enum logic [2:0] {
    CH_IDLE,
    CH_SEARCH,
    CH_DRAIN,
    CH_FINISH,
    CH_HOLD
  } chien_state_e;

  // Step of term i from position p to p + 1 is a multiply by alpha^-i
  function automatic gf_t [RS_T-1:0] step_factors();
    gf_t [RS_T-1:0] factors;
    for (int i = 0; i < RS_T; i++) factors[i] = gf_alpha_pow(-(i + 1));
    return factors;
  endfunction

  localparam gf_t [RS_T-1:0] STEP = step_factors();
  localparam int SLOT_W = $clog2(RS_T);

  typedef logic [SLOT_W-1:0] slot_t;

  chien_state_e state_r;
  chien_state_e state_nxt;
  pos_t pos_r;
  pos_t pos_nxt;
  pos_t last_pos_r;
  pos_t last_pos_nxt;
  len_t length_r;
  len_t length_nxt;
  len_t degree_r;
  len_t degree_nxt;
  gf_t lambda0_r;
  gf_t lambda0_nxt;
  gf_t [RS_T-1:0] term_r;
  gf_t [RS_T-1:0] term_nxt;
  gf_t [RS_T-1:0] eval_r;
  gf_t [RS_T-1:0] eval_nxt;

  logic b_valid_r;
  logic b_valid_nxt;
  logic b_root_r;
  logic b_root_nxt;
  pos_t b_pos_r;
  pos_t b_pos_nxt;
  gf_t b_num_r;
  gf_t b_num_nxt;
  gf_t b_den_r;
  gf_t b_den_nxt;

  count_t count_r;
  count_t count_nxt;
  logic [RS_T-1:0] hit_r;
  logic [RS_T-1:0] hit_nxt;
  pos_t [RS_T-1:0] slot_pos_r;
  pos_t [RS_T-1:0] slot_pos_nxt;
  gf_t [RS_T-1:0] slot_value_r;
  gf_t [RS_T-1:0] slot_value_nxt;
  rs_fix_t fix_r;
  rs_fix_t fix_nxt;

  gf_t lambda_sum;
  gf_t omega_sum;
  gf_t lambda_odd;
  gf_t error_value;
  len_t degree_in;
  logic fail;
  slot_t slot;

  // Degree of the incoming locator
  always_comb begin
    degree_in = '0;
    for (int i = 1; i <= RS_T; i++) begin
      if (i_locator[i] != '0) degree_in = len_t'(i);
    end
  end

  // Evaluate Lambda, x Omega and x Lambda' at alpha^-p
  always_comb begin
    lambda_sum = lambda0_r;
    omega_sum  = '0;
    for (int i = 0; i < RS_T; i++) begin
      lambda_sum = lambda_sum ^ term_r[i];
      omega_sum  = omega_sum ^ eval_r[i];
    end
    lambda_odd = term_r[0] ^ term_r[2];
  end

  assign slot = count_r[SLOT_W-1:0];

  // Forney value of the root in stage B
  assign error_value = gf_mul(b_num_r, GF_INV[b_den_r]);

  // Outcome of the block
  assign fail = (length_r > len_t'(RS_T)) || (degree_r != length_r) ||
      (len_t'(count_r) != length_r);

  always_comb begin
    state_nxt = state_r;
    pos_nxt = pos_r;
    last_pos_nxt = last_pos_r;
    length_nxt = length_r;
    degree_nxt = degree_r;
    lambda0_nxt = lambda0_r;
    term_nxt = term_r;
    eval_nxt = eval_r;
    b_valid_nxt = 1'b0;
    b_root_nxt = b_root_r;
    b_pos_nxt = b_pos_r;
    b_num_nxt = b_num_r;
    b_den_nxt = b_den_r;
    count_nxt = count_r;
    hit_nxt = hit_r;
    slot_pos_nxt = slot_pos_r;
    slot_value_nxt = slot_value_r;
    fix_nxt = fix_r;

    // Record a root in the next free slot
    if (b_valid_r && b_root_r) begin
      if (count_r < count_t'(RS_T)) begin
        hit_nxt[slot] = 1'b1;
        slot_pos_nxt[slot] = b_pos_r;
        slot_value_nxt[slot] = error_value;
      end
      count_nxt = count_r + 1'b1;
    end

    case (state_r)
      CH_IDLE: begin
        if (i_start) begin
          pos_nxt = '0;
          last_pos_nxt = i_last_pos;
          length_nxt = i_length;
          degree_nxt = degree_in;
          lambda0_nxt = i_locator[0];
          for (int i = 0; i < RS_T; i++) begin
            term_nxt[i] = i_locator[i+1];
            eval_nxt[i] = i_evaluator[i];
          end
          count_nxt = '0;
          hit_nxt   = '0;
          state_nxt = CH_SEARCH;
        end
      end

      CH_SEARCH: begin
        b_valid_nxt = 1'b1;
        b_root_nxt  = (lambda_sum == '0);
        b_pos_nxt   = pos_r;
        b_num_nxt   = omega_sum;
        b_den_nxt   = lambda_odd;
        for (int i = 0; i < RS_T; i++) begin
          term_nxt[i] = gf_mul(term_r[i], STEP[i]);
          eval_nxt[i] = gf_mul(eval_r[i], STEP[i]);
        end
        pos_nxt = pos_r + 1'b1;
        if (pos_r == last_pos_r) state_nxt = CH_DRAIN;
      end

      CH_DRAIN: state_nxt = CH_FINISH;

      CH_FINISH: begin
        fix_nxt.fail = fail;
        fix_nxt.count = fail ? '0 : count_r;
        fix_nxt.hit = fail ? '0 : hit_r;
        fix_nxt.pos = slot_pos_r;
        fix_nxt.value = slot_value_r;
        state_nxt = CH_HOLD;
      end

      CH_HOLD: begin
        if (i_fix_take) state_nxt = CH_IDLE;
      end

      default: state_nxt = CH_IDLE;
    endcase

    if (i_abort) begin
      state_nxt   = CH_IDLE;
      b_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= CH_IDLE;
      b_valid_r <= 1'b0;
      count_r   <= '0;
      hit_r     <= '0;
    end else begin
      state_r   <= state_nxt;
      b_valid_r <= b_valid_nxt;
      count_r   <= count_nxt;
      hit_r     <= hit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pos_r <= pos_nxt;
    last_pos_r <= last_pos_nxt;
    length_r <= length_nxt;
    degree_r <= degree_nxt;
    lambda0_r <= lambda0_nxt;
    term_r <= term_nxt;
    eval_r <= eval_nxt;
    b_root_r <= b_root_nxt;
    b_pos_r <= b_pos_nxt;
    b_num_r <= b_num_nxt;
    b_den_r <= b_den_nxt;
    slot_pos_r <= slot_pos_nxt;
    slot_value_r <= slot_value_nxt;
    fix_r <= fix_nxt;
  end

  assign o_busy = (state_r != CH_IDLE);
  assign o_fix_valid = (state_r == CH_HOLD);
  assign o_fix = fix_r;

`ifndef SYNTHESIS
  // Control rules
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_start |-> state_r == CH_IDLE);
  a_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_fix_take |-> state_r == CH_HOLD);
  a_last_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_start |-> i_last_pos >= pos_t'(RS_PARITY) && i_last_pos < pos_t'(RS_N_MAX));

  // A nonzero locator of degree 4 or less has at most 4 roots
  a_root_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) count_r <= count_t'(RS_T));

  // Every corrected position has a nonzero error value
  logic [RS_T-1:0] zero_value;
  always_comb begin
    for (int s = 0; s < RS_T; s++) zero_value[s] = hit_r[s] && (slot_value_r[s] == '0);
  end
  a_root_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    state_r == CH_FINISH && !fail |-> zero_value == '0);
  a_fix_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_fix_valid && !i_fix_take |=> o_fix_valid && $stable(
      o_fix
  ));
`endif

endmodule
