// Two-stage split multiplier

module al_rx_mul_split #(
    parameter  int A_W     = 14,
    parameter  int B_W     = 14,
    // Low part of each operand, 0 to keep that operand whole
    parameter  int A_LOW_W = 0,
    parameter  int B_LOW_W = B_W / 2,
    localparam int P_W     = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_product
);

  localparam int A_PARTS = (A_LOW_W > 0) ? 2 : 1;
  localparam int B_PARTS = (B_LOW_W > 0) ? 2 : 1;
  localparam int A_SHIFT = (A_LOW_W > 0) ? A_LOW_W : 0;
  localparam int B_SHIFT = (B_LOW_W > 0) ? B_LOW_W : 0;

  // Each part carries a sign bit, zero for a low part
  localparam int A_PART_W = (A_LOW_W > 0) ? ((A_LOW_W + 1 > A_W - A_LOW_W) ? A_LOW_W + 1 : A_W - A_LOW_W) : A_W;
  localparam int B_PART_W = (B_LOW_W > 0) ? ((B_LOW_W + 1 > B_W - B_LOW_W) ? B_LOW_W + 1 : B_W - B_LOW_W) : B_W;
  localparam int PART_PRODUCT_W = A_PART_W + B_PART_W;

  logic signed [      A_PART_W-1:0] a_part  [A_PARTS];
  logic signed [      B_PART_W-1:0] b_part  [B_PARTS];
  logic signed [PART_PRODUCT_W-1:0] part_r  [A_PARTS][B_PARTS];
  logic signed [           P_W-1:0] joined;
  logic signed [           P_W-1:0] product_r;

  // Split the operands
  if (A_LOW_W > 0) begin : g_a_split
    assign a_part[0] = A_PART_W'($signed({1'b0, i_a[A_LOW_W-1:0]}));
    assign a_part[1] = A_PART_W'($signed(i_a[A_W-1:A_LOW_W]));
  end else begin : g_a_whole
    assign a_part[0] = i_a;
  end

  if (B_LOW_W > 0) begin : g_b_split
    assign b_part[0] = B_PART_W'($signed({1'b0, i_b[B_LOW_W-1:0]}));
    assign b_part[1] = B_PART_W'($signed(i_b[B_W-1:B_LOW_W]));
  end else begin : g_b_whole
    assign b_part[0] = i_b;
  end

  // Form the partial products
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < A_PARTS; i++) begin
      for (int j = 0; j < B_PARTS; j++) begin
        part_r[i][j] <= PART_PRODUCT_W'(a_part[i]) * PART_PRODUCT_W'(b_part[j]);
      end
    end
  end

  // Add them at their weights
  always_comb begin
    joined = '0;
    for (int i = 0; i < A_PARTS; i++) begin
      for (int j = 0; j < B_PARTS; j++) begin
        joined = joined + (P_W'(part_r[i][j]) <<< (i * A_SHIFT + j * B_SHIFT));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= joined;
  end

  assign o_product = product_r;

`ifndef SYNTHESIS
  initial begin
    assert (A_LOW_W >= 0 && A_LOW_W < A_W && B_LOW_W >= 0 && B_LOW_W < B_W)
    else $error("al_rx_mul_split: split widths out of range");
  end

  // The product is exact two cycles after its operands
  a_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !$isunknown($past(i_a, 2)) && !$isunknown($past(i_b, 2))
                   |-> o_product == P_W'($past(i_a, 2)) * P_W'($past(i_b, 2)));
`endif

endmodule
