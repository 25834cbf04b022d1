// Host port

module al_host_port
  import al_pkg::*;
(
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

    // Timebase
    input  logic [TIME_W-1:0] i_time,
    output logic              o_time_load,
    output logic [TIME_W-1:0] o_time_load_value,

    // Frame control
    input  logic                i_tx_busy,
    output logic                o_abort,
    output logic                o_desc_valid,
    output desc_t               o_desc,
    input  logic                i_desc_pop,
    output logic    [SEQ_W-1:0] o_seq,
    input  logic                i_rec_valid,
    input  record_t             i_rec,
    output logic                o_rec_ready,
    input  logic                i_underrun,
    input  logic    [AFE_N-1:0] i_afe_en,

    // Frame builder read port
    input  logic                i_buf_rd_en,
    input  logic                i_buf_rd_sel,
    input  logic [TXBUF_AW-1:0] i_buf_rd_addr,
    output logic [        31:0] o_buf_rd_data,

    // Slot timer
    output logic                         o_slot_enable,
    output logic                         o_slot_disable,
    output slot_cfg_t                    o_slot_cfg,
    input  logic      [      TIME_W-1:0] i_slot_next,
    input  logic      [SLOT_COUNT_W-1:0] i_slot_count,
    input  logic                         i_slot_pending,

    // Test modes
    output test_mode_e                         o_test_mode,
    output logic       [         SAMPLE_W-1:0] o_test_cw,
    output logic       [            SCR_W-1:0] o_test_pn_seed,
    output logic                               o_test_pn_shape,
    output logic       [           GAIN_W-1:0] o_test_pn_gain,
    output logic       [REPEAT_INTERVAL_W-1:0] o_repeat_interval,
    input  logic                               i_test_active,
    input  logic                               i_repeat_active,
    input  logic                               i_release,
    input  logic                               i_release_buffer,
    input  logic                               i_seq_take,

    // Poll response state
    output logic o_push_response,
    output logic o_flush,
    input  logic i_response_active
);

  localparam int REG_INDEX_W = 9;
  localparam int QUEUE_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int RECORD_COUNT_W = $clog2(RECORD_DEPTH + 1);

  logic    [   REG_INDEX_W-1:0] decode_index;
  logic                         decode_mapped;
  logic                         reg_req;
  logic                         reg_write;
  logic    [   REG_INDEX_W-1:0] reg_index;
  logic    [              31:0] reg_wdata;
  logic                         reg_wait;
  logic                         reg_error;
  logic    [              31:0] reg_rdata;
  logic                         err_bad_access;
  logic                         err_buf_owned;

  logic    [               1:0] owned;
  logic                         buf_wr_en;
  logic                         buf_wr_sel;
  logic    [      TXBUF_AW-1:0] buf_wr_addr;
  logic    [              31:0] buf_wr_data;
  logic                         buf_rd_en;
  logic                         buf_rd_sel;
  logic    [      TXBUF_AW-1:0] buf_rd_addr;
  logic    [              31:0] buf_rd_data;

  logic                         push;
  desc_t                        stage;
  logic    [ QUEUE_COUNT_W-1:0] queue_count;
  logic                         slot_queued;
  logic                         flush;

  logic                         rec_write;
  record_t                      rec_data;
  logic                         rec_pop;
  logic                         rec_head_valid;
  record_t                      rec_head;
  logic    [RECORD_COUNT_W-1:0] rec_count;
  logic                         rec_stored;
  logic                         rec_stored_late;
  logic                         rec_overflow;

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

  al_regfile u_regfile (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_decode_index   (decode_index),
      .o_decode_mapped  (decode_mapped),
      .i_req            (reg_req),
      .i_req_write      (reg_write),
      .i_req_index      (reg_index),
      .i_wdata          (reg_wdata),
      .o_req_wait       (reg_wait),
      .o_req_error      (reg_error),
      .o_rdata          (reg_rdata),
      .i_err_bad_access (err_bad_access),
      .i_err_buf_owned  (err_buf_owned),
      .o_push           (push),
      .o_stage          (stage),
      .i_queue_count    (queue_count),
      .i_owned          (owned),
      .i_slot_queued    (slot_queued),
      .i_response_active(i_response_active),
      .o_abort          (o_abort),
      .o_flush          (flush),
      .o_rec_pop        (rec_pop),
      .i_rec_head_valid (rec_head_valid),
      .i_rec_head       (rec_head),
      .i_rec_count      (rec_count),
      .i_rec_stored     (rec_stored),
      .i_rec_stored_late(rec_stored_late),
      .i_rec_overflow   (rec_overflow),
      .i_time           (i_time),
      .o_time_load      (o_time_load),
      .o_time_load_value(o_time_load_value),
      .i_tx_busy        (i_tx_busy),
      .i_seq_take       (i_seq_take),
      .o_seq            (o_seq),
      .i_underrun       (i_underrun),
      .i_afe_en         (i_afe_en),
      .o_irq            (o_irq),
      .o_slot_enable    (o_slot_enable),
      .o_slot_disable   (o_slot_disable),
      .o_slot_cfg       (o_slot_cfg),
      .i_slot_next      (i_slot_next),
      .i_slot_count     (i_slot_count),
      .i_slot_pending   (i_slot_pending),
      .o_test_mode      (o_test_mode),
      .o_test_cw        (o_test_cw),
      .o_test_pn_seed   (o_test_pn_seed),
      .o_test_pn_shape  (o_test_pn_shape),
      .o_test_pn_gain   (o_test_pn_gain),
      .o_repeat_interval(o_repeat_interval),
      .i_test_active    (i_test_active),
      .i_repeat_active  (i_repeat_active)
  );

  // Tell the trigger latch about a taken response push and an applied flush
  assign o_push_response = push && stage.timing == TIMING_RESPONSE;
  assign o_flush = flush;

  al_desc_queue u_desc_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push          (push),
      .i_stage         (stage),
      .o_desc_valid    (o_desc_valid),
      .o_desc          (o_desc),
      .i_desc_pop      (i_desc_pop),
      .i_abort         (o_abort),
      .i_flush         (flush),
      .i_rec_valid     (i_rec_valid),
      .i_rec           (i_rec),
      .o_rec_ready     (o_rec_ready),
      .i_release       (i_release),
      .i_release_buffer(i_release_buffer),
      .o_rec_write     (rec_write),
      .o_rec_data      (rec_data),
      .o_count         (queue_count),
      .o_owned         (owned),
      .o_slot_queued   (slot_queued)
  );

  al_status_fifo u_status_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (rec_write),
      .i_rec        (rec_data),
      .i_pop        (rec_pop),
      .o_head_valid (rec_head_valid),
      .o_head       (rec_head),
      .o_count      (rec_count),
      .o_stored     (rec_stored),
      .o_stored_late(rec_stored_late),
      .o_overflow   (rec_overflow)
  );

  al_txbuf u_txbuf (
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
      .i_buf_rd_en   (i_buf_rd_en),
      .i_buf_rd_sel  (i_buf_rd_sel),
      .i_buf_rd_addr (i_buf_rd_addr),
      .o_buf_rd_data (o_buf_rd_data)
  );

`ifndef SYNTHESIS
  // Frame builder reads only a buffer it owns
  a_builder_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_rd_en |-> owned[i_buf_rd_sel]);

  // A response push is a taken push while no response is queued or armed
  a_response_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_push_response |-> push && !i_response_active);

  // Pop only a valid head, and only as an arm
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_pop |-> o_desc_valid && i_seq_take);
`endif

endmodule
