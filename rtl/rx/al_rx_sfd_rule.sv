// SFD pattern search on the soft values

module al_rx_sfd_rule
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    parameter int VALUE_W = 24,
    localparam int COHERENT_W = 9
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Window start and its polarity byte
    input logic                   i_clear,
    input logic [SFD_SYMBOLS-1:0] i_sfd_pol,

    // Soft value of the symbol in hand, pushed at the error step unless it opens the loop
    input logic                      i_push,
    input logic signed [VALUE_W-1:0] i_soft,

    // Coherent ratio of each symbol to its weights' predicted response, 4 fractional bits
    input logic                         i_coherent_valid,
    input logic                         i_coherent_judged,
    input logic signed [COHERENT_W-1:0] i_coherent,

    // Sequence steps
    input logic i_target,
    input logic i_correlate,
    input logic i_decide,

    // Results, steady from the decide step
    output logic o_done,
    output logic o_match
);

  // Soft values kept for the pattern, one more for the preamble symbol before it. Each alignment of
  // the pattern that ends later, the bare preamble and the preamble negated by a slipped loop are the
  // alternatives.
  localparam int HISTORY = SFD_SYMBOLS + 1;
  localparam int SEEN_W = $clog2(HISTORY + 1);
  localparam int ALTERNATIVES = HISTORY + 1;
  localparam int SLIPPED = HISTORY;
  localparam int MARGIN_SHIFT = 2;
  localparam int MEAN_SHIFT = 4;
  localparam int INDEX_W = $clog2(HISTORY + 1);
  localparam int SUM_W = VALUE_W + $clog2(HISTORY) + 1;

  localparam logic [SEEN_W-1:0] ALL_SEEN = SEEN_W'(HISTORY);
  localparam int COHERENT_SUM_W = COHERENT_W + $clog2(HISTORY) + 1;

  // The nine symbols along the template must reach half of what the predicted response gives them
  // through the CORDIC gain, 9 x 1.647 x 16 / 2
  localparam logic signed [COHERENT_SUM_W-1:0] COHERENT_LIMIT = COHERENT_SUM_W'(118);

  logic        [        SEEN_W-1:0] seen_r;
  logic        [       HISTORY-1:0] template_r;
  logic        [       HISTORY-1:0] alt_mask_r    [ALTERNATIVES];
  logic signed [       VALUE_W-1:0] soft_r        [     HISTORY];
  logic        [       VALUE_W-1:0] soft_mean_r;
  logic        [       VALUE_W-1:0] soft_abs;
  logic signed [         VALUE_W:0] mean_step;
  logic        [       INDEX_W-1:0] index_r;
  logic                             term_valid_r;
  logic signed [       VALUE_W-1:0] term_r;
  logic        [  ALTERNATIVES-1:0] select_r;
  logic signed [         SUM_W-1:0] delta_r;
  logic        [  ALTERNATIVES-1:0] add_r;
  logic                             flush_r;
  logic signed [         SUM_W-1:0] sum_r         [ALTERNATIVES];
  logic signed [         SUM_W-1:0] total_r;
  logic                             last;
  logic                             done_r;
  logic                             match;
  logic signed [    COHERENT_W-1:0] coherent_r    [     HISTORY];
  logic        [        SEEN_W-1:0] judged_r;
  logic signed [COHERENT_SUM_W-1:0] coherent_sum;
  logic                             coherent_ok_r;

  // Template of the last nine symbols, newest in bit 0 and set where the symbol is -1. SFD symbol i
  // is negated where bit i of the polarity byte is set, and the symbol before the SFD is +1.
  // Alternative 0 is the preamble, alternative a for 1 to 8 the pattern ending a symbols later and
  // the last one the negated preamble. Each mask marks where an alternative differs from the template.
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int j = 0; j < HISTORY; j++) begin
        template_r[j] <= j < SFD_SYMBOLS ? i_sfd_pol[SFD_SYMBOLS-1-j] : 1'b0;
      end
    end
    for (int a = 0; a < ALTERNATIVES; a++) begin
      for (int j = 0; j < HISTORY; j++) begin
        if (a == SLIPPED) begin
          alt_mask_r[a][j] <= !template_r[j];
        end else begin
          alt_mask_r[a][j] <= template_r[j] ^ (a != 0 && j + a < HISTORY && template_r[(j+a)%HISTORY]);
        end
      end
    end
  end

  // Mean size of the pushed soft values
  assign soft_abs  = i_soft[VALUE_W-1] ? VALUE_W'(-i_soft) : VALUE_W'(i_soft);
  assign mean_step = $signed({1'b0, soft_abs}) - $signed({1'b0, soft_mean_r});

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      if (seen_r == '0) begin
        soft_mean_r <= soft_abs;
      end else begin
        soft_mean_r <= VALUE_W'($signed({1'b0, soft_mean_r}) + (mean_step >>> MEAN_SHIFT));
      end
    end
  end

  // Keep the soft values, newest in entry 0
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      soft_r[0] <= i_soft;
      for (int j = 1; j < HISTORY; j++) begin
        soft_r[j] <= soft_r[j-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      seen_r <= '0;
    end else if (i_push && seen_r != ALL_SEEN) begin
      seen_r <= seen_r + 1'b1;
    end
  end

  // Keep the coherent ratios beside the soft values and count the judged ones in a row
  always_ff @(posedge i_clk) begin
    if (i_coherent_valid) begin
      coherent_r[0] <= i_coherent;
      for (int j = 1; j < HISTORY; j++) begin
        coherent_r[j] <= coherent_r[j-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      judged_r <= '0;
    end else if (i_coherent_valid) begin
      if (!i_coherent_judged) begin
        judged_r <= '0;
      end else if (judged_r != ALL_SEEN) begin
        judged_r <= judged_r + 1'b1;
      end
    end
  end

  always_comb begin
    coherent_sum = '0;
    for (int j = 0; j < HISTORY; j++) begin
      coherent_sum = template_r[j] ? coherent_sum - COHERENT_SUM_W'(coherent_r[j])
          : coherent_sum + COHERENT_SUM_W'(coherent_r[j]);
    end
  end

  // Register the test, which settles two cycles after the last ratio and long before the decision
  always_ff @(posedge i_clk) begin
    coherent_ok_r <= judged_r != ALL_SEEN || coherent_sum >= COHERENT_LIMIT;
  end

  // Correlate against every alternative, one symbol a cycle: the term is the soft value signed by
  // the template, a cycle later it loses the margin, and then it adds to the alternatives that
  // differ there. The terms start in the target step, when the history and the mean are already
  // steady, and the sums settle a cycle after the last term.
  assign last = index_r == INDEX_W'(HISTORY - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      term_valid_r <= 1'b0;
      add_r        <= '0;
      flush_r      <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      term_valid_r <= i_target || term_valid_r && !last;
      add_r        <= term_valid_r ? select_r : '0;
      flush_r      <= term_valid_r && last;
      done_r       <= flush_r || done_r && i_correlate;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_correlate) begin
      index_r <= '0;
    end else if (term_valid_r) begin
      index_r <= index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [INDEX_W-1:0] j;
    j = term_valid_r ? index_r + 1'b1 : '0;
    if (j < INDEX_W'(HISTORY)) begin
      term_r <= template_r[j] ? -soft_r[j] : soft_r[j];
      for (int a = 0; a < ALTERNATIVES; a++) begin
        select_r[a] <= alt_mask_r[a][j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    delta_r <= SUM_W'(term_r) - SUM_W'(soft_mean_r >> MARGIN_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    for (int a = 0; a < ALTERNATIVES; a++) begin
      if (!i_correlate) begin
        sum_r[a] <= '0;
      end else if (add_r[a]) begin
        sum_r[a] <= sum_r[a] + delta_r;
      end
    end
    if (!i_correlate) begin
      total_r <= '0;
    end else if (term_valid_r) begin
      total_r <= total_r + SUM_W'(term_r);
    end
  end

  // The SFD ends at this symbol when the template beats every alternative by its margin, the
  // pattern's own correlation is positive, and its coherent ratios reach the limit once nine of them
  // have a reference. The share of the symbols' energy is not tested, because any such limit rejects
  // the true SFD at the hardest mode's operating point.
  always_comb begin
    match = seen_r == ALL_SEEN && i_decide && !total_r[SUM_W-1] && coherent_ok_r;
    for (int a = 0; a < ALTERNATIVES; a++) begin
      if (alt_mask_r[a] != '0 && sum_r[a] <= 0) begin
        match = 1'b0;
      end
    end
  end

  assign o_done  = done_r;
  assign o_match = match;

`ifndef SYNTHESIS
  // Every correlation takes the nine soft values in order, and its end is held until the decision
  a_correlation_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   done_r && i_correlate |-> index_r == INDEX_W'(HISTORY));
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) flush_r |-> i_correlate);

  // Terms start only as the correlation step begins
  a_correlation_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   term_valid_r && index_r == '0 |-> i_correlate);

  // The coherent ratio of the symbol arrives before its decision
  a_coherent_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_coherent_valid |-> !i_decide);

  // The margin is taken from the mean of this symbol
  a_margin_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) add_r != '0 |-> !i_push);
`endif

endmodule
