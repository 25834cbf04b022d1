// Single-port RAM wrapper

module al_ram_sp #(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 256,
    parameter  int MEMORY_BITS = WIDTH * DEPTH,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // A bank goes to flops only when its whole memory, every bank of it counted, fits the limit
  localparam int FLOP_LIMIT_BITS = 4096;

  if (MEMORY_BITS <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else if (WIDTH <= 25 && DEPTH == 64) begin : g_macro_64x25
    localparam int MACRO_W = 25;

    /* verilator lint_off UNUSEDSIGNAL */
    logic [MACRO_W-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    fakeram7_64x25 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (MACRO_W'(i_wdata)),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];

  end else if (WIDTH <= 28 && DEPTH == 64) begin : g_macro_64x28
    localparam int MACRO_W = 28;

    /* verilator lint_off UNUSEDSIGNAL */
    logic [MACRO_W-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    fakeram7_64x28 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (MACRO_W'(i_wdata)),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];

  end else if (WIDTH == 32 && DEPTH == 256) begin : g_macro_256x32
    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );

  end else begin : g_no_macro
    $error("al_ram_sp: no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  logic access_unknown;

  assign access_unknown = $isunknown(i_en) || (i_en && $isunknown({i_we, i_addr}));

  // Keep the access known, because the macro corrupts every word on an unknown enable or address.
  // The check starts at the second edge, since the wrapper sees no reset and the users' enables
  // come from registers that the first edge resets.
  a_access_known :
  assert property (@(posedge i_clk) 1'b1 |=> !access_unknown);

  if (DEPTH < (1 << ADDR_W)) begin : g_range_check
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> i_addr < ADDR_W'(DEPTH));
  end
`endif

endmodule
