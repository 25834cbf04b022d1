// AFE enable sequencer

module al_afe_seq
  import al_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic        [AFE_N-1:0]                i_rise,
    // Leads are applied by the scheduler, so only the lags are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  afe_timing_t [AFE_N-1:0]                i_afe,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   i_last_tap,
    input  logic                                   i_abort,
    input  logic                                   i_force,
    output logic                                   o_tx_en,
    output logic                                   o_pa_en,
    output logic                                   o_lo_en,
    output logic        [AFE_N-1:0]                o_high,
    output logic        [AFE_N-1:0][AFE_CNT_W-1:0] o_high_cycles
);

  localparam int OPEN_W = 2;
  localparam int TAIL_W = AFE_CNT_W + 1;
  localparam int MASK_W = $clog2(ABORT_TAIL + 1);
  localparam logic [OPEN_W-1:0] OPEN_MAX = OPEN_W'(2);
  localparam logic [AFE_CNT_W-1:0] HIGH_MAX = '1;
  localparam logic [AFE_CNT_W-1:0] HIGH_ONE = AFE_CNT_W'(1);
  localparam logic [TAIL_W-1:0] TAIL_ABORT = TAIL_W'(ABORT_TAIL);
  localparam logic [TAIL_W-1:0] TAIL_MAX = TAIL_ABORT + TAIL_W'(HIGH_MAX);

  // Last-tap mask after an abort
  logic [MASK_W-1:0]                mask_r;
  logic [MASK_W-1:0]                mask_nxt;
  logic                             last_tap;

  // Open windows, oldest lag first, and the merged tail
  logic [ AFE_N-1:0][   OPEN_W-1:0] open_r;
  logic [ AFE_N-1:0][   OPEN_W-1:0] open_nxt;
  logic [ AFE_N-1:0][AFE_CNT_W-1:0] lag_old_r;
  logic [ AFE_N-1:0][AFE_CNT_W-1:0] lag_old_nxt;
  logic [ AFE_N-1:0][AFE_CNT_W-1:0] lag_new_r;
  logic [ AFE_N-1:0][AFE_CNT_W-1:0] lag_new_nxt;
  logic [ AFE_N-1:0][   TAIL_W-1:0] tail_r;
  logic [ AFE_N-1:0][   TAIL_W-1:0] tail_nxt;

  // Outputs and high counts
  logic [ AFE_N-1:0]                en_r;
  logic [ AFE_N-1:0]                en_nxt;
  logic [ AFE_N-1:0][AFE_CNT_W-1:0] high_cycles_r;
  logic [ AFE_N-1:0][AFE_CNT_W-1:0] high_cycles_nxt;

  // Ignore last taps from the abort cycle through ABORT_TAIL cycles after it
  always_comb begin
    mask_nxt = (mask_r == '0) ? '0 : mask_r - 1'b1;
    if (i_abort) begin
      mask_nxt = MASK_W'(ABORT_TAIL);
    end
  end

  assign last_tap = i_last_tap && !i_abort && (mask_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else begin
      mask_r <= mask_nxt;
    end
  end

  // Window bookkeeping per enable
  always_comb begin
    for (int e = 0; e < AFE_N; e++) begin
      logic [   TAIL_W-1:0] tail_left;
      logic [AFE_CNT_W-1:0] abort_lag;
      logic                 rise;

      tail_left      = (tail_r[e] == '0) ? '0 : tail_r[e] - 1'b1;
      tail_nxt[e]    = tail_left;
      open_nxt[e]    = open_r[e];
      lag_old_nxt[e] = lag_old_r[e];
      lag_new_nxt[e] = lag_new_r[e];
      rise           = i_rise[e] && !i_abort;

      // Abort: every open window ends ABORT_TAIL plus its lag from now
      abort_lag      = lag_old_r[e];
      if (open_r[e] == OPEN_MAX && lag_new_r[e] > lag_old_r[e]) begin
        abort_lag = lag_new_r[e];
      end

      if (i_abort) begin
        if (open_r[e] != '0 && TAIL_W'(abort_lag) + TAIL_ABORT > tail_left) begin
          tail_nxt[e] = TAIL_W'(abort_lag) + TAIL_ABORT;
        end
        open_nxt[e] = '0;
      end else begin
        // Last tap closes the oldest window into the tail
        if (last_tap && open_r[e] != '0) begin
          if (TAIL_W'(lag_old_r[e]) > tail_left) begin
            tail_nxt[e] = TAIL_W'(lag_old_r[e]);
          end
          lag_old_nxt[e] = lag_new_r[e];
          open_nxt[e]    = open_r[e] - 1'b1;
        end

        // Rise opens a window for the newest frame
        if (rise) begin
          if (open_nxt[e] == '0) begin
            lag_old_nxt[e] = i_afe[e].lag;
          end else begin
            lag_new_nxt[e] = i_afe[e].lag;
          end
          open_nxt[e] = open_nxt[e] + 1'b1;
        end
      end

      en_nxt[e] = (open_nxt[e] != '0) || (tail_nxt[e] != '0) || i_force;
      if (!en_nxt[e]) begin
        high_cycles_nxt[e] = '0;
      end else if (high_cycles_r[e] == HIGH_MAX) begin
        high_cycles_nxt[e] = HIGH_MAX;
      end else begin
        high_cycles_nxt[e] = high_cycles_r[e] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= '0;
      tail_r        <= '0;
      en_r          <= '0;
      high_cycles_r <= '0;
    end else begin
      open_r        <= open_nxt;
      tail_r        <= tail_nxt;
      en_r          <= en_nxt;
      high_cycles_r <= high_cycles_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    lag_old_r <= lag_old_nxt;
    lag_new_r <= lag_new_nxt;
  end

  assign o_tx_en       = en_r[AFE_TX];
  assign o_pa_en       = en_r[AFE_PA];
  assign o_lo_en       = en_r[AFE_LO];
  assign o_high        = en_r;
  assign o_high_cycles = high_cycles_r;

`ifndef SYNTHESIS
  for (genvar e = 0; e < AFE_N; e++) begin : g_window_check
    // At most the frame on the air and the one behind it
    a_open_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r[e] <= OPEN_MAX);

    a_rise_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rise[e] && !i_abort |-> open_r[e] < OPEN_MAX || last_tap);

    // Every taken last tap closes a window
    a_last_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) last_tap |-> open_r[e] != '0);

    // Output follows the windows and the force, and its count follows the output
    a_en_windows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (open_r[e] != '0 || tail_r[e] != '0) |-> en_r[e]);

    a_en_forced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        en_r[e] && open_r[e] == '0 && tail_r[e] == '0 |-> $past(
        i_force
    ));

    a_force_on :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_force |=> en_r[e]);

    a_count_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !en_r[e] |-> high_cycles_r[e] == '0);

    a_count_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) en_r[e] && !$past(
        en_r[e]
    ) && $past(
        i_rst_n
    ) |-> high_cycles_r[e] == HIGH_ONE);

    // No window survives an abort open
    a_abort_closes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_abort |=> open_r[e] == '0 && tail_r[e] <= TAIL_MAX);

    // A rise turns the enable on in the next cycle
    a_rise_on :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rise[e] && !i_abort |=> en_r[e]);
  end
`endif

endmodule
