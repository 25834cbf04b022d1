// Pulse shaper under its load rule

// Passes every input through except a frame start that breaks the rule: a
// frame start comes at least 10 cycles after the latest configuration load,
// and that load was taken after the last reset cycle. A sequence that keeps
// the rule passes unchanged; one that breaks it loses the offending frame
// starts and then keeps it, so equal outputs for all inputs of this wrapper
// mean equal outputs for all legal inputs.

module al_pulse_shaper_contract
  import al_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_load,
    input logic [PHASE_W-1:0] i_phase,
    input logic               i_shape,
    input logic [ GAIN_W-1:0] i_gain,
    input logic               i_cw_en,
    input logic [SAMPLE_W-1:0] i_cw_sample,

    input chip_t [ LANES-1:0] i_slots,
    input logic               i_frame_start,
    input logic               i_rmarker,
    input logic  [LANE_W-1:0] i_rmarker_lane,
    input logic               i_last,
    input logic  [LANE_W-1:0] i_last_lane,
    input logic               i_last_parity,

    output logic [ LANES-1:0][SAMPLE_W-1:0] o_dac,
    output logic                            o_rmarker,
    output logic [LANE_W-1:0]               o_rmarker_lane,
    output logic                            o_last_tap,
    output logic                            o_last_tap_parity
);

  localparam int LEAD = 10;

  // Cycles since the latest load
  logic       contract_loaded_r;
  logic [3:0] contract_since_r;
  logic       contract_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      contract_loaded_r <= 1'b0;
      contract_since_r  <= '0;
    end else if (i_load) begin
      contract_loaded_r <= 1'b1;
      contract_since_r  <= 4'd1;
    end else if (contract_since_r != 4'(LEAD)) begin
      contract_since_r <= contract_since_r + 1'b1;
    end
  end

  // Legal frame start
  assign contract_start = i_frame_start && !i_load && contract_loaded_r && (contract_since_r == 4'(LEAD));

  al_pulse_shaper u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_load           (i_load),
      .i_phase          (i_phase),
      .i_shape          (i_shape),
      .i_gain           (i_gain),
      .i_cw_en          (i_cw_en),
      .i_cw_sample      (i_cw_sample),
      .i_slots          (i_slots),
      .i_frame_start    (contract_start),
      .i_rmarker        (i_rmarker),
      .i_rmarker_lane   (i_rmarker_lane),
      .i_last           (i_last),
      .i_last_lane      (i_last_lane),
      .i_last_parity    (i_last_parity),
      .o_dac            (o_dac),
      .o_rmarker        (o_rmarker),
      .o_rmarker_lane   (o_rmarker_lane),
      .o_last_tap       (o_last_tap),
      .o_last_tap_parity(o_last_tap_parity)
  );

endmodule
