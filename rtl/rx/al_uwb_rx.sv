// Alloa-UWB beacon receiver

module al_uwb_rx
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_corr_bank_pkg::*;
  import al_rx_demod_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AHB-Lite slave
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

    // System time and the transmitter's enable
    input logic [TIME_W-1:0] i_time,
    input logic              i_tx_en,

    // ADC bus, lane 0 earliest
    input logic                            i_adc_valid,
    input logic [ADC_LANES-1:0][ADC_W-1:0] i_adc_i,
    input logic [ADC_LANES-1:0][ADC_W-1:0] i_adc_q,

    // Receive AFE enable
    output logic o_rx_en,

    // Window outcome for the transmitter's poll response
    output logic                              o_poll_valid,
    output logic                              o_poll_match,
    output logic        [         TIME_W-1:0] o_poll_time,
    output logic signed [CARRIER_PHASE_W-1:0] o_poll_cfo
);

  localparam int WINDOW_PHASE_W = 3;
  localparam int STATUS_W = 3;
  localparam int SYMBOL_W = SAMPLE_INDEX_W - 9;
  localparam int ACQ_PEAK_W = ENERGY_W + 2;
  localparam int ACQ_SUM_W = ENERGY_W + $clog2(HYP_COUNT);
  localparam int RAKE_H_W = 12;
  localparam int RAKE_D_W = RAKE_H_W + 1;
  localparam int ANGLE_W = 16;
  localparam int FRAC_W = 6;
  localparam int TIMING_GAIN_W = 16;
  localparam int PEAK_W = 16;
  localparam int TIMING_W = 16;
  localparam int RECORD_CORRECTIONS_W = 8;
  localparam int FRAME_CORRECTIONS_W = 7;
  localparam int PHR_CORRECTIONS_W = 3;

  // Host side and window control
  logic                                                  window_busy;
  logic         [      WINDOW_PHASE_W-1:0]               phase;
  logic                                                  start;
  logic                                                  start_at;
  logic         [              TIME_W-1:0]               start_time;
  logic         [        RX_TIMEOUT_W-1:0]               timeout;
  rx_cfg_t                                               cfg;
  logic                                                  buffer;
  logic                                                  stop;
  logic         [              TIME_W-1:0]               open_time;
  logic                                                  unit_abort;

  // Record
  logic                                                  rec_write;
  logic         [            STATUS_W-1:0]               rec_status;
  logic                                                  rec_buffer;
  logic                                                  rec_held;
  logic                                                  rec_poll;
  poll_event_t                                           poll_event;
  logic         [          PSDU_LEN_W-1:0]               rec_psdu_len;
  logic         [              TIME_W-1:0]               rec_timestamp;
  logic         [          BANK_TAP_W-1:0]               rec_fp_index;
  logic         [              PEAK_W-1:0]               rec_peak;
  logic signed  [     CARRIER_PHASE_W-1:0]               rec_cfo;
  logic         [RECORD_CORRECTIONS_W-1:0]               rec_corrections;

  // Window words
  logic                                                  word_valid;
  adc_word_t                                             word;
  logic                                                  origin_valid;
  logic         [              TIME_W-1:0]               origin_time;

  // Search and acquisition
  logic                                                  search_abort;
  logic                                                  search_valid;
  search_beat_t [         PULSE_CHIPS-1:0]               search_beats;
  logic         [            SYMBOL_W-1:0]               search_symbol;
  logic                                                  lock;
  logic         [               HYP_W-1:0]               lock_hyp;
  logic         [            SYMBOL_W-1:0]               lock_symbol;
  logic         [            SYMBOL_W-1:0]               detect_symbol;

  // Correlator bank
  logic                                                  pre_start;
  logic         [      SAMPLE_INDEX_W-1:0]               pre_base;
  logic                                                  pre_wide;
  logic         [        CODE_INDEX_W-1:0]               pre_code;
  logic                                                  pre_stop;
  logic                                                  burst_valid;
  logic                                                  burst_ready;
  bank_burst_t                                           burst;
  logic                                                  bank_valid;
  bank_result_t                                          bank_result;
  logic                                                  bank_error;

  // Channel estimate
  logic                                                  est_done;
  logic signed  [             ANGLE_W-1:0]               est_cfo;
  logic         [       BANK_SYMBOL_W-1:0]               rake_symbol;
  logic signed  [             ANGLE_W-1:0]               rake_phase;
  logic         [      SAMPLE_INDEX_W-1:0]               rake_base;
  logic         [           RAKE_TAPS-1:0][RAKE_H_W-1:0] rake_h_re;
  logic         [           RAKE_TAPS-1:0][RAKE_H_W-1:0] rake_h_im;
  logic         [           RAKE_TAPS-1:0][RAKE_D_W-1:0] rake_d_re;
  logic         [           RAKE_TAPS-1:0][RAKE_D_W-1:0] rake_d_im;
  logic         [       TIMING_GAIN_W-1:0]               timing_gain;
  logic                                                  weights_valid;
  logic         [           CIR_TAP_W-1:0]               weights_tap;
  cir_t                                                  weights;

  // SFD and timing
  logic                                                  step_valid;
  logic                                                  step_late;
  logic                                                  grid_stop;
  logic                                                  sfd;
  logic         [              TIME_W-1:0]               sfd_arrival;
  logic         [          BANK_TAP_W-1:0]               sfd_fp_index;
  logic         [              PEAK_W-1:0]               sfd_peak;
  logic signed  [     CARRIER_PHASE_W-1:0]               sfd_cfo;
  logic                                                  lost;
  logic                                                  cand_valid;
  logic         [      SAMPLE_INDEX_W-1:0]               cand_start;
  logic         [      SAMPLE_INDEX_W-1:0]               sfd_start;
  logic         [           CIR_TAP_W-1:0]               sfd_fp_rake;
  logic signed  [             ANGLE_W-1:0]               sfd_phase;
  logic signed  [          DRIFT_IN_W-1:0]               sfd_drift;

  // Demodulator and decode path
  logic                                                  pair_valid;
  soft_pair_t                                            pair;
  logic                                                  phr_end;
  logic                                                  air_end;
  logic                                                  demod_busy;
  logic                                                  demod_error;
  logic                                                  decode_idle;
  logic                                                  phr_valid;
  logic                                                  phr_ok;
  logic         [          PSDU_LEN_W-1:0]               phr_psdu_len;
  logic         [   RX_SECTION_BITS_W-1:0]               phr_payload_bits;
  logic                                                  done_valid;
  logic                                                  done_crc_ok;
  logic                                                  done_poll;
  logic                                                  done_block_fail;
  logic         [ FRAME_CORRECTIONS_W-1:0]               done_corrections;
  logic                                                  wr_en;
  logic                                                  wr_buffer;
  logic         [            RXBUF_AW-1:0]               wr_addr;
  logic         [                    31:0]               wr_data;

  /* verilator lint_off UNUSEDSIGNAL */
  // Reports that serve the unit benches and the units' own checks
  logic                                                  acq_test_valid;
  logic                                                  acq_test_verify;
  logic                                                  acq_test_pass;
  logic         [               HYP_W-1:0]               acq_test_hyp;
  logic         [          ACQ_PEAK_W-1:0]               acq_test_peak;
  logic         [           ACQ_SUM_W-1:0]               acq_test_sum;
  logic         [          ACQ_PEAK_W-1:0]               acq_lock_peak;
  logic                                                  est_valid;
  logic         [       BANK_SYMBOL_W-1:0]               phase_symbol;
  logic         [          BANK_TAP_W-1:0]               rake_window;
  logic         [          BANK_TAP_W-1:0]               peak_tap;
  logic         [              PEAK_W-1:0]               cir_peak;
  logic signed  [            TIMING_W-1:0]               sfd_timing;
  logic                                                  weights_final;
  logic                                                  cir_valid;
  logic         [           CIR_TAP_W-1:0]               cir_tap;
  cir_t                                                  cir;
  logic         [   PHR_CORRECTIONS_W-1:0]               phr_corrections;
  logic         [          PSDU_LEN_W-1:0]               done_bytes;
  logic         [          BANK_TAP_W-1:0]               fp_tap;
  logic         [           CIR_TAP_W-1:0]               fp_rake;
  logic signed  [              FRAC_W-1:0]               fp_frac;
  logic         [              PEAK_W-1:0]               fp_peak;
  /* verilator lint_on UNUSEDSIGNAL */

  // Host port, registers, records and RX buffers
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
      .i_phase          (phase),
      .i_rx_en          (o_rx_en),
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
      .i_wr_en          (wr_en),
      .i_wr_buffer      (wr_buffer),
      .i_wr_addr        (wr_addr),
      .i_wr_data        (wr_data)
  );

  // Window control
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
      .o_rx_en             (o_rx_en),
      .o_open_time         (open_time),
      .o_unit_abort        (unit_abort),
      .i_word_valid        (word_valid),
      .i_word_index        (word.index),
      .i_lock              (lock),
      .i_lock_detect_symbol(detect_symbol),
      .i_lost              (lost),
      .i_sfd               (sfd),
      .i_sfd_arrival       (sfd_arrival),
      .i_sfd_fp_index      (sfd_fp_index),
      .i_sfd_peak          (sfd_peak),
      .i_sfd_cfo           (sfd_cfo),
      .i_phr               (phr_valid),
      .i_phr_ok            (phr_ok),
      .i_phr_psdu_len      (phr_psdu_len),
      .i_phr_end           (phr_end),
      .i_air_end           (air_end),
      .i_done              (done_valid),
      .i_done_crc_ok       (done_crc_ok),
      .i_done_corrections  (RECORD_CORRECTIONS_W'(done_corrections)),
      .i_done_poll         (done_poll),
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

  assign o_poll_valid = poll_event.valid;
  assign o_poll_match = poll_event.match;
  assign o_poll_time  = poll_event.timestamp;
  assign o_poll_cfo   = poll_event.cfo;

  // ADC words on the window grid
  al_rx_front u_front (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (unit_abort),
      .i_arm         (o_rx_en),
      .i_open_time   (open_time),
      .i_time        (i_time),
      .i_adc_valid   (i_adc_valid),
      .i_adc_i       (i_adc_i),
      .i_adc_q       (i_adc_q),
      .o_word_valid  (word_valid),
      .o_word        (word),
      .o_origin_valid(origin_valid),
      .o_origin_time (origin_time)
  );

  // Stop the search once acquisition has locked, because nothing reads it after that
  assign search_abort = unit_abort || lock;

  al_rx_search u_search (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (search_abort),
      .i_restart   (start),
      .i_code_index(cfg.code_index),
      .i_word_valid(word_valid),
      .i_word      (word),
      .o_valid     (search_valid),
      .o_beats     (search_beats),
      .o_symbol    (search_symbol)
  );

  al_rx_acq u_acq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (unit_abort),
      .i_restart       (start),
      .i_acq_symbols   (cfg.acq_symbols),
      .i_verify_symbols(cfg.verify_symbols),
      .i_threshold     (cfg.acq_threshold),
      .i_valid         (search_valid),
      .i_beats         (search_beats),
      .i_symbol        (search_symbol),
      .o_test_valid    (acq_test_valid),
      .o_test_verify   (acq_test_verify),
      .o_test_pass     (acq_test_pass),
      .o_test_hyp      (acq_test_hyp),
      .o_test_peak     (acq_test_peak),
      .o_test_sum      (acq_test_sum),
      .o_lock          (lock),
      .o_lock_hyp      (lock_hyp),
      .o_lock_symbol   (lock_symbol),
      .o_detect_symbol (detect_symbol),
      .o_lock_peak     (acq_lock_peak)
  );

  // Correlator bank, preamble engine from the channel estimate, bursts from the demodulator
  al_rx_corr_bank #(
      .EDGE_TAPS(1'b1)
  ) u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (unit_abort),
      .i_word_valid (word_valid),
      .i_word       (word),
      .i_pre_start  (pre_start),
      .i_pre_base   (pre_base),
      .i_pre_wide   (pre_wide),
      .i_pre_code   (pre_code),
      .i_pre_stop   (pre_stop),
      .i_burst_valid(burst_valid),
      .o_burst_ready(burst_ready),
      .i_burst      (burst),
      .o_valid      (bank_valid),
      .o_result     (bank_result),
      .o_error      (bank_error)
  );

  // Carrier offset, channel estimate and rake window
  al_rx_chest #(
      .H_W(RAKE_H_W)
  ) u_chest (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (unit_abort),
      .i_code_index  (cfg.code_index),
      .i_cir_symbols (cfg.cir_symbols),
      .i_fp_threshold(cfg.fp_threshold),
      .i_word_valid  (word_valid),
      .i_word_index  (word.index),
      .i_lock        (lock),
      .i_lock_hyp    (lock_hyp),
      .i_lock_symbol (lock_symbol),
      .o_pre_start   (pre_start),
      .o_pre_base    (pre_base),
      .o_pre_wide    (pre_wide),
      .o_pre_code    (pre_code),
      .o_pre_stop    (pre_stop),
      .i_bank_valid  (bank_valid),
      .i_bank_result (bank_result),
      .i_step_valid  (step_valid),
      .i_step_late   (step_late),
      .i_grid_stop   (grid_stop),
      .o_est_valid   (est_valid),
      .o_est_done    (est_done),
      .o_cfo         (est_cfo),
      .o_phase_symbol(phase_symbol),
      .o_rake_symbol (rake_symbol),
      .o_rake_phase  (rake_phase),
      .o_rake_base   (rake_base),
      .o_fp_tap      (fp_tap),
      .o_fp_rake     (fp_rake),
      .o_fp_frac     (fp_frac),
      .o_window      (rake_window),
      .o_peak        (cir_peak),
      .o_peak_tap    (peak_tap),
      .o_fp_peak     (fp_peak),
      .o_rake_h_re   (rake_h_re),
      .o_rake_h_im   (rake_h_im),
      .o_rake_d_re   (rake_d_re),
      .o_rake_d_im   (rake_d_im),
      .o_gain        (timing_gain),
      .o_cir_valid   (cir_valid),
      .o_cir_tap     (cir_tap),
      .o_cir_re      (cir.re),
      .o_cir_im      (cir.im)
  );

  // Rake over the preamble, timing, SFD and RMARKER
  al_rx_sfd #(
      .H_W(RAKE_H_W)
  ) u_sfd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (unit_abort),
      .i_sfd_pol     (cfg.sfd_pol),
      .i_fp_threshold(cfg.fp_threshold),
      .i_noise_multiple(cfg.noise_multiple),
      .i_origin_time (origin_time),
      .i_est_done    (est_done),
      .i_cfo         (est_cfo),
      .i_rake_symbol (rake_symbol),
      .i_rake_phase  (rake_phase),
      .i_rake_base   (rake_base),
      .i_window      (rake_window),
      .i_rake_h_re   (rake_h_re),
      .i_rake_h_im   (rake_h_im),
      .i_rake_d_re   (rake_d_re),
      .i_rake_d_im   (rake_d_im),
      .i_gain        (timing_gain),
      .i_bank_valid  (bank_valid),
      .i_bank_result (bank_result),
      .o_step_valid  (step_valid),
      .o_step_late   (step_late),
      .o_grid_stop   (grid_stop),
      .o_sfd         (sfd),
      .o_sfd_arrival (sfd_arrival),
      .o_sfd_fp_index(sfd_fp_index),
      .o_sfd_peak    (sfd_peak),
      .o_sfd_cfo     (sfd_cfo),
      .o_lost        (lost),
      .o_cand_valid  (cand_valid),
      .o_cand_start  (cand_start),
      .o_sfd_start   (sfd_start),
      .o_sfd_fp_rake (sfd_fp_rake),
      .o_sfd_phase   (sfd_phase),
      .o_sfd_timing  (sfd_timing),
      .o_sfd_drift   (sfd_drift),
      .o_cir_valid   (weights_valid),
      .o_cir_final   (weights_final),
      .o_cir_tap     (weights_tap),
      .o_cir_re      (weights.re),
      .o_cir_im      (weights.im)
  );

  // Data symbols into soft pairs
  // The SFD unit gives its phase as a signed angle, and the demodulator takes the same bits
  // as a phase in turns.
  al_rx_demod u_demod (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_abort           (unit_abort),
      .i_scr_seed        (cfg.scr_seed),
      .i_sym_len         (cfg.sym_len),
      .i_burst_mode      (cfg.burst_mode),
      .i_word_valid      (word_valid),
      .i_word_index      (word.index),
      .i_cir_valid       (weights_valid),
      .i_cir_tap         (weights_tap),
      .i_cir             (weights),
      .i_cand_valid      (cand_valid),
      .i_cand_start      (cand_start),
      .i_sfd_valid       (sfd),
      .i_sfd_start       (sfd_start),
      .i_sfd_phase       (PHASE_IN_W'(unsigned'(sfd_phase))),
      .i_sfd_cfo         (sfd_cfo),
      .i_sfd_fp_tap      (sfd_fp_rake),
      .i_sfd_drift       (sfd_drift),
      .i_sfd_timing      (sfd_timing),
      .o_burst_valid     (burst_valid),
      .i_burst_ready     (burst_ready),
      .o_burst           (burst),
      .i_bank_valid      (bank_valid),
      .i_bank            (bank_result),
      .o_pair_valid      (pair_valid),
      .o_pair            (pair),
      .i_phr_valid       (phr_valid),
      .i_phr_ok          (phr_ok),
      .i_phr_payload_bits(phr_payload_bits),
      .o_phr_end         (phr_end),
      .o_air_end         (air_end),
      .o_busy            (demod_busy),
      .o_error           (demod_error)
  );

  // Viterbi and RS decoders, PHR check and buffer writes, opened with every window
  al_rx_decode u_decode (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_abort           (unit_abort),
      .i_start           (start),
      .i_sym_len         (cfg.sym_len),
      .i_burst_mode      (cfg.burst_mode),
      .i_buffer          (buffer),
      .o_idle            (decode_idle),
      .i_poll_enable     (cfg.poll_enable),
      .i_poll_offset     (cfg.poll_offset),
      .i_poll_value      (cfg.poll_value),
      .i_poll_mask       (cfg.poll_mask),
      .i_pair_valid      (pair_valid),
      .i_pair            (pair),
      .o_phr_valid       (phr_valid),
      .o_phr_ok          (phr_ok),
      .o_phr_psdu_len    (phr_psdu_len),
      .o_phr_payload_bits(phr_payload_bits),
      .o_phr_corrections (phr_corrections),
      .o_done_valid      (done_valid),
      .o_done_crc_ok     (done_crc_ok),
      .o_done_block_fail (done_block_fail),
      .o_done_corrections(done_corrections),
      .o_done_bytes      (done_bytes),
      .o_done_poll       (done_poll),
      .o_wr_en           (wr_en),
      .o_wr_buffer       (wr_buffer),
      .o_wr_addr         (wr_addr),
      .o_wr_data         (wr_data)
  );

`ifndef SYNTHESIS
  // Windows between a start and its record
  logic window_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_open_r <= 1'b0;
    end else if (start) begin
      window_open_r <= 1'b1;
    end else if (rec_write) begin
      window_open_r <= 1'b0;
    end
  end

  // Outputs low through reset
  a_outputs_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rx_en && !o_irq && !o_poll_valid);

  // One record per window
  a_start_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !window_open_r);
  a_record_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_write |-> window_open_r);
  a_rx_en_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_en |-> window_open_r);

  // One event per window, with its record, and a match only in an OK record
  a_poll_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_poll_valid == rec_write);
  a_poll_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_poll_valid |-> window_open_r);
  a_poll_match_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_poll_match |-> o_poll_valid && rec_poll && rec_status == STATUS_W'(RX_OK));
  a_poll_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_poll_valid |-> !o_poll_match && o_poll_time == '0 && o_poll_cfo == '0);

  // Every unit is idle after the window's stop
  a_units_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unit_abort |=> !demod_busy && decode_idle);
  a_decode_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> decode_idle);

  // Buffer writes go to the window's own buffer
  a_write_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> wr_buffer == buffer);

  // The RMARKER time refers to a window origin
  a_sfd_origin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sfd |-> origin_valid);

  // A failed block is a CRC error
  a_block_fail_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid && done_block_fail |-> !done_crc_ok);

  // The bank and the demodulator never break their rules
  a_bank_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bank_error);
  a_demod_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !demod_error);
`endif

endmodule
