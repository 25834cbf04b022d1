// Receiver buffer, record and record FIFO checks

module al_rx_host_check
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    parameter bit LFSR_PICK = 1'b0,
    localparam int STATUS_W = 3,
    localparam int PEAK_W = 16,
    localparam int CORRECTIONS_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // AHB-Lite, both directions
    input logic [11:0] i_haddr,
    input logic        i_hsel,
    input logic [ 1:0] i_htrans,
    input logic        i_hwrite,
    input logic [ 2:0] i_hsize,
    input logic [31:0] i_hwdata,
    input logic        i_hready,
    input logic [31:0] i_hrdata,
    input logic        i_hreadyout,
    input logic        i_hresp,

    // Window control
    input logic i_window_busy,
    input logic i_start,
    input logic i_buffer,

    // Record of an ended window
    input logic                              i_rec_write,
    input logic        [       STATUS_W-1:0] i_rec_status,
    input logic                              i_rec_buffer,
    input logic                              i_rec_held,
    input logic                              i_rec_poll,
    input logic        [     PSDU_LEN_W-1:0] i_rec_psdu_len,
    input logic        [         TIME_W-1:0] i_rec_timestamp,
    input logic        [     BANK_TAP_W-1:0] i_rec_fp_index,
    input logic        [         PEAK_W-1:0] i_rec_peak,
    input logic signed [CARRIER_PHASE_W-1:0] i_rec_cfo,
    input logic        [  CORRECTIONS_W-1:0] i_rec_corrections,

    // Deframer writes
    input logic i_wr_en,
    input logic i_wr_buffer,

    // Buffer state and the RAM requests of the host
    input logic [RX_BUFFERS-1:0] i_owned,
    input logic [RX_BUFFERS-1:0] i_held,
    input logic                  i_ram_wr_en,
    input logic                  i_ram_wr_sel,
    input logic                  i_ram_rd_en,
    input logic                  i_ram_rd_sel,

    // Record to follow through the FIFO
    input logic i_pick
);

  localparam int DEPTH = RX_RECORD_DEPTH;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int POS_W = $clog2(DEPTH);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(unsigned'(DEPTH));
  localparam int HADDR_W = 12;
  localparam int TIME_LO_W = 32;

  // Register map of the interface specification
  localparam logic [HADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [HADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [HADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [HADDR_W-1:0] ADDR_ERROR = 12'h018;
  localparam logic [HADDR_W-1:0] ADDR_REC_STATUS = 12'h180;
  localparam logic [HADDR_W-1:0] ADDR_REC_TS_LO = 12'h184;
  localparam logic [HADDR_W-1:0] ADDR_REC_TS_HI = 12'h188;
  localparam logic [HADDR_W-1:0] ADDR_REC_PATH = 12'h18C;
  localparam logic [HADDR_W-1:0] ADDR_REC_CFO = 12'h190;
  localparam logic [HADDR_W-1:0] ADDR_REC_POP = 12'h194;
  localparam logic [HADDR_W-1:0] ADDR_REC_COUNT = 12'h198;
  localparam int CTRL_START = 0;
  localparam int CTRL_STOP = 1;
  localparam int IRQ_DONE = 0;
  localparam int ERR_RECORD_OVF = 5;
  localparam int STATUS_OWNED_LSB = 4;
  localparam int STATUS_HELD_LSB = 6;
  localparam int REC_BUFFER_BIT = 4;
  localparam int REC_HELD_BIT = 5;
  localparam int REC_POLL_BIT = 6;
  localparam int REC_LEN_LSB = 16;
  localparam int REC_PEAK_LSB = 16;
  localparam int REC_CORRECTIONS_LSB = 16;
  localparam int BUF_BIT = 11;
  localparam int SEL_BIT = 10;
  localparam logic [1:0] HTRANS_NONSEQ = 2'b10;
  localparam logic [1:0] HTRANS_SEQ = 2'b11;
  localparam logic [2:0] SIZE_HALF = 3'd1;
  localparam logic [2:0] SIZE_WORD = 3'd2;
  localparam logic [STATUS_W-1:0] STATUS_OK = 3'd0;
  localparam logic [STATUS_W-1:0] STATUS_CRC_ERROR = 3'd4;

  typedef logic [RX_BUFFERS-1:0] buffers_t;

  // Data phase of the bus, captured as the slave captures it
  logic                                         dp_valid_r;
  logic        [        HADDR_W-1:0]            dp_addr_r;
  logic                                         dp_write_r;
  logic        [                2:0]            dp_size_r;
  logic                                         dp_first_r;
  logic                                         dp_owned_ap_r;

  // Windows, buffers and the record FIFO as the specification gives them
  logic                                         open_r;
  logic                                         open_nxt;
  logic                                         buffer_r;
  logic                                         start_r;
  buffers_t                                     owned_r;
  buffers_t                                     owned_nxt;
  buffers_t                                     held_r;
  buffers_t                                     held_nxt;
  logic        [     RX_BUFFERS-1:0][POS_W-1:0] held_pos_r;
  logic        [     RX_BUFFERS-1:0][POS_W-1:0] held_pos_nxt;
  logic        [        COUNT_W-1:0]            count_r;
  logic                                         overflow_r;
  logic                                         done_r;
  logic                                         stop_r;
  logic                                         stop_wait_r;

  // Followed record
  logic                                         pick;
  logic                                         tag_live_r;
  logic                                         tag_live_nxt;
  logic        [          POS_W-1:0]            tag_pos_r;
  logic        [          POS_W-1:0]            tag_pos_nxt;
  logic        [       STATUS_W-1:0]            tag_status_r;
  logic                                         tag_buffer_r;
  logic                                         tag_held_r;
  logic                                         tag_poll_r;
  logic        [     PSDU_LEN_W-1:0]            tag_psdu_len_r;
  logic        [         TIME_W-1:0]            tag_timestamp_r;
  logic        [     BANK_TAP_W-1:0]            tag_fp_index_r;
  logic        [         PEAK_W-1:0]            tag_peak_r;
  logic signed [CARRIER_PHASE_W-1:0]            tag_cfo_r;
  logic        [  CORRECTIONS_W-1:0]            tag_corrections_r;

  // This cycle
  logic                                         ap_active;
  logic                                         dp_first;
  logic        [        HADDR_W-3:0]            dp_word;
  logic                                         dp_is_buf;
  logic                                         dp_sel;
  logic                                         dp_bad;
  logic                                         dp_owned;
  logic                                         okay_first;
  logic                                         ctrl_write;
  logic                                         take;
  logic                                         stop_ok;
  logic                                         pop;
  logic                                         clear_overflow;
  logic                                         clear_done;
  logic                                         store;
  logic                                         drop;
  buffers_t                                     free;
  logic                                         take_buffer;
  logic        [        COUNT_W-1:0]            after_pop;
  logic                                         tag_start;
  logic                                         tag_head;
  logic                                         refused_start;
  logic                                         read_buffer_state;
  logic                                         read_irq;
  logic                                         read_error;
  logic                                         read_count;
  logic                                         read_status;
  logic                                         read_record;
  logic        [               31:0]            tag_word;
  logic                                         ok_tag_word;
  logic                                         ok_empty_word;
  logic                                         unused_wdata;

  function automatic logic at_reg(logic [HADDR_W-3:0] word, logic [HADDR_W-1:0] offset);
    return {word, 2'b00} == offset;
  endfunction

  // Only the command and clear bits of the write data are followed
  assign unused_wdata = ^{i_hwdata[31:ERR_RECORD_OVF+1], i_hwdata[ERR_RECORD_OVF-1:CTRL_STOP+1]};

  // Follow the bus into its data phase
  assign ap_active = i_hsel && (i_htrans == HTRANS_NONSEQ || i_htrans == HTRANS_SEQ);

  always_ff @(posedge i_clk) begin
    if (i_hready) begin
      dp_valid_r <= ap_active;
      dp_addr_r  <= i_haddr;
      dp_write_r <= i_hwrite;
      dp_size_r  <= i_hsize;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_first_r    <= 1'b1;
      dp_owned_ap_r <= 1'b0;
    end else begin
      dp_first_r <= i_hready;
      if (i_hready) begin
        dp_owned_ap_r <= ap_active && i_haddr[BUF_BIT] && owned_r[i_haddr[SEL_BIT]];
      end
    end
  end

  // Decode the first data-phase cycle
  always_comb begin
    dp_first = i_rst_n && dp_valid_r && dp_first_r;
    dp_word = dp_addr_r[HADDR_W-1:2];
    dp_is_buf = dp_addr_r[BUF_BIT];
    dp_sel = dp_addr_r[SEL_BIT];
    dp_bad = dp_size_r > SIZE_WORD || (dp_size_r == SIZE_HALF && dp_addr_r[0])
        || (dp_size_r == SIZE_WORD && dp_addr_r[1:0] != 2'b00);
    dp_owned = dp_owned_ap_r || owned_r[dp_sel];
    okay_first = dp_first && !i_hresp;
    ctrl_write = okay_first && dp_write_r && at_reg(dp_word, ADDR_CTRL);
    take = ctrl_write && i_hwdata[CTRL_START];
    stop_ok = ctrl_write && i_hwdata[CTRL_STOP];
    pop = okay_first && dp_write_r && at_reg(dp_word, ADDR_REC_POP) && count_r != '0;
    clear_overflow = okay_first && dp_write_r && at_reg(dp_word, ADDR_ERROR) &&
        i_hwdata[ERR_RECORD_OVF];
    clear_done = okay_first && dp_write_r && at_reg(dp_word, ADDR_IRQ_STATUS) && i_hwdata[IRQ_DONE];
    refused_start = dp_first && i_hresp && dp_write_r && at_reg(dp_word, ADDR_CTRL) &&
        i_hwdata[CTRL_START];
    read_buffer_state = okay_first && !dp_write_r && at_reg(dp_word, ADDR_STATUS);
    read_irq = okay_first && !dp_write_r && at_reg(dp_word, ADDR_IRQ_STATUS);
    read_error = okay_first && !dp_write_r && at_reg(dp_word, ADDR_ERROR);
    read_count = okay_first && !dp_write_r && at_reg(dp_word, ADDR_REC_COUNT);
    read_status = okay_first && !dp_write_r && at_reg(dp_word, ADDR_REC_STATUS);
    read_record = okay_first && !dp_write_r &&
        (at_reg(dp_word, ADDR_REC_STATUS) || at_reg(dp_word, ADDR_REC_TS_LO) ||
         at_reg(dp_word, ADDR_REC_TS_HI) || at_reg(dp_word, ADDR_REC_PATH) ||
         at_reg(dp_word, ADDR_REC_CFO));
  end

  // Take the record pick from the port, or from an LFSR where the benches bind the checks
  if (LFSR_PICK) begin : g_lfsr_pick
    localparam int LFSR_W = 16;
    localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
    localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;

    logic [LFSR_W-1:0] lfsr_r;
    logic [LFSR_W-1:0] lfsr_nxt;
    logic              unused_pick;

    // Step a Galois LFSR once a cycle
    always_comb begin
      lfsr_nxt = lfsr_r >> 1;
      if (lfsr_r[0]) lfsr_nxt = lfsr_nxt ^ LFSR_TAPS;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) lfsr_r <= LFSR_SEED;
      else lfsr_r <= lfsr_nxt;
    end

    assign pick = lfsr_r[0];
    assign unused_pick = i_pick;

  end else begin : g_port_pick
    assign pick = i_pick;
  end

  // Pick the window's buffer and decide the record's fate
  always_comb begin
    free = ~(owned_r | held_r);
    take_buffer = !free[0];
    store = i_rec_write && (count_r != FULL || pop);
    drop = i_rec_write && !store;
    after_pop = count_r - COUNT_W'(pop);
    tag_start = store && pick && !tag_live_r;
    tag_head = tag_live_r && tag_pos_r == '0;
  end

  // Move ownership and holds
  always_comb begin
    open_nxt = (open_r && !i_rec_write) || take;
    owned_nxt = owned_r;
    held_nxt = held_r;
    held_pos_nxt = held_pos_r;
    if (pop) begin
      for (int b = 0; b < RX_BUFFERS; b++) begin
        if (held_r[b]) begin
          if (held_pos_r[b] == '0) held_nxt[b] = 1'b0;
          else held_pos_nxt[b] = held_pos_r[b] - 1'b1;
        end
      end
    end
    if (i_rec_write) begin
      owned_nxt[buffer_r] = 1'b0;
    end
    if (store && i_rec_held) begin
      held_nxt[buffer_r] = 1'b1;
      held_pos_nxt[buffer_r] = POS_W'(after_pop);
    end
    if (take) begin
      owned_nxt[take_buffer] = 1'b1;
    end
  end

  // Advance the followed record
  always_comb begin
    tag_live_nxt = tag_live_r;
    tag_pos_nxt  = tag_pos_r;
    if (tag_start) begin
      tag_live_nxt = 1'b1;
      tag_pos_nxt  = POS_W'(after_pop);
    end else if (tag_live_r && pop) begin
      if (tag_pos_r == '0) tag_live_nxt = 1'b0;
      else tag_pos_nxt = tag_pos_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      buffer_r    <= 1'b0;
      start_r     <= 1'b0;
      owned_r     <= '0;
      held_r      <= '0;
      held_pos_r  <= '0;
      count_r     <= '0;
      overflow_r  <= 1'b0;
      done_r      <= 1'b0;
      stop_r      <= 1'b0;
      stop_wait_r <= 1'b0;
      tag_live_r  <= 1'b0;
      tag_pos_r   <= '0;
    end else begin
      open_r <= open_nxt;
      buffer_r <= take ? take_buffer : buffer_r;
      start_r <= take;
      owned_r <= owned_nxt;
      held_r <= held_nxt;
      held_pos_r <= held_pos_nxt;
      count_r <= count_r + COUNT_W'(store) - COUNT_W'(pop);
      overflow_r <= drop || (overflow_r && !clear_overflow);
      done_r <= store || (done_r && !clear_done);
      stop_r <= stop_ok;
      stop_wait_r <= stop_r && open_r && !start_r && !i_rec_write;
      tag_live_r <= tag_live_nxt;
      tag_pos_r <= tag_pos_nxt;
    end
  end

  // Record contents of the followed record
  always_ff @(posedge i_clk) begin
    if (tag_start) begin
      tag_status_r      <= i_rec_status;
      tag_buffer_r      <= i_rec_buffer;
      tag_held_r        <= i_rec_held;
      tag_poll_r        <= i_rec_poll;
      tag_psdu_len_r    <= i_rec_psdu_len;
      tag_timestamp_r   <= i_rec_timestamp;
      tag_fp_index_r    <= i_rec_fp_index;
      tag_peak_r        <= i_rec_peak;
      tag_cfo_r         <= i_rec_cfo;
      tag_corrections_r <= i_rec_corrections;
    end
  end

  // Expected register words of the followed record and of an empty FIFO
  always_comb begin
    tag_word = '0;
    if (at_reg(dp_word, ADDR_REC_STATUS)) begin
      tag_word[0] = 1'b1;
      tag_word[STATUS_W:1] = tag_status_r;
      tag_word[REC_BUFFER_BIT] = tag_buffer_r;
      tag_word[REC_HELD_BIT] = tag_held_r;
      tag_word[REC_POLL_BIT] = tag_poll_r;
      tag_word[REC_LEN_LSB+:PSDU_LEN_W] = tag_psdu_len_r;
    end else if (at_reg(dp_word, ADDR_REC_TS_LO)) begin
      tag_word = tag_timestamp_r[TIME_LO_W-1:0];
    end else if (at_reg(dp_word, ADDR_REC_TS_HI)) begin
      tag_word[TIME_W-TIME_LO_W-1:0] = tag_timestamp_r[TIME_W-1:TIME_LO_W];
    end else if (at_reg(dp_word, ADDR_REC_PATH)) begin
      tag_word[BANK_TAP_W-1:0] = tag_fp_index_r;
      tag_word[REC_PEAK_LSB+:PEAK_W] = tag_peak_r;
    end else begin
      tag_word[CARRIER_PHASE_W-1:0] = tag_cfo_r;
      tag_word[REC_CORRECTIONS_LSB+:CORRECTIONS_W] = tag_corrections_r;
    end
    ok_tag_word   = !(read_record && tag_head) || i_hrdata == tag_word;
    ok_empty_word = !(read_record && count_r == '0) || i_hrdata == '0;
  end

  // Environment: the bus ready is this slave's own in its data phase
  m_ready_own :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !dp_valid_r || i_hready == i_hreadyout);

  // Environment: the deframer writes only the buffer of the open window
  m_deframer :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_wr_en || (open_r && i_wr_buffer == buffer_r));

  // A start is taken only with no window open and a buffer free, and reaches the control with
  // the buffer of the rule, buffer 0 when it is free. The window has ended in the cycle its
  // record is written, so a start may be taken then.
  a_own_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !take || (!(open_r && !i_rec_write) && free != '0));
  a_own_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start == start_r && (!i_start || i_buffer == buffer_r));

  // Owned and held bits equal the specification's, inside and at the STATUS register
  a_own_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_owned == owned_r);
  a_own_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_held == held_r);
  a_own_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owned_r & held_r) == '0);
  a_own_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !read_buffer_state || (i_hrdata[STATUS_OWNED_LSB+:RX_BUFFERS] == owned_r
                           && i_hrdata[STATUS_HELD_LSB+:RX_BUFFERS] == held_r));

  // The host's RAM requests never reach a buffer the hardware owns
  a_own_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_ram_wr_en && owned_r[i_ram_wr_sel]) && !(i_ram_rd_en && owned_r[i_ram_rd_sel]));

  // An access to an owned buffer gets ERROR and reads 0, an access to another one OKAY
  a_own_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(dp_first && dp_is_buf && dp_owned) || (i_hresp && i_hrdata == '0));
  a_own_okay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(dp_first && dp_is_buf && !dp_owned && !dp_bad) || !i_hresp);

  // Every window ends in one record, named after its buffer, held for OK and CRC_ERROR
  a_end_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_rec_write || (open_r && i_rec_buffer == buffer_r));
  a_end_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_rec_write || i_rec_held == (i_rec_status == STATUS_OK || i_rec_status == STATUS_CRC_ERROR));
  a_end_poll :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_rec_write || !i_rec_poll || i_rec_status == STATUS_OK);
  a_end_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_r == (i_start || i_window_busy || i_rec_write));

  // A stop ends an open window in the cycle after it is applied at the latest
  a_end_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stop_wait_r || i_rec_write);

  // A stored record sets DONE, a dropped one RECORD_OVF
  a_end_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !read_irq || i_hrdata[IRQ_DONE] == done_r);
  a_end_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !read_error || i_hrdata[ERR_RECORD_OVF] == overflow_r);

  // The FIFO count, the VALID bit and the empty FIFO
  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_count || i_hrdata == 32'(count_r));
  a_order_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !read_status || i_hrdata[0] == (count_r != '0));
  a_order_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_empty_word);

  // The followed record is read back whole when it reaches the head
  a_order_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ok_tag_word);
  a_order_tag_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !tag_live_r || COUNT_W'(tag_pos_r) < count_r);

  // Key cases
  c_take_second :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && take_buffer);
  c_refuse_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_start && open_r && !i_rec_write);
  c_take_at_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && i_rec_write);
  c_refuse_no_buffer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    refused_start && !(open_r && !i_rec_write) && free == '0);
  c_owned_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) dp_first && dp_is_buf && dp_owned);
  c_owned_after_ap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dp_first && dp_is_buf && !dp_owned_ap_r && owned_r[dp_sel]);
  c_held_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    okay_first && dp_is_buf && !dp_write_r && held_r[dp_sel]);
  c_both_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) held_r == '1);
  c_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pop && held_r != held_nxt);
  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop);
  c_store_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store && count_r == FULL);
  c_stop_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stop_wait_r);
  c_deframer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en && take);
  c_tag_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    tag_start && after_pop == COUNT_W'(DEPTH - 1));
  c_tag_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    read_record && tag_head && tag_held_r && at_reg(
      dp_word, ADDR_REC_CFO
  ));

endmodule
