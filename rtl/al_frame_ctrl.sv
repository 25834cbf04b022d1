// Frame control

module al_frame_ctrl
  import al_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Descriptor queue
    input  logic              i_desc_valid,
    input  desc_t             i_desc,
    output logic              o_desc_pop,
    input  logic  [SEQ_W-1:0] i_seq,

    input  logic i_abort,
    output logic o_tx_busy,

    // Scheduler
    output logic               o_arm,
    output desc_t              o_arm_desc,
    output logic  [TIME_W-1:0] o_arm_poll_time,
    output logic               o_arm_cancel,
    input  logic               i_decide,
    input  logic               i_late,
    input  logic  [TIME_W-1:0] i_t_r,

    // Frame context
    output desc_t              o_ctx,
    output logic  [ SEQ_W-1:0] o_ctx_seq,
    output logic  [TIME_W-1:0] o_ctx_t_r,
    output logic               o_src_start,

    // Preamble and SFD words
    input  chip_t [3:0] i_pre_chips,
    input  logic        i_pre_valid,
    input  logic        i_pre_last,
    output logic        o_pre_ready,

    // PHR and payload words
    input  chip_t [3:0] i_map_chips,
    input  logic        i_map_valid,
    input  logic        i_map_last,
    output logic        o_map_ready,

    // STS words
    input  chip_t [3:0] i_sts_chips,
    input  logic        i_sts_valid,
    input  logic        i_sts_last,
    output logic        o_sts_ready,

    // Arm holds
    input  logic i_test_hold,
    input  logic i_slot_ready,
    output logic o_slot_pending,

    // Repeated frame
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
    output logic              o_response_arm,
    output logic              o_response_done,

    // Chip FIFO head
    output chip_word_t o_cw,
    output logic       o_cw_valid,
    input  logic       i_cw_ready,
    output logic       o_go_parity,

    // Frame ends
    input logic i_frame_done,
    input logic i_frame_done_parity,
    input logic i_underrun,
    input logic i_underrun_parity,

    // Completion records
    output logic    o_rec_valid,
    output record_t o_rec,
    input  logic    i_rec_ready
);

  localparam int CW_PTR_W = $clog2(CHIP_FIFO_DEPTH);
  localparam int CW_CNT_W = $clog2(CHIP_FIFO_DEPTH + 1);
  localparam int TAG_PTR_W = $clog2(TAG_DEPTH);
  localparam int TAG_CNT_W = $clog2(TAG_DEPTH + 1);
  localparam int REP_CNT_W = $clog2(TAG_DEPTH + 2);
  localparam int HOLD_W = $clog2(ABORT_HOLD);

  localparam logic [CW_CNT_W-1:0] CW_FULL = CW_CNT_W'(CHIP_FIFO_DEPTH);
  localparam logic [TAG_CNT_W-1:0] TAG_FULL = TAG_CNT_W'(TAG_DEPTH);
  localparam logic [REP_CNT_W-1:0] REP_ONE = 1;
  localparam logic [HOLD_W-1:0] HOLD_LOAD = HOLD_W'(ABORT_HOLD - 1);

  typedef enum logic [2:0] {
    FRONT_IDLE,
    FRONT_DECIDE,
    FRONT_PREAMBLE,
    FRONT_STS_BEFORE,
    FRONT_MAPPER,
    FRONT_STS_AFTER
  } front_e;

  // Front end and context
  front_e front_r;
  front_e front_nxt;
  desc_t ctx_r;
  logic [SEQ_W-1:0] ctx_seq_r;
  logic [TIME_W-1:0] pend_t_r_r;
  logic start_r;
  logic parity_r;
  logic parity_nxt;
  logic section_first_r;
  logic section_first_nxt;
  logic [HOLD_W-1:0] hold_r;
  logic [HOLD_W-1:0] hold_nxt;
  logic slot_pending_r;
  logic slot_pending_nxt;
  logic ctx_response_r;
  logic ctx_cancel_r;

  // Repeat context
  logic rep_active_r;
  logic rep_active_nxt;
  logic rep_released_r;
  logic rep_stop_r;
  logic rep_stop_nxt;
  logic front_rep_r;
  logic [REP_CNT_W-1:0] rep_count_r;
  logic [REP_CNT_W-1:0] rep_count_nxt;
  logic rep_sum_r;
  logic late_behind_r;
  logic [TIME_W-1:0] rep_t_r_r;
  logic [TIME_W-1:0] rep_next_r;

  // Chip FIFO
  chip_word_t cw_mem_r[CHIP_FIFO_DEPTH];
  logic [CW_PTR_W-1:0] cw_wr_ptr_r;
  logic [CW_PTR_W-1:0] cw_wr_ptr_nxt;
  logic [CW_PTR_W-1:0] cw_rd_ptr_r;
  logic [CW_PTR_W-1:0] cw_rd_ptr_nxt;
  logic [CW_CNT_W-1:0] cw_count_r;
  logic [CW_CNT_W-1:0] cw_count_nxt;

  // Tag FIFO
  tag_t tag_mem_r[TAG_DEPTH];
  logic [TAG_DEPTH-1:0] tag_aborted_r;
  logic [TAG_DEPTH-1:0] tag_aborted_nxt;
  logic [TAG_PTR_W-1:0] tag_wr_ptr_r;
  logic [TAG_PTR_W-1:0] tag_wr_ptr_nxt;
  logic [TAG_PTR_W-1:0] tag_rd_ptr_r;
  logic [TAG_PTR_W-1:0] tag_rd_ptr_nxt;
  logic [TAG_CNT_W-1:0] tag_count_r;
  logic [TAG_CNT_W-1:0] tag_count_nxt;
  logic [TAG_CNT_W-1:0] late_count_r;
  logic [TAG_CNT_W-1:0] late_count_nxt;

  // Pending frame end and the record on offer
  logic cmpl_valid_r;
  logic cmpl_valid_nxt;
  logic cmpl_underrun_r;
  logic cmpl_underrun_nxt;
  logic expect_parity_r;
  logic expect_parity_nxt;

  logic arm_open;
  logic slot_wait;
  logic head_response;
  logic poll_wait;
  logic head_late;
  logic late_behind;
  logic queue_arm;
  logic rep_arm;
  logic arm;
  logic claim;
  logic stop;
  logic rep_last;
  logic release_done;
  desc_t rep_desc;
  logic decide;
  logic start;
  logic pend_abort;
  logic [TIME_W-1:0] arm_t_r;
  logic sts_before;
  logic sts_after;
  logic room;
  logic pre_push;
  logic sts_push;
  logic map_push;
  logic pre_end;
  logic sts_end;
  logic map_end;
  logic cw_push;
  logic cw_pop;
  chip_word_t cw_in;
  logic tag_push;
  logic tag_push_aborted;
  tag_t tag_in;
  logic tag_pop;
  // The head's parity is read only by the assertions, which check it against the frame end
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_aborted;
  logic cmpl_open;
  logic done_take;
  logic underrun_take;
  logic cmpl_consume;

  // Repeat stop, including a request in this cycle
  always_comb begin
    stop = rep_active_r && (rep_stop_r || !i_repeat_mode || i_abort);
  end

  // Arm conditions shared by queue arms and repetitions
  always_comb begin
    head = tag_mem_r[tag_rd_ptr_r];
    head_late = (tag_count_r != '0) && head.late;
    late_behind = late_count_r > TAG_CNT_W'(head_late);
    slot_wait = (i_desc.timing == TIMING_AT_SLOT) && !i_slot_ready;
    head_response = (i_desc.timing == TIMING_RESPONSE);
    poll_wait = head_response && !i_poll_ready;
    arm_open = (front_r == FRONT_IDLE) && (hold_r == '0) && (tag_count_r != TAG_FULL) && !i_test_hold;
  end

  // Arm from the queue head, or a repetition from the repeat context. A descriptor armed in an
  // abort cycle still leaves the queue and ends ABORTED, so the scheduler is not told about it.
  // A repetition waits while a LATE tag sits behind the tag FIFO head, which bounds the late
  // tries that can queue up behind a frame on the air. The check is a cycle old, which is safe
  // because it rises only with a decision and no repetition is armed in the cycle after one.
  always_comb begin
    queue_arm = arm_open && i_desc_valid && !rep_active_r && !slot_wait && !poll_wait;
    rep_arm = arm_open && rep_active_r && !stop && !late_behind_r && !rep_sum_r;
    arm = queue_arm || rep_arm;
    claim = queue_arm && i_repeat_mode;

    o_desc_pop = queue_arm;
    o_seq_take = arm;
    o_arm = arm && !i_abort;
    o_response_arm = queue_arm && head_response;
    o_arm_poll_time = i_poll_time;
    o_arm_cancel = i_poll_cancel;
  end

  // Armed descriptor and the timestamp of a frame aborted before its decision. Both select on the
  // held context rather than on the arm, which keeps the tag FIFO head off the scheduler's adders.
  always_comb begin
    rep_desc = ctx_r;
    rep_desc.timing = TIMING_AT_TIME;
    rep_desc.sched_time = rep_next_r;
    rep_desc.antd = '0;
    o_arm_desc = rep_active_r ? rep_desc : i_desc;

    if (rep_active_r) begin
      arm_t_r = rep_next_r;
    end else if (i_desc.timing == TIMING_AT_TIME) begin
      arm_t_r = i_desc.sched_time + TIME_W'(i_desc.antd);
    end else if (head_response && !i_poll_cancel) begin
      arm_t_r = i_desc.sched_time + i_poll_time;
    end else begin
      arm_t_r = '0;
    end
  end

  // Decision and source start
  always_comb begin
    decide = i_decide && (front_r == FRONT_DECIDE);
    start = decide && !i_late && !i_abort;
    o_src_start = start_r && !i_abort;
  end

  // Source mux into the chip FIFO
  always_comb begin
    sts_before = ctx_r.sts_mode == STS_BEFORE_PHR;
    sts_after = ctx_r.sts_mode == STS_AFTER_PSDU;
    room = (cw_count_r != CW_FULL) && !i_abort;

    o_pre_ready = (front_r == FRONT_PREAMBLE) && room;
    o_sts_ready = ((front_r == FRONT_STS_BEFORE) || (front_r == FRONT_STS_AFTER)) && room;
    o_map_ready = (front_r == FRONT_MAPPER) && room;
    pre_push = o_pre_ready && i_pre_valid;
    sts_push = o_sts_ready && i_sts_valid;
    map_push = o_map_ready && i_map_valid;
    pre_end = pre_push && i_pre_last;
    sts_end = sts_push && i_sts_last;
    map_end = map_push && i_map_last;
    cw_push = pre_push || sts_push || map_push;

    if (pre_push) begin
      cw_in.chips = i_pre_chips;
    end else if (sts_push) begin
      cw_in.chips = i_sts_chips;
    end else begin
      cw_in.chips = i_map_chips;
    end
    cw_in.first = pre_push && section_first_r;
    cw_in.rmarker = (sts_push || map_push) && section_first_r;
    cw_in.last = (map_end && !sts_after) || (sts_end && (front_r == FRONT_STS_AFTER));
    cw_in.parity = parity_r;
  end

  // Front-end sequence
  always_comb begin
    front_nxt = front_r;
    unique case (front_r)
      FRONT_IDLE: begin
        if (arm) front_nxt = FRONT_DECIDE;
      end
      FRONT_DECIDE: begin
        if (decide) front_nxt = i_late ? FRONT_IDLE : FRONT_PREAMBLE;
      end
      FRONT_PREAMBLE: begin
        if (pre_end) front_nxt = sts_before ? FRONT_STS_BEFORE : FRONT_MAPPER;
      end
      FRONT_STS_BEFORE: begin
        if (sts_end) front_nxt = FRONT_MAPPER;
      end
      FRONT_MAPPER: begin
        if (map_end) front_nxt = sts_after ? FRONT_STS_AFTER : FRONT_IDLE;
      end
      FRONT_STS_AFTER: begin
        if (sts_end) front_nxt = FRONT_IDLE;
      end
      default: front_nxt = FRONT_IDLE;
    endcase
    if (i_abort) front_nxt = FRONT_IDLE;

    section_first_nxt = section_first_r;
    if (start || pre_end) begin
      section_first_nxt = 1'b1;
    end else if (cw_push) begin
      section_first_nxt = 1'b0;
    end

    parity_nxt = start ? !parity_r : parity_r;

    if (i_abort) begin
      hold_nxt = HOLD_LOAD;
    end else if (hold_r != '0) begin
      hold_nxt = hold_r - 1'b1;
    end else begin
      hold_nxt = hold_r;
    end

    if (queue_arm && !i_abort && (i_desc.timing == TIMING_AT_SLOT)) begin
      slot_pending_nxt = 1'b1;
    end else if (decide || i_abort) begin
      slot_pending_nxt = 1'b0;
    end else begin
      slot_pending_nxt = slot_pending_r;
    end
  end

  // Chip FIFO pointers
  always_comb begin
    o_cw_valid = (cw_count_r != '0) && !i_abort;
    o_cw = cw_mem_r[cw_rd_ptr_r];
    cw_pop = o_cw_valid && i_cw_ready;

    cw_wr_ptr_nxt = cw_wr_ptr_r + CW_PTR_W'(cw_push);
    cw_rd_ptr_nxt = cw_rd_ptr_r + CW_PTR_W'(cw_pop);
    cw_count_nxt = cw_count_r + CW_CNT_W'(cw_push) - CW_CNT_W'(cw_pop);
    if (i_abort) begin
      cw_wr_ptr_nxt = '0;
      cw_rd_ptr_nxt = '0;
      cw_count_nxt  = '0;
    end
  end

  // Tag at decision, or for an armed frame cut by abort
  always_comb begin
    pend_abort = i_abort && (arm || ((front_r == FRONT_DECIDE) && !i_decide));
    tag_push = decide || pend_abort;
    tag_push_aborted = i_abort;

    tag_in.late = decide && i_late;
    tag_in.parity = !parity_r;
    if (arm) begin
      tag_in.response = o_response_arm;
      tag_in.no_poll = o_response_arm && i_poll_cancel;
      tag_in.repetition = claim;
      tag_in.buffer = i_desc.buffer;
      tag_in.seq = i_seq;
      tag_in.t_r = arm_t_r;
    end else begin
      tag_in.response = ctx_response_r;
      tag_in.no_poll = ctx_cancel_r;
      tag_in.repetition = front_rep_r;
      tag_in.buffer = ctx_r.buffer;
      tag_in.seq = ctx_seq_r;
      tag_in.t_r = (decide && !ctx_cancel_r) ? i_t_r : pend_t_r_r;
    end
  end

  // Frame ends, ignored while an abort drains. Only the parity of the oldest started frame is taken,
  // which drops a last tap that follows an underrun of the same frame.
  always_comb begin
    cmpl_open = !i_abort && (hold_r == '0);
    done_take = i_frame_done && cmpl_open && (i_frame_done_parity == expect_parity_r);
    underrun_take = i_underrun && cmpl_open && (i_underrun_parity == expect_parity_r) && !done_take;
  end

  // Record from the tag FIFO head. The last record of a stopped repeat gives the buffer back. Its
  // keep bit follows the stop of the write cycle, so it can fall while the record is held back.
  always_comb begin
    head_aborted = tag_aborted_r[tag_rd_ptr_r];
    rep_last = stop && (rep_count_r == REP_ONE);

    o_rec_valid = (tag_count_r != '0) && (head.late || cmpl_valid_r || head_aborted);
    o_rec.keep = head.repetition && !rep_last;
    o_rec.buffer = head.buffer;
    o_rec.seq = head.seq;
    o_rec.timestamp = head.t_r;
    if (head.late) begin
      o_rec.status = head.no_poll ? REC_NO_POLL : REC_LATE;
    end else if (cmpl_valid_r) begin
      o_rec.status = cmpl_underrun_r ? REC_UNDERRUN : REC_SENT;
    end else begin
      o_rec.status = REC_ABORTED;
    end

    tag_pop = o_rec_valid && i_rec_ready;
    cmpl_consume = tag_pop && !head.late && cmpl_valid_r;
    o_response_done = tag_pop && head.response;
  end

  // Tag FIFO and frame-end state
  always_comb begin
    tag_wr_ptr_nxt = tag_wr_ptr_r + TAG_PTR_W'(tag_push);
    tag_rd_ptr_nxt = tag_rd_ptr_r + TAG_PTR_W'(tag_pop);
    tag_count_nxt = tag_count_r + TAG_CNT_W'(tag_push) - TAG_CNT_W'(tag_pop);
    late_count_nxt  = late_count_r + TAG_CNT_W'(tag_push && tag_in.late) - TAG_CNT_W'(tag_pop && head.late);

    tag_aborted_nxt = i_abort ? '1 : tag_aborted_r;
    if (tag_push) tag_aborted_nxt[tag_wr_ptr_r] = tag_push_aborted;

    cmpl_valid_nxt = cmpl_valid_r && !cmpl_consume;
    cmpl_underrun_nxt = cmpl_underrun_r;
    if (done_take || underrun_take) begin
      cmpl_valid_nxt = 1'b1;
      cmpl_underrun_nxt = underrun_take;
    end

    if (i_abort) begin
      expect_parity_nxt = !parity_nxt;
    end else if (done_take || underrun_take) begin
      expect_parity_nxt = !expect_parity_r;
    end else begin
      expect_parity_nxt = expect_parity_r;
    end
  end

  // Repeat context. It is claimed by the first queue arm in the mode and held until its buffer
  // reference goes back, with the last record or with o_release when nothing is left to record.
  // o_repeat_active stays high for one more cycle, so that ACTIVE falls after the release.
  always_comb begin
    o_release = stop && (rep_count_r == '0);
    o_release_buffer = ctx_r.buffer;
    release_done = o_release || (tag_pop && head.repetition && !o_rec.keep);

    rep_count_nxt = rep_count_r + REP_CNT_W'(claim || rep_arm) - REP_CNT_W'(tag_pop && head.repetition);

    if (claim) begin
      rep_active_nxt = 1'b1;
    end else if (release_done) begin
      rep_active_nxt = 1'b0;
    end else begin
      rep_active_nxt = rep_active_r;
    end
    rep_stop_nxt = !release_done && (stop || (claim && i_abort));
  end

  always_comb begin
    o_ctx = ctx_r;
    o_ctx_seq = ctx_seq_r;
    o_ctx_t_r = pend_t_r_r;
    o_tx_busy = (front_r != FRONT_IDLE) || (tag_count_r != '0) || (hold_r != '0);
    o_slot_pending = slot_pending_r;
    o_repeat_active = rep_active_r || rep_released_r;
    o_go_parity = parity_r;
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_r <= FRONT_IDLE;
      start_r <= 1'b0;
      parity_r <= 1'b0;
      section_first_r <= 1'b0;
      hold_r <= '0;
      slot_pending_r <= 1'b0;
      ctx_response_r <= 1'b0;
      ctx_cancel_r <= 1'b0;
      rep_active_r <= 1'b0;
      rep_released_r <= 1'b0;
      rep_stop_r <= 1'b0;
      front_rep_r <= 1'b0;
      rep_count_r <= '0;
      rep_sum_r <= 1'b0;
      late_behind_r <= 1'b0;
      cw_wr_ptr_r <= '0;
      cw_rd_ptr_r <= '0;
      cw_count_r <= '0;
      tag_aborted_r <= '0;
      tag_wr_ptr_r <= '0;
      tag_rd_ptr_r <= '0;
      tag_count_r <= '0;
      late_count_r <= '0;
      cmpl_valid_r <= 1'b0;
      cmpl_underrun_r <= 1'b0;
      expect_parity_r <= 1'b1;
    end else begin
      front_r <= front_nxt;
      start_r <= start;
      parity_r <= parity_nxt;
      section_first_r <= section_first_nxt;
      hold_r <= hold_nxt;
      slot_pending_r <= slot_pending_nxt;
      if (arm) begin
        ctx_response_r <= o_response_arm;
        ctx_cancel_r   <= o_response_arm && i_poll_cancel;
      end
      rep_active_r <= rep_active_nxt;
      rep_released_r <= release_done;
      rep_stop_r <= rep_stop_nxt;
      if (arm) front_rep_r <= claim || rep_arm;
      rep_count_r <= rep_count_nxt;
      rep_sum_r <= decide && front_rep_r;
      late_behind_r <= late_behind;
      cw_wr_ptr_r <= cw_wr_ptr_nxt;
      cw_rd_ptr_r <= cw_rd_ptr_nxt;
      cw_count_r <= cw_count_nxt;
      tag_aborted_r <= tag_aborted_nxt;
      tag_wr_ptr_r <= tag_wr_ptr_nxt;
      tag_rd_ptr_r <= tag_rd_ptr_nxt;
      tag_count_r <= tag_count_nxt;
      late_count_r <= late_count_nxt;
      cmpl_valid_r <= cmpl_valid_nxt;
      cmpl_underrun_r <= cmpl_underrun_nxt;
      expect_parity_r <= expect_parity_nxt;
    end
  end

  // Context from a queue arm, kept by repetitions
  always_ff @(posedge i_clk) begin
    if (queue_arm) ctx_r <= i_desc;
    if (arm) begin
      ctx_seq_r  <= i_seq;
      pend_t_r_r <= arm_t_r;
    end
  end

  // Next repetition time, one interval after the decided one. The decided time is registered first
  // because it leaves the scheduler through a 20-bit add in the decision cycle.
  always_ff @(posedge i_clk) begin
    if (decide && front_rep_r) rep_t_r_r <= i_t_r;
    if (rep_sum_r) rep_next_r <= rep_t_r_r + TIME_W'(i_repeat_interval);
  end

  // FIFO storage
  always_ff @(posedge i_clk) begin
    if (cw_push) cw_mem_r[cw_wr_ptr_r] <= cw_in;
    if (tag_push) tag_mem_r[tag_wr_ptr_r] <= tag_in;
  end

`ifndef SYNTHESIS
  localparam int SHADOW_DEPTH = 16;
  localparam int SHADOW_PTR_W = $clog2(SHADOW_DEPTH);

  typedef enum logic [1:0] {
    FLAGS_IDLE,
    FLAGS_PREAMBLE,
    FLAGS_BODY
  } flags_e;

  // Frames armed and not yet recorded, in arm order
  logic [SEQ_W-1:0] shadow_seq_r[SHADOW_DEPTH];
  logic shadow_buffer_r[SHADOW_DEPTH];
  logic shadow_rep_r[SHADOW_DEPTH];
  logic [SHADOW_PTR_W-1:0] shadow_wr_ptr_r;
  logic [SHADOW_PTR_W-1:0] shadow_rd_ptr_r;
  logic [SHADOW_PTR_W:0] shadow_count_r;
  logic [REP_CNT_W-1:0] shadow_reps_r;
  logic [TAG_CNT_W-1:0] shadow_lates;
  logic released_r;
  flags_e flag_state_r;
  logic cmpl_parity_r;
  record_t rec_fields;

  // Late tags behind the head, counted from the FIFO itself
  always_comb begin
    shadow_lates = '0;
    for (int i = 1; i < TAG_DEPTH; i++) begin
      if (TAG_CNT_W'(i) < tag_count_r && tag_mem_r[TAG_PTR_W'(tag_rd_ptr_r + TAG_PTR_W'(i))].late) begin
        shadow_lates = shadow_lates + 1'b1;
      end
    end
  end

  // Record without its keep bit
  always_comb begin
    rec_fields = o_rec;
    rec_fields.keep = 1'b0;
  end

  // Track armed frames, repeat releases and the flag sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_wr_ptr_r <= '0;
      shadow_rd_ptr_r <= '0;
      shadow_count_r <= '0;
      shadow_reps_r <= '0;
      released_r <= 1'b0;
      flag_state_r <= FLAGS_IDLE;
    end else begin
      if (arm) begin
        shadow_seq_r[shadow_wr_ptr_r] <= i_seq;
        shadow_buffer_r[shadow_wr_ptr_r] <= rep_arm ? ctx_r.buffer : i_desc.buffer;
        shadow_rep_r[shadow_wr_ptr_r] <= claim || rep_arm;
        shadow_wr_ptr_r <= shadow_wr_ptr_r + 1'b1;
      end
      if (tag_pop) shadow_rd_ptr_r <= shadow_rd_ptr_r + 1'b1;
      shadow_count_r <= shadow_count_r + (SHADOW_PTR_W + 1)'(arm) - (SHADOW_PTR_W + 1)'(tag_pop);
      shadow_reps_r <= shadow_reps_r + REP_CNT_W'(arm && (claim || rep_arm))
          - REP_CNT_W'(tag_pop && shadow_rep_r[shadow_rd_ptr_r]);

      if (claim) released_r <= 1'b0;
      else if (release_done) released_r <= 1'b1;

      if (done_take || underrun_take) cmpl_parity_r <= expect_parity_r;

      if (i_abort) begin
        flag_state_r <= FLAGS_IDLE;
      end else if (cw_push) begin
        if (cw_in.first) flag_state_r <= FLAGS_PREAMBLE;
        if (cw_in.rmarker) flag_state_r <= FLAGS_BODY;
        if (cw_in.last) flag_state_r <= FLAGS_IDLE;
      end
    end
  end

  // FIFO bounds
  a_cw_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cw_push |-> cw_count_r != CW_FULL);
  a_cw_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cw_pop |-> cw_count_r != '0);
  a_cw_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cw_count_r <= CW_FULL);
  a_tag_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_push && !tag_pop |-> tag_count_r != TAG_FULL);
  a_tag_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_pop |-> tag_count_r != '0);
  a_cmpl_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (done_take || underrun_take) |-> !cmpl_valid_r || cmpl_consume);

  // An underrun always belongs to the oldest started frame, because a go never comes before the
  // previous frame's last tap
  a_underrun_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_underrun && cmpl_open |-> underrun_take);

  // Late count matches the FIFO, and a repeat keeps at most one late try behind the head
  a_late_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_count_r == shadow_lates + TAG_CNT_W'(head_late));
  a_repeat_tag_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rep_active_r |-> shadow_lates <= TAG_CNT_W'(1));

  // Decisions only for an armed frame
  a_decide_when_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decide |-> front_r == FRONT_DECIDE);

  // Count the cycles left of the latest abort's hold
  logic [HOLD_W-1:0] abort_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_left_r <= '0;
    end else if (i_abort) begin
      abort_left_r <= HOLD_LOAD;
    end else if (abort_left_r != '0) begin
      abort_left_r <= abort_left_r - 1'b1;
    end
  end

  // No arm while an abort drains, while a test mode holds or before the slot timer is ready
  // The hold is counted, not written as a repetition, because the simulator takes a far
  // slower engine for a repetition in a consequent.
  a_arm_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_left_r != '0 |-> !arm);
  a_arm_test_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_test_hold |-> !arm);
  a_arm_slot_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_pop && i_desc.timing == TIMING_AT_SLOT |-> i_slot_ready);
  a_slot_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slot_pending |-> front_r == FRONT_DECIDE);

  // One record per armed frame or repetition, in arm order
  a_record_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_count_r == (SHADOW_PTR_W + 1)'(tag_count_r) + (SHADOW_PTR_W + 1)'(front_r == FRONT_DECIDE));
  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_pop |-> o_rec.seq == shadow_seq_r[shadow_rd_ptr_r]
             && o_rec.buffer == shadow_buffer_r[shadow_rd_ptr_r]
             && (!o_rec.keep || shadow_rep_r[shadow_rd_ptr_r]));
  a_repeat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rep_count_r == shadow_reps_r);

  // Frame end belongs to the head
  a_cmpl_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmpl_consume |-> cmpl_parity_r == head.parity);

  // Record handshake. A held record may drop its keep bit when a stop makes it the last of the
  // repeat, and nothing else of it changes.
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      rec_fields
  ));
  a_rec_keep_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid && !i_rec_ready && !o_rec.keep |=> !o_rec.keep);

  // Repeat: queue held, nothing armed after the stop, one release that ends the context
  // A response is armed only with an outcome, and its record is NO_POLL exactly when cancelled
  a_response_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_response_arm |-> i_poll_ready);
  a_response_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_desc_valid && poll_wait |-> !o_desc_pop);
  a_no_poll_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_pop && o_rec.status == REC_NO_POLL |-> head.response && o_rec.timestamp == '0);
  a_no_poll_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !ctx_cancel_r);

  a_repeat_no_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rep_active_r |-> !o_desc_pop);
  a_repeat_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rep_stop_r |-> !rep_arm);
  a_repeat_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_done |-> !released_r);
  a_repeat_release_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rep_active_r && !rep_active_nxt |-> release_done && rep_count_nxt == '0);
  // The last repetition of a stopped repeat releases in its own write cycle, held back or not
  a_repeat_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_pop && shadow_rep_r[shadow_rd_ptr_r] |-> o_rec.keep == !(stop && shadow_reps_r == REP_ONE));

  // Flags: first on the first preamble word, rmarker on the first word after the SFD, last on the
  // last word of the last section
  a_flag_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cw_push |-> cw_in.first == (flag_state_r == FLAGS_IDLE));
  a_flag_rmarker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cw_push && !pre_push |-> cw_in.rmarker == (flag_state_r == FLAGS_PREAMBLE));
  a_flag_rmarker_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cw_push && cw_in.rmarker |-> sts_push == sts_before);
  a_flag_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cw_push && cw_in.last |-> flag_state_r == FLAGS_BODY || cw_in.rmarker);
  a_flag_last_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cw_push && cw_in.last |-> sts_push == sts_after);
  a_flag_preamble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_push |-> flag_state_r != FLAGS_BODY);
  a_sts_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sts_push |-> sts_before || sts_after);
`endif

endmodule
