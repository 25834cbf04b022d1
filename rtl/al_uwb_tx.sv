// Alloa-UWB transmit baseband

module al_uwb_tx
  import al_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AHB-Lite slave
    input  logic        i_hsel,
    input  logic [11:0] i_haddr,
    input  logic [ 1:0] i_htrans,
    input  logic        i_hwrite,
    input  logic [ 2:0] i_hsize,
    input  logic [ 2:0] i_hburst,
    input  logic [ 3:0] i_hprot,
    input  logic [31:0] i_hwdata,
    input  logic        i_hready,
    output logic [31:0] o_hrdata,
    output logic        o_hreadyout,
    output logic        o_hresp,
    output logic        o_irq,

    // Lane bus
    output logic [ LANES-1:0][SAMPLE_W-1:0] o_dac_data,
    output logic                            o_rmarker,
    output logic [LANE_W-1:0]               o_rmarker_lane,

    // AFE enables
    output logic o_tx_en,
    output logic o_pa_en,
    output logic o_lo_en,

    // System time for the receiver
    output logic [TIME_W-1:0] o_time,

    // Window outcomes from the receiver
    input logic                         i_poll_valid,
    input logic                         i_poll_match,
    input logic        [    TIME_W-1:0] i_poll_time,
    input logic signed [POLL_CFO_W-1:0] i_poll_cfo
);

  // Time and control
  logic [TIME_W-1:0] time_now;
  logic [TIME_W-1:0] time_copy_r;
  logic time_load;
  logic [TIME_W-1:0] time_load_value;
  logic abort;
  logic tx_busy;
  logic frame_busy;
  logic sched_busy;

  // Queue and records
  logic desc_valid;
  desc_t desc;
  logic desc_pop;
  logic [SEQ_W-1:0] seq_next;
  logic rec_valid;
  record_t rec;
  logic rec_ready;

  // Scheduler
  logic arm;
  desc_t arm_desc;
  logic decide;
  logic late;
  logic [TIME_W-1:0] t_r;
  logic [PHASE_W-1:0] phase;
  logic go;
  logic [LANE_W-1:0] go_lane;
  logic [AFE_N-1:0] afe_rise;

  // AFE state
  logic tx_en;
  logic pa_en;
  logic lo_en;
  logic [AFE_N-1:0] afe_en;
  logic [AFE_N-1:0] afe_high;
  logic [AFE_N-1:0][AFE_CNT_W-1:0] afe_high_cycles;

  // Poll response
  logic push_response;
  logic flush;
  logic response_active;
  logic response_arm;
  logic response_done;
  logic poll_ready;
  logic poll_cancel;
  logic [TIME_W-1:0] poll_time;
  logic signed [POLL_CFO_W-1:0] poll_cfo;
  logic [TIME_W-1:0] arm_poll_time;
  logic arm_cancel;

  // Frame context
  desc_t ctx;
  logic [SEQ_W-1:0] ctx_seq;
  logic [TIME_W-1:0] ctx_t_r;
  logic src_start;

  // TX buffer read port
  logic buf_rd_en;
  logic buf_rd_sel;
  logic [TXBUF_AW-1:0] buf_rd_addr;
  logic [31:0] buf_rd_data;

  // Coding chain
  sym_beat_t data_sym;
  logic data_valid;
  logic data_ready;
  sym_beat_t rs_sym;
  logic rs_valid;
  logic rs_ready;
  coded_beat_t coded;
  logic coded_valid;
  logic coded_ready;

  // Chip words into frame control
  chip_t [3:0] pre_chips;
  logic pre_valid;
  logic pre_last;
  logic pre_ready;
  chip_t [3:0] map_chips;
  logic map_valid;
  logic map_last;
  logic map_ready;

  // STS words
  logic sts_start;
  chip_t [3:0] sts_chips;
  logic sts_valid;
  logic sts_last;
  logic sts_ready;

  // Chip FIFO head, then the gearbox input after the test-mode mux
  chip_word_t fc_cw;
  logic fc_cw_valid;
  logic fc_cw_ready;
  chip_word_t cw;
  logic cw_valid;
  logic cw_ready;
  logic gear_go;
  logic [LANE_W-1:0] gear_go_lane;
  logic gear_abort;
  logic go_parity;

  // Slot timer
  logic slot_enable;
  logic slot_disable;
  slot_cfg_t slot_cfg;
  logic slot_ready;
  slot_cand_t [1:0] slot_cand;
  logic [SLOT_COUNT_W-1:0] slot_count;
  logic slot_pending;

  // Test modes
  test_mode_e test_mode;
  logic [SAMPLE_W-1:0] test_cw;
  logic [SCR_W-1:0] test_pn_seed;
  logic test_pn_shape;
  logic [GAIN_W-1:0] test_pn_gain;
  logic [REPEAT_INTERVAL_W-1:0] repeat_interval;
  logic test_active;
  logic test_hold;
  logic repeat_active;
  logic release_ref;
  logic release_buffer;
  logic seq_take;
  logic shaper_load;
  logic [PHASE_W-1:0] shaper_phase;
  logic shaper_shape;
  logic [GAIN_W-1:0] shaper_gain;
  logic cw_en;
  logic [SAMPLE_W-1:0] cw_sample;
  logic afe_force;
  logic frame_done;
  logic frame_done_parity;

  // Gearbox to shaper
  chip_t [LANES-1:0] slots;
  logic frame_start;
  logic gear_rmarker;
  logic [LANE_W-1:0] gear_rmarker_lane;
  logic gear_last;
  logic [LANE_W-1:0] gear_last_lane;
  logic gear_last_parity;
  logic underrun;
  logic underrun_parity;

  // Shaper outputs
  logic [LANES-1:0][SAMPLE_W-1:0] dac;
  logic shaper_rmarker;
  logic [LANE_W-1:0] shaper_rmarker_lane;
  logic last_tap;
  logic last_tap_parity;

  // Combine busy sources and enables
  always_comb begin
    tx_busy = frame_busy || sched_busy;
    sts_start = src_start && (ctx.sts_mode != STS_OFF);
    afe_en = '0;
    afe_en[AFE_TX] = tx_en;
    afe_en[AFE_PA] = pa_en;
    afe_en[AFE_LO] = lo_en;
  end

  al_host_port u_host_port (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hsel           (i_hsel),
      .i_haddr          (i_haddr),
      .i_htrans         (i_htrans),
      .i_hwrite         (i_hwrite),
      .i_hsize          (i_hsize),
      .i_hburst         (i_hburst),
      .i_hprot          (i_hprot),
      .i_hwdata         (i_hwdata),
      .i_hready         (i_hready),
      .o_hrdata         (o_hrdata),
      .o_hreadyout      (o_hreadyout),
      .o_hresp          (o_hresp),
      .o_irq            (o_irq),
      .i_time           (time_now),
      .o_time_load      (time_load),
      .o_time_load_value(time_load_value),
      .i_tx_busy        (tx_busy),
      .o_abort          (abort),
      .o_desc_valid     (desc_valid),
      .o_desc           (desc),
      .i_desc_pop       (desc_pop),
      .o_seq            (seq_next),
      .i_rec_valid      (rec_valid),
      .i_rec            (rec),
      .o_rec_ready      (rec_ready),
      .i_underrun       (underrun),
      .i_afe_en         (afe_en),
      .i_buf_rd_en      (buf_rd_en),
      .i_buf_rd_sel     (buf_rd_sel),
      .i_buf_rd_addr    (buf_rd_addr),
      .o_buf_rd_data    (buf_rd_data),
      .o_slot_enable    (slot_enable),
      .o_slot_disable   (slot_disable),
      .o_slot_cfg       (slot_cfg),
      .i_slot_next      (slot_cand[0].start),
      .i_slot_count     (slot_count),
      .i_slot_pending   (slot_pending),
      .o_test_mode      (test_mode),
      .o_test_cw        (test_cw),
      .o_test_pn_seed   (test_pn_seed),
      .o_test_pn_shape  (test_pn_shape),
      .o_test_pn_gain   (test_pn_gain),
      .o_repeat_interval(repeat_interval),
      .i_test_active    (test_active),
      .i_repeat_active  (repeat_active),
      .i_release        (release_ref),
      .i_release_buffer (release_buffer),
      .i_seq_take       (seq_take),
      .o_push_response  (push_response),
      .o_flush          (flush),
      .i_response_active(response_active)
  );

  al_poll_latch u_poll_latch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_poll_valid(i_poll_valid),
      .i_poll_match(i_poll_match),
      .i_poll_time (i_poll_time),
      .i_poll_cfo  (i_poll_cfo),
      .i_push      (push_response),
      .i_flush     (flush),
      .i_arm       (response_arm),
      .i_done      (response_done),
      .o_ready     (poll_ready),
      .o_cancel    (poll_cancel),
      .o_poll_time (poll_time),
      .o_poll_cfo  (poll_cfo),
      .o_active    (response_active)
  );

  al_timebase u_timebase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (time_load),
      .i_load_value(time_load_value),
      .o_time      (time_now)
  );

  al_slot_timer u_slot_timer (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_time   (time_now),
      .i_enable (slot_enable),
      .i_disable(slot_disable),
      .i_cfg    (slot_cfg),
      .o_ready  (slot_ready),
      .o_cand   (slot_cand),
      .o_count  (slot_count)
  );

  al_scheduler u_scheduler (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time           (time_now),
      .i_arm            (arm),
      .i_arm_desc       (arm_desc),
      .i_arm_poll_time  (arm_poll_time),
      .i_arm_cancel     (arm_cancel),
      .i_slot_cand      (slot_cand),
      .i_afe_high       (afe_high),
      .i_afe_high_cycles(afe_high_cycles),
      .i_abort          (abort),
      .o_decide         (decide),
      .o_late           (late),
      .o_t_r            (t_r),
      .o_phase          (phase),
      .o_busy           (sched_busy),
      .o_go             (go),
      .o_go_lane        (go_lane),
      .o_afe_rise       (afe_rise)
  );

  al_afe_seq u_afe_seq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rise       (afe_rise),
      .i_afe        (ctx.afe),
      .i_last_tap   (frame_done),
      .i_abort      (abort),
      .i_force      (afe_force),
      .o_tx_en      (tx_en),
      .o_pa_en      (pa_en),
      .o_lo_en      (lo_en),
      .o_high       (afe_high),
      .o_high_cycles(afe_high_cycles)
  );

  al_frame_ctrl u_frame_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_desc_valid       (desc_valid),
      .i_desc             (desc),
      .o_desc_pop         (desc_pop),
      .i_seq              (seq_next),
      .i_abort            (abort),
      .o_tx_busy          (frame_busy),
      .o_arm              (arm),
      .o_arm_desc         (arm_desc),
      .o_arm_poll_time    (arm_poll_time),
      .o_arm_cancel       (arm_cancel),
      .i_decide           (decide),
      .i_late             (late),
      .i_t_r              (t_r),
      .o_ctx              (ctx),
      .o_ctx_seq          (ctx_seq),
      .o_ctx_t_r          (ctx_t_r),
      .o_src_start        (src_start),
      .i_pre_chips        (pre_chips),
      .i_pre_valid        (pre_valid),
      .i_pre_last         (pre_last),
      .o_pre_ready        (pre_ready),
      .i_map_chips        (map_chips),
      .i_map_valid        (map_valid),
      .i_map_last         (map_last),
      .o_map_ready        (map_ready),
      .i_sts_chips        (sts_chips),
      .i_sts_valid        (sts_valid),
      .i_sts_last         (sts_last),
      .o_sts_ready        (sts_ready),
      .i_test_hold        (test_hold),
      .i_slot_ready       (slot_ready),
      .o_slot_pending     (slot_pending),
      .i_repeat_mode      (test_mode == TEST_REPEAT),
      .i_repeat_interval  (repeat_interval),
      .o_repeat_active    (repeat_active),
      .o_release          (release_ref),
      .o_release_buffer   (release_buffer),
      .o_seq_take         (seq_take),
      .i_poll_ready       (poll_ready),
      .i_poll_cancel      (poll_cancel),
      .i_poll_time        (poll_time),
      .o_response_arm     (response_arm),
      .o_response_done    (response_done),
      .o_cw               (fc_cw),
      .o_cw_valid         (fc_cw_valid),
      .i_cw_ready         (fc_cw_ready),
      .o_go_parity        (go_parity),
      .i_frame_done       (frame_done),
      .i_frame_done_parity(frame_done_parity),
      .i_underrun         (underrun),
      .i_underrun_parity  (underrun_parity),
      .o_rec_valid        (rec_valid),
      .o_rec              (rec),
      .i_rec_ready        (rec_ready)
  );

  al_preamble_gen u_preamble_gen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (src_start),
      .i_abort       (abort),
      .i_code_index  (ctx.code_index),
      .i_preamble_len(ctx.preamble_len),
      .i_sfd_pol     (ctx.sfd_pol),
      .o_chips       (pre_chips),
      .o_valid       (pre_valid),
      .o_last        (pre_last),
      .i_ready       (pre_ready)
  );

  al_frame_builder u_frame_builder (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (src_start),
      .i_abort      (abort),
      .i_ctx        (ctx),
      .i_seq        (ctx_seq),
      .i_poll_time  (poll_time),
      .i_t_r        (ctx_t_r),
      .i_poll_cfo   (poll_cfo),
      .o_buf_rd_en  (buf_rd_en),
      .o_buf_rd_sel (buf_rd_sel),
      .o_buf_rd_addr(buf_rd_addr),
      .i_buf_rd_data(buf_rd_data),
      .o_sym        (data_sym),
      .o_valid      (data_valid),
      .i_ready      (data_ready)
  );

  al_rs_enc u_rs_enc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_abort(abort),
      .i_sym  (data_sym),
      .i_valid(data_valid),
      .o_ready(data_ready),
      .o_sym  (rs_sym),
      .o_valid(rs_valid),
      .i_ready(rs_ready)
  );

  al_conv_enc u_conv_enc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_abort(abort),
      .i_sym  (rs_sym),
      .i_valid(rs_valid),
      .o_ready(rs_ready),
      .o_coded(coded),
      .o_valid(coded_valid),
      .i_ready(coded_ready)
  );

  al_bpm_mapper u_bpm_mapper (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (src_start),
      .i_abort     (abort),
      .i_sym_len   (ctx.sym_len),
      .i_burst_mode(ctx.burst_mode),
      .i_scr_seed  (ctx.scr_seed),
      .i_blink     (ctx.psdu_len == '0),
      .i_coded     (coded),
      .i_valid     (coded_valid),
      .o_ready     (coded_ready),
      .o_chips     (map_chips),
      .o_valid     (map_valid),
      .o_last      (map_last),
      .i_ready     (map_ready)
  );

  al_sts_gen u_sts_gen (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (sts_start),
      .i_abort   (abort),
      .i_key     (ctx.sts_key),
      .i_iv      (ctx.sts_iv),
      .i_segments(ctx.sts_segments),
      .o_chips   (sts_chips),
      .o_valid   (sts_valid),
      .o_last    (sts_last),
      .i_ready   (sts_ready)
  );

  al_test_modes u_test_modes (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_mode             (test_mode),
      .i_cw_sample        (test_cw),
      .i_pn_seed          (test_pn_seed),
      .i_pn_shape         (test_pn_shape),
      .i_pn_gain          (test_pn_gain),
      .i_abort            (abort),
      .i_fc_cw            (fc_cw),
      .i_fc_cw_valid      (fc_cw_valid),
      .o_fc_cw_ready      (fc_cw_ready),
      .o_cw               (cw),
      .o_cw_valid         (cw_valid),
      .i_cw_ready         (cw_ready),
      .i_sched_go         (go),
      .i_sched_go_lane    (go_lane),
      .o_go               (gear_go),
      .o_go_lane          (gear_go_lane),
      .o_gear_abort       (gear_abort),
      .i_sched_load       (decide && !late),
      .i_sched_phase      (phase),
      .i_sched_shape      (ctx.shape),
      .i_sched_gain       (ctx.gain),
      .o_load             (shaper_load),
      .o_phase            (shaper_phase),
      .o_shape            (shaper_shape),
      .o_gain             (shaper_gain),
      .i_last_tap         (last_tap),
      .i_last_tap_parity  (last_tap_parity),
      .o_frame_done       (frame_done),
      .o_frame_done_parity(frame_done_parity),
      .o_cw_en            (cw_en),
      .o_cw_sample        (cw_sample),
      .o_afe_force        (afe_force),
      .o_hold             (test_hold),
      .o_active           (test_active)
  );

  al_gearbox u_gearbox (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cw             (cw),
      .i_cw_valid       (cw_valid),
      .o_cw_ready       (cw_ready),
      .i_go             (gear_go),
      .i_go_lane        (gear_go_lane),
      .i_go_parity      (go_parity),
      .i_abort          (gear_abort),
      .o_slots          (slots),
      .o_frame_start    (frame_start),
      .o_rmarker        (gear_rmarker),
      .o_rmarker_lane   (gear_rmarker_lane),
      .o_last           (gear_last),
      .o_last_lane      (gear_last_lane),
      .o_last_parity    (gear_last_parity),
      .o_underrun       (underrun),
      .o_underrun_parity(underrun_parity)
  );

  al_pulse_shaper u_pulse_shaper (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_load           (shaper_load),
      .i_phase          (shaper_phase),
      .i_shape          (shaper_shape),
      .i_gain           (shaper_gain),
      .i_cw_en          (cw_en),
      .i_cw_sample      (cw_sample),
      .i_slots          (slots),
      .i_frame_start    (frame_start),
      .i_rmarker        (gear_rmarker),
      .i_rmarker_lane   (gear_rmarker_lane),
      .i_last           (gear_last),
      .i_last_lane      (gear_last_lane),
      .i_last_parity    (gear_last_parity),
      .o_dac            (dac),
      .o_rmarker        (shaper_rmarker),
      .o_rmarker_lane   (shaper_rmarker_lane),
      .o_last_tap       (last_tap),
      .o_last_tap_parity(last_tap_parity)
  );

  // Copy the system time for the receiver
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_copy_r <= '0;
    end else begin
      time_copy_r <= time_now;
    end
  end

  // Lane bus and enables, all from unit flops
  always_comb begin
    o_dac_data = dac;
    o_rmarker = shaper_rmarker;
    o_rmarker_lane = shaper_rmarker_lane;
    o_tx_en = tx_en;
    o_pa_en = pa_en;
    o_lo_en = lo_en;
    o_time = time_copy_r;
  end

`ifndef SYNTHESIS
  // Records move only on a handshake, and only one frame source drives the FIFO
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_valid && !rec_ready |=> rec_valid);
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({pre_ready, map_ready, sts_ready}));
  a_pop_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_pop |-> desc_valid);
  a_load_on_decide :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) src_start |-> $past(decide && !late));

  // A response leaves the queue only with a latched outcome, and its record ends the response state
  a_response_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    response_arm |-> desc_pop && poll_ready && response_active);
  a_response_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) response_done |=> !response_active);

  // No frame is armed while CW or PN runs
  a_no_arm_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_hold |-> !arm);

  // The time copy lags the system time by exactly one cycle
  a_time_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_time == $past(
      time_now
  ));
`endif

endmodule
