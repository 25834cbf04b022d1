// Slot timer bench top

module al_slot_tb
  import al_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_seq_enable,
    input  logic                      i_seq_disable,
    input  logic                      i_seq_step,
    input  logic                      i_timer_enable,
    input  logic                      i_timer_disable,
    input  logic [        TIME_W-1:0] i_time,
    input  logic [        TIME_W-1:0] i_start,
    input  logic [ SLOT_PERIOD_W-1:0] i_period,
    input  logic [   SLOT_CORR_W-1:0] i_corr,
    input  logic                      i_jitter_en,
    input  logic [JITTER_WIDTH_W-1:0] i_jitter_width,
    input  logic [      JITTER_W-1:0] i_jitter_seed,
    output logic                      o_seq_ready,
    output logic [        TIME_W-1:0] o_seq_start0,
    output logic [      JITTER_W-1:0] o_seq_jitter0,
    output logic [        TIME_W-1:0] o_seq_start1,
    output logic [      JITTER_W-1:0] o_seq_jitter1,
    output logic [  SLOT_COUNT_W-1:0] o_seq_count,
    output logic                      o_timer_ready,
    output logic [        TIME_W-1:0] o_timer_start0,
    output logic [      JITTER_W-1:0] o_timer_jitter0,
    output logic [        TIME_W-1:0] o_timer_start1,
    output logic [      JITTER_W-1:0] o_timer_jitter1,
    output logic [  SLOT_COUNT_W-1:0] o_timer_count
);

  slot_cfg_t        cfg;
  slot_cand_t [1:0] seq_cand;
  slot_cand_t [1:0] timer_cand;

  // Gather the configuration fields
  always_comb begin
    cfg              = '0;
    cfg.start        = i_start;
    cfg.period       = i_period;
    cfg.corr         = i_corr;
    cfg.jitter_en    = i_jitter_en;
    cfg.jitter_width = i_jitter_width;
    cfg.jitter_seed  = i_jitter_seed;
  end

  al_slot_seq u_slot_seq (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (i_seq_enable),
      .i_disable(i_seq_disable),
      .i_cfg    (cfg),
      .i_step   (i_seq_step),
      .o_ready  (o_seq_ready),
      .o_cand   (seq_cand),
      .o_count  (o_seq_count)
  );

  al_slot_timer u_slot_timer (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_time   (i_time),
      .i_enable (i_timer_enable),
      .i_disable(i_timer_disable),
      .i_cfg    (cfg),
      .o_ready  (o_timer_ready),
      .o_cand   (timer_cand),
      .o_count  (o_timer_count)
  );

  assign o_seq_start0    = seq_cand[0].start;
  assign o_seq_jitter0   = seq_cand[0].jitter;
  assign o_seq_start1    = seq_cand[1].start;
  assign o_seq_jitter1   = seq_cand[1].jitter;
  assign o_timer_start0  = timer_cand[0].start;
  assign o_timer_jitter0 = timer_cand[0].jitter;
  assign o_timer_start1  = timer_cand[1].start;
  assign o_timer_jitter1 = timer_cand[1].jitter;

endmodule
