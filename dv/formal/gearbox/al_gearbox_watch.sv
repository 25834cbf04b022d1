// Gearbox checks with a pseudo-random chip tag

module al_gearbox_watch
  import al_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input chip_word_t              i_cw,
    input logic                    i_cw_valid,
    input logic                    i_cw_ready,
    input logic                    i_go,
    input logic       [LANE_W-1:0] i_go_lane,
    input logic                    i_go_parity,
    input logic                    i_abort,
    input chip_t      [ LANES-1:0] i_slots,
    input logic                    i_frame_start,
    input logic                    i_rmarker,
    input logic       [LANE_W-1:0] i_rmarker_lane,
    input logic                    i_last,
    input logic       [LANE_W-1:0] i_last_lane,
    input logic                    i_last_parity,
    input logic                    i_underrun,
    input logic                    i_underrun_parity
);

  localparam int LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;

  logic [LFSR_W-1:0] lfsr_r;
  logic [LFSR_W-1:0] lfsr_nxt;

  // Step a Galois LFSR once a cycle
  always_comb begin
    lfsr_nxt = lfsr_r >> 1;
    if (lfsr_r[0]) lfsr_nxt = lfsr_nxt ^ LFSR_TAPS;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lfsr_r <= LFSR_SEED;
    else lfsr_r <= lfsr_nxt;
  end

  al_gearbox_check u_check (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cw             (i_cw),
      .i_cw_valid       (i_cw_valid),
      .i_cw_ready       (i_cw_ready),
      .i_go             (i_go),
      .i_go_lane        (i_go_lane),
      .i_go_parity      (i_go_parity),
      .i_abort          (i_abort),
      .i_slots          (i_slots),
      .i_frame_start    (i_frame_start),
      .i_rmarker        (i_rmarker),
      .i_rmarker_lane   (i_rmarker_lane),
      .i_last           (i_last),
      .i_last_lane      (i_last_lane),
      .i_last_parity    (i_last_parity),
      .i_underrun       (i_underrun),
      .i_underrun_parity(i_underrun_parity),
      .i_watch          (lfsr_r[0]),
      .i_watch_chip     (lfsr_r[2:1])
  );

endmodule
