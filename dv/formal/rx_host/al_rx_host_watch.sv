// Receiver host checks with a pseudo-random record pick

module al_rx_host_watch
  import al_pkg::*;
  import al_rx_pkg::*;
#(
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
    input logic                  i_ram_rd_sel
);

  localparam int LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;

  logic [LFSR_W-1:0] lfsr_r;
  logic [LFSR_W-1:0] lfsr_nxt;

  // Step a Galois LFSR once a cycle
  always_comb begin
    lfsr_nxt = lfsr_r >> 1;
    if (lfsr_r[0]) lfsr_nxt = lfsr_nxt ^ LFSR_TAPS;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lfsr_r <= LFSR_SEED;
    else lfsr_r <= lfsr_nxt;
  end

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
      .i_hrdata         (i_hrdata),
      .i_hreadyout      (i_hreadyout),
      .i_hresp          (i_hresp),
      .i_window_busy    (i_window_busy),
      .i_start          (i_start),
      .i_buffer         (i_buffer),
      .i_rec_write      (i_rec_write),
      .i_rec_status     (i_rec_status),
      .i_rec_buffer     (i_rec_buffer),
      .i_rec_held       (i_rec_held),
      .i_rec_psdu_len   (i_rec_psdu_len),
      .i_rec_timestamp  (i_rec_timestamp),
      .i_rec_fp_index   (i_rec_fp_index),
      .i_rec_peak       (i_rec_peak),
      .i_rec_cfo        (i_rec_cfo),
      .i_rec_corrections(i_rec_corrections),
      .i_wr_en          (i_wr_en),
      .i_wr_buffer      (i_wr_buffer),
      .i_owned          (i_owned),
      .i_held           (i_held),
      .i_ram_wr_en      (i_ram_wr_en),
      .i_ram_wr_sel     (i_ram_wr_sel),
      .i_ram_rd_en      (i_ram_rd_en),
      .i_ram_rd_sel     (i_ram_rd_sel),
      .i_pick           (lfsr_r[0])
  );

endmodule
