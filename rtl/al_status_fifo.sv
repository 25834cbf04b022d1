// Completion record FIFO

module al_status_fifo
  import al_pkg::*;
#(
    localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1),
    localparam int RECORD_PTR_W   = $clog2(RECORD_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_write,
    input record_t i_rec,
    input logic    i_pop,

    output logic                         o_head_valid,
    output record_t                      o_head,
    output logic    [RECORD_COUNT_W-1:0] o_count,
    output logic                         o_stored,
    output logic                         o_stored_late,
    output logic                         o_overflow
);

  localparam logic [RECORD_COUNT_W-1:0] RECORD_FULL = RECORD_COUNT_W'(unsigned'(RECORD_DEPTH));

  record_t                      entry_r     [RECORD_DEPTH];
  logic    [  RECORD_PTR_W-1:0] read_ptr_r;
  logic    [  RECORD_PTR_W-1:0] write_ptr_r;
  logic    [RECORD_COUNT_W-1:0] count_r;
  logic                         pop;
  logic                         full;
  logic                         store;

  // Pop and write in one cycle both take effect, so a pop makes room for the write
  assign pop   = i_pop && count_r != '0;
  assign full  = count_r == RECORD_FULL;
  assign store = i_write && (!full || pop);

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
      entry_r[write_ptr_r] <= i_rec;
    end
  end

  assign o_head_valid = count_r != '0;
  assign o_head = entry_r[read_ptr_r];
  assign o_count = count_r;
  assign o_stored = store;
  assign o_stored_late = store && i_rec.status == REC_LATE;
  assign o_overflow = i_write && !store;

`ifndef SYNTHESIS
  // No overflow or underflow
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= RECORD_FULL);
  a_store_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> !full || pop);
  a_pop_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);
  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_ptr_r - read_ptr_r == RECORD_PTR_W'(count_r));
`endif

endmodule
