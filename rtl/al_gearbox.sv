// Chip word to sample slot gearbox

module al_gearbox
  import al_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  chip_word_t              i_cw,
    input  logic                    i_cw_valid,
    output logic                    o_cw_ready,
    input  logic                    i_go,
    input  logic       [LANE_W-1:0] i_go_lane,
    input  logic                    i_go_parity,
    input  logic                    i_abort,
    output chip_t      [ LANES-1:0] o_slots,
    output logic                    o_frame_start,
    output logic                    o_rmarker,
    output logic       [LANE_W-1:0] o_rmarker_lane,
    output logic                    o_last,
    output logic       [LANE_W-1:0] o_last_lane,
    output logic                    o_last_parity,
    output logic                    o_underrun,
    output logic                    o_underrun_parity
);

  localparam int WORD_CHIPS = 4;
  localparam int LEFT_W = $clog2(WORD_CHIPS + 1);
  localparam logic [LANE_W-1:0] TOP_LANE = LANE_W'(LANES - 1);
  localparam logic [LANE_W-1:0] WRAP_LANE = LANE_W'(2 * SAMPLES_PER_CHIP - LANES);
  localparam logic [LEFT_W-1:0] WORD_LEFT = LEFT_W'(WORD_CHIPS);
  localparam logic [LEFT_W-1:0] ONE_LEFT = 1;
  localparam logic [LEFT_W-1:0] TWO_LEFT = 2;

  typedef chip_t [WORD_CHIPS-1:0] word_chips_t;

  // Frame state
  logic                     active_r;
  logic                     active_nxt;
  logic                     drain_r;
  logic                     drain_nxt;
  logic                     drain_fresh_r;
  logic                     drain_fresh_nxt;
  logic        [LANE_W-1:0] lane_r;
  logic        [LANE_W-1:0] lane_nxt;
  logic                     parity_r;
  logic                     parity_nxt;

  // Partly used word, next chip in element 0
  word_chips_t              hold_r;
  word_chips_t              hold_nxt;
  logic        [LEFT_W-1:0] left_r;
  logic        [LEFT_W-1:0] left_nxt;
  logic                     hold_last_r;
  logic                     hold_last_nxt;

  // Registered outputs
  chip_t       [ LANES-1:0] slots_r;
  chip_t       [ LANES-1:0] slots_nxt;
  logic                     frame_start_r;
  logic                     frame_start_nxt;
  logic                     rmarker_r;
  logic                     rmarker_nxt;
  logic        [LANE_W-1:0] rmarker_lane_r;
  logic        [LANE_W-1:0] rmarker_lane_nxt;
  logic                     last_r;
  logic                     last_nxt;
  logic        [LANE_W-1:0] last_lane_r;
  logic        [LANE_W-1:0] last_lane_nxt;
  logic                     last_parity_r;
  logic                     last_parity_nxt;
  logic                     underrun_r;
  logic                     underrun_nxt;
  logic                     underrun_parity_r;
  logic                     underrun_parity_nxt;

  // This cycle's placement
  logic                     run;
  logic        [LANE_W-1:0] lane;
  logic        [LEFT_W-1:0] left;
  logic                     hold_last;
  logic                     frame_parity;
  logic                     pair;
  logic                     have_one;
  logic                     have_two;
  logic                     need_word;
  logic                     take_word;
  logic                     starve;
  logic                     place_first;
  logic                     place_second;
  chip_t                    first_chip;
  chip_t                    second_chip;
  logic                     frame_end;
  logic                     drain_take;

  // Select the lane and the chips still held. A frame whose first word is missing at its go takes
  // its parity from the go, because the FIFO head then holds no word of that frame.
  always_comb begin
    run       = !i_abort && (i_go || active_r);
    lane      = i_go ? i_go_lane : lane_r;
    left      = i_go ? '0 : left_r;
    hold_last = !i_go && hold_last_r;
    pair      = lane == '0;
    have_one  = left != '0;
    have_two  = left > ONE_LEFT;
    if (!i_go) frame_parity = parity_r;
    else if (i_cw_valid) frame_parity = i_cw.parity;
    else frame_parity = i_go_parity;
  end

  // Fetch a word when the held chips run short
  always_comb begin
    need_word = run && !hold_last && (pair ? !have_two : !have_one);
    take_word = need_word && i_cw_valid;
    starve    = need_word && !i_cw_valid;
    drain_take = drain_r && !i_go && !i_abort && (drain_fresh_r || !i_cw.first);
  end

  // Pick one chip for the lane and a second for lane 4 when the lane is 0
  always_comb begin
    place_first  = run && (have_one || take_word);
    place_second = run && pair && (have_two || take_word);
    first_chip   = have_one ? hold_r[0] : i_cw.chips[0];
    if (have_two) second_chip = hold_r[1];
    else if (have_one) second_chip = i_cw.chips[0];
    else second_chip = i_cw.chips[1];
  end

  // Frame ends when the last word is used up or the FIFO runs dry
  always_comb begin
    frame_end = run && (starve || (hold_last && left <= (pair ? TWO_LEFT : ONE_LEFT)));
  end

  // Next frame state
  always_comb begin
    active_nxt  = run && !frame_end;
    lane_nxt    = pair ? WRAP_LANE : lane - 1'b1;
    parity_nxt  = frame_parity;
    hold_nxt    = hold_r;
    left_nxt    = left_r;
    hold_last_nxt = hold_last_r;

    // Refill from the new word or shift out what was placed
    if (take_word) begin
      hold_last_nxt = i_cw.last;
      if (pair && !have_one) begin
        hold_nxt = i_cw.chips >> (2 * $bits(chip_t));
        left_nxt = WORD_LEFT - TWO_LEFT;
      end else begin
        hold_nxt = i_cw.chips >> $bits(chip_t);
        left_nxt = WORD_LEFT - ONE_LEFT;
      end
    end else if (run) begin
      if (pair) begin
        hold_nxt = hold_r >> (2 * $bits(chip_t));
        left_nxt = have_two ? left - TWO_LEFT : '0;
      end else begin
        hold_nxt = hold_r >> $bits(chip_t);
        left_nxt = have_one ? left - ONE_LEFT : '0;
      end
    end

    // Drop what is left after an end or an abort
    if (!active_nxt) begin
      left_nxt      = '0;
      hold_last_nxt = 1'b0;
    end

    // Drop the rest of a starved frame up to its last word. A frame starved at its go has not
    // shown its first word yet, so that word is dropped as well.
    drain_nxt       = drain_r;
    drain_fresh_nxt = drain_fresh_r;
    if (starve) begin
      drain_nxt       = 1'b1;
      drain_fresh_nxt = i_go;
    end else if (i_go || i_abort) begin
      drain_nxt = 1'b0;
    end else if (drain_take && i_cw_valid) begin
      drain_nxt       = !i_cw.last;
      drain_fresh_nxt = 1'b0;
    end else if (drain_r && i_cw_valid && i_cw.first) begin
      drain_nxt = 1'b0;
    end
  end

  // Place the chips and flags of this cycle
  always_comb begin
    slots_nxt = '{default: CHIP_ZERO};
    if (place_first) slots_nxt[lane] = first_chip;
    if (place_second) slots_nxt[TOP_LANE] = second_chip;

    frame_start_nxt  = i_go && !i_abort;
    rmarker_nxt      = take_word && i_cw.rmarker;
    rmarker_lane_nxt = rmarker_nxt ? (have_one ? TOP_LANE : lane) : '0;

    // An underrun closes the frame at its first missing slot
    last_nxt         = frame_end;
    last_lane_nxt    = '0;
    last_parity_nxt  = 1'b0;
    if (frame_end) begin
      last_lane_nxt   = (pair && (have_two || (starve && have_one))) ? TOP_LANE : lane;
      last_parity_nxt = frame_parity;
    end

    underrun_nxt        = starve;
    underrun_parity_nxt = starve && frame_parity;
  end

  // Control state and outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r          <= 1'b0;
      drain_r           <= 1'b0;
      drain_fresh_r     <= 1'b0;
      lane_r            <= '0;
      parity_r          <= 1'b0;
      left_r            <= '0;
      hold_last_r       <= 1'b0;
      slots_r           <= '{default: CHIP_ZERO};
      frame_start_r     <= 1'b0;
      rmarker_r         <= 1'b0;
      rmarker_lane_r    <= '0;
      last_r            <= 1'b0;
      last_lane_r       <= '0;
      last_parity_r     <= 1'b0;
      underrun_r        <= 1'b0;
      underrun_parity_r <= 1'b0;
    end else begin
      active_r          <= active_nxt;
      drain_r           <= drain_nxt;
      drain_fresh_r     <= drain_fresh_nxt;
      lane_r            <= lane_nxt;
      parity_r          <= parity_nxt;
      left_r            <= left_nxt;
      hold_last_r       <= hold_last_nxt;
      slots_r           <= slots_nxt;
      frame_start_r     <= frame_start_nxt;
      rmarker_r         <= rmarker_nxt;
      rmarker_lane_r    <= rmarker_lane_nxt;
      last_r            <= last_nxt;
      last_lane_r       <= last_lane_nxt;
      last_parity_r     <= last_parity_nxt;
      underrun_r        <= underrun_nxt;
      underrun_parity_r <= underrun_parity_nxt;
    end
  end

  // Held chips
  always_ff @(posedge i_clk) begin
    hold_r <= hold_nxt;
  end

  // Outputs. Ready is gated with reset so that no word is taken while the state is unknown.
  always_comb begin
    o_cw_ready        = i_rst_n && (need_word || drain_take);
    o_slots           = slots_r;
    o_frame_start     = frame_start_r;
    o_rmarker         = rmarker_r;
    o_rmarker_lane    = rmarker_lane_r;
    o_last            = last_r;
    o_last_lane       = last_lane_r;
    o_last_parity     = last_parity_r;
    o_underrun        = underrun_r;
    o_underrun_parity = underrun_parity_r;
  end

`ifndef SYNTHESIS
  localparam int SHADOW_DEPTH = 2 * WORD_CHIPS;
  localparam int SHADOW_W = $clog2(SHADOW_DEPTH);
  localparam int COUNT_W = SHADOW_W + 1;
  localparam int WINDOW = SAMPLES_PER_CHIP;
  localparam logic [LANES-1:0] LANE_ONE = 1;
  localparam logic [LANES-1:0] PAIR_MASK = {1'b1, {(LANES - 2) {1'b0}}, 1'b1};

  typedef logic [COUNT_W-1:0] count_t;

  // Occupied slots, one cycle behind as the outputs are
  logic [LANES-1:0] placed_r;
  logic [LANES-1:0] placed_nxt;
  logic             popped;

  always_comb begin
    placed_nxt = '0;
    if (place_first) placed_nxt[lane] = 1'b1;
    if (place_second) placed_nxt[TOP_LANE] = 1'b1;
    popped = o_cw_ready && i_cw_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) placed_r <= '0;
    else placed_r <= placed_nxt;
  end

  // Keep every chip taken for a frame in order and match the placed chips against it
  chip_t  [SHADOW_DEPTH-1:0] shadow_r;
  logic   [    SHADOW_W-1:0] shadow_head_r;
  count_t                    shadow_count_r;
  count_t                    placed_count;
  logic                      order_ok;

  always_comb begin
    placed_count = '0;
    order_ok     = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (placed_r[l]) begin
        if (placed_count >= shadow_count_r) order_ok = 1'b0;
        else if (o_slots[l] != shadow_r[shadow_head_r+SHADOW_W'(placed_count)]) order_ok = 1'b0;
        placed_count = placed_count + 1'b1;
      end else if (o_slots[l] != CHIP_ZERO) begin
        order_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      shadow_head_r  <= '0;
      shadow_count_r <= '0;
    end else begin
      shadow_head_r <= shadow_head_r + SHADOW_W'(placed_count);
      shadow_count_r <= shadow_count_r - placed_count
          + ((popped && !drain_r) ? count_t'(WORD_CHIPS) : count_t'(0));
      if (popped && !drain_r) begin
        for (int k = 0; k < WORD_CHIPS; k++) begin
          shadow_r[shadow_head_r+SHADOW_W'(shadow_count_r)+SHADOW_W'(unsigned'(k))] <=
              i_cw.chips[k];
        end
      end
    end
  end

  // Track the frame at the outputs and the chips of the last three cycles
  logic                out_active_r;
  logic   [WINDOW-2:0] inner_r;
  count_t [WINDOW-2:0] history_r;
  logic                inner;
  count_t              window_sum;
  logic   [LANE_W-1:0] expect_lane_r;

  always_comb begin
    inner      = out_active_r && !o_frame_start && !o_last;
    window_sum = placed_count;
    for (int k = 0; k < WINDOW - 1; k++) window_sum = window_sum + history_r[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_active_r  <= 1'b0;
      inner_r       <= '0;
      history_r     <= '{default: '0};
      expect_lane_r <= '0;
    end else begin
      out_active_r <= !i_abort && (o_frame_start || out_active_r) && !o_last;
      inner_r      <= {inner_r[WINDOW-3:0], inner && !i_abort};
      history_r[0] <= placed_count;
      for (int k = 1; k < WINDOW - 1; k++) history_r[k] <= history_r[k-1];
      for (int l = 0; l < LANES; l++) begin
        if (placed_r[l]) expect_lane_r <= (l == 0) ? WRAP_LANE : LANE_W'(unsigned'(l - 1));
      end
    end
  end

  // Exactly five chips in any four cycles inside a frame
  a_five_per_four :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inner && (&inner_r) |-> window_sum == count_t'(LANES));

  // Each chip four slots after the one before
  a_no_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inner |-> placed_r == (LANE_ONE << expect_lane_r)
        || (expect_lane_r == '0 && placed_r == PAIR_MASK));

  // Chips out in order equal chips in
  a_chip_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);

  // Nothing left behind at the end of a frame
  a_frame_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_last |-> shadow_count_r == placed_count);

  // First chip on the requested lane
  a_first_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_go && !i_abort && i_cw_valid |=> o_frame_start && placed_r[$past(
      i_go_lane
  )] && (placed_r & ((LANE_ONE << $past(
      i_go_lane
  )) - 1'b1)) == '0);

  // No word of a frame taken before its go
  a_wait_for_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) popped |-> i_go || active_r || drain_r);
  a_first_at_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    popped && i_cw.first |-> i_go || drain_fresh_r);

  // Go only between frames, with the frame's first word at the head
  a_go_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> !active_r);
  a_go_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go && i_cw_valid |-> i_cw.first);
  a_go_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> i_go_lane <= TOP_LANE);

  // Nothing placed after an abort
  a_abort_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort |=> placed_r == '0 && !o_frame_start && !o_last && !o_underrun && !active_r);

  // An underrun ends its own frame in the same cycle, with the parity the frame started with
  a_underrun_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_underrun |-> o_last && o_last_parity == o_underrun_parity && !active_r);
  a_underrun_at_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_go && !i_abort && !i_cw_valid |=> o_underrun && o_underrun_parity == $past(
      i_go_parity
  ));

  // A started frame never finds the FIFO empty
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_underrun);
`endif

endmodule
