// Receive record FIFO and buffer state

module al_rx_records
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    localparam int RECORD_COUNT_W = $clog2(RX_RECORD_DEPTH + 1),
    localparam int RECORD_PTR_W = $clog2(RX_RECORD_DEPTH),
    localparam int STATUS_W = 3,
    localparam int PEAK_W = 16,
    localparam int CORRECTIONS_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Buffer taken by a starting window
    input logic i_take,
    input logic i_take_buffer,

    // Record of an ended window
    input logic                              i_write,
    input logic        [       STATUS_W-1:0] i_status,
    input logic                              i_buffer,
    input logic                              i_held,
    input logic                              i_poll,
    input logic        [     PSDU_LEN_W-1:0] i_psdu_len,
    input logic        [         TIME_W-1:0] i_timestamp,
    input logic        [     BANK_TAP_W-1:0] i_fp_index,
    input logic        [         PEAK_W-1:0] i_peak,
    input logic signed [CARRIER_PHASE_W-1:0] i_cfo,
    input logic        [  CORRECTIONS_W-1:0] i_corrections,

    input logic i_pop,

    // Head and state
    output logic                              o_head_valid,
    output logic        [       STATUS_W-1:0] o_head_status,
    output logic                              o_head_buffer,
    output logic                              o_head_held,
    output logic                              o_head_poll,
    output logic        [     PSDU_LEN_W-1:0] o_head_psdu_len,
    output logic        [         TIME_W-1:0] o_head_timestamp,
    output logic        [     BANK_TAP_W-1:0] o_head_fp_index,
    output logic        [         PEAK_W-1:0] o_head_peak,
    output logic signed [CARRIER_PHASE_W-1:0] o_head_cfo,
    output logic        [  CORRECTIONS_W-1:0] o_head_corrections,
    output logic        [ RECORD_COUNT_W-1:0] o_count,
    output logic                              o_stored,
    output logic                              o_overflow,
    output logic        [     RX_BUFFERS-1:0] o_owned,
    output logic        [     RX_BUFFERS-1:0] o_held
);

  localparam logic [RECORD_COUNT_W-1:0] RECORD_FULL = RECORD_COUNT_W'(unsigned'(RX_RECORD_DEPTH));

  typedef struct packed {
    logic [STATUS_W-1:0]               status;
    logic                              buffer;
    logic                              held;
    logic                              poll;
    logic [PSDU_LEN_W-1:0]             psdu_len;
    logic [TIME_W-1:0]                 timestamp;
    logic [BANK_TAP_W-1:0]             fp_index;
    logic [PEAK_W-1:0]                 peak;
    logic signed [CARRIER_PHASE_W-1:0] cfo;
    logic [CORRECTIONS_W-1:0]          corrections;
  } record_t;

  record_t                      entry_r     [RX_RECORD_DEPTH];
  record_t                      incoming;
  record_t                      head;
  logic    [  RECORD_PTR_W-1:0] read_ptr_r;
  logic    [  RECORD_PTR_W-1:0] write_ptr_r;
  logic    [RECORD_COUNT_W-1:0] count_r;
  logic    [    RX_BUFFERS-1:0] owned_r;
  logic    [    RX_BUFFERS-1:0] owned_nxt;
  logic    [    RX_BUFFERS-1:0] held_r;
  logic    [    RX_BUFFERS-1:0] held_nxt;
  logic                         pop;
  logic                         full;
  logic                         store;

  assign incoming = '{
          status: i_status,
          buffer: i_buffer,
          held: i_held,
          poll: i_poll,
          psdu_len: i_psdu_len,
          timestamp: i_timestamp,
          fp_index: i_fp_index,
          peak: i_peak,
          cfo: i_cfo,
          corrections: i_corrections
      };

  // Pop and write in one cycle both take effect, so a pop makes room for the write
  assign pop = i_pop && count_r != '0;
  assign full = count_r == RECORD_FULL;
  assign store = i_write && (!full || pop);
  assign head = entry_r[read_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_ptr_r <= '0;
      write_ptr_r <= '0;
      count_r <= '0;
    end else begin
      read_ptr_r <= read_ptr_r + RECORD_PTR_W'(pop);
      write_ptr_r <= write_ptr_r + RECORD_PTR_W'(store);
      count_r <= count_r + RECORD_COUNT_W'(store) - RECORD_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (store) begin
      entry_r[write_ptr_r] <= incoming;
    end
  end

  // Track ownership and holds
  // A record ends the hardware's ownership whether it is stored or dropped, and only a stored
  // record that keeps its bytes holds the buffer until it is popped.
  always_comb begin
    owned_nxt = owned_r;
    held_nxt  = held_r;
    if (i_write) begin
      owned_nxt[i_buffer] = 1'b0;
    end
    if (store && i_held) begin
      held_nxt[i_buffer] = 1'b1;
    end
    if (pop && head.held) begin
      held_nxt[head.buffer] = 1'b0;
    end
    if (i_take) begin
      owned_nxt[i_take_buffer] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      held_r  <= '0;
    end else begin
      owned_r <= owned_nxt;
      held_r  <= held_nxt;
    end
  end

  assign o_head_valid = count_r != '0;
  assign o_head_status = head.status;
  assign o_head_buffer = head.buffer;
  assign o_head_held = head.held;
  assign o_head_poll = head.poll;
  assign o_head_psdu_len = head.psdu_len;
  assign o_head_timestamp = head.timestamp;
  assign o_head_fp_index = head.fp_index;
  assign o_head_peak = head.peak;
  assign o_head_cfo = head.cfo;
  assign o_head_corrections = head.corrections;
  assign o_count = count_r;
  assign o_stored = store;
  assign o_overflow = i_write && !store;
  assign o_owned = owned_r;
  assign o_held = held_r;

`ifndef SYNTHESIS
  // Holds recounted from the stored records
  function automatic logic [RX_BUFFERS-1:0] holds_in_fifo();
    logic [  RX_BUFFERS-1:0] holds;
    logic [RECORD_PTR_W-1:0] slot;
    holds = '0;
    for (int k = 0; k < RX_RECORD_DEPTH; k++) begin
      slot = read_ptr_r + RECORD_PTR_W'(k);
      if (RECORD_COUNT_W'(k) < count_r && entry_r[slot].held) begin
        holds[entry_r[slot].buffer] = 1'b1;
      end
    end
    return holds;
  endfunction

  // No overflow or underflow
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= RECORD_FULL);
  a_store_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> !full || pop);
  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_ptr_r - read_ptr_r == RECORD_PTR_W'(count_r));

  // A window takes a free buffer, and its record names a buffer it owns
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take |-> !owned_r[i_take_buffer] && !held_r[i_take_buffer]);
  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> owned_r[i_buffer]);
  a_take_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_take && i_write |-> i_take_buffer != i_buffer);

  // A buffer is owned or held, never both, and held exactly by its stored records
  a_owned_or_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owned_r & held_r) == '0);
  a_holds_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r == holds_in_fifo());

  // A matched poll is always an OK record, which holds its buffer
  a_poll_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_write && i_poll |-> i_status == STATUS_W'(RX_OK) && i_held);
`endif

endmodule
