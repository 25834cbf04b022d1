// Gearbox proof harness

module al_gearbox_formal
  import al_pkg::*;
#(
    parameter bit NONZERO_CHIPS = 1'b0
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input chip_word_t              i_cw,
    input logic                    i_cw_valid,
    input logic                    i_go,
    input logic       [LANE_W-1:0] i_go_lane,
    input logic                    i_go_parity,
    input logic                    i_abort
);

  localparam int WORD_CHIPS = 4;
  localparam int QUEUE = 8;
  localparam int MERGED = QUEUE + WORD_CHIPS;
  localparam int COUNT_W = $clog2(MERGED + 1);
  localparam logic [LANE_W-1:0] TOP_LANE = LANE_W'(LANES - 1);
  localparam logic [LANE_W-1:0] WRAP_LANE = LANE_W'(2 * SAMPLES_PER_CHIP - LANES);

  typedef logic [COUNT_W-1:0] count_t;

  // A queued chip and whether it opens the RMARKER word
  typedef struct packed {
    logic  rmarker;
    chip_t chip;
  } entry_t;

  logic               o_cw_ready;
  chip_t [ LANES-1:0] o_slots;
  logic               o_frame_start;
  logic               o_rmarker;
  logic  [LANE_W-1:0] o_rmarker_lane;
  logic               o_last;
  logic  [LANE_W-1:0] o_last_lane;
  logic               o_last_parity;
  logic               o_underrun;
  logic               o_underrun_parity;

  al_gearbox u_gearbox (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cw             (i_cw),
      .i_cw_valid       (i_cw_valid),
      .o_cw_ready       (o_cw_ready),
      .i_go             (i_go),
      .i_go_lane        (i_go_lane),
      .i_go_parity      (i_go_parity),
      .i_abort          (i_abort),
      .o_slots          (o_slots),
      .o_frame_start    (o_frame_start),
      .o_rmarker        (o_rmarker),
      .o_rmarker_lane   (o_rmarker_lane),
      .o_last           (o_last),
      .o_last_lane      (o_last_lane),
      .o_last_parity    (o_last_parity),
      .o_underrun       (o_underrun),
      .o_underrun_parity(o_underrun_parity)
  );

  // Reference schedule: chip k of a frame at slot 5 (go + 1) + lane + 4 k
  logic                init_r = 1'b1;
  logic                active_r;
  logic   [LANE_W-1:0] lane_r;
  logic                last_seen_r;
  logic                parity_r;
  entry_t [ QUEUE-1:0] queue_r;
  count_t              count_r;

  // Expected outputs, registered like the gearbox's own
  chip_t  [ LANES-1:0] exp_slots_r;
  logic                exp_start_r;
  logic                exp_rmarker_r;
  logic   [LANE_W-1:0] exp_rmarker_lane_r;
  logic                exp_last_r;
  logic   [LANE_W-1:0] exp_last_lane_r;
  logic                exp_parity_r;

  // Chips placed in each of the last three cycles
  count_t [       2:0] placed_history_r;
  logic   [       2:0] inner_history_r;

  logic                run;
  logic   [LANE_W-1:0] lane;
  logic                pair;
  logic                last_seen;
  logic                parity;
  logic                pop;
  entry_t [MERGED-1:0] merged;
  count_t              avail;
  count_t              need;
  count_t              taken;
  logic                take_first;
  logic                take_second;
  logic                frame_end;
  logic                starve;

  // Queue the popped word behind the held chips and take what is due
  always_comb begin
    pop       = o_cw_ready && i_cw_valid;
    run       = i_rst_n && !i_abort && (i_go || active_r);
    lane      = i_go ? i_go_lane : lane_r;
    pair      = lane == '0;
    last_seen = (!i_go && last_seen_r) || (pop && i_cw.last);
    parity    = i_go ? i_cw.parity : parity_r;
    need      = pair ? count_t'(2) : count_t'(1);
    avail     = count_r + (pop ? count_t'(WORD_CHIPS) : count_t'(0));
    for (int i = 0; i < MERGED; i++) begin
      merged[i] = '0;
      if (count_t'(i) >= count_r && count_t'(i) < avail) begin
        merged[i].chip    = i_cw.chips[i-count_r];
        merged[i].rmarker = i_cw.rmarker && count_t'(i) == count_r;
      end
    end
    for (int i = 0; i < QUEUE; i++) begin
      if (count_t'(i) < count_r) merged[i] = queue_r[i];
    end
    take_first  = run && avail >= count_t'(1);
    take_second = run && pair && avail >= count_t'(2);
    taken       = count_t'(take_first) + count_t'(take_second);
    starve      = run && !last_seen && avail < need;
    frame_end   = run && last_seen && avail <= need;
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n || i_abort) begin
      active_r    <= 1'b0;
      last_seen_r <= 1'b0;
      count_r     <= '0;
    end else begin
      active_r    <= run && !frame_end;
      lane_r      <= pair ? WRAP_LANE : lane - 1'b1;
      last_seen_r <= last_seen;
      parity_r    <= parity;
      count_r     <= avail - taken;
      for (int i = 0; i < QUEUE; i++) queue_r[i] <= merged[i+32'(taken)];
    end
  end

  always_ff @(posedge i_clk) begin
    exp_slots_r        <= '0;
    exp_start_r        <= i_rst_n && i_go && !i_abort;
    exp_rmarker_r      <= 1'b0;
    exp_rmarker_lane_r <= '0;
    exp_last_r         <= frame_end;
    exp_last_lane_r    <= '0;
    exp_parity_r       <= 1'b0;
    if (take_first) exp_slots_r[lane] <= merged[0].chip;
    if (take_second) exp_slots_r[LANES-1] <= merged[1].chip;
    if (take_first && merged[0].rmarker) begin
      exp_rmarker_r      <= 1'b1;
      exp_rmarker_lane_r <= lane;
    end
    if (take_second && merged[1].rmarker) begin
      exp_rmarker_r      <= 1'b1;
      exp_rmarker_lane_r <= TOP_LANE;
    end
    if (frame_end) begin
      exp_last_lane_r <= take_second ? TOP_LANE : lane;
      exp_parity_r    <= parity;
    end
  end

  // Count the gearbox's chips over four cycles, nonzero chips only
  count_t placed_now;
  logic   inner_now;
  count_t window;

  always_comb begin
    placed_now = '0;
    for (int l = 0; l < LANES; l++) placed_now = placed_now + count_t'(o_slots[l] != CHIP_ZERO);
    inner_now = active_r && !exp_start_r;
    window    = placed_now + placed_history_r[0] + placed_history_r[1] + placed_history_r[2];
  end

  always_ff @(posedge i_clk) begin
    placed_history_r <= {placed_history_r[1:0], placed_now};
    inner_history_r  <= i_abort ? 3'b000 : {inner_history_r[1:0], inner_now};
  end

  // Environment: reset first, go only between frames, the FIFO never empty in a frame
  always_comb begin
    if (init_r) assume (!i_rst_n);
    if (i_go) assume (!active_r && i_go_lane <= TOP_LANE);
    if ((i_go || active_r) && !i_abort) assume (i_cw_valid);
    if (i_cw_valid) assume (i_cw.first == (!active_r || last_seen_r));
    // Nonzero chips let the window check see every chip
    if (i_cw_valid) begin
      for (int k = 0; k < WORD_CHIPS; k++) assume (!NONZERO_CHIPS || i_cw.chips[k] != CHIP_ZERO);
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      // Chips out in order equal chips in, each at its slot, first chip on the requested lane
      assert (o_slots == exp_slots_r);
      assert (o_frame_start == exp_start_r);
      assert (o_rmarker == exp_rmarker_r && o_rmarker_lane == exp_rmarker_lane_r);
      assert (o_last == exp_last_r);
      assert (!o_last || (o_last_lane == exp_last_lane_r && o_last_parity == exp_parity_r));

      // A word is taken only when its first chip is due, never before go
      assert (!pop || (run && count_r < need));
      assert (!starve);
      assert (count_r <= count_t'(3));
      assert (!o_underrun);

      // Five chips in any four cycles inside a frame
      if (NONZERO_CHIPS && inner_now && (&inner_history_r)) assert (window == count_t'(LANES));
    end
    if (!i_rst_n) assert (!o_cw_ready);
  end

  // Reachability of the checked cases
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      cover (o_last && o_last_lane == TOP_LANE);
      cover (o_rmarker && o_rmarker_lane == TOP_LANE);
      cover (o_rmarker && o_rmarker_lane == '0);
      cover (inner_now && (&inner_history_r) && window == count_t'(LANES));
      cover (o_frame_start && o_slots[LANES-1] != CHIP_ZERO);
    end
  end

endmodule
