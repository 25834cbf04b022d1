// STS bench top

module al_sts_tb
  import al_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_aes_rst_n,
    input  logic                      i_aes_abort,
    input  logic                      i_aes_start,
    input  logic [   AES_BLOCK_W-1:0] i_aes_key,
    input  logic [   AES_BLOCK_W-1:0] i_aes_block,
    output logic                      o_aes_busy,
    output logic                      o_aes_done,
    output logic [   AES_BLOCK_W-1:0] o_aes_block,
    input  logic                      i_sts_rst_n,
    input  logic                      i_sts_start,
    input  logic                      i_sts_abort,
    input  logic [     STS_KEY_W-1:0] i_sts_key,
    input  logic [      STS_IV_W-1:0] i_sts_iv,
    input  logic [STS_SEG_CODE_W-1:0] i_sts_segments,
    output logic [               7:0] o_sts_chips,
    output logic                      o_sts_valid,
    output logic                      o_sts_last,
    input  logic                      i_sts_ready
);

  chip_t [3:0] sts_chips;

  // Encryptor alone
  al_aes128 u_aes (
      .i_clk  (i_clk),
      .i_rst_n(i_aes_rst_n),
      .i_abort(i_aes_abort),
      .i_start(i_aes_start),
      .i_key  (i_aes_key),
      .i_block(i_aes_block),
      .o_busy (o_aes_busy),
      .o_done (o_aes_done),
      .o_block(o_aes_block)
  );

  // Generator with its own encryptor
  al_sts_gen u_sts (
      .i_clk     (i_clk),
      .i_rst_n   (i_sts_rst_n),
      .i_start   (i_sts_start),
      .i_abort   (i_sts_abort),
      .i_key     (i_sts_key),
      .i_iv      (i_sts_iv),
      .i_segments(i_sts_segments),
      .o_chips   (sts_chips),
      .o_valid   (o_sts_valid),
      .o_last    (o_sts_last),
      .i_ready   (i_sts_ready)
  );

  assign o_sts_chips = sts_chips;

endmodule
