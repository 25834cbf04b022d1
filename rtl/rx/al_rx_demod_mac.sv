// Demodulator shared multiplier

module al_rx_demod_mac
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_demod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Operands and where their product lands, readable six cycles later
    input logic signed [  MUL_A_W-1:0] i_a,
    input logic signed [  MUL_B_W-1:0] i_b,
    input mac_dest_e                   i_dest,
    input mac_mode_e                   i_mode,
    input logic        [AMP_EXP_W-1:0] i_exp,

    output mac_results_t o_results
);

  // Halves of a and b, the products of each half of a with b, and the halves of the running sum
  localparam int A_LOW_W = MUL_A_W / 2;
  localparam int A_HIGH_W = MUL_A_W - A_LOW_W;
  localparam int B_LOW_W = MUL_B_W / 2 + 1;
  localparam int LOW_PRODUCT_W = A_LOW_W + 1 + MUL_B_W;
  localparam int HIGH_PRODUCT_W = A_HIGH_W + MUL_B_W;
  localparam int CARRY_W = LOW_PRODUCT_W - A_LOW_W;
  localparam int SUM_LOW_W = A_LOW_W;
  localparam int SUM_HIGH_W = MAC_ACC_W - SUM_LOW_W;

  typedef logic signed [MAC_ACC_W-1:0] acc_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [SUM_HIGH_W-1:0] high_t;

  // Stage a: operands
  logic signed [MUL_A_W-1:0] a_r;
  logic signed [MUL_B_W-1:0] b_r;
  logic signed [MUL_B_W-1:0] b_copy_r;
  mac_dest_e a_dest_r;
  mac_mode_e a_mode_r;

  // Stages q and p: products of the halves of a with the halves of b, then with b
  logic signed [LOW_PRODUCT_W-1:0] p_low;
  logic signed [HIGH_PRODUCT_W-1:0] p_high;
  mac_dest_e q_dest_r;
  mac_mode_e q_mode_r;
  mac_dest_e p_dest_r;
  mac_mode_e p_mode_r;

  // Stage l: low half of the sum, and the parts of the high half's terms
  logic [SUM_LOW_W-1:0] sum_low_r;
  logic carry_r;
  logic signed [CARRY_W-1:0] l_spill_r;
  logic signed [HIGH_PRODUCT_W-1:0] l_high_r;
  mac_dest_e l_dest_r;
  mac_mode_e l_mode_r;

  // Stage h: high half of the sum
  high_t sum_high_r;
  logic [SUM_LOW_W-1:0] h_low_r;
  mac_dest_e h_dest_r;
  mac_mode_e h_mode_r;

  mac_results_t results_r;

  logic [SUM_LOW_W:0] low_next;
  acc_t sum;
  norm_t scaled;

  // Control of each stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      a_dest_r <= MAC_NONE;
      q_dest_r <= MAC_NONE;
      p_dest_r <= MAC_NONE;
      l_dest_r <= MAC_NONE;
      h_dest_r <= MAC_NONE;
    end else begin
      a_dest_r <= i_dest;
      q_dest_r <= a_dest_r;
      p_dest_r <= q_dest_r;
      l_dest_r <= p_dest_r;
      h_dest_r <= l_dest_r;
    end
  end

  // Register the operands, then multiply each half of a by b. The high half of a reads a copy of
  // b that loads only with a product, so synthesis keeps the two registers apart and each drives
  // half the rows.
  always_ff @(posedge i_clk) begin
    a_r <= i_a;
    b_r <= i_b;
    if (i_dest != MAC_NONE) begin
      b_copy_r <= i_b;
    end
    a_mode_r <= i_mode;
    q_mode_r <= a_mode_r;
    p_mode_r <= q_mode_r;
  end

  al_rx_mul_split #(
      .A_W    (A_LOW_W + 1),
      .B_W    (MUL_B_W),
      .A_LOW_W(0),
      .B_LOW_W(B_LOW_W)
  ) u_low (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      ($signed({1'b0, a_r[A_LOW_W-1:0]})),
      .i_b      (b_r),
      .o_product(p_low)
  );

  al_rx_mul_split #(
      .A_W    (A_HIGH_W),
      .B_W    (MUL_B_W),
      .A_LOW_W(0),
      .B_LOW_W(B_LOW_W)
  ) u_high (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (a_r[MUL_A_W-1:A_LOW_W]),
      .i_b      (b_copy_r),
      .o_product(p_high)
  );

  // Add the low half, loading it on the first product of a sum, and keep its carry
  assign low_next = {1'b0, (p_mode_r == MAC_ADD) ? sum_low_r : SUM_LOW_W'(0)}
      + {1'b0, p_low[SUM_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    sum_low_r <= low_next[SUM_LOW_W-1:0];
    carry_r   <= low_next[SUM_LOW_W];
    l_spill_r <= p_low[LOW_PRODUCT_W-1:SUM_LOW_W];
    l_high_r  <= p_high;
    l_mode_r  <= p_mode_r;
  end

  // Add the high half a cycle later, with the low half's carry
  always_ff @(posedge i_clk) begin
    sum_high_r <= ((l_mode_r == MAC_ADD) ? sum_high_r : high_t'(0)) + high_t'(l_high_r)
        + high_t'(l_spill_r) + high_t'(carry_r);
    h_low_r <= sum_low_r;
    h_mode_r <= l_mode_r;
  end

  // Land the sum at its destination, or scale it by the amplitude's exponent
  assign sum = {sum_high_r, h_low_r};
  assign scaled = norm_t'(sum) >>> i_exp;

  always_ff @(posedge i_clk) begin
    case (h_dest_r)
      MAC_TAU2: results_r.tau2 <= sum;
      MAC_Y0R:  results_r.y0r <= sum;
      MAC_Y0I:  results_r.y0i <= sum;
      MAC_Y1R:  results_r.y1r <= sum;
      MAC_Y1I:  results_r.y1i <= sum;
      MAC_A0:   results_r.a0 <= sum;
      MAC_Q0:   results_r.q0 <= sum;
      MAC_A1:   results_r.a1 <= sum;
      MAC_Q1:   results_r.q1 <= sum;
      MAC_GR:   results_r.gr <= sum;
      MAC_GI:   results_r.gi <= sum;
      MAC_DT:   results_r.dt <= sum;
      MAC_G0N:  results_r.g0n <= scaled;
      MAC_G1N:  results_r.g1n <= scaled;
      MAC_ERRN: results_r.errn <= scaled;
      MAC_DTN:  results_r.dtn <= scaled;
      default:  ;
    endcase
  end

  assign o_results = results_r;

`ifndef SYNTHESIS
  // Scaling is a mode of the normalised destinations only
  a_norm_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   h_dest_r inside {MAC_G0N, MAC_G1N, MAC_ERRN, MAC_DTN} |-> h_mode_r == MAC_NORM);
  a_sum_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   h_mode_r == MAC_NORM && h_dest_r != MAC_NONE
                   |-> h_dest_r inside {MAC_G0N, MAC_G1N, MAC_ERRN, MAC_DTN});

  // A sum's products come in consecutive cycles, the first one loaded
  a_add_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   i_mode == MAC_ADD && i_dest != MAC_NONE
                   |-> a_dest_r == i_dest && a_mode_r inside {MAC_LOAD, MAC_ADD});
  a_no_subtract :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   i_dest != MAC_NONE |-> i_mode != MAC_SUB);

  // The halves add up to the sum of the whole products
  acc_t whole_product;
  acc_t expect_p_r;
  acc_t expect_l_r;
  acc_t expect_sum_r;
  assign whole_product = acc_t'(a_r) * acc_t'(b_r);

  acc_t expect_q_r;

  always_ff @(posedge i_clk) begin
    expect_q_r <= whole_product;
    expect_p_r <= expect_q_r;
    expect_l_r <= expect_p_r;
    expect_sum_r <= ((l_mode_r == MAC_ADD) ? expect_sum_r : acc_t'(0)) + expect_l_r;
  end

  a_sum_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   h_dest_r != MAC_NONE |-> sum == expect_sum_r);
`endif

endmodule
