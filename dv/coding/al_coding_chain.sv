// Coding chain test wrapper

module al_coding_chain
  import al_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  logic                         i_abort,
    input  logic        [PSDU_LEN_W-1:0] i_psdu_len,
    input  logic                         i_auto_hdr,
    input  logic        [  TAG_ID_W-1:0] i_tag_id,
    input  logic                         i_buffer,
    input  logic        [           1:0] i_sym_len,
    input  logic                         i_burst_mode,
    input  logic        [           1:0] i_sts_mode,
    input  logic        [           1:0] i_sts_segments,
    input  logic        [     SCR_W-1:0] i_scr_seed,
    input  logic        [     SEQ_W-1:0] i_seq,
    input  logic                         i_resp_enable,
    input  logic        [PSDU_LEN_W-1:0] i_resp_offset,
    input  logic        [    TIME_W-1:0] i_poll_time,
    input  logic        [    TIME_W-1:0] i_t_r,
    input  logic        [POLL_CFO_W-1:0] i_poll_cfo,
    output logic                         o_buf_rd_en,
    output logic                         o_buf_rd_sel,
    output logic        [  TXBUF_AW-1:0] o_buf_rd_addr,
    input  logic        [          31:0] i_buf_rd_data,
    output sym_beat_t                    o_build_sym,
    output logic                         o_build_valid,
    output logic                         o_build_ready,
    output sym_beat_t                    o_rs_sym,
    output logic                         o_rs_valid,
    output logic                         o_rs_ready,
    output coded_beat_t                  o_conv_coded,
    output logic                         o_conv_valid,
    output logic                         o_conv_ready,
    output chip_t       [           3:0] o_chips,
    output logic                         o_valid,
    output logic                         o_last,
    input  logic                         i_ready
);

  desc_t ctx;

  // Fill the context fields that the chain reads
  always_comb begin
    ctx = '0;
    ctx.psdu_len = i_psdu_len;
    ctx.auto_hdr = i_auto_hdr;
    ctx.tag_id = i_tag_id;
    ctx.buffer = i_buffer;
    ctx.sym_len = sym_len_e'(i_sym_len);
    ctx.burst_mode = burst_mode_e'(i_burst_mode);
    ctx.sts_mode = sts_mode_e'(i_sts_mode);
    ctx.sts_segments = i_sts_segments;
    ctx.scr_seed = i_scr_seed;
    ctx.timing = i_resp_enable ? TIMING_RESPONSE : TIMING_AT_TIME;
    ctx.resp_enable = i_resp_enable;
    ctx.resp_offset = i_resp_offset;
  end

  al_frame_builder u_frame_builder (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_start),
      .i_abort      (i_abort),
      .i_ctx        (ctx),
      .i_seq        (i_seq),
      .i_poll_time  (i_poll_time),
      .i_t_r        (i_t_r),
      .i_poll_cfo   (i_poll_cfo),
      .o_buf_rd_en  (o_buf_rd_en),
      .o_buf_rd_sel (o_buf_rd_sel),
      .o_buf_rd_addr(o_buf_rd_addr),
      .i_buf_rd_data(i_buf_rd_data),
      .o_sym        (o_build_sym),
      .o_valid      (o_build_valid),
      .i_ready      (o_build_ready)
  );

  al_rs_enc u_rs_enc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_abort(i_abort),
      .i_sym  (o_build_sym),
      .i_valid(o_build_valid),
      .o_ready(o_build_ready),
      .o_sym  (o_rs_sym),
      .o_valid(o_rs_valid),
      .i_ready(o_rs_ready)
  );

  al_conv_enc u_conv_enc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_abort(i_abort),
      .i_sym  (o_rs_sym),
      .i_valid(o_rs_valid),
      .o_ready(o_rs_ready),
      .o_coded(o_conv_coded),
      .o_valid(o_conv_valid),
      .i_ready(o_conv_ready)
  );

  al_bpm_mapper u_bpm_mapper (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_abort     (i_abort),
      .i_sym_len   (ctx.sym_len),
      .i_burst_mode(ctx.burst_mode),
      .i_scr_seed  (i_scr_seed),
      .i_blink     (i_psdu_len == '0),
      .i_coded     (o_conv_coded),
      .i_valid     (o_conv_valid),
      .o_ready     (o_conv_ready),
      .o_chips     (o_chips),
      .o_valid     (o_valid),
      .o_last      (o_last),
      .i_ready     (i_ready)
  );

endmodule
