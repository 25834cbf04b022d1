// Receiver decode path

module al_rx_decode
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_rs_pkg::*;
#(
    localparam int CORRECTIONS_W     = 7,
    localparam int PHR_CORRECTIONS_W = 3,
    localparam int WORD_W            = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // Frame start with its configuration
    input  logic        i_start,
    input  sym_len_e    i_sym_len,
    input  burst_mode_e i_burst_mode,
    input  logic        i_buffer,
    output logic        o_idle,

    // Poll filter of the window
    input logic                  i_poll_enable,
    input logic [PSDU_LEN_W-1:0] i_poll_offset,
    input logic [    POLL_W-1:0] i_poll_value,
    input logic [    POLL_W-1:0] i_poll_mask,

    // Soft pairs from the demodulator, no backpressure
    input logic       i_pair_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Section ends are counted here, so the demodulator's last mark is not read
    input soft_pair_t i_pair,
    /* verilator lint_on UNUSEDSIGNAL */

    // PHR event
    output logic                         o_phr_valid,
    output logic                         o_phr_ok,
    output logic [       PSDU_LEN_W-1:0] o_phr_psdu_len,
    output logic [RX_SECTION_BITS_W-1:0] o_phr_payload_bits,
    output logic [PHR_CORRECTIONS_W-1:0] o_phr_corrections,

    // Frame event
    output logic                     o_done_valid,
    output logic                     o_done_crc_ok,
    output logic                     o_done_block_fail,
    output logic [CORRECTIONS_W-1:0] o_done_corrections,
    output logic [   PSDU_LEN_W-1:0] o_done_bytes,
    output logic                     o_done_poll,

    // RX buffer write port
    output logic                o_wr_en,
    output logic                o_wr_buffer,
    output logic [RXBUF_AW-1:0] o_wr_addr,
    output logic [  WORD_W-1:0] o_wr_data
);

  // Holds the payload pairs of 32 symbols at 128 chips while the PHR is decoded
  localparam int FIFO_DEPTH = 32;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int PAIR_INDEX_W = RX_SECTION_BITS_W;

  typedef logic [FIFO_PTR_W-1:0] fifo_ptr_t;
  typedef logic [FIFO_COUNT_W-1:0] fifo_count_t;
  typedef logic [PAIR_INDEX_W-1:0] pair_index_t;

  localparam fifo_count_t FIFO_FULL = fifo_count_t'(FIFO_DEPTH);
  localparam pair_index_t PHR_LAST_INDEX = pair_index_t'(PHR_CODED_BITS - 1);
  localparam pair_index_t PHR_PAIRS = pair_index_t'(PHR_CODED_BITS);

  // Frame window on the pair input
  logic frame_open_r;
  logic frame_open_nxt;
  logic payload_known_r;
  logic payload_known_nxt;
  pair_index_t pair_count_r;
  pair_index_t pair_count_nxt;
  pair_index_t frame_last_r;
  pair_index_t frame_last_nxt;

  // Pairs are offered to the Viterbi decoder only inside one of its sections
  logic feed_open_r;
  logic feed_open_nxt;

  // Soft-pair FIFO
  soft_pair_t fifo_r[FIFO_DEPTH];
  fifo_ptr_t write_ptr_r;
  fifo_ptr_t write_ptr_nxt;
  fifo_ptr_t read_ptr_r;
  fifo_ptr_t read_ptr_nxt;
  fifo_count_t fifo_count_r;
  fifo_count_t fifo_count_nxt;

  logic deframe_idle;
  logic start_take;
  logic pair_take;
  logic push;
  logic pop;
  logic flush;
  pair_index_t pair_index;
  logic pair_last;
  soft_pair_t pair_tagged;

  logic vit_start;
  logic [RX_SECTION_BITS_W-1:0] vit_bits;
  logic vit_idle;
  logic vit_pair_valid;
  logic vit_pair_ready;
  logic vit_sym_valid;
  logic vit_sym_ready;
  rx_sym_t vit_sym;
  logic rs_sym_valid;
  logic rs_sym_ready;
  rx_sym_t rs_sym;
  logic rs_cmd_valid;
  logic rs_cmd_ready;
  block_k_t rs_cmd_k;
  logic data_valid;
  logic data_ready;
  rx_sym_t data;
  rs_status_t data_status;

  // Take pairs from the start of a frame to its last pair
  assign start_take = i_start && deframe_idle && !i_abort;
  assign pair_take = i_pair_valid && (frame_open_r || start_take) && !i_abort;
  assign pair_index = start_take ? '0 : pair_count_r;

  // Mark the last pair of each section, since the demodulator's own mark is not used
  assign pair_last = (pair_index == PHR_LAST_INDEX) || (payload_known_r && pair_index == frame_last_r);
  assign pair_tagged = '{last: pair_last, g1: i_pair.g1, g0: i_pair.g0};

  // Drop the pairs after a PHR that ends the frame
  assign flush = o_phr_valid && (o_phr_payload_bits == '0);
  assign push = pair_take && !flush;
  assign vit_pair_valid = feed_open_r && (fifo_count_r != '0);
  assign pop = vit_pair_valid && vit_pair_ready && !i_abort;

  always_comb begin
    frame_open_nxt = frame_open_r;
    payload_known_nxt = payload_known_r;
    pair_count_nxt = pair_count_r;
    frame_last_nxt = frame_last_r;
    feed_open_nxt = feed_open_r;
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt = read_ptr_r;
    fifo_count_nxt = fifo_count_r;

    // Open the frame
    if (start_take) begin
      frame_open_nxt = 1'b1;
      payload_known_nxt = 1'b0;
      pair_count_nxt = '0;
    end

    // Count pairs and close after the last one
    if (pair_take) begin
      pair_count_nxt = pair_index + 1'b1;
      if (payload_known_r && pair_index == frame_last_r) frame_open_nxt = 1'b0;
    end

    // Learn the frame length from the PHR
    if (o_phr_valid) begin
      if (o_phr_payload_bits == '0) begin
        frame_open_nxt = 1'b0;
      end else begin
        payload_known_nxt = 1'b1;
        frame_last_nxt = PHR_PAIRS + pair_index_t'(o_phr_payload_bits) - 1'b1;
      end
    end

    // Open the feed for a section and close it after its last pair
    if (vit_start) feed_open_nxt = 1'b1;
    if (pop && fifo_r[read_ptr_r].last) feed_open_nxt = 1'b0;

    // Move the FIFO
    if (push) write_ptr_nxt = write_ptr_r + 1'b1;
    if (pop) read_ptr_nxt = read_ptr_r + 1'b1;
    fifo_count_nxt = fifo_count_r + fifo_count_t'(push) - fifo_count_t'(pop);

    if (flush || i_abort) begin
      write_ptr_nxt  = '0;
      read_ptr_nxt   = '0;
      fifo_count_nxt = '0;
    end

    if (i_abort) begin
      frame_open_nxt = 1'b0;
      payload_known_nxt = 1'b0;
      feed_open_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r <= 1'b0;
      payload_known_r <= 1'b0;
      feed_open_r <= 1'b0;
      pair_count_r <= '0;
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      fifo_count_r <= '0;
    end else begin
      frame_open_r <= frame_open_nxt;
      payload_known_r <= payload_known_nxt;
      feed_open_r <= feed_open_nxt;
      pair_count_r <= pair_count_nxt;
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r <= read_ptr_nxt;
      fifo_count_r <= fifo_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    frame_last_r <= frame_last_nxt;
    if (push) fifo_r[write_ptr_r] <= pair_tagged;
  end

  al_rx_viterbi u_viterbi (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_start     (vit_start),
      .i_bits      (vit_bits),
      .o_idle      (vit_idle),
      .i_pair_valid(vit_pair_valid),
      .o_pair_ready(vit_pair_ready),
      .i_pair      (fifo_r[read_ptr_r]),
      .o_sym_valid (vit_sym_valid),
      .i_sym_ready (vit_sym_ready),
      .o_sym       (vit_sym)
  );

  al_rx_rs_dec u_rs_dec (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_cmd_valid(rs_cmd_valid),
      .o_cmd_ready(rs_cmd_ready),
      .i_cmd_k    (rs_cmd_k),
      .i_sym_valid(rs_sym_valid),
      .o_sym_ready(rs_sym_ready),
      .i_sym      (rs_sym),
      .o_sym_valid(data_valid),
      .i_sym_ready(data_ready),
      .o_sym      (data),
      .o_status   (data_status)
  );

  al_rx_deframe u_deframe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_abort           (i_abort),
      .i_start           (i_start),
      .i_sym_len         (i_sym_len),
      .i_burst_mode      (i_burst_mode),
      .i_buffer          (i_buffer),
      .o_idle            (deframe_idle),
      .i_poll_enable     (i_poll_enable),
      .i_poll_offset     (i_poll_offset),
      .i_poll_value      (i_poll_value),
      .i_poll_mask       (i_poll_mask),
      .o_vit_start       (vit_start),
      .o_vit_bits        (vit_bits),
      .i_vit_idle        (vit_idle),
      .i_vit_sym_valid   (vit_sym_valid),
      .o_vit_sym_ready   (vit_sym_ready),
      .i_vit_sym         (vit_sym),
      .o_rs_sym_valid    (rs_sym_valid),
      .i_rs_sym_ready    (rs_sym_ready),
      .o_rs_sym          (rs_sym),
      .o_rs_cmd_valid    (rs_cmd_valid),
      .i_rs_cmd_ready    (rs_cmd_ready),
      .o_rs_cmd_k        (rs_cmd_k),
      .i_data_valid      (data_valid),
      .o_data_ready      (data_ready),
      .i_data            (data),
      .i_data_status     (data_status),
      .o_phr_valid       (o_phr_valid),
      .o_phr_ok          (o_phr_ok),
      .o_phr_psdu_len    (o_phr_psdu_len),
      .o_phr_payload_bits(o_phr_payload_bits),
      .o_phr_corrections (o_phr_corrections),
      .o_done_valid      (o_done_valid),
      .o_done_crc_ok     (o_done_crc_ok),
      .o_done_block_fail (o_done_block_fail),
      .o_done_corrections(o_done_corrections),
      .o_done_bytes      (o_done_bytes),
      .o_done_poll       (o_done_poll),
      .o_wr_en           (o_wr_en),
      .o_wr_buffer       (o_wr_buffer),
      .o_wr_addr         (o_wr_addr),
      .o_wr_data         (o_wr_data)
  );

  assign o_idle = deframe_idle;

`ifndef SYNTHESIS
  // FIFO bounds
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> fifo_count_r != FIFO_FULL || pop);
  a_fifo_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count_r <= FIFO_FULL);
  a_fifo_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_ptr_r - read_ptr_r == fifo_ptr_t'(fifo_count_r));

  // Nothing held between frames
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deframe_idle |-> fifo_count_r == '0);
  a_idle_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deframe_idle |-> !frame_open_r);
  a_flush_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |-> !feed_open_r);
  a_pairs_in_section :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) pop |-> !vit_idle);
  a_feed_on_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vit_start |-> !feed_open_r);
  a_abort_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> fifo_count_r == '0 && !frame_open_r);
`endif

endmodule
