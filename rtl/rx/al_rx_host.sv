// Receiver host port

module al_rx_host
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    localparam int WINDOW_PHASE_W = 3,
    localparam int STATUS_W = 3,
    localparam int PEAK_W = 16,
    localparam int CORRECTIONS_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // AHB-Lite
    input  logic        i_hsel,
    input  logic [11:0] i_haddr,
    input  logic [ 1:0] i_htrans,
    input  logic        i_hwrite,
    input  logic [ 2:0] i_hsize,
    input  logic [ 2:0] i_hburst,
    input  logic [ 3:0] i_hprot,
    input  logic [31:0] i_hwdata,
    input  logic        i_hready,
    output logic [31:0] o_hrdata,
    output logic        o_hreadyout,
    output logic        o_hresp,
    output logic        o_irq,

    // Window commands and the values taken at start
    input  logic                         i_window_busy,
    input  logic    [WINDOW_PHASE_W-1:0] i_phase,
    input  logic                         i_rx_en,
    output logic                         o_start,
    output logic                         o_start_at,
    output logic    [        TIME_W-1:0] o_start_time,
    output logic    [  RX_TIMEOUT_W-1:0] o_timeout,
    output rx_cfg_t                      o_cfg,
    output logic                         o_buffer,
    output logic                         o_stop,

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

    // Deframer write port
    input logic                i_wr_en,
    input logic                i_wr_buffer,
    input logic [RXBUF_AW-1:0] i_wr_addr,
    input logic [        31:0] i_wr_data
);

  localparam int REG_INDEX_W = 9;
  localparam int RECORD_COUNT_W = $clog2(RX_RECORD_DEPTH + 1);

  logic        [    REG_INDEX_W-1:0] decode_index;
  logic                              decode_mapped;
  logic                              reg_req;
  logic                              reg_write;
  logic        [    REG_INDEX_W-1:0] reg_index;
  logic        [               31:0] reg_wdata;
  logic                              reg_wait;
  logic                              reg_error;
  logic        [               31:0] reg_rdata;
  logic                              err_bad_access;
  logic                              err_buf_owned;

  logic        [     RX_BUFFERS-1:0] owned;
  logic        [     RX_BUFFERS-1:0] held;
  logic                              take;
  logic                              take_buffer;
  logic                              buf_wr_en;
  logic                              buf_wr_sel;
  logic        [       RXBUF_AW-1:0] buf_wr_addr;
  logic        [               31:0] buf_wr_data;
  logic                              buf_rd_en;
  logic                              buf_rd_sel;
  logic        [       RXBUF_AW-1:0] buf_rd_addr;
  logic        [               31:0] buf_rd_data;

  logic                              rec_pop;
  logic                              head_valid;
  logic        [       STATUS_W-1:0] head_status;
  logic                              head_buffer;
  logic                              head_held;
  logic                              head_poll;
  logic        [     PSDU_LEN_W-1:0] head_psdu_len;
  logic        [         TIME_W-1:0] head_timestamp;
  logic        [     BANK_TAP_W-1:0] head_fp_index;
  logic        [         PEAK_W-1:0] head_peak;
  logic signed [CARRIER_PHASE_W-1:0] head_cfo;
  logic        [  CORRECTIONS_W-1:0] head_corrections;
  logic        [ RECORD_COUNT_W-1:0] rec_count;
  logic                              rec_stored;
  logic                              rec_overflow;

  al_ahb_slave u_ahb_slave (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hsel          (i_hsel),
      .i_haddr         (i_haddr),
      .i_htrans        (i_htrans),
      .i_hwrite        (i_hwrite),
      .i_hsize         (i_hsize),
      .i_hburst        (i_hburst),
      .i_hprot         (i_hprot),
      .i_hwdata        (i_hwdata),
      .i_hready        (i_hready),
      .o_hrdata        (o_hrdata),
      .o_hreadyout     (o_hreadyout),
      .o_hresp         (o_hresp),
      .o_decode_index  (decode_index),
      .i_decode_mapped (decode_mapped),
      .o_reg_req       (reg_req),
      .o_reg_write     (reg_write),
      .o_reg_index     (reg_index),
      .o_reg_wdata     (reg_wdata),
      .i_reg_wait      (reg_wait),
      .i_reg_error     (reg_error),
      .i_reg_rdata     (reg_rdata),
      .o_err_bad_access(err_bad_access),
      .o_err_buf_owned (err_buf_owned),
      .i_owned         (owned),
      .o_buf_wr_en     (buf_wr_en),
      .o_buf_wr_sel    (buf_wr_sel),
      .o_buf_wr_addr   (buf_wr_addr),
      .o_buf_wr_data   (buf_wr_data),
      .o_buf_rd_en     (buf_rd_en),
      .o_buf_rd_sel    (buf_rd_sel),
      .o_buf_rd_addr   (buf_rd_addr),
      .i_buf_rd_data   (buf_rd_data)
  );

  al_rx_regfile u_regfile (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_decode_index        (decode_index),
      .o_decode_mapped       (decode_mapped),
      .i_req                 (reg_req),
      .i_req_write           (reg_write),
      .i_req_index           (reg_index),
      .i_wdata               (reg_wdata),
      .o_req_wait            (reg_wait),
      .o_req_error           (reg_error),
      .o_rdata               (reg_rdata),
      .i_err_bad_access      (err_bad_access),
      .i_err_buf_owned       (err_buf_owned),
      .i_window_busy         (i_window_busy),
      .i_phase               (i_phase),
      .i_rx_en               (i_rx_en),
      .o_take                (take),
      .o_take_buffer         (take_buffer),
      .o_start               (o_start),
      .o_start_at            (o_start_at),
      .o_start_time          (o_start_time),
      .o_timeout             (o_timeout),
      .o_cfg                 (o_cfg),
      .o_buffer              (o_buffer),
      .o_stop                (o_stop),
      .i_owned               (owned),
      .i_held                (held),
      .o_rec_pop             (rec_pop),
      .i_rec_head_valid      (head_valid),
      .i_rec_head_status     (head_status),
      .i_rec_head_buffer     (head_buffer),
      .i_rec_head_held       (head_held),
      .i_rec_head_poll       (head_poll),
      .i_rec_head_psdu_len   (head_psdu_len),
      .i_rec_head_timestamp  (head_timestamp),
      .i_rec_head_fp_index   (head_fp_index),
      .i_rec_head_peak       (head_peak),
      .i_rec_head_cfo        (head_cfo),
      .i_rec_head_corrections(head_corrections),
      .i_rec_count           (rec_count),
      .i_rec_stored          (rec_stored),
      .i_rec_overflow        (rec_overflow),
      .o_irq                 (o_irq)
  );

  al_rx_records u_records (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_take            (take),
      .i_take_buffer     (take_buffer),
      .i_write           (i_rec_write),
      .i_status          (i_rec_status),
      .i_buffer          (i_rec_buffer),
      .i_held            (i_rec_held),
      .i_poll            (i_rec_poll),
      .i_psdu_len        (i_rec_psdu_len),
      .i_timestamp       (i_rec_timestamp),
      .i_fp_index        (i_rec_fp_index),
      .i_peak            (i_rec_peak),
      .i_cfo             (i_rec_cfo),
      .i_corrections     (i_rec_corrections),
      .i_pop             (rec_pop),
      .o_head_valid      (head_valid),
      .o_head_status     (head_status),
      .o_head_buffer     (head_buffer),
      .o_head_held       (head_held),
      .o_head_poll       (head_poll),
      .o_head_psdu_len   (head_psdu_len),
      .o_head_timestamp  (head_timestamp),
      .o_head_fp_index   (head_fp_index),
      .o_head_peak       (head_peak),
      .o_head_cfo        (head_cfo),
      .o_head_corrections(head_corrections),
      .o_count           (rec_count),
      .o_stored          (rec_stored),
      .o_overflow        (rec_overflow),
      .o_owned           (owned),
      .o_held            (held)
  );

  al_rx_buf u_rx_buf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_host_wr_en  (buf_wr_en),
      .i_host_wr_sel (buf_wr_sel),
      .i_host_wr_addr(buf_wr_addr),
      .i_host_wr_data(buf_wr_data),
      .i_host_rd_en  (buf_rd_en),
      .i_host_rd_sel (buf_rd_sel),
      .i_host_rd_addr(buf_rd_addr),
      .o_host_rd_data(buf_rd_data),
      .i_wr_en       (i_wr_en),
      .i_wr_buffer   (i_wr_buffer),
      .i_wr_addr     (i_wr_addr),
      .i_wr_data     (i_wr_data)
  );

`ifndef SYNTHESIS
  // The deframer writes only the buffer its window owns
  a_deframer_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> owned[i_wr_buffer]);
`endif

endmodule
