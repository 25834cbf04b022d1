// System time counter

module al_timebase #(
    parameter int TIME_W = al_pkg::TIME_W
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_load,
    // Bits 3:0 of a load are dropped, because the time is on the sample grid.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [TIME_W-1:0] i_load_value,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [TIME_W-1:0] o_time
);

  import al_pkg::*;

  localparam int FRAC_W = 4;
  localparam logic [TIME_W-1:0] CYCLE_UNITS = TIME_W'(UNITS_PER_CYCLE);

  logic [TIME_W-1:0] time_r;
  logic [TIME_W-1:0] time_nxt;

  // Advance one cycle or take a load
  always_comb begin
    if (i_load) begin
      time_nxt = {i_load_value[TIME_W-1:FRAC_W], {FRAC_W{1'b0}}};
    end else begin
      time_nxt = time_r + CYCLE_UNITS;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_nxt;
    end
  end

  assign o_time = time_r;

`ifndef SYNTHESIS
  // Sample bits stay clear
  a_frac_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) time_r[FRAC_W-1:0] == '0);

  // Steady advance without a load
  a_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_load |=> time_r == $past(
      time_r
  ) + CYCLE_UNITS || !$past(
      i_rst_n
  ));
`endif

endmodule
