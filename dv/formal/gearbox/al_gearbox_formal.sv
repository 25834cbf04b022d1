// Gearbox proof harness

module al_gearbox_formal
  import al_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_abort,
    input logic               i_start,
    input logic               i_push,
    input logic               i_push_last,
    input chip_t [       3:0] i_head_chips,
    input logic               i_head_rmarker,
    input logic               i_go,
    input logic  [LANE_W-1:0] i_go_lane,
    input logic               i_watch,
    input logic  [       1:0] i_watch_chip
);

  localparam int DEPTH = CHIP_FIFO_DEPTH;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  // Frame control: parity, the frame being pushed and the frame waiting for its go
  logic                     init_r = 1'b1;
  logic                     live;
  logic                     parity_r;
  logic                     busy_r;
  logic                     pending_r;

  // Chip FIFO. Only the last flag is stored with each word. The first flag and the parity that
  // frame control writes follow from the word's place in the stream, because a word is first
  // exactly when the word before it was last and the parity turns with every frame. The head's
  // chips and RMARKER are held by the check's assumption.
  logic       [  DEPTH-1:0] last_r;
  logic       [  PTR_W-1:0] rd_ptr_r;
  logic       [  PTR_W-1:0] wr_ptr_r;
  logic       [COUNT_W-1:0] count_r;
  logic                     head_first_r;
  logic                     head_parity_r;
  chip_word_t               cw;
  logic                     cw_valid;
  logic                     cw_ready;
  logic                     pop;

  // Gearbox outputs
  chip_t      [  LANES-1:0] slots;
  logic                     frame_start;
  logic                     rmarker;
  logic       [ LANE_W-1:0] rmarker_lane;
  logic                     last;
  logic       [ LANE_W-1:0] last_lane;
  logic                     last_parity;
  logic                     underrun;
  logic                     underrun_parity;

  // Show the FIFO head as frame control does, with valid low in an abort cycle
  always_comb begin
    live       = i_rst_n && !i_abort;
    cw_valid   = count_r != '0 && !i_abort;
    pop        = cw_valid && cw_ready;
    cw.chips   = i_head_chips;
    cw.rmarker = i_head_rmarker;
    cw.first   = head_first_r;
    cw.last    = last_r[rd_ptr_r];
    cw.parity  = head_parity_r;
  end

  // Apply reset first, start a frame only after the last push and the go of the frame before,
  // push only into a started frame with room, and give a go only to a started frame
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_start) assume (live && !busy_r && !pending_r);
    if (i_push) assume (live && busy_r && count_r != FULL);
    if (i_go) assume (pending_r);
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      parity_r      <= 1'b0;
      busy_r        <= 1'b0;
      pending_r     <= 1'b0;
      rd_ptr_r      <= '0;
      wr_ptr_r      <= '0;
      count_r       <= '0;
      head_first_r  <= 1'b1;
      head_parity_r <= 1'b1;
    end else if (i_abort) begin
      busy_r        <= 1'b0;
      pending_r     <= 1'b0;
      rd_ptr_r      <= '0;
      wr_ptr_r      <= '0;
      count_r       <= '0;
      head_first_r  <= 1'b1;
      head_parity_r <= !parity_r;
    end else begin
      // Start a frame with the next parity
      if (i_start) begin
        parity_r <= !parity_r;
        busy_r   <= 1'b1;
      end
      pending_r <= i_start || (pending_r && !i_go);

      // Push its words in order
      if (i_push && i_push_last) busy_r <= 1'b0;
      wr_ptr_r <= wr_ptr_r + PTR_W'(i_push);
      count_r  <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);

      // Pop what the gearbox takes, opening a new frame after each last word
      if (pop) begin
        rd_ptr_r     <= rd_ptr_r + 1'b1;
        head_first_r <= cw.last;
        if (cw.last) head_parity_r <= !head_parity_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (live && i_push) last_r[wr_ptr_r] <= i_push_last;
  end

  // Reach a full FIFO and the next frame's words queued behind a running frame
  always_ff @(posedge i_clk) begin
    if (!init_r && live) begin
      c_fifo_full : cover (count_r == FULL && !head_first_r && !pending_r);
      c_next_queued : cover (i_push && pending_r && count_r != '0 && !head_first_r);
    end
  end

  al_gearbox u_gearbox (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cw             (cw),
      .i_cw_valid       (cw_valid),
      .o_cw_ready       (cw_ready),
      .i_go             (i_go),
      .i_go_lane        (i_go_lane),
      .i_go_parity      (parity_r),
      .i_abort          (i_abort),
      .o_slots          (slots),
      .o_frame_start    (frame_start),
      .o_rmarker        (rmarker),
      .o_rmarker_lane   (rmarker_lane),
      .o_last           (last),
      .o_last_lane      (last_lane),
      .o_last_parity    (last_parity),
      .o_underrun       (underrun),
      .o_underrun_parity(underrun_parity)
  );

  al_gearbox_check u_check (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cw             (cw),
      .i_cw_valid       (cw_valid),
      .i_cw_ready       (cw_ready),
      .i_go             (i_go),
      .i_go_lane        (i_go_lane),
      .i_go_parity      (parity_r),
      .i_abort          (i_abort),
      .i_slots          (slots),
      .i_frame_start    (frame_start),
      .i_rmarker        (rmarker),
      .i_rmarker_lane   (rmarker_lane),
      .i_last           (last),
      .i_last_lane      (last_lane),
      .i_last_parity    (last_parity),
      .i_underrun       (underrun),
      .i_underrun_parity(underrun_parity),
      .i_watch          (i_watch),
      .i_watch_chip     (i_watch_chip)
  );

endmodule
