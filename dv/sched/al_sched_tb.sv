// Scheduler bench top

module al_sched_tb
  import al_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_load,
    input  logic [       TIME_W-1:0] i_load_value,
    input  logic                     i_arm,
    input  logic [              1:0] i_timing,
    input  logic [       TIME_W-1:0] i_sched_time,
    input  logic [SLOT_OFFSET_W-1:0] i_slot_offset,
    input  logic [       TIME_W-1:0] i_slot_start_a,
    input  logic [       TIME_W-1:0] i_slot_start_b,
    input  logic [     JITTER_W-1:0] i_slot_jitter_a,
    input  logic [     JITTER_W-1:0] i_slot_jitter_b,
    input  logic [       ANTD_W-1:0] i_antd,
    input  logic [       TIME_W-1:0] i_poll_time,
    input  logic                     i_cancel,
    input  logic [   PREAMBLE_W-1:0] i_preamble_len,
    input  logic [    AFE_CNT_W-1:0] i_lead_tx,
    input  logic [    AFE_CNT_W-1:0] i_lead_pa,
    input  logic [    AFE_CNT_W-1:0] i_lead_lo,
    input  logic [    AFE_CNT_W-1:0] i_lag_tx,
    input  logic [    AFE_CNT_W-1:0] i_lag_pa,
    input  logic [    AFE_CNT_W-1:0] i_lag_lo,
    input  logic                     i_last_tap,
    input  logic                     i_abort,
    input  logic                     i_force,
    output logic [       TIME_W-1:0] o_time,
    output logic                     o_decide,
    output logic                     o_late,
    output logic [       TIME_W-1:0] o_t_r,
    output logic [      PHASE_W-1:0] o_phase,
    output logic                     o_busy,
    output logic                     o_go,
    output logic [       LANE_W-1:0] o_go_lane,
    output logic [        AFE_N-1:0] o_afe_rise,
    output logic [        AFE_N-1:0] o_en,
    output logic [    AFE_CNT_W-1:0] o_high_tx,
    output logic [    AFE_CNT_W-1:0] o_high_pa,
    output logic [    AFE_CNT_W-1:0] o_high_lo
);

  desc_t                                  arm_desc;
  slot_cand_t  [      1:0]                slot_cand;
  afe_timing_t [AFE_N-1:0]                ctx_afe_r;
  logic        [AFE_N-1:0]                afe_high;
  logic        [AFE_N-1:0][AFE_CNT_W-1:0] afe_high_cycles;
  logic                                   tx_en;
  logic                                   pa_en;
  logic                                   lo_en;

  // Descriptor with the fields the scheduler reads
  always_comb begin
    arm_desc                  = '0;
    arm_desc.timing           = timing_mode_e'(i_timing);
    arm_desc.sched_time       = i_sched_time;
    arm_desc.slot_offset      = i_slot_offset;
    arm_desc.antd             = i_antd;
    arm_desc.preamble_len     = i_preamble_len;
    arm_desc.afe[AFE_TX].lead = i_lead_tx;
    arm_desc.afe[AFE_PA].lead = i_lead_pa;
    arm_desc.afe[AFE_LO].lead = i_lead_lo;
    arm_desc.afe[AFE_TX].lag  = i_lag_tx;
    arm_desc.afe[AFE_PA].lag  = i_lag_pa;
    arm_desc.afe[AFE_LO].lag  = i_lag_lo;
  end

  // Slot starts as the slot timer offers them
  assign slot_cand[0].start  = i_slot_start_a;
  assign slot_cand[0].jitter = i_slot_jitter_a;
  assign slot_cand[1].start  = i_slot_start_b;
  assign slot_cand[1].jitter = i_slot_jitter_b;

  // Frame context, held from arm as frame control holds it
  always_ff @(posedge i_clk) begin
    if (i_arm) begin
      ctx_afe_r <= arm_desc.afe;
    end
  end

  al_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (i_load),
      .i_load_value(i_load_value),
      .o_time      (o_time)
  );

  al_scheduler u_scheduler (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time           (o_time),
      .i_arm            (i_arm),
      .i_arm_desc       (arm_desc),
      .i_arm_poll_time  (i_poll_time),
      .i_arm_cancel     (i_cancel),
      .i_slot_cand      (slot_cand),
      .i_afe_high       (afe_high),
      .i_afe_high_cycles(afe_high_cycles),
      .i_abort          (i_abort),
      .o_decide         (o_decide),
      .o_late           (o_late),
      .o_t_r            (o_t_r),
      .o_phase          (o_phase),
      .o_busy           (o_busy),
      .o_go             (o_go),
      .o_go_lane        (o_go_lane),
      .o_afe_rise       (o_afe_rise)
  );

  al_afe_seq u_afe_seq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rise       (o_afe_rise),
      .i_afe        (ctx_afe_r),
      .i_last_tap   (i_last_tap),
      .i_abort      (i_abort),
      .i_force      (i_force),
      .o_tx_en      (tx_en),
      .o_pa_en      (pa_en),
      .o_lo_en      (lo_en),
      .o_high       (afe_high),
      .o_high_cycles(afe_high_cycles)
  );

  assign o_en      = {lo_en, pa_en, tx_en};
  assign o_high_tx = afe_high_cycles[AFE_TX];
  assign o_high_pa = afe_high_cycles[AFE_PA];
  assign o_high_lo = afe_high_cycles[AFE_LO];

endmodule
