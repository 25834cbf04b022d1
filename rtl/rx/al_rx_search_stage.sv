// Walsh-Hadamard butterfly and commutator

module al_rx_search_stage #(
    parameter  int IN_W  = 7,
    parameter  int DELAY = 32,
    localparam int OUT_W = IN_W + 1
) (
    input  logic                    i_clk,
    input  logic                    i_enable,
    input  logic                    i_swap,
    input  logic signed [ IN_W-1:0] i_upper_re,
    input  logic signed [ IN_W-1:0] i_upper_im,
    input  logic signed [ IN_W-1:0] i_lower_re,
    input  logic signed [ IN_W-1:0] i_lower_im,
    output logic signed [OUT_W-1:0] o_upper_re,
    output logic signed [OUT_W-1:0] o_upper_im,
    output logic signed [OUT_W-1:0] o_lower_re,
    output logic signed [OUT_W-1:0] o_lower_im
);

  logic signed [OUT_W-1:0] sum_re_r;
  logic signed [OUT_W-1:0] sum_im_r;
  logic signed [OUT_W-1:0] diff_re_r;
  logic signed [OUT_W-1:0] diff_im_r;

  // Add and subtract the pair
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      sum_re_r  <= OUT_W'(i_upper_re) + OUT_W'(i_lower_re);
      sum_im_r  <= OUT_W'(i_upper_im) + OUT_W'(i_lower_im);
      diff_re_r <= OUT_W'(i_upper_re) - OUT_W'(i_lower_re);
      diff_im_r <= OUT_W'(i_upper_im) - OUT_W'(i_lower_im);
    end
  end

  if (DELAY == 0) begin : g_last

    assign o_upper_re = sum_re_r;
    assign o_upper_im = sum_im_r;
    assign o_lower_re = diff_re_r;
    assign o_lower_im = diff_im_r;

  end else begin : g_commutator

    logic signed [OUT_W-1:0] upper_re_r [DELAY];
    logic signed [OUT_W-1:0] upper_im_r [DELAY];
    logic signed [OUT_W-1:0] lower_re_r [DELAY];
    logic signed [OUT_W-1:0] lower_im_r [DELAY];
    logic signed [OUT_W-1:0] cross_re;
    logic signed [OUT_W-1:0] cross_im;
    logic signed [OUT_W-1:0] through_re;
    logic signed [OUT_W-1:0] through_im;

    // Swap the delayed sums with the current differences every DELAY pairs
    always_comb begin
      if (i_swap) begin
        through_re = diff_re_r;
        through_im = diff_im_r;
        cross_re   = upper_re_r[DELAY-1];
        cross_im   = upper_im_r[DELAY-1];
      end else begin
        through_re = upper_re_r[DELAY-1];
        through_im = upper_im_r[DELAY-1];
        cross_re   = diff_re_r;
        cross_im   = diff_im_r;
      end
    end

    // Delay the sums before the switch and the crossed values after it
    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        upper_re_r[0] <= sum_re_r;
        upper_im_r[0] <= sum_im_r;
        lower_re_r[0] <= cross_re;
        lower_im_r[0] <= cross_im;
        for (int i = 1; i < DELAY; i++) begin
          upper_re_r[i] <= upper_re_r[i-1];
          upper_im_r[i] <= upper_im_r[i-1];
          lower_re_r[i] <= lower_re_r[i-1];
          lower_im_r[i] <= lower_im_r[i-1];
        end
      end
    end

    // The delayed side carries the lower index of the next pair
    assign o_upper_re = lower_re_r[DELAY-1];
    assign o_upper_im = lower_im_r[DELAY-1];
    assign o_lower_re = through_re;
    assign o_lower_im = through_im;

  end

`ifndef SYNTHESIS
  // Switch known whenever the stage moves
  a_swap_known :
  assert property (@(posedge i_clk) i_enable |-> !$isunknown(i_swap));
`endif

endmodule
