// Gearbox checks against the slot schedule

module al_gearbox_check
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
    input logic                    i_underrun_parity,
    input logic                    i_watch,
    input logic       [       1:0] i_watch_chip
);

  localparam int WORD_CHIPS = 4;
  localparam int INDEX_W = $clog2(WORD_CHIPS);
  localparam int POS_W = 5;
  localparam int COUNT_W = 3;
  localparam int WINDOW = SAMPLES_PER_CHIP;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef chip_t [WORD_CHIPS-1:0] word_chips_t;

  localparam pos_t CYCLE_SLOTS = pos_t'(LANES);
  localparam pos_t CHIP_SLOTS = pos_t'(SAMPLES_PER_CHIP);
  localparam pos_t WORD_SLOTS = pos_t'(SAMPLES_PER_CHIP * WORD_CHIPS);
  localparam pos_t LAST_SLOT = pos_t'(LANES - 1);
  localparam pos_t END_SLOT = LAST_SLOT + CHIP_SLOTS;
  localparam logic [LANE_W-1:0] TOP_LANE = LANE_W'(LANES - 1);

  // Frame schedule. next_pos_r is the slot of the next word's first chip, counted from lane 0 of
  // the coming cycle, so chip k of a frame whose go came in cycle c on lane L is at slot
  // L + 4 k - 5 (t - c) of cycle t and reaches the outputs at sample 5 (c + 1) + L + 4 k.
  logic                     active_r;
  logic                     active_nxt;
  pos_t                     next_pos_r;
  pos_t                     next_pos_nxt;
  logic                     taken_all_r;
  logic                     taken_all_nxt;
  logic                     parity_r;
  logic                     parity_nxt;
  word_chips_t              word_r;
  word_chips_t              word_nxt;

  // Starved frame still to be dropped
  logic                     drop_r;
  logic                     drop_nxt;
  logic                     drop_first_r;
  logic                     drop_first_nxt;

  // Tagged chip on its way to its slot
  logic                     watch_live_r;
  logic                     watch_live_nxt;
  pos_t                     watch_pos_r;
  pos_t                     watch_pos_nxt;
  chip_t                    watch_value_r;

  // Expected outputs, registered like the gearbox's own
  chip_t       [ LANES-1:0] exp_slots_r;
  logic                     exp_start_r;
  logic                     exp_rmarker_r;
  logic        [LANE_W-1:0] exp_rmarker_lane_r;
  logic                     exp_last_r;
  logic        [LANE_W-1:0] exp_last_lane_r;
  logic                     exp_parity_r;
  logic                     exp_underrun_r;
  logic                     watch_due_r;
  logic        [LANE_W-1:0] watch_lane_r;

  // Held head, chip positions of the last three cycles, and cover history
  logic                     wait_r;
  logic                     wait_nxt;
  chip_word_t               wait_word_r;
  logic        [WINDOW-2:0] inner_r;
  count_t      [WINDOW-2:0] history_r;
  logic                     ended_r;
  logic                     starved_r;
  logic                     starved_nxt;

  // This cycle
  logic                     live;
  logic                     run;
  pos_t                     next_pos;
  logic                     taken_all;
  logic                     frame_parity;
  logic                     need;
  logic                     take;
  logic                     starve;
  logic                     frame_end;
  logic                     drop;
  logic                     pop;
  logic                     inner;
  pos_t                     slot;
  chip_t       [ LANES-1:0] slots;
  logic        [ LANES-1:0] mask;
  count_t                   chips_now;
  count_t                   window;
  logic                     watch_start;
  logic                     watch_live;
  logic                     watch_due;
  pos_t                     watch_pos;
  chip_t                    watch_value;
  logic                     ok_slots;
  logic                     ok_take;
  logic                     ok_start;
  logic                     ok_rmarker;
  logic                     ok_last;
  logic                     ok_underrun;
  logic                     ok_watch;

  // Find the next word's position and whether it is due
  always_comb begin
    live         = i_rst_n && !i_abort;
    run          = live && (i_go || active_r);
    next_pos     = i_go ? pos_t'(i_go_lane) : next_pos_r;
    taken_all    = !i_go && taken_all_r;
    frame_parity = i_go ? i_go_parity : parity_r;
    need         = run && !taken_all && next_pos <= LAST_SLOT;
    take         = need && i_cw_valid;
    starve       = need && !i_cw_valid;
    frame_end    = run && (starve || (taken_all && next_pos <= END_SLOT));
    drop         = live && drop_r && i_cw_valid;
    pop          = i_cw_ready && i_cw_valid;
    inner        = run && !i_go && !frame_end;
  end

  // Place the new word's chips from next_pos on and the last word's chips below it
  always_comb begin
    slots = '{default: CHIP_ZERO};
    mask  = '0;
    for (int x = 0; x < LANES; x++) begin
      slot = pos_t'(x);
      if (run && slot % CHIP_SLOTS == next_pos % CHIP_SLOTS) begin
        if (slot >= next_pos) begin
          mask[x] = take;
          if (take) slots[x] = i_cw.chips[index_t'((slot-next_pos)/CHIP_SLOTS)];
        end else begin
          mask[x] = !i_go;
          if (!i_go) slots[x] = word_r[index_t'(pos_t'(WORD_CHIPS)-(next_pos-slot)/CHIP_SLOTS)];
        end
      end
    end
  end

  // Count chip positions over four cycles
  always_comb begin
    chips_now = '0;
    for (int x = 0; x < LANES; x++) chips_now = chips_now + count_t'(mask[x]);
    window = chips_now;
    for (int k = 0; k < WINDOW - 1; k++) window = window + history_r[k];
  end

  // Tag a chip of the word taken now and follow it to its slot
  always_comb begin
    watch_start    = take && i_watch && !watch_live_r;
    watch_live     = watch_start || watch_live_r;
    watch_pos      = watch_start ? next_pos + CHIP_SLOTS * pos_t'(i_watch_chip) : watch_pos_r;
    watch_value    = watch_start ? i_cw.chips[i_watch_chip] : watch_value_r;
    watch_due      = live && watch_live && watch_pos <= LAST_SLOT;
    watch_live_nxt = live && watch_live && !watch_due;
    watch_pos_nxt  = watch_live_nxt ? watch_pos - CYCLE_SLOTS : '0;
  end

  // Advance the schedule and the drop of a starved frame
  always_comb begin
    active_nxt     = run && !frame_end;
    next_pos_nxt   = active_nxt ? next_pos + (take ? WORD_SLOTS : '0) - CYCLE_SLOTS : '0;
    taken_all_nxt  = active_nxt && (taken_all || (take && i_cw.last));
    parity_nxt     = frame_parity;
    word_nxt       = take ? i_cw.chips : word_r;
    drop_nxt       = live && (starve || (drop_r && !(drop && i_cw.last)));
    drop_first_nxt = live && ((starve && i_go) || (drop_first_r && !drop));
    starved_nxt    = live && (starve || (starved_r && !frame_end));
    wait_nxt       = live && i_cw_valid && !pop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r           <= 1'b0;
      next_pos_r         <= '0;
      taken_all_r        <= 1'b0;
      parity_r           <= 1'b0;
      drop_r             <= 1'b0;
      drop_first_r       <= 1'b0;
      watch_live_r       <= 1'b0;
      watch_pos_r        <= '0;
      exp_slots_r        <= '{default: CHIP_ZERO};
      exp_start_r        <= 1'b0;
      exp_rmarker_r      <= 1'b0;
      exp_rmarker_lane_r <= '0;
      exp_last_r         <= 1'b0;
      exp_last_lane_r    <= '0;
      exp_parity_r       <= 1'b0;
      exp_underrun_r     <= 1'b0;
      watch_due_r        <= 1'b0;
      watch_lane_r       <= '0;
      wait_r             <= 1'b0;
      inner_r            <= '0;
      history_r          <= '{default: '0};
      ended_r            <= 1'b0;
      starved_r          <= 1'b0;
    end else begin
      active_r           <= active_nxt;
      next_pos_r         <= next_pos_nxt;
      taken_all_r        <= taken_all_nxt;
      parity_r           <= parity_nxt;
      drop_r             <= drop_nxt;
      drop_first_r       <= drop_first_nxt;
      watch_live_r       <= watch_live_nxt;
      watch_pos_r        <= watch_pos_nxt;
      exp_slots_r        <= slots;
      exp_start_r        <= live && i_go;
      exp_rmarker_r      <= take && i_cw.rmarker;
      exp_rmarker_lane_r <= LANE_W'(next_pos);
      exp_last_r         <= frame_end;
      exp_last_lane_r    <= starve ? LANE_W'(next_pos) : LANE_W'(next_pos - CHIP_SLOTS);
      exp_parity_r       <= frame_parity;
      exp_underrun_r     <= starve;
      watch_due_r        <= watch_due;
      watch_lane_r       <= LANE_W'(watch_pos);
      wait_r             <= wait_nxt;
      inner_r            <= {inner_r[WINDOW-3:0], inner};
      history_r          <= {history_r[WINDOW-3:0], chips_now};
      ended_r            <= frame_end;
      starved_r          <= starved_nxt;
    end
  end

  // Chip data and the held head
  always_ff @(posedge i_clk) begin
    word_r        <= word_nxt;
    watch_value_r <= watch_value;
    wait_word_r   <= i_cw;
  end

  // Compare the outputs with the schedule
  always_comb begin
    ok_slots = i_slots == exp_slots_r;
    ok_take = pop == (take || drop);
    ok_start = i_frame_start == exp_start_r;
    ok_rmarker  = i_rmarker == exp_rmarker_r && (!exp_rmarker_r || i_rmarker_lane == exp_rmarker_lane_r);
    ok_last     = i_last == exp_last_r
        && (!exp_last_r || (i_last_lane == exp_last_lane_r && i_last_parity == exp_parity_r));
    ok_underrun = i_underrun == exp_underrun_r && (!exp_underrun_r || i_underrun_parity == exp_parity_r);
    ok_watch = !watch_due_r || i_slots[watch_lane_r] == watch_value_r;
  end

  // Environment: go only between frames once a starved frame is dropped, head held until taken
  m_go_idle :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_go || (!active_r && !drop_r && i_go_lane <= TOP_LANE));
  m_head_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !wait_r || i_abort || (i_cw_valid && i_cw == wait_word_r));

  // Stream from frame control: a go finds its own first word or none, then words of that frame
  a_env_go_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(live && i_go && i_cw_valid) || (i_cw.first && i_cw.parity == i_go_parity));
  a_env_frame_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(take && !i_go) || (!i_cw.first && i_cw.parity == parity_r));
  a_env_drop_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !drop || (i_cw.first == drop_first_r && i_cw.parity == parity_r));

  // Every slot carries the chip of its position, and zero where no chip falls
  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_slots);

  // A word is taken exactly when its first chip is due, or to drop a starved frame
  a_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_take);
  a_ready_reset :
  assert property (@(posedge i_clk) i_rst_n || !i_cw_ready);

  // Frame start, RMARKER lane, last lane and parity, underrun on the first missing slot
  a_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_start);
  a_rmarker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_rmarker);
  a_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_last);
  a_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_underrun);

  // The tagged chip k leaves at sample 5 (c + 1) + L + 4 k
  a_watch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_watch);

  // Five chip positions in any four cycles inside a frame
  a_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(inner && (&inner_r)) || window == count_t'(LANES));

  // Key cases
  c_first_lane_top :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && i_go && i_go_lane == TOP_LANE);
  c_two_first_chips :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && i_go && i_go_lane == '0);
  c_underrun_mid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starve && !i_go);
  c_underrun_go :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) starve && i_go);
  c_drop_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop && i_cw.last && !drop_first_r);
  c_watch_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_due_r && watch_value_r == CHIP_ZERO);
  c_watch_top :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) watch_due_r && watch_lane_r == TOP_LANE);
  c_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ended_r && take && i_go);
  c_after_underrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) frame_end && !starve && starved_r);
  c_rate_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) inner && (&inner_r));
  c_rmarker_top :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) exp_rmarker_r && exp_rmarker_lane_r == TOP_LANE);

endmodule
