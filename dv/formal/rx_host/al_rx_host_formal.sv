// Receiver host and window control proof harness

module al_rx_host_formal
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    // Record registers the host may read, one bit each from REC_STATUS to REC_CFO
    parameter logic [4:0] RECORD_READS = 5'b11111,
    localparam int WINDOW_PHASE_W = 3,
    localparam int SYMBOL_W = SAMPLE_INDEX_W - 9,
    localparam int STATUS_W = 3,
    localparam int PEAK_W = 16,
    localparam int CORRECTIONS_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // AHB-Lite
    input logic        i_hsel,
    input logic [11:0] i_haddr,
    input logic [ 1:0] i_htrans,
    input logic        i_hwrite,
    input logic [ 2:0] i_hsize,
    input logic [ 2:0] i_hburst,
    input logic [ 3:0] i_hprot,
    input logic [31:0] i_hwdata,
    input logic        i_hready,

    // System time and the transmitter's enable
    input logic [TIME_W-1:0] i_time,
    input logic              i_tx_en,

    // Words and events of the signal-processing units
    input logic                              i_word_valid,
    input logic        [ SAMPLE_INDEX_W-1:0] i_word_index,
    input logic                              i_lock,
    input logic        [       SYMBOL_W-1:0] i_lock_detect_symbol,
    input logic                              i_lost,
    input logic                              i_sfd,
    input logic        [         TIME_W-1:0] i_sfd_arrival,
    input logic        [     BANK_TAP_W-1:0] i_sfd_fp_index,
    input logic        [         PEAK_W-1:0] i_sfd_peak,
    input logic signed [CARRIER_PHASE_W-1:0] i_sfd_cfo,
    input logic                              i_phr,
    input logic                              i_phr_ok,
    input logic        [     PSDU_LEN_W-1:0] i_phr_psdu_len,
    input logic                              i_phr_end,
    input logic                              i_air_end,
    input logic                              i_done,
    input logic                              i_done_crc_ok,
    input logic        [  CORRECTIONS_W-1:0] i_done_corrections,
    input logic                              i_done_poll,

    // Deframer writes
    input logic                i_wr_en,
    input logic                i_wr_buffer,
    input logic [RXBUF_AW-1:0] i_wr_addr,
    input logic [        31:0] i_wr_data,

    // Record to follow
    input logic i_pick
);

  localparam logic [11:0] ADDR_REC_STATUS = 12'h180;
  localparam int RECORD_WORDS = 5;

  logic                              init_r = 1'b1;
  logic        [                9:0] record_word;
  logic                              record_read;

  logic        [               31:0] hrdata;
  logic                              hreadyout;
  logic                              hresp;
  logic                              window_busy;
  logic        [ WINDOW_PHASE_W-1:0] phase;
  logic                              rx_en;
  logic                              start;
  logic                              start_at;
  logic        [         TIME_W-1:0] start_time;
  logic        [   RX_TIMEOUT_W-1:0] timeout;
  /* verilator lint_off UNUSEDSIGNAL */
  rx_cfg_t                           cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              buffer;
  logic                              stop;

  /* verilator lint_off UNUSEDSIGNAL */
  // Outputs the properties do not read
  logic                              irq;
  logic        [         TIME_W-1:0] open_time;
  logic                              unit_abort;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                              rec_write;
  logic        [       STATUS_W-1:0] rec_status;
  logic                              rec_buffer;
  logic                              rec_held;
  logic                              rec_poll;
  poll_event_t                       poll_event;
  logic        [     PSDU_LEN_W-1:0] rec_psdu_len;
  logic        [         TIME_W-1:0] rec_timestamp;
  logic        [     BANK_TAP_W-1:0] rec_fp_index;
  logic        [         PEAK_W-1:0] rec_peak;
  logic signed [CARRIER_PHASE_W-1:0] rec_cfo;
  logic        [  CORRECTIONS_W-1:0] rec_corrections;

  // Apply reset in the first cycle only, with the bus idle and ready
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
    if (init_r) assume (i_hready && !(i_hsel && i_htrans[1]));
  end

  // Read only the record registers of this task. Reads have no side effects, so a task that
  // leaves out a register covers every run in which those reads are reads of another address.
  assign record_word = i_haddr[11:2] - ADDR_REC_STATUS[11:2];
  assign record_read = i_hsel && i_htrans[1] && !i_hwrite && record_word < 10'(RECORD_WORDS);

  always_comb begin
    if (record_read) assume (RECORD_READS[record_word[2:0]]);
  end

  al_rx_host u_host (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hsel           (i_hsel),
      .i_haddr          (i_haddr),
      .i_htrans         (i_htrans),
      .i_hwrite         (i_hwrite),
      .i_hsize          (i_hsize),
      .i_hburst         (i_hburst),
      .i_hprot          (i_hprot),
      .i_hwdata         (i_hwdata),
      .i_hready         (i_hready),
      .o_hrdata         (hrdata),
      .o_hreadyout      (hreadyout),
      .o_hresp          (hresp),
      .o_irq            (irq),
      .i_window_busy    (window_busy),
      .i_phase          (phase),
      .i_rx_en          (rx_en),
      .o_start          (start),
      .o_start_at       (start_at),
      .o_start_time     (start_time),
      .o_timeout        (timeout),
      .o_cfg            (cfg),
      .o_buffer         (buffer),
      .o_stop           (stop),
      .i_rec_write      (rec_write),
      .i_rec_status     (rec_status),
      .i_rec_buffer     (rec_buffer),
      .i_rec_held       (rec_held),
      .i_rec_poll       (rec_poll),
      .i_rec_psdu_len   (rec_psdu_len),
      .i_rec_timestamp  (rec_timestamp),
      .i_rec_fp_index   (rec_fp_index),
      .i_rec_peak       (rec_peak),
      .i_rec_cfo        (rec_cfo),
      .i_rec_corrections(rec_corrections),
      .i_wr_en          (i_wr_en),
      .i_wr_buffer      (i_wr_buffer),
      .i_wr_addr        (i_wr_addr),
      .i_wr_data        (i_wr_data)
  );

  al_rx_ctrl u_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_time              (i_time),
      .i_tx_en             (i_tx_en),
      .i_start             (start),
      .i_start_at          (start_at),
      .i_start_time        (start_time),
      .i_timeout           (timeout),
      .i_lead              (cfg.rx_lead),
      .i_antd              (cfg.antd),
      .i_buffer            (buffer),
      .i_acq_symbols       (cfg.acq_symbols),
      .i_stop              (stop),
      .o_busy              (window_busy),
      .o_phase             (phase),
      .o_rx_en             (rx_en),
      .o_open_time         (open_time),
      .o_unit_abort        (unit_abort),
      .i_word_valid        (i_word_valid),
      .i_word_index        (i_word_index),
      .i_lock              (i_lock),
      .i_lock_detect_symbol(i_lock_detect_symbol),
      .i_lost              (i_lost),
      .i_sfd               (i_sfd),
      .i_sfd_arrival       (i_sfd_arrival),
      .i_sfd_fp_index      (i_sfd_fp_index),
      .i_sfd_peak          (i_sfd_peak),
      .i_sfd_cfo           (i_sfd_cfo),
      .i_phr               (i_phr),
      .i_phr_ok            (i_phr_ok),
      .i_phr_psdu_len      (i_phr_psdu_len),
      .i_phr_end           (i_phr_end),
      .i_air_end           (i_air_end),
      .i_done              (i_done),
      .i_done_crc_ok       (i_done_crc_ok),
      .i_done_corrections  (i_done_corrections),
      .i_done_poll         (i_done_poll),
      .o_rec_write         (rec_write),
      .o_rec_status        (rec_status),
      .o_rec_buffer        (rec_buffer),
      .o_rec_held          (rec_held),
      .o_rec_poll          (rec_poll),
      .o_rec_psdu_len      (rec_psdu_len),
      .o_rec_timestamp     (rec_timestamp),
      .o_rec_fp_index      (rec_fp_index),
      .o_rec_peak          (rec_peak),
      .o_rec_cfo           (rec_cfo),
      .o_rec_corrections   (rec_corrections),
      .o_poll              (poll_event)
  );

  // Checks on the host's ports and its buffer state, the same module the benches bind
  al_rx_host_check u_check (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_haddr          (i_haddr),
      .i_hsel           (i_hsel),
      .i_htrans         (i_htrans),
      .i_hwrite         (i_hwrite),
      .i_hsize          (i_hsize),
      .i_hwdata         (i_hwdata),
      .i_hready         (i_hready),
      .i_hrdata         (hrdata),
      .i_hreadyout      (hreadyout),
      .i_hresp          (hresp),
      .i_window_busy    (window_busy),
      .i_start          (start),
      .i_buffer         (buffer),
      .i_rec_write      (rec_write),
      .i_rec_status     (rec_status),
      .i_rec_buffer     (rec_buffer),
      .i_rec_held       (rec_held),
      .i_rec_poll       (rec_poll),
      .i_rec_psdu_len   (rec_psdu_len),
      .i_rec_timestamp  (rec_timestamp),
      .i_rec_fp_index   (rec_fp_index),
      .i_rec_peak       (rec_peak),
      .i_rec_cfo        (rec_cfo),
      .i_rec_corrections(rec_corrections),
      .i_wr_en          (i_wr_en),
      .i_wr_buffer      (i_wr_buffer),
      .i_owned          (u_host.owned),
      .i_held           (u_host.held),
      .i_ram_wr_en      (u_host.buf_wr_en),
      .i_ram_wr_sel     (u_host.buf_wr_sel),
      .i_ram_rd_en      (u_host.buf_rd_en),
      .i_ram_rd_sel     (u_host.buf_rd_sel),
      .i_pick           (i_pick)
  );

  // Event port: one event with each record, carrying its values, and 0 between records
  a_event_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) poll_event.valid == rec_write);
  a_event_values :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !poll_event.valid || (poll_event.match == rec_poll && poll_event.timestamp == rec_timestamp
    && poll_event.cfo == rec_cfo));
  a_event_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) poll_event.valid || poll_event == '0);
  a_event_match_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !poll_event.match || rec_status == STATUS_W'(RX_OK));

endmodule
