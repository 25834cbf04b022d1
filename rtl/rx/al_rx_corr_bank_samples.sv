// Correlator bank sample window

module al_rx_corr_bank_samples
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
#(
    parameter  int PORTS = 3,
    localparam int DEPTH = 16,
    localparam int POS_W = $clog2(DEPTH)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_abort,
    input  logic                             i_word_valid,
    input  adc_word_t                        i_word,
    output logic                             o_have,
    output logic        [SAMPLE_INDEX_W-1:0] o_head,
    output logic        [SAMPLE_INDEX_W-1:0] o_head_next,
    output logic        [SAMPLE_INDEX_W-1:0] o_low,
    input  logic        [         POS_W-1:0] i_read_pos  [PORTS],
    output adc_sample_t [  BEAT_SAMPLES-1:0] o_read      [PORTS]
);

  localparam logic [SAMPLE_INDEX_W-1:0] WORD_STEP = SAMPLE_INDEX_W'(ADC_LANES);
  localparam logic [SAMPLE_INDEX_W-1:0] KEEP = SAMPLE_INDEX_W'(DEPTH);

  adc_sample_t                      window_r     [DEPTH];
  logic                             word_valid_r;
  adc_word_t                        word_r;
  logic        [SAMPLE_INDEX_W-1:0] word_head_r;
  logic                             have_r;
  logic                             have_nxt;
  logic        [SAMPLE_INDEX_W-1:0] head_r;
  logic        [SAMPLE_INDEX_W-1:0] head_nxt;
  logic        [SAMPLE_INDEX_W-1:0] low_r;
  logic        [SAMPLE_INDEX_W-1:0] low_nxt;
  logic signed [SAMPLE_INDEX_W-1:0] low_gap;

  // Register the word with the index past its last sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= i_word_valid && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r      <= i_word;
    word_head_r <= i_word.index + WORD_STEP;
  end

  // Track the newest and the oldest sample held
  always_comb begin
    low_gap  = word_head_r - KEEP - low_r;
    have_nxt = have_r;
    head_nxt = head_r;
    low_nxt  = low_r;

    if (word_valid_r) begin
      have_nxt = 1'b1;
      head_nxt = word_head_r;
      if (!have_r) begin
        low_nxt = word_r.index;
      end else if (low_gap >= 0) begin
        low_nxt = word_head_r - KEEP;
      end
    end

    if (i_abort) begin
      have_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_r <= 1'b0;
    end else begin
      have_r <= have_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    low_r  <= low_nxt;
  end

  // Write each lane at its index modulo the depth
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    logic [POS_W-1:0] lane;

    assign lane = POS_W'(e) - word_r.index[POS_W-1:0];

    always_ff @(posedge i_clk) begin
      for (int l = 0; l < ADC_LANES; l++) begin
        if (word_valid_r && (lane == POS_W'(l))) begin
          window_r[e] <= word_r.samples[l];
        end
      end
    end
  end

  // Read four consecutive samples per port
  always_comb begin
    logic [POS_W-1:0] position;
    for (int p = 0; p < PORTS; p++) begin
      for (int l = 0; l < BEAT_SAMPLES; l++) begin
        position     = i_read_pos[p] + POS_W'(l);
        o_read[p][l] = window_r[position];
      end
    end
  end

  always_comb begin
    o_have      = have_r;
    o_head      = head_r;
    o_head_next = head_nxt;
    o_low       = low_r;
  end

`ifndef SYNTHESIS
  // Words come at most every second cycle
  a_word_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_word_valid |=> !i_word_valid);

  // Words follow one another without a gap in index
  a_word_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    word_valid_r && have_r && !i_abort |-> word_r.index == head_r);

  // The oldest sample held stays within the window
  a_low_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) have_r |-> (head_r - low_r) <= KEEP);

  // Nothing is held out of reset
  a_reset_empty :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_have);
`endif

endmodule
