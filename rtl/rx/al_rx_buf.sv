// RX buffers

module al_rx_buf
  import al_pkg::*;
  import al_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Host write and read requests
    input  logic                i_host_wr_en,
    input  logic                i_host_wr_sel,
    input  logic [RXBUF_AW-1:0] i_host_wr_addr,
    input  logic [        31:0] i_host_wr_data,
    input  logic                i_host_rd_en,
    input  logic                i_host_rd_sel,
    input  logic [RXBUF_AW-1:0] i_host_rd_addr,
    output logic [        31:0] o_host_rd_data,

    // Deframer write port
    input logic                i_wr_en,
    input logic                i_wr_buffer,
    input logic [RXBUF_AW-1:0] i_wr_addr,
    input logic [        31:0] i_wr_data
);

  localparam int WORD_W = 32;

  logic [RX_BUFFERS-1:0] ram_en;
  logic [RX_BUFFERS-1:0] ram_we;
  logic [  RXBUF_AW-1:0] ram_addr   [RX_BUFFERS];
  logic [    WORD_W-1:0] ram_wdata  [RX_BUFFERS];
  logic [    WORD_W-1:0] ram_rdata  [RX_BUFFERS];
  logic                  host_sel_r;

  // Port select per buffer
  for (genvar b = 0; b < RX_BUFFERS; b++) begin : g_buffer
    logic host_write_here;
    logic host_read_here;
    logic deframer_here;

    assign host_write_here = i_host_wr_en && i_host_wr_sel == b[0];
    assign host_read_here = i_host_rd_en && i_host_rd_sel == b[0];
    assign deframer_here = i_wr_en && i_wr_buffer == b[0];
    assign ram_en[b] = host_write_here || host_read_here || deframer_here;
    assign ram_we[b] = host_write_here || deframer_here;
    always_comb begin
      ram_addr[b]  = i_wr_addr;
      ram_wdata[b] = i_wr_data;
      if (host_write_here) begin
        ram_addr[b]  = i_host_wr_addr;
        ram_wdata[b] = i_host_wr_data;
      end else if (host_read_here) begin
        ram_addr[b] = i_host_rd_addr;
      end
    end

    al_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(RXBUF_WORDS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(ram_wdata[b]),
        .o_rdata(ram_rdata[b])
    );

`ifndef SYNTHESIS
    // One user per RAM and cycle
    a_one_user :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(host_write_here) + 32'(host_read_here) + 32'(deframer_here) <= 1);
`endif
  end

  // Read data select
  always_ff @(posedge i_clk) begin
    if (i_host_rd_en) begin
      host_sel_r <= i_host_rd_sel;
    end
  end

  assign o_host_rd_data = ram_rdata[host_sel_r];

endmodule
