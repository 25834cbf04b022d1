// Correlation store of the estimate symbols

module al_rx_chest_store
  import al_rx_pkg::*;
#(
    parameter  int SLOTS  = 16,
    parameter  int LANES  = 4,
    localparam int SLOT_W = $clog2(SLOTS),
    localparam int LANE_W = $clog2(LANES),
    localparam int ROW_W  = BANK_TAP_W - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // One bank beat of a stored symbol
    input logic                         i_wr_valid,
    input logic        [    SLOT_W-1:0] i_wr_slot,
    input logic        [BANK_TAP_W-1:0] i_wr_tap,
    input logic signed [BANK_ACC_W-1:0] i_wr_re,
    input logic signed [BANK_ACC_W-1:0] i_wr_im,

    // A row of taps (LANES r to LANES r + LANES - 1), in the next cycle
    input  logic                                     i_rd_valid,
    input  logic        [SLOT_W-1:0]                 i_rd_slot,
    input  logic        [ ROW_W-1:0]                 i_rd_row,
    output logic signed [ LANES-1:0][BANK_ACC_W-1:0] o_rd_re,
    output logic signed [ LANES-1:0][BANK_ACC_W-1:0] o_rd_im
);

  // A bank holds eight symbols of one lane, so a row reads one bank of each lane
  localparam int WORD_W = 32;
  localparam int DEPTH = 256;
  localparam int SLOTS_PER_BANK = DEPTH / (BANK_TAPS / LANES);
  localparam int LOCAL_W = $clog2(SLOTS_PER_BANK);
  localparam int GROUPS = SLOTS / SLOTS_PER_BANK;
  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int BANKS = LANES * GROUPS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int MEMORY_BITS = BANKS * DEPTH * WORD_W;
  localparam int DATA_W = 2 * BANK_ACC_W;

  logic [  BANKS-1:0] ram_en;
  logic [  BANKS-1:0] ram_we;
  logic [ ADDR_W-1:0] ram_addr   [BANKS];
  logic [ WORD_W-1:0] ram_wdata;
  logic [ WORD_W-1:0] ram_rdata  [BANKS];
  logic [GROUP_W-1:0] wr_group;
  logic [GROUP_W-1:0] rd_group;
  logic [GROUP_W-1:0] rd_group_r;

  assign wr_group  = GROUP_W'(i_wr_slot >> LOCAL_W);
  assign rd_group  = GROUP_W'(i_rd_slot >> LOCAL_W);
  assign ram_wdata = WORD_W'({i_wr_re, i_wr_im});

  // Pick the banks of each access, bank lane * GROUPS + group
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_en[b]   = 1'b0;
      ram_we[b]   = 1'b0;
      ram_addr[b] = '0;
      if (i_wr_valid && b == int'(i_wr_tap[LANE_W-1:0]) * GROUPS + int'(wr_group)) begin
        ram_en[b]   = 1'b1;
        ram_we[b]   = 1'b1;
        ram_addr[b] = {i_wr_slot[LOCAL_W-1:0], i_wr_tap[BANK_TAP_W-1:LANE_W]};
      end else if (i_rd_valid && b % GROUPS == int'(rd_group)) begin
        ram_en[b]   = 1'b1;
        ram_addr[b] = {i_rd_slot[LOCAL_W-1:0], i_rd_row};
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    al_ram_sp #(
        .WIDTH      (WORD_W),
        .DEPTH      (DEPTH),
        .MEMORY_BITS(MEMORY_BITS)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata[b])
    );
  end

  // Read data of every lane
  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_group_r <= rd_group;
    end
  end

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      o_rd_re[p] = ram_rdata[p*GROUPS+int'(rd_group_r)][DATA_W-1:BANK_ACC_W];
      o_rd_im[p] = ram_rdata[p*GROUPS+int'(rd_group_r)][BANK_ACC_W-1:0];
    end
  end

`ifndef SYNTHESIS
  // Symbols are stored before they are read back, never both at once
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_valid && i_rd_valid));

  initial begin
    assert (SLOTS % SLOTS_PER_BANK == 0 && GROUPS > 1 && LOCAL_W + ROW_W == ADDR_W)
    else $error("al_rx_chest_store: slots must fill whole banks");
  end
`endif

endmodule
