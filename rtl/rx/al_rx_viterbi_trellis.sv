// Viterbi trellis and best-state pipeline

module al_rx_viterbi_trellis
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    parameter  int SURVIVOR_BITS   = 42,
    parameter  int PATH_METRIC_W   = 10,
    parameter  int BRANCH_METRIC_W = SOFT_W + 1,
    localparam int CODES           = 4
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_abort,
    input  logic                                          i_init,
    input  logic                                          i_step,
    input  logic                                          i_step_decide,
    input  logic                                          i_step_last,
    input  logic [        CODES-1:0][BRANCH_METRIC_W-1:0] i_branch,
    output logic                                          o_bit_valid,
    output logic                                          o_bit,
    output logic                                          o_end,
    output logic [SURVIVOR_BITS-1:0]                      o_final_path,
    output logic                                          o_busy
);

  localparam int MEMORY = CONV_TAIL;
  localparam int STATES = 1 << MEMORY;
  localparam int HALF_STATES = STATES / 2;
  localparam int FAN_IN = 4;
  localparam int TREE1_NODES = STATES / FAN_IN;
  localparam int TREE2_NODES = TREE1_NODES / FAN_IN;
  localparam int UNREACHED_METRIC = -256;

  typedef logic [PATH_METRIC_W-1:0] metric_t;
  typedef logic [SURVIVOR_BITS-1:0] survivor_t;
  typedef logic signed [BRANCH_METRIC_W-1:0] branch_t;

  // Tree node, the oldest survivor bit of its best state
  typedef struct packed {
    metric_t metric;
    logic    oldest;
  } node_t;

  // Coded bits {c1, c0} entering a state, given the predecessor's oldest bit
  function automatic logic [1:0] branch_code(logic [MEMORY-1:0] state, logic pred_bit);
    logic [MEMORY:0] window;
    window = {state, pred_bit};
    branch_code = {^(window & CONV_G1), ^(window & CONV_G0)};
  endfunction

  // Modular compare, the challenger wins only when strictly larger
  function automatic logic beats(metric_t challenger, metric_t holder);
    metric_t difference;
    difference = challenger - holder;
    beats = !difference[PATH_METRIC_W-1] && (difference != '0);
  endfunction

  function automatic node_t best_of(node_t low, node_t high);
    best_of = beats(high.metric, low.metric) ? high : low;
  endfunction

  function automatic node_t best_of_four(node_t first, node_t second, node_t third, node_t fourth);
    best_of_four = best_of(best_of(first, second), best_of(third, fourth));
  endfunction

  metric_t metric_r[STATES];
  metric_t metric_nxt[STATES];
  survivor_t survivor_r[STATES];
  survivor_t survivor_nxt[STATES];

  logic acs_valid_r;
  logic acs_decide_r;
  logic acs_last_r;
  logic tree1_valid_r;
  logic tree1_decide_r;
  logic tree1_last_r;
  node_t tree1_r[TREE1_NODES];
  node_t tree1_nxt[TREE1_NODES];
  logic tree2_valid_r;
  logic tree2_decide_r;
  logic tree2_last_r;
  node_t tree2_r[TREE2_NODES];
  node_t tree2_nxt[TREE2_NODES];
  logic out_valid_r;
  logic out_last_r;
  logic out_bit_r;
  logic root_oldest;

  // Add, compare and select for every state
  always_comb begin
    for (int state = 0; state < STATES; state++) begin
      logic [MEMORY-1:0] pred_low;
      logic [MEMORY-1:0] pred_high;
      branch_t branch_low;
      branch_t branch_high;
      metric_t candidate_low;
      metric_t candidate_high;
      logic take_high;
      logic [SURVIVOR_BITS-2:0] kept_low;
      logic [SURVIVOR_BITS-2:0] kept_high;

      pred_low = MEMORY'(2 * (state % HALF_STATES));
      pred_high = pred_low | MEMORY'(1);
      branch_low = i_branch[branch_code(MEMORY'(state), 1'b0)];
      branch_high = i_branch[branch_code(MEMORY'(state), 1'b1)];
      candidate_low = metric_r[pred_low] + metric_t'(branch_low);
      candidate_high = metric_r[pred_high] + metric_t'(branch_high);
      take_high = beats(candidate_high, candidate_low);

      metric_nxt[state] = take_high ? candidate_high : candidate_low;
      kept_low = survivor_r[pred_low][SURVIVOR_BITS-2:0];
      kept_high = survivor_r[pred_high][SURVIVOR_BITS-2:0];
      survivor_nxt[state] = {take_high ? kept_high : kept_low, take_high};
    end
  end

  // Start every section in state zero
  always_ff @(posedge i_clk) begin
    if (i_init) begin
      for (int state = 0; state < STATES; state++) begin
        metric_r[state] <= (state == 0) ? '0 : metric_t'(UNREACHED_METRIC);
      end
    end else if (i_step) begin
      metric_r <= metric_nxt;
    end
    if (i_step) survivor_r <= survivor_nxt;
  end

  // Reduce four states per stage, two compare levels each
  always_comb begin
    for (int group = 0; group < TREE1_NODES; group++) begin
      node_t leaf[FAN_IN];
      for (int member = 0; member < FAN_IN; member++) begin
        leaf[member] = '{
            metric: metric_r[group*FAN_IN+member],
            oldest: survivor_r[group*FAN_IN+member][SURVIVOR_BITS-1]
        };
      end
      tree1_nxt[group] = best_of_four(leaf[0], leaf[1], leaf[2], leaf[3]);
    end
  end

  always_comb begin
    for (int group = 0; group < TREE2_NODES; group++) begin
      tree2_nxt[group] = best_of_four(
        tree1_r[group*FAN_IN],
        tree1_r[group*FAN_IN+1],
        tree1_r[group*FAN_IN+2],
        tree1_r[group*FAN_IN+3]
      );
    end
  end

  assign root_oldest = best_of_four(tree2_r[0], tree2_r[1], tree2_r[2], tree2_r[3]).oldest;

  // Step tokens through the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      acs_valid_r   <= 1'b0;
      tree1_valid_r <= 1'b0;
      tree2_valid_r <= 1'b0;
      out_valid_r   <= 1'b0;
      out_last_r    <= 1'b0;
    end else begin
      acs_valid_r   <= i_step;
      tree1_valid_r <= acs_valid_r && (acs_decide_r || acs_last_r);
      tree2_valid_r <= tree1_valid_r;
      out_valid_r   <= tree2_valid_r && tree2_decide_r;
      out_last_r    <= tree2_valid_r && tree2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    acs_decide_r   <= i_step_decide;
    acs_last_r     <= i_step_last;
    tree1_decide_r <= acs_decide_r;
    tree1_last_r   <= acs_last_r;
    tree1_r        <= tree1_nxt;
    tree2_decide_r <= tree1_decide_r;
    tree2_last_r   <= tree1_last_r;
    tree2_r        <= tree2_nxt;
    out_bit_r      <= root_oldest;
  end

  assign o_bit_valid = out_valid_r;
  assign o_bit = out_bit_r;
  assign o_end = out_last_r;
  assign o_final_path = survivor_r[0];
  assign o_busy = acs_valid_r || tree1_valid_r || tree2_valid_r || out_valid_r || out_last_r;

`ifndef SYNTHESIS
  localparam int SPREAD_MAX = 396;

  function automatic logic within_spread(metric_t metric, metric_t reference);
    int difference;
    difference = int'(signed'(metric - reference));
    within_spread = (difference <= SPREAD_MAX) && (difference >= -SPREAD_MAX);
  endfunction

  logic [STATES-1:0] spread_ok;
  always_comb begin
    for (int state = 0; state < STATES; state++) begin
      spread_ok[state] = within_spread(metric_r[state], metric_r[0]);
    end
  end

  // Step controls
  a_init_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_init && i_step));
  a_decide_or_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_step |-> !(i_step_decide && i_step_last));
  a_token_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(out_valid_r && out_last_r));

  // Modular compare stays exact
  a_metric_spread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) acs_valid_r |-> &spread_ok);
`endif

endmodule
