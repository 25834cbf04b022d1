// Receiver host, window control and front bench top

module al_rx_host_tb
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    localparam int WINDOW_PHASE_W = 3,
    localparam int SYMBOL_W = SAMPLE_INDEX_W - 9,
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

    // Time, transmitter and ADC
    input  logic [   TIME_W-1:0]            i_time,
    input  logic                            i_tx_en,
    input  logic                            i_adc_valid,
    input  logic [ADC_LANES-1:0][ADC_W-1:0] i_adc_i,
    input  logic [ADC_LANES-1:0][ADC_W-1:0] i_adc_q,
    output logic                            o_rx_en,

    // Events of the signal-processing units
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

    // Deframer write port
    input logic                i_wr_en,
    input logic                i_wr_buffer,
    input logic [RXBUF_AW-1:0] i_wr_addr,
    input logic [        31:0] i_wr_data,

    // What the units see
    output logic                                 o_unit_abort,
    output logic [WINDOW_PHASE_W-1:0]            o_phase,
    output logic                                 o_buffer,
    output logic                                 o_word_valid,
    output logic [SAMPLE_INDEX_W-1:0]            o_word_index,
    output logic [     ADC_LANES-1:0][ADC_W-1:0] o_word_i,
    output logic [     ADC_LANES-1:0][ADC_W-1:0] o_word_q,
    output logic                                 o_origin_valid,
    output logic [        TIME_W-1:0]            o_origin_time,
    output logic [  CODE_INDEX_W-1:0]            o_cfg_code_index,
    output logic [   SFD_SYMBOLS-1:0]            o_cfg_sfd_pol,
    output logic [         SCR_W-1:0]            o_cfg_scr_seed,
    output logic [               1:0]            o_cfg_sym_len,
    output logic                                 o_cfg_burst_mode,
    output logic [        ANTD_W-1:0]            o_cfg_antd,
    output logic [   THRESHOLD_W-1:0]            o_cfg_acq_threshold,
    output logic [ ACQ_SYMBOLS_W-1:0]            o_cfg_acq_symbols,
    output logic [ ACQ_SYMBOLS_W-1:0]            o_cfg_verify_symbols,
    output logic [ ACQ_SYMBOLS_W-1:0]            o_cfg_cir_symbols,
    output logic [   THRESHOLD_W-1:0]            o_cfg_fp_threshold,
    output logic [       NOISE_W-1:0]            o_cfg_noise_multiple,
    output logic [     RX_LEAD_W-1:0]            o_cfg_rx_lead,
    output logic                                 o_cfg_poll_enable,
    output logic [    PSDU_LEN_W-1:0]            o_cfg_poll_offset,
    output logic [        POLL_W-1:0]            o_cfg_poll_value,
    output logic [        POLL_W-1:0]            o_cfg_poll_mask,

    // Event port
    output logic                              o_poll_valid,
    output logic                              o_poll_match,
    output logic        [         TIME_W-1:0] o_poll_time,
    output logic signed [CARRIER_PHASE_W-1:0] o_poll_cfo
);

  logic                              window_busy;
  logic                              start;
  logic                              start_at;
  logic        [         TIME_W-1:0] start_time;
  logic        [   RX_TIMEOUT_W-1:0] timeout;
  rx_cfg_t                           cfg;
  logic                              stop;
  logic        [         TIME_W-1:0] open_time;
  adc_word_t                         word;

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
      .o_hrdata         (o_hrdata),
      .o_hreadyout      (o_hreadyout),
      .o_hresp          (o_hresp),
      .o_irq            (o_irq),
      .i_window_busy    (window_busy),
      .i_phase          (o_phase),
      .i_rx_en          (o_rx_en),
      .o_start          (start),
      .o_start_at       (start_at),
      .o_start_time     (start_time),
      .o_timeout        (timeout),
      .o_cfg            (cfg),
      .o_buffer         (o_buffer),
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
      .i_buffer            (o_buffer),
      .i_acq_symbols       (cfg.acq_symbols),
      .i_stop              (stop),
      .o_busy              (window_busy),
      .o_phase             (o_phase),
      .o_rx_en             (o_rx_en),
      .o_open_time         (open_time),
      .o_unit_abort        (o_unit_abort),
      .i_word_valid        (o_word_valid),
      .i_word_index        (word.index),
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

  al_rx_front u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (o_unit_abort),
      .i_arm         (o_rx_en),
      .i_open_time   (open_time),
      .i_time        (i_time),
      .i_adc_valid   (i_adc_valid),
      .i_adc_i       (i_adc_i),
      .i_adc_q       (i_adc_q),
      .o_word_valid  (o_word_valid),
      .o_word        (word),
      .o_origin_valid(o_origin_valid),
      .o_origin_time (o_origin_time)
  );

  // Unpack the word and the configuration for the harness
  always_comb begin
    o_word_index = word.index;
    for (int l = 0; l < ADC_LANES; l++) begin
      o_word_i[l] = word.samples[l].re;
      o_word_q[l] = word.samples[l].im;
    end
  end

  assign o_cfg_code_index = cfg.code_index;
  assign o_cfg_sfd_pol = cfg.sfd_pol;
  assign o_cfg_scr_seed = cfg.scr_seed;
  assign o_cfg_sym_len = cfg.sym_len;
  assign o_cfg_burst_mode = cfg.burst_mode;
  assign o_cfg_antd = cfg.antd;
  assign o_cfg_acq_threshold = cfg.acq_threshold;
  assign o_cfg_acq_symbols = cfg.acq_symbols;
  assign o_cfg_verify_symbols = cfg.verify_symbols;
  assign o_cfg_cir_symbols = cfg.cir_symbols;
  assign o_cfg_fp_threshold = cfg.fp_threshold;
  assign o_cfg_noise_multiple = cfg.noise_multiple;
  assign o_cfg_rx_lead = cfg.rx_lead;
  assign o_cfg_poll_enable = cfg.poll_enable;
  assign o_cfg_poll_offset = cfg.poll_offset;
  assign o_cfg_poll_value = cfg.poll_value;
  assign o_cfg_poll_mask = cfg.poll_mask;

  assign o_poll_valid = poll_event.valid;
  assign o_poll_match = poll_event.match;
  assign o_poll_time = poll_event.timestamp;
  assign o_poll_cfo = poll_event.cfo;

endmodule
