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
    input  logic               i_decide,
    input  logic               i_late,
    input  logic  [TIME_W-1:0] i_t_r,

    // Frame context
    output desc_t             o_ctx,
    output logic  [SEQ_W-1:0] o_ctx_seq,
    output logic              o_src_start,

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

    // Chip FIFO head
    output chip_word_t o_cw,
    output logic       o_cw_valid,
    input  logic       i_cw_ready,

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
  localparam int HOLD_W = $clog2(ABORT_HOLD);

  localparam logic [CW_CNT_W-1:0] CW_FULL = CW_CNT_W'(CHIP_FIFO_DEPTH);
  localparam logic [TAG_CNT_W-1:0] TAG_FULL = TAG_CNT_W'(TAG_DEPTH);
  localparam logic [HOLD_W-1:0] HOLD_LOAD = HOLD_W'(ABORT_HOLD - 1);

  typedef enum logic [1:0] {
    FRONT_IDLE,
    FRONT_DECIDE,
    FRONT_PREAMBLE,
    FRONT_MAPPER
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

  // Pending frame end
  logic cmpl_valid_r;
  logic cmpl_valid_nxt;
  logic cmpl_underrun_r;
  logic cmpl_underrun_nxt;
  logic expect_parity_r;
  logic expect_parity_nxt;

  logic arm;
  logic decide;
  logic start;
  logic pend_abort;
  logic [TIME_W-1:0] arm_t_r;
  logic pre_push;
  logic map_push;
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

  // Arm from the queue head. A descriptor armed in an abort cycle still leaves the queue and ends
  // ABORTED, so the scheduler is not told about it.
  always_comb begin
    arm = (front_r == FRONT_IDLE) && (hold_r == '0) && (tag_count_r != TAG_FULL) && i_desc_valid;
    o_desc_pop = arm;
    o_arm = arm && !i_abort;
    o_arm_desc = i_desc;
  end

  // Timestamp of a frame aborted before its decision
  always_comb begin
    if (i_desc.timing == TIMING_AT_TIME) begin
      arm_t_r = i_desc.sched_time + TIME_W'(i_desc.antd);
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
    o_pre_ready = (front_r == FRONT_PREAMBLE) && (cw_count_r != CW_FULL) && !i_abort;
    o_map_ready = (front_r == FRONT_MAPPER) && (cw_count_r != CW_FULL) && !i_abort;
    pre_push = o_pre_ready && i_pre_valid;
    map_push = o_map_ready && i_map_valid;
    cw_push = pre_push || map_push;

    cw_in.chips = pre_push ? i_pre_chips : i_map_chips;
    cw_in.first = pre_push && section_first_r;
    cw_in.rmarker = map_push && section_first_r;
    cw_in.last = map_push && i_map_last;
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
        if (pre_push && i_pre_last) front_nxt = FRONT_MAPPER;
      end
      FRONT_MAPPER: begin
        if (map_push && i_map_last) front_nxt = FRONT_IDLE;
      end
    endcase
    if (i_abort) front_nxt = FRONT_IDLE;

    section_first_nxt = section_first_r;
    if (start || (pre_push && i_pre_last)) begin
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

    tag_in.repetition = 1'b0;
    tag_in.late = decide && i_late;
    tag_in.parity = !parity_r;
    if (arm) begin
      tag_in.buffer = i_desc.buffer;
      tag_in.seq = i_seq;
      tag_in.t_r = arm_t_r;
    end else begin
      tag_in.buffer = ctx_r.buffer;
      tag_in.seq = ctx_seq_r;
      tag_in.t_r = decide ? i_t_r : pend_t_r_r;
    end
  end

  // Frame ends, ignored while an abort drains. Only the parity of the oldest started frame is taken,
  // which drops a last tap that follows an underrun of the same frame.
  always_comb begin
    cmpl_open = !i_abort && (hold_r == '0);
    done_take = i_frame_done && cmpl_open && (i_frame_done_parity == expect_parity_r);
    underrun_take = i_underrun && cmpl_open && (i_underrun_parity == expect_parity_r) && !done_take;
  end

  // Record from the tag FIFO head
  always_comb begin
    head = tag_mem_r[tag_rd_ptr_r];
    head_aborted = tag_aborted_r[tag_rd_ptr_r];

    o_rec_valid = (tag_count_r != '0) && (head.late || cmpl_valid_r || head_aborted);
    o_rec.keep = 1'b0;
    o_rec.buffer = head.buffer;
    o_rec.seq = head.seq;
    o_rec.timestamp = head.t_r;
    if (head.late) begin
      o_rec.status = REC_LATE;
    end else if (cmpl_valid_r) begin
      o_rec.status = cmpl_underrun_r ? REC_UNDERRUN : REC_SENT;
    end else begin
      o_rec.status = REC_ABORTED;
    end

    tag_pop = o_rec_valid && i_rec_ready;
    cmpl_consume = tag_pop && !head.late && cmpl_valid_r;
  end

  // Tag FIFO and frame-end state
  always_comb begin
    tag_wr_ptr_nxt  = tag_wr_ptr_r + TAG_PTR_W'(tag_push);
    tag_rd_ptr_nxt  = tag_rd_ptr_r + TAG_PTR_W'(tag_pop);
    tag_count_nxt   = tag_count_r + TAG_CNT_W'(tag_push) - TAG_CNT_W'(tag_pop);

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

  always_comb begin
    o_ctx = ctx_r;
    o_ctx_seq = ctx_seq_r;
    o_tx_busy = (front_r != FRONT_IDLE) || (tag_count_r != '0) || (hold_r != '0);
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_r <= FRONT_IDLE;
      start_r <= 1'b0;
      parity_r <= 1'b0;
      section_first_r <= 1'b0;
      hold_r <= '0;
      cw_wr_ptr_r <= '0;
      cw_rd_ptr_r <= '0;
      cw_count_r <= '0;
      tag_aborted_r <= '0;
      tag_wr_ptr_r <= '0;
      tag_rd_ptr_r <= '0;
      tag_count_r <= '0;
      cmpl_valid_r <= 1'b0;
      cmpl_underrun_r <= 1'b0;
      expect_parity_r <= 1'b1;
    end else begin
      front_r <= front_nxt;
      start_r <= start;
      parity_r <= parity_nxt;
      section_first_r <= section_first_nxt;
      hold_r <= hold_nxt;
      cw_wr_ptr_r <= cw_wr_ptr_nxt;
      cw_rd_ptr_r <= cw_rd_ptr_nxt;
      cw_count_r <= cw_count_nxt;
      tag_aborted_r <= tag_aborted_nxt;
      tag_wr_ptr_r <= tag_wr_ptr_nxt;
      tag_rd_ptr_r <= tag_rd_ptr_nxt;
      tag_count_r <= tag_count_nxt;
      cmpl_valid_r <= cmpl_valid_nxt;
      cmpl_underrun_r <= cmpl_underrun_nxt;
      expect_parity_r <= expect_parity_nxt;
    end
  end

  // Context, taken at arm
  always_ff @(posedge i_clk) begin
    if (arm) begin
      ctx_r <= i_desc;
      ctx_seq_r <= i_seq;
      pend_t_r_r <= arm_t_r;
    end
  end

  // FIFO storage
  always_ff @(posedge i_clk) begin
    if (cw_push) cw_mem_r[cw_wr_ptr_r] <= cw_in;
    if (tag_push) tag_mem_r[tag_wr_ptr_r] <= tag_in;
  end

`ifndef SYNTHESIS
  localparam int SHADOW_DEPTH = 16;
  localparam int SHADOW_PTR_W = $clog2(SHADOW_DEPTH);

  // Frames armed and not yet recorded, in arm order
  logic [SEQ_W-1:0] shadow_seq_r[SHADOW_DEPTH];
  logic shadow_buffer_r[SHADOW_DEPTH];
  logic [SHADOW_PTR_W-1:0] shadow_wr_ptr_r;
  logic [SHADOW_PTR_W-1:0] shadow_rd_ptr_r;
  logic [SHADOW_PTR_W:0] shadow_count_r;
  logic [1:0] flag_state_r;
  logic cmpl_parity_r;

  localparam logic [1:0] FLAGS_IDLE = 2'd0;
  localparam logic [1:0] FLAGS_PREAMBLE = 2'd1;
  localparam logic [1:0] FLAGS_MAPPER = 2'd2;

  // Track armed frames and the flag sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_wr_ptr_r <= '0;
      shadow_rd_ptr_r <= '0;
      shadow_count_r <= '0;
      flag_state_r <= FLAGS_IDLE;
    end else begin
      if (arm) begin
        shadow_seq_r[shadow_wr_ptr_r] <= i_seq;
        shadow_buffer_r[shadow_wr_ptr_r] <= i_desc.buffer;
        shadow_wr_ptr_r <= shadow_wr_ptr_r + 1'b1;
      end
      if (tag_pop) shadow_rd_ptr_r <= shadow_rd_ptr_r + 1'b1;
      shadow_count_r <= shadow_count_r + (SHADOW_PTR_W + 1)'(arm) - (SHADOW_PTR_W + 1)'(tag_pop);

      if (done_take || underrun_take) cmpl_parity_r <= expect_parity_r;

      if (i_abort) begin
        flag_state_r <= FLAGS_IDLE;
      end else if (cw_push) begin
        if (cw_in.first) flag_state_r <= FLAGS_PREAMBLE;
        if (cw_in.rmarker) flag_state_r <= FLAGS_MAPPER;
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

  // Decisions only for an armed frame
  a_decide_when_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decide |-> front_r == FRONT_DECIDE);

  // No arm while an abort drains
  a_arm_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !arm [* (ABORT_HOLD - 1)]);

  // One record per armed frame, in arm order
  a_record_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_count_r == (SHADOW_PTR_W + 1)'(tag_count_r) + (SHADOW_PTR_W + 1)'(front_r == FRONT_DECIDE));
  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_pop |-> o_rec.seq == shadow_seq_r[shadow_rd_ptr_r]
             && o_rec.buffer == shadow_buffer_r[shadow_rd_ptr_r]);

  // Frame end belongs to the head
  a_cmpl_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmpl_consume |-> cmpl_parity_r == head.parity);

  // Record handshake
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));

  // One first, one rmarker and one last per frame
  a_flag_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cw_push && !i_abort |-> cw_in.first == (flag_state_r == FLAGS_IDLE));
  a_flag_rmarker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cw_push && cw_in.rmarker |-> flag_state_r == FLAGS_PREAMBLE);
  a_flag_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cw_push && cw_in.last |-> flag_state_r == FLAGS_MAPPER || cw_in.rmarker);
  a_flag_section :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    map_push |-> flag_state_r == FLAGS_MAPPER || cw_in.rmarker);
`endif

endmodule
