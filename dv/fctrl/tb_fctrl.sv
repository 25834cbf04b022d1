// Frame control bench top

module tb_fctrl
  import al_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Queue head fields
    input  logic                i_desc_valid,
    input  logic [         1:0] i_desc_timing,
    input  logic [  TIME_W-1:0] i_desc_time,
    input  logic [  ANTD_W-1:0] i_desc_antd,
    input  logic                i_desc_buffer,
    input  logic [TAG_ID_W-1:0] i_desc_tag,
    input  logic [         1:0] i_desc_sts_mode,
    output logic                o_desc_pop,
    input  logic [   SEQ_W-1:0] i_seq,
    input  logic                i_abort,
    output logic                o_tx_busy,
    output logic                o_arm,
    output logic [TAG_ID_W-1:0] o_arm_tag,
    output logic [         1:0] o_arm_timing,
    output logic [  TIME_W-1:0] o_arm_time,
    output logic [  ANTD_W-1:0] o_arm_antd,
    output logic                o_arm_buffer,
    input  logic                i_decide,
    input  logic                i_late,
    input  logic [  TIME_W-1:0] i_t_r,
    output logic [TAG_ID_W-1:0] o_ctx_tag,
    output logic                o_ctx_buffer,
    output logic [   SEQ_W-1:0] o_ctx_seq,
    output logic                o_src_start,

    // Source words as bytes, chip 0 in bits 1:0
    input  logic [7:0] i_pre_chips,
    input  logic       i_pre_valid,
    input  logic       i_pre_last,
    output logic       o_pre_ready,
    input  logic [7:0] i_map_chips,
    input  logic       i_map_valid,
    input  logic       i_map_last,
    output logic       o_map_ready,
    input  logic [7:0] i_sts_chips,
    input  logic       i_sts_valid,
    input  logic       i_sts_last,
    output logic       o_sts_ready,

    // Holds, slot timer and repeated frame
    input  logic                         i_test_hold,
    input  logic                         i_slot_ready,
    output logic                         o_slot_pending,
    input  logic                         i_repeat_mode,
    input  logic [REPEAT_INTERVAL_W-1:0] i_repeat_interval,
    output logic                         o_repeat_active,
    output logic                         o_release,
    output logic                         o_release_buffer,
    output logic                         o_seq_take,

    // Poll response
    input  logic              i_poll_ready,
    input  logic              i_poll_cancel,
    input  logic [TIME_W-1:0] i_poll_time,
    output logic [TIME_W-1:0] o_arm_poll_time,
    output logic              o_arm_cancel,
    output logic              o_response_arm,
    output logic              o_response_done,
    output logic [TIME_W-1:0] o_ctx_t_r,

    // Chip FIFO head
    output logic [7:0] o_cw_chips,
    output logic       o_cw_first,
    output logic       o_cw_rmarker,
    output logic       o_cw_last,
    output logic       o_cw_parity,
    output logic       o_cw_valid,
    input  logic       i_cw_ready,
    output logic       o_go_parity,

    input logic i_frame_done,
    input logic i_frame_done_parity,
    input logic i_underrun,
    input logic i_underrun_parity,

    // Completion records
    output logic              o_rec_valid,
    output logic [       2:0] o_rec_status,
    output logic              o_rec_buffer,
    output logic [ SEQ_W-1:0] o_rec_seq,
    output logic [TIME_W-1:0] o_rec_timestamp,
    output logic              o_rec_keep,
    input  logic              i_rec_ready
);

  desc_t desc;

  // The harness checks a few fields of the forwarded descriptor and the context
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t arm_desc;
  desc_t ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  chip_word_t cw;
  record_t rec;

  // Fill the fields that frame control reads
  always_comb begin
    desc = '0;
    desc.timing = timing_mode_e'(i_desc_timing);
    desc.sched_time = i_desc_time;
    desc.antd = i_desc_antd;
    desc.buffer = i_desc_buffer;
    desc.tag_id = i_desc_tag;
    desc.sts_mode = sts_mode_e'(i_desc_sts_mode);
  end

  al_frame_ctrl u_frame_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_desc_valid       (i_desc_valid),
      .i_desc             (desc),
      .o_desc_pop         (o_desc_pop),
      .i_seq              (i_seq),
      .i_abort            (i_abort),
      .o_tx_busy          (o_tx_busy),
      .o_arm              (o_arm),
      .o_arm_desc         (arm_desc),
      .o_arm_poll_time    (o_arm_poll_time),
      .o_arm_cancel       (o_arm_cancel),
      .i_decide           (i_decide),
      .i_late             (i_late),
      .i_t_r              (i_t_r),
      .o_ctx              (ctx),
      .o_ctx_seq          (o_ctx_seq),
      .o_ctx_t_r          (o_ctx_t_r),
      .o_src_start        (o_src_start),
      .i_pre_chips        (i_pre_chips),
      .i_pre_valid        (i_pre_valid),
      .i_pre_last         (i_pre_last),
      .o_pre_ready        (o_pre_ready),
      .i_map_chips        (i_map_chips),
      .i_map_valid        (i_map_valid),
      .i_map_last         (i_map_last),
      .o_map_ready        (o_map_ready),
      .i_sts_chips        (i_sts_chips),
      .i_sts_valid        (i_sts_valid),
      .i_sts_last         (i_sts_last),
      .o_sts_ready        (o_sts_ready),
      .i_test_hold        (i_test_hold),
      .i_slot_ready       (i_slot_ready),
      .o_slot_pending     (o_slot_pending),
      .i_repeat_mode      (i_repeat_mode),
      .i_repeat_interval  (i_repeat_interval),
      .o_repeat_active    (o_repeat_active),
      .o_release          (o_release),
      .o_release_buffer   (o_release_buffer),
      .o_seq_take         (o_seq_take),
      .i_poll_ready       (i_poll_ready),
      .i_poll_cancel      (i_poll_cancel),
      .i_poll_time        (i_poll_time),
      .o_response_arm     (o_response_arm),
      .o_response_done    (o_response_done),
      .o_cw               (cw),
      .o_cw_valid         (o_cw_valid),
      .i_cw_ready         (i_cw_ready),
      .o_go_parity        (o_go_parity),
      .i_frame_done       (i_frame_done),
      .i_frame_done_parity(i_frame_done_parity),
      .i_underrun         (i_underrun),
      .i_underrun_parity  (i_underrun_parity),
      .o_rec_valid        (o_rec_valid),
      .o_rec              (rec),
      .i_rec_ready        (i_rec_ready)
  );

  // Flatten the outputs for the harness
  always_comb begin
    o_arm_tag = arm_desc.tag_id;
    o_arm_timing = arm_desc.timing;
    o_arm_time = arm_desc.sched_time;
    o_arm_antd = arm_desc.antd;
    o_arm_buffer = arm_desc.buffer;
    o_ctx_tag = ctx.tag_id;
    o_ctx_buffer = ctx.buffer;
    o_cw_chips = cw.chips;
    o_cw_first = cw.first;
    o_cw_rmarker = cw.rmarker;
    o_cw_last = cw.last;
    o_cw_parity = cw.parity;
    o_rec_status = rec.status;
    o_rec_buffer = rec.buffer;
    o_rec_seq = rec.seq;
    o_rec_timestamp = rec.timestamp;
    o_rec_keep = rec.keep;
  end

endmodule
