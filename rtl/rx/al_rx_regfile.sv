// Receiver register file

module al_rx_regfile
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    localparam int REG_ADDR_W = 11,
    localparam int REG_INDEX_W = REG_ADDR_W - 2,
    localparam int RECORD_COUNT_W = $clog2(RX_RECORD_DEPTH + 1),
    localparam int WINDOW_PHASE_W = 3,
    localparam int STATUS_W = 3,
    localparam int PEAK_W = 16,
    localparam int CORRECTIONS_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Address-phase decode
    input  logic [REG_INDEX_W-1:0] i_decode_index,
    output logic                   o_decode_mapped,

    // Access in the data phase
    input  logic                   i_req,
    input  logic                   i_req_write,
    input  logic [REG_INDEX_W-1:0] i_req_index,
    input  logic [           31:0] i_wdata,
    output logic                   o_req_wait,
    output logic                   o_req_error,
    output logic [           31:0] o_rdata,

    // Bus errors from the slave
    input logic i_err_bad_access,
    input logic i_err_buf_owned,

    // Window commands and the values taken at start
    input  logic                         i_window_busy,
    input  logic    [WINDOW_PHASE_W-1:0] i_phase,
    input  logic                         i_rx_en,
    output logic                         o_take,
    output logic                         o_take_buffer,
    output logic                         o_start,
    output logic                         o_start_at,
    output logic    [        TIME_W-1:0] o_start_time,
    output logic    [  RX_TIMEOUT_W-1:0] o_timeout,
    output rx_cfg_t                      o_cfg,
    output logic                         o_buffer,
    output logic                         o_stop,

    // Buffer state
    input logic [RX_BUFFERS-1:0] i_owned,
    input logic [RX_BUFFERS-1:0] i_held,

    // Record FIFO
    output logic                              o_rec_pop,
    input  logic                              i_rec_head_valid,
    input  logic        [       STATUS_W-1:0] i_rec_head_status,
    input  logic                              i_rec_head_buffer,
    input  logic                              i_rec_head_held,
    input  logic                              i_rec_head_poll,
    input  logic        [     PSDU_LEN_W-1:0] i_rec_head_psdu_len,
    input  logic        [         TIME_W-1:0] i_rec_head_timestamp,
    input  logic        [     BANK_TAP_W-1:0] i_rec_head_fp_index,
    input  logic        [         PEAK_W-1:0] i_rec_head_peak,
    input  logic signed [CARRIER_PHASE_W-1:0] i_rec_head_cfo,
    input  logic        [  CORRECTIONS_W-1:0] i_rec_head_corrections,
    input  logic        [ RECORD_COUNT_W-1:0] i_rec_count,
    input  logic                              i_rec_stored,
    input  logic                              i_rec_overflow,

    output logic o_irq
);

  // Register offsets
  localparam logic [REG_ADDR_W-1:0] ADDR_ID = 11'h000;
  localparam logic [REG_ADDR_W-1:0] ADDR_VERSION = 11'h004;
  localparam logic [REG_ADDR_W-1:0] ADDR_CTRL = 11'h008;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS = 11'h00C;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_STATUS = 11'h010;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_ENABLE = 11'h014;
  localparam logic [REG_ADDR_W-1:0] ADDR_ERROR = 11'h018;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_OPEN_LO = 11'h100;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_OPEN_HI = 11'h104;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_TIMEOUT = 11'h108;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_PHY = 11'h10C;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_SCRAMBLER = 11'h110;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_ANTD = 11'h114;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_ACQ = 11'h118;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_CIR = 11'h11C;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_LEAD = 11'h120;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_POLL = 11'h124;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_POLL_VALUE = 11'h128;
  localparam logic [REG_ADDR_W-1:0] ADDR_W_POLL_MASK = 11'h12C;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_STATUS = 11'h180;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_TS_LO = 11'h184;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_TS_HI = 11'h188;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_PATH = 11'h18C;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_CFO = 11'h190;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_POP = 11'h194;
  localparam logic [REG_ADDR_W-1:0] ADDR_REC_COUNT = 11'h198;

  localparam logic [31:0] ID_VALUE = 32'h414C_5552;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0004;

  // Interrupt and error bits
  localparam int IRQ_W = 2;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int ERR_W = 6;
  localparam int ERR_START_BUSY = 0;
  localparam int ERR_NO_BUFFER = 1;
  localparam int ERR_CONFIG_INVALID = 2;
  localparam int ERR_BUF_OWNED = 3;
  localparam int ERR_BAD_ACCESS = 4;
  localparam int ERR_RECORD_OVF = 5;

  // Command and status fields
  localparam int CTRL_START = 0;
  localparam int CTRL_STOP = 1;
  localparam int CTRL_AT_TIME = 4;
  localparam int STATUS_RX_EN = 3;
  localparam int STATUS_OWNED_LSB = 4;
  localparam int STATUS_HELD_LSB = 6;
  localparam logic [WINDOW_PHASE_W-1:0] PHASE_PENDING = 3'd1;

  // Configuration fields
  localparam int TIME_LO_W = 32;
  localparam int TIME_HI_W = TIME_W - TIME_LO_W;
  localparam int PHY_SYMLEN_LSB = 0;
  localparam int PHY_BURST_BIT = 4;
  localparam int PHY_CODE_LSB = 8;
  localparam int PHY_SFD_LSB = 16;
  localparam int ACQ_THRESHOLD_LSB = 0;
  localparam int ACQ_SYMBOLS_LSB = 8;
  localparam int ACQ_VERIFY_LSB = 16;
  localparam int CIR_SYMBOLS_LSB = 0;
  localparam int CIR_FP_LSB = 8;
  localparam int CIR_NOISE_LSB = 16;
  localparam int POLL_ENABLE_BIT = 0;
  localparam int POLL_OFFSET_LSB = 16;
  localparam logic [THRESHOLD_W-1:0] ACQ_THRESHOLD_RESET = 8'h18;
  localparam logic [THRESHOLD_W-1:0] FP_THRESHOLD_RESET = 8'h50;
  localparam logic [NOISE_W-1:0] NOISE_MULTIPLE_RESET = 8'h30;
  localparam logic [CODE_INDEX_W-1:0] CODE_LIMIT = CODE_INDEX_W'(unsigned'(CODE_COUNT));
  localparam rx_cfg_t CFG_RESET = '{
      acq_threshold: ACQ_THRESHOLD_RESET,
      acq_symbols: ACQ_SYMBOLS_W'(unsigned'(ACQ_SYMBOLS_RESET)),
      verify_symbols: ACQ_SYMBOLS_W'(unsigned'(VERIFY_SYMBOLS_RESET)),
      cir_symbols: ACQ_SYMBOLS_W'(unsigned'(CIR_SYMBOLS_RESET)),
      fp_threshold: FP_THRESHOLD_RESET,
      noise_multiple: NOISE_MULTIPLE_RESET,
      sfd_pol: SFD_SYMBOLS'(8'h17),
      sym_len: SYM_512,
      burst_mode: BURST_PRF62,
      default: '0
  };

  // Record fields
  localparam int REC_STATUS_LSB = 1;
  localparam int REC_BUFFER_BIT = 4;
  localparam int REC_HELD_BIT = 5;
  localparam int REC_POLL_BIT = 6;
  localparam int REC_LEN_LSB = 16;
  localparam int REC_PEAK_LSB = 16;
  localparam int REC_CORRECTIONS_LSB = 16;

  function automatic logic word_is(logic [REG_INDEX_W-1:0] index, logic [REG_ADDR_W-1:0] offset);
    return {index, 2'b00} == offset;
  endfunction

  // Decode of mapped offsets
  always_comb begin
    case ({
      i_decode_index, 2'b00
    })
      ADDR_ID, ADDR_VERSION, ADDR_CTRL, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_ERROR,
          ADDR_W_OPEN_LO, ADDR_W_OPEN_HI, ADDR_W_TIMEOUT, ADDR_W_PHY, ADDR_W_SCRAMBLER,
          ADDR_W_ANTD, ADDR_W_ACQ, ADDR_W_CIR, ADDR_W_LEAD, ADDR_W_POLL, ADDR_W_POLL_VALUE,
          ADDR_W_POLL_MASK, ADDR_REC_STATUS, ADDR_REC_TS_LO, ADDR_REC_TS_HI, ADDR_REC_PATH,
          ADDR_REC_CFO, ADDR_REC_POP, ADDR_REC_COUNT:
      o_decode_mapped = 1'b1;
      default: o_decode_mapped = 1'b0;
    endcase
  end

  logic                       wr;
  logic                       ctrl_write;
  logic                       start_write;
  logic                       stop_write;
  logic                       window_busy;
  logic    [  RX_BUFFERS-1:0] buffer_free;
  logic                       cfg_invalid;
  logic                       start_busy;
  logic                       start_no_buffer;
  logic                       start_invalid;
  logic    [       ERR_W-1:0] error_set;
  logic    [       IRQ_W-1:0] irq_set;

  rx_cfg_t                    cfg_r;
  rx_cfg_t                    cfg_nxt;
  logic    [      TIME_W-1:0] open_r;
  logic    [      TIME_W-1:0] open_nxt;
  logic    [RX_TIMEOUT_W-1:0] timeout_r;
  logic    [RX_TIMEOUT_W-1:0] timeout_nxt;
  logic    [       IRQ_W-1:0] irq_status;
  logic    [       IRQ_W-1:0] irq_enable;
  logic    [       ERR_W-1:0] error_status;

  // Values taken at start
  rx_cfg_t                    cfg_taken_r;
  logic    [      TIME_W-1:0] open_taken_r;
  logic    [RX_TIMEOUT_W-1:0] timeout_taken_r;
  logic                       at_taken_r;
  logic                       buffer_taken_r;
  logic                       start_r;
  logic                       stop_r;

  assign wr = i_req && i_req_write;
  assign o_req_wait = 1'b0;

  // Check the staged configuration
  always_comb begin
    cfg_invalid = 1'b0;
    if (cfg_r.code_index >= CODE_LIMIT) begin
      cfg_invalid = 1'b1;
    end
    if (cfg_r.sym_len != SYM_512 && cfg_r.sym_len != SYM_128) begin
      cfg_invalid = 1'b1;
    end
    if (cfg_r.sfd_pol == '0 || cfg_r.scr_seed == '0) begin
      cfg_invalid = 1'b1;
    end
    if (cfg_r.acq_symbols == '0 || cfg_r.verify_symbols == '0 || cfg_r.cir_symbols == '0) begin
      cfg_invalid = 1'b1;
    end
  end

  // Decide a command write
  // A start still on its way to the window control counts as an open window.
  assign ctrl_write = wr && word_is(i_req_index, ADDR_CTRL);
  assign start_write = ctrl_write && i_wdata[CTRL_START];
  assign stop_write = ctrl_write && i_wdata[CTRL_STOP];
  assign window_busy = i_window_busy || start_r;
  assign buffer_free = ~(i_owned | i_held);
  assign start_busy = start_write && window_busy;
  assign start_no_buffer = start_write && !window_busy && buffer_free == '0;
  assign start_invalid = start_write && !window_busy && buffer_free != '0 && cfg_invalid;
  assign o_req_error = start_busy || start_no_buffer || start_invalid;
  assign o_take = start_write && !o_req_error;
  assign o_take_buffer = !buffer_free[0];

  // Staging registers
  always_comb begin
    cfg_nxt = cfg_r;
    open_nxt = open_r;
    timeout_nxt = timeout_r;
    if (wr) begin
      case ({
        i_req_index, 2'b00
      })
        ADDR_W_OPEN_LO: open_nxt[TIME_LO_W-1:0] = i_wdata;
        ADDR_W_OPEN_HI: open_nxt[TIME_W-1:TIME_LO_W] = i_wdata[TIME_HI_W-1:0];
        ADDR_W_TIMEOUT: timeout_nxt = i_wdata;
        ADDR_W_PHY: begin
          cfg_nxt.sym_len = sym_len_e'(i_wdata[PHY_SYMLEN_LSB+:2]);
          cfg_nxt.burst_mode = burst_mode_e'(i_wdata[PHY_BURST_BIT]);
          cfg_nxt.code_index = i_wdata[PHY_CODE_LSB+:CODE_INDEX_W];
          cfg_nxt.sfd_pol = i_wdata[PHY_SFD_LSB+:SFD_SYMBOLS];
        end
        ADDR_W_SCRAMBLER: cfg_nxt.scr_seed = i_wdata[SCR_W-1:0];
        ADDR_W_ANTD: cfg_nxt.antd = i_wdata[ANTD_W-1:0];
        ADDR_W_ACQ: begin
          cfg_nxt.acq_threshold = i_wdata[ACQ_THRESHOLD_LSB+:THRESHOLD_W];
          cfg_nxt.acq_symbols = i_wdata[ACQ_SYMBOLS_LSB+:ACQ_SYMBOLS_W];
          cfg_nxt.verify_symbols = i_wdata[ACQ_VERIFY_LSB+:ACQ_SYMBOLS_W];
        end
        ADDR_W_CIR: begin
          cfg_nxt.cir_symbols  = i_wdata[CIR_SYMBOLS_LSB+:ACQ_SYMBOLS_W];
          cfg_nxt.fp_threshold = i_wdata[CIR_FP_LSB+:THRESHOLD_W];
          cfg_nxt.noise_multiple = i_wdata[CIR_NOISE_LSB+:NOISE_W];
        end
        ADDR_W_LEAD: cfg_nxt.rx_lead = i_wdata[RX_LEAD_W-1:0];
        ADDR_W_POLL: begin
          cfg_nxt.poll_enable = i_wdata[POLL_ENABLE_BIT];
          cfg_nxt.poll_offset = i_wdata[POLL_OFFSET_LSB+:PSDU_LEN_W];
        end
        ADDR_W_POLL_VALUE: cfg_nxt.poll_value = i_wdata;
        ADDR_W_POLL_MASK: cfg_nxt.poll_mask = i_wdata;
        default: ;
      endcase
    end
  end

  // Error and interrupt events
  always_comb begin
    error_set = '0;
    error_set[ERR_START_BUSY] = start_busy;
    error_set[ERR_NO_BUFFER] = start_no_buffer;
    error_set[ERR_CONFIG_INVALID] = start_invalid;
    error_set[ERR_BUF_OWNED] = i_err_buf_owned;
    error_set[ERR_BAD_ACCESS] = i_err_bad_access;
    error_set[ERR_RECORD_OVF] = i_rec_overflow;

    irq_set = '0;
    irq_set[IRQ_DONE] = i_rec_stored;
    irq_set[IRQ_ERROR] = |error_set;
  end

  // Interrupt and error registers
  al_irq_bank #(
      .IRQ_W(IRQ_W),
      .ERR_W(ERR_W)
  ) u_irq_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_status_write(wr && word_is(i_req_index, ADDR_IRQ_STATUS)),
      .i_enable_write(wr && word_is(i_req_index, ADDR_IRQ_ENABLE)),
      .i_error_write (wr && word_is(i_req_index, ADDR_ERROR)),
      .i_irq_wdata   (i_wdata[IRQ_W-1:0]),
      .i_error_wdata (i_wdata[ERR_W-1:0]),
      .i_irq_set     (irq_set),
      .i_error_set   (error_set),
      .o_irq_status  (irq_status),
      .o_irq_enable  (irq_enable),
      .o_error       (error_status),
      .o_irq         (o_irq)
  );

  // Read mux
  always_comb begin
    o_rdata = '0;
    case ({
      i_req_index, 2'b00
    })
      ADDR_ID: o_rdata = ID_VALUE;
      ADDR_VERSION: o_rdata = VERSION_VALUE;
      ADDR_STATUS: begin
        o_rdata[WINDOW_PHASE_W-1:0] = start_r ? PHASE_PENDING : i_phase;
        o_rdata[STATUS_RX_EN] = i_rx_en;
        o_rdata[STATUS_OWNED_LSB+:RX_BUFFERS] = i_owned;
        o_rdata[STATUS_HELD_LSB+:RX_BUFFERS] = i_held;
      end
      ADDR_IRQ_STATUS: o_rdata[IRQ_W-1:0] = irq_status;
      ADDR_IRQ_ENABLE: o_rdata[IRQ_W-1:0] = irq_enable;
      ADDR_ERROR: o_rdata[ERR_W-1:0] = error_status;
      ADDR_W_OPEN_LO: o_rdata = open_r[TIME_LO_W-1:0];
      ADDR_W_OPEN_HI: o_rdata[TIME_HI_W-1:0] = open_r[TIME_W-1:TIME_LO_W];
      ADDR_W_TIMEOUT: o_rdata = timeout_r;
      ADDR_W_PHY: begin
        o_rdata[PHY_SYMLEN_LSB+:2] = cfg_r.sym_len;
        o_rdata[PHY_BURST_BIT] = cfg_r.burst_mode;
        o_rdata[PHY_CODE_LSB+:CODE_INDEX_W] = cfg_r.code_index;
        o_rdata[PHY_SFD_LSB+:SFD_SYMBOLS] = cfg_r.sfd_pol;
      end
      ADDR_W_SCRAMBLER: o_rdata[SCR_W-1:0] = cfg_r.scr_seed;
      ADDR_W_ANTD: o_rdata[ANTD_W-1:0] = cfg_r.antd;
      ADDR_W_ACQ: begin
        o_rdata[ACQ_THRESHOLD_LSB+:THRESHOLD_W] = cfg_r.acq_threshold;
        o_rdata[ACQ_SYMBOLS_LSB+:ACQ_SYMBOLS_W] = cfg_r.acq_symbols;
        o_rdata[ACQ_VERIFY_LSB+:ACQ_SYMBOLS_W]  = cfg_r.verify_symbols;
      end
      ADDR_W_CIR: begin
        o_rdata[CIR_SYMBOLS_LSB+:ACQ_SYMBOLS_W] = cfg_r.cir_symbols;
        o_rdata[CIR_FP_LSB+:THRESHOLD_W] = cfg_r.fp_threshold;
        o_rdata[CIR_NOISE_LSB+:NOISE_W] = cfg_r.noise_multiple;
      end
      ADDR_W_LEAD: o_rdata[RX_LEAD_W-1:0] = cfg_r.rx_lead;
      ADDR_W_POLL: begin
        o_rdata[POLL_ENABLE_BIT] = cfg_r.poll_enable;
        o_rdata[POLL_OFFSET_LSB+:PSDU_LEN_W] = cfg_r.poll_offset;
      end
      ADDR_W_POLL_VALUE: o_rdata = cfg_r.poll_value;
      ADDR_W_POLL_MASK: o_rdata = cfg_r.poll_mask;
      ADDR_REC_STATUS: begin
        if (i_rec_head_valid) begin
          o_rdata[0] = 1'b1;
          o_rdata[REC_STATUS_LSB+:STATUS_W] = i_rec_head_status;
          o_rdata[REC_BUFFER_BIT] = i_rec_head_buffer;
          o_rdata[REC_HELD_BIT] = i_rec_head_held;
          o_rdata[REC_POLL_BIT] = i_rec_head_poll;
          o_rdata[REC_LEN_LSB+:PSDU_LEN_W] = i_rec_head_psdu_len;
        end
      end
      ADDR_REC_TS_LO: begin
        if (i_rec_head_valid) begin
          o_rdata = i_rec_head_timestamp[TIME_LO_W-1:0];
        end
      end
      ADDR_REC_TS_HI: begin
        if (i_rec_head_valid) begin
          o_rdata[TIME_HI_W-1:0] = i_rec_head_timestamp[TIME_W-1:TIME_LO_W];
        end
      end
      ADDR_REC_PATH: begin
        if (i_rec_head_valid) begin
          o_rdata[BANK_TAP_W-1:0] = i_rec_head_fp_index;
          o_rdata[REC_PEAK_LSB+:PEAK_W] = i_rec_head_peak;
        end
      end
      ADDR_REC_CFO: begin
        if (i_rec_head_valid) begin
          o_rdata[CARRIER_PHASE_W-1:0] = i_rec_head_cfo;
          o_rdata[REC_CORRECTIONS_LSB+:CORRECTIONS_W] = i_rec_head_corrections;
        end
      end
      ADDR_REC_COUNT: o_rdata[RECORD_COUNT_W-1:0] = i_rec_count;
      default: ;
    endcase
  end

  // Register update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
      open_r <= '0;
      timeout_r <= '0;
      start_r <= 1'b0;
      stop_r <= 1'b0;
    end else begin
      cfg_r <= cfg_nxt;
      open_r <= open_nxt;
      timeout_r <= timeout_nxt;
      start_r <= o_take;
      stop_r <= stop_write && !o_req_error;
    end
  end

  // Take the configuration at start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_taken_r <= '0;
      open_taken_r <= '0;
      timeout_taken_r <= '0;
      at_taken_r <= 1'b0;
      buffer_taken_r <= 1'b0;
    end else if (o_take) begin
      cfg_taken_r <= cfg_r;
      open_taken_r <= open_r;
      timeout_taken_r <= timeout_r;
      at_taken_r <= i_wdata[CTRL_AT_TIME];
      buffer_taken_r <= o_take_buffer;
    end
  end

  assign o_start = start_r;
  assign o_start_at = at_taken_r;
  assign o_start_time = open_taken_r;
  assign o_timeout = timeout_taken_r;
  assign o_cfg = cfg_taken_r;
  assign o_buffer = buffer_taken_r;
  assign o_stop = stop_r;
  assign o_rec_pop = wr && word_is(i_req_index, ADDR_REC_POP);

`ifndef SYNTHESIS
  // Requests only out of reset
  a_req_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_req);

  // A refused start changes nothing
  a_refused_no_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_error |-> !o_take);
  a_refused_no_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_error |=> !stop_r);

  // A window takes a free buffer, and only when none is open
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_take |-> buffer_free[o_take_buffer] && !window_busy && !cfg_invalid);

  // Taken values hold while a window is open
  a_taken_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_busy |=> $stable(
      {cfg_taken_r, open_taken_r, timeout_taken_r, at_taken_r, buffer_taken_r}
  ));

  // Exactly one error bit for a refused start
  a_one_refusal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {start_busy, start_no_buffer, start_invalid}
  ));
`endif

endmodule
