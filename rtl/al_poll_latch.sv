// Poll trigger latch and response state

module al_poll_latch
  import al_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Window outcome from the receiver
    input logic                         i_poll_valid,
    input logic                         i_poll_match,
    input logic        [    TIME_W-1:0] i_poll_time,
    input logic signed [POLL_CFO_W-1:0] i_poll_cfo,

    // Response push, flush, arm and record
    input logic i_push,
    input logic i_flush,
    input logic i_arm,
    input logic i_done,

    // Latched outcome
    output logic                         o_ready,
    output logic                         o_cancel,
    output logic        [    TIME_W-1:0] o_poll_time,
    output logic signed [POLL_CFO_W-1:0] o_poll_cfo,

    // A response is queued or armed
    output logic o_active
);

  logic                         queued_r;
  logic                         queued_nxt;
  logic                         armed_r;
  logic                         armed_nxt;
  logic                         held_r;
  logic                         held_nxt;
  logic                         match_r;
  logic        [    TIME_W-1:0] time_r;
  logic signed [POLL_CFO_W-1:0] cfo_r;
  logic                         take;
  logic                         flushed;

  // Take the first outcome after the push, while the response still waits in the queue
  assign take = i_poll_valid && queued_r && !held_r;

  // A flush drops the response only while it is still in the queue
  assign flushed = i_flush && queued_r && !i_arm;

  // Update the response state
  always_comb begin
    queued_nxt = queued_r;
    if (i_arm || flushed) begin
      queued_nxt = 1'b0;
    end
    if (i_push) begin
      queued_nxt = 1'b1;
    end

    armed_nxt = armed_r;
    if (i_done) begin
      armed_nxt = 1'b0;
    end
    if (i_arm) begin
      armed_nxt = 1'b1;
    end

    held_nxt = held_r;
    if (take) begin
      held_nxt = 1'b1;
    end
    if (i_push || flushed) begin
      held_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r <= 1'b0;
      armed_r  <= 1'b0;
      held_r   <= 1'b0;
    end else begin
      queued_r <= queued_nxt;
      armed_r  <= armed_nxt;
      held_r   <= held_nxt;
    end
  end

  // Keep the trigger fields of the taken outcome
  always_ff @(posedge i_clk) begin
    if (take) begin
      match_r <= i_poll_match;
      time_r  <= i_poll_time;
      cfo_r   <= i_poll_cfo;
    end
  end

  assign o_ready = held_r;
  assign o_cancel = !match_r;
  assign o_poll_time = time_r;
  assign o_poll_cfo = cfo_r;
  assign o_active = queued_r || armed_r;

`ifndef SYNTHESIS
  // Count the outcomes taken since the last response push
  logic taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
    end else if (i_push) begin
      taken_r <= 1'b0;
    end else if (take) begin
      taken_r <= 1'b1;
    end
  end

  // At most one outcome latched per response push
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !taken_r);
  a_push_cycle_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !take);

  // No response armed without an outcome, and none armed that was not queued
  a_arm_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm |-> held_r && queued_r);

  // At most one response queued or armed
  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(queued_r && armed_r));
  a_push_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_active);
  a_done_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> armed_r && !i_arm);

  // The outcome of an armed response holds until its record
  a_armed_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed_r |-> held_r && !take && !i_push);
`endif

endmodule
