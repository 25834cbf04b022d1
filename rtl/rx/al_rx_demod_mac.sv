// Demodulator shared multiplier

module al_rx_demod_mac
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_demod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Operands and where their product lands, two cycles later
    input logic signed [  MUL_A_W-1:0] i_a,
    input logic signed [  MUL_B_W-1:0] i_b,
    input mac_dest_e                   i_dest,
    input mac_mode_e                   i_mode,
    input logic        [AMP_EXP_W-1:0] i_exp,

    output mac_results_t o_results
);

  typedef logic signed [MAC_ACC_W-1:0] acc_t;
  typedef logic signed [NORM_W-1:0] norm_t;

  logic signed [MUL_A_W-1:0] a_r;
  logic signed [MUL_B_W-1:0] b_r;
  mac_dest_e dest_r;
  mac_mode_e mode_r;
  logic signed [MUL_W-1:0] product_r;
  mac_dest_e product_dest_r;
  mac_mode_e product_mode_r;
  mac_results_t results_r;

  acc_t product;
  acc_t base;
  acc_t landed;
  norm_t scaled;

  // Register the operands, then the product
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      dest_r <= MAC_NONE;
      product_dest_r <= MAC_NONE;
    end else begin
      dest_r <= i_dest;
      product_dest_r <= dest_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_r <= i_a;
    b_r <= i_b;
    mode_r <= i_mode;
    product_r <= a_r * b_r;
    product_mode_r <= mode_r;
  end

  // Add or subtract at the destination, or scale by the amplitude's exponent
  always_comb begin
    product = acc_t'(product_r);
    scaled  = norm_t'(product_r) >>> i_exp;
    case (product_dest_r)
      MAC_TAU2: base = results_r.tau2;
      MAC_Y0R:  base = results_r.y0r;
      MAC_Y0I:  base = results_r.y0i;
      MAC_Y1R:  base = results_r.y1r;
      MAC_Y1I:  base = results_r.y1i;
      MAC_A0:   base = results_r.a0;
      MAC_Q0:   base = results_r.q0;
      MAC_A1:   base = results_r.a1;
      MAC_Q1:   base = results_r.q1;
      MAC_GR:   base = results_r.gr;
      MAC_GI:   base = results_r.gi;
      MAC_DT:   base = results_r.dt;
      default:  base = '0;
    endcase
    case (product_mode_r)
      MAC_ADD: landed = base + product;
      MAC_SUB: landed = base - product;
      default: landed = product;
    endcase
  end

  always_ff @(posedge i_clk) begin
    case (product_dest_r)
      MAC_TAU2: results_r.tau2 <= landed;
      MAC_Y0R:  results_r.y0r <= landed;
      MAC_Y0I:  results_r.y0i <= landed;
      MAC_Y1R:  results_r.y1r <= landed;
      MAC_Y1I:  results_r.y1i <= landed;
      MAC_A0:   results_r.a0 <= landed;
      MAC_Q0:   results_r.q0 <= landed;
      MAC_A1:   results_r.a1 <= landed;
      MAC_Q1:   results_r.q1 <= landed;
      MAC_GR:   results_r.gr <= landed;
      MAC_GI:   results_r.gi <= landed;
      MAC_DT:   results_r.dt <= landed;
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
                   product_dest_r inside {MAC_G0N, MAC_G1N, MAC_ERRN, MAC_DTN}
                   |-> product_mode_r == MAC_NORM);
  a_sum_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   product_mode_r == MAC_NORM && product_dest_r != MAC_NONE
                   |-> product_dest_r inside {MAC_G0N, MAC_G1N, MAC_ERRN, MAC_DTN});
`endif

endmodule
