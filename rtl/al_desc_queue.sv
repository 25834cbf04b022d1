// Descriptor queue, buffer references and flush

module al_desc_queue
  import al_pkg::*;
#(
    localparam int QUEUE_COUNT_W = $clog2(DESC_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Push from the register file
    input logic  i_push,
    input desc_t i_stage,

    // Queue head to frame control
    output logic  o_desc_valid,
    output desc_t o_desc,
    input  logic  i_desc_pop,

    // Commands in cycle c_a
    input logic i_abort,
    input logic i_flush,

    // Records from frame control
    input  logic    i_rec_valid,
    input  record_t i_rec,
    output logic    o_rec_ready,

    // Reference dropped without a record
    input logic i_release,
    input logic i_release_buffer,

    // Records to the record FIFO
    output logic    o_rec_write,
    output record_t o_rec_data,

    output logic [QUEUE_COUNT_W-1:0] o_count,
    output logic [              1:0] o_owned,
    output logic                     o_slot_queued
);

  localparam int BUFFERS = 2;
  localparam int DROP_INDEX_W = $clog2(DESC_DEPTH);
  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(unsigned'(DESC_DEPTH));
  localparam int REF_SUM_W = REF_W + 2;
  localparam logic [REF_SUM_W-1:0] REF_MAX = REF_SUM_W'({REF_W{1'b1}});

  logic  [QUEUE_COUNT_W-1:0] count_r;
  logic  [QUEUE_COUNT_W-1:0] count_nxt;
  logic  [QUEUE_COUNT_W-1:0] kept;
  logic  [QUEUE_COUNT_W-1:0] dropped;
  desc_t                     entry_r         [DESC_DEPTH];
  desc_t                     entry_nxt       [DESC_DEPTH];

  logic  [   DESC_DEPTH-1:0] drop_buffer;
  logic  [   DESC_DEPTH-1:0] pend_buffer_r;
  logic  [   DESC_DEPTH-1:0] pend_buffer_nxt;
  logic  [QUEUE_COUNT_W-1:0] pend_count_r;
  logic  [QUEUE_COUNT_W-1:0] pend_count_nxt;
  logic  [QUEUE_COUNT_W-1:0] pend_base;
  logic  [ DROP_INDEX_W-1:0] drop_index      [DESC_DEPTH];
  logic                      abort_first_r;
  logic                      abort_first_nxt;
  logic                      flush_write;
  logic                      fc_write;

  logic  [        REF_W-1:0] ref_r           [   BUFFERS];
  logic  [        REF_W-1:0] ref_nxt         [   BUFFERS];
  logic  [      BUFFERS-1:0] ref_take;
  logic  [              1:0] ref_drop        [   BUFFERS];
  logic                      rec_releases;

  // Queue shift and load
  assign kept = i_flush ? '0 : count_r - QUEUE_COUNT_W'(i_desc_pop);
  assign dropped = i_flush ? count_r - QUEUE_COUNT_W'(i_desc_pop) : '0;
  assign count_nxt = kept + QUEUE_COUNT_W'(i_push);

  always_comb begin
    for (int i = 0; i < DESC_DEPTH; i++) begin
      entry_nxt[i] = entry_r[i];
      if (i_desc_pop && i < DESC_DEPTH - 1) begin
        entry_nxt[i] = entry_r[i+1];
      end
      if (i_push && kept == QUEUE_COUNT_W'(unsigned'(i))) begin
        entry_nxt[i] = i_stage;
      end
    end
  end

  // Buffers of the flushed entries, in queue order
  always_comb begin
    for (int i = 0; i < DESC_DEPTH; i++) begin
      drop_buffer[i] = entry_r[i].buffer;
      if (i_desc_pop && i < DESC_DEPTH - 1) begin
        drop_buffer[i] = entry_r[i+1].buffer;
      end
    end
  end

  // Record source, flush records first unless an abort came with the flush
  assign flush_write = (pend_count_r != '0) && !(abort_first_r && i_rec_valid);
  assign o_rec_ready = i_rst_n && ((pend_count_r == '0) || abort_first_r);
  assign fc_write = i_rec_valid && o_rec_ready;
  assign o_rec_write = i_rst_n && (flush_write || fc_write);

  always_comb begin
    o_rec_data = i_rec;
    if (flush_write) begin
      o_rec_data = '0;
      o_rec_data.status = REC_FLUSHED;
      o_rec_data.buffer = pend_buffer_r[0];
    end
  end

  // Pending flush records
  assign pend_base = pend_count_r - QUEUE_COUNT_W'(flush_write);
  assign pend_count_nxt = pend_base + dropped;

  always_comb begin
    for (int i = 0; i < DESC_DEPTH; i++) begin
      drop_index[i] = DROP_INDEX_W'(QUEUE_COUNT_W'(unsigned'(i)) - pend_base);
      pend_buffer_nxt[i] = pend_buffer_r[i];
      if (flush_write) begin
        pend_buffer_nxt[i] = (i < DESC_DEPTH - 1) ? pend_buffer_r[i+1] : 1'b0;
      end
      if (i_flush && QUEUE_COUNT_W'(unsigned'(i)) >= pend_base) begin
        pend_buffer_nxt[i] = drop_buffer[drop_index[i]];
      end
    end
  end

  always_comb begin
    abort_first_nxt = abort_first_r && i_rec_valid && (pend_count_r != '0);
    if (i_flush && i_abort) begin
      abort_first_nxt = 1'b1;
    end
  end

  // Count references, taken at push and dropped by a record without keep or by a release
  assign rec_releases = o_rec_write && !o_rec_data.keep;

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      ref_take[b] = i_push && i_stage.buffer == b[0];
      ref_drop[b] = 2'(rec_releases && o_rec_data.buffer == b[0])
          + 2'(i_release && i_release_buffer == b[0]);
      ref_nxt[b] = ref_r[b] + REF_W'(ref_take[b]) - REF_W'(ref_drop[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      pend_buffer_r <= '0;
      pend_count_r <= '0;
      abort_first_r <= 1'b0;
      for (int b = 0; b < BUFFERS; b++) begin
        ref_r[b] <= '0;
      end
    end else begin
      count_r <= count_nxt;
      pend_buffer_r <= pend_buffer_nxt;
      pend_count_r <= pend_count_nxt;
      abort_first_r <= abort_first_nxt;
      for (int b = 0; b < BUFFERS; b++) begin
        ref_r[b] <= ref_nxt[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DESC_DEPTH; i++) begin
      entry_r[i] <= entry_nxt[i];
    end
  end

  assign o_desc_valid = count_r != '0;
  assign o_desc = o_desc_valid ? entry_r[0] : '0;
  assign o_count = count_r;
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      o_owned[b] = ref_r[b] != '0;
    end
  end

  // Flag queued slot frames, which keep the slot timer on
  always_comb begin
    o_slot_queued = 1'b0;
    for (int i = 0; i < DESC_DEPTH; i++) begin
      if (QUEUE_COUNT_W'(unsigned'(i)) < count_r && entry_r[i].timing == TIMING_AT_SLOT) begin
        o_slot_queued = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  record_t rec_fields;

  // Record without its keep bit
  always_comb begin
    rec_fields = i_rec;
    rec_fields.keep = 1'b0;
  end

  // Queue bounds
  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r < QUEUE_FULL);
  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_pop |-> count_r != '0);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= QUEUE_FULL);
  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_count_r <= QUEUE_FULL);
  a_pend_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_base + dropped <= QUEUE_FULL);

  // Reference counts never wrap
  for (genvar b = 0; b < BUFFERS; b++) begin : g_ref_checks
    a_ref_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     REF_SUM_W'(ref_r[b]) + REF_SUM_W'(ref_take[b]) >= REF_SUM_W'(ref_drop[b]));
    a_ref_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     REF_SUM_W'(ref_r[b]) + REF_SUM_W'(ref_take[b]) <= REF_MAX + REF_SUM_W'(ref_drop[b]));
  end

  // A release names a buffer that is still referenced
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_owned[i_release_buffer]);

  // Flushed entries never carry keep
  a_flush_releases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_write |-> !o_rec_data.keep);

  // Record offer held until taken, except on abort. Only its keep bit may change, and only by
  // falling, because a repeat stopped during the hold makes the record the releasing one.
  a_rec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid && !o_rec_ready && !i_abort |=> i_rec_valid && $stable(
      rec_fields
  ));
  a_rec_keep_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rec_valid && !o_rec_ready && !i_abort && !i_rec.keep |=> !i_rec.keep);
`endif

endmodule
