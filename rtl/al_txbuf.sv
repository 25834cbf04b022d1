// TX buffers

module al_txbuf
  import al_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Host write and read requests
    input  logic                i_host_wr_en,
    input  logic                i_host_wr_sel,
    input  logic [TXBUF_AW-1:0] i_host_wr_addr,
    input  logic [        31:0] i_host_wr_data,
    input  logic                i_host_rd_en,
    input  logic                i_host_rd_sel,
    input  logic [TXBUF_AW-1:0] i_host_rd_addr,
    output logic [        31:0] o_host_rd_data,

    // Frame builder read port
    input  logic                i_buf_rd_en,
    input  logic                i_buf_rd_sel,
    input  logic [TXBUF_AW-1:0] i_buf_rd_addr,
    output logic [        31:0] o_buf_rd_data
);

  localparam int BUFFERS = 2;
  localparam int WORD_W = 32;

  logic [ BUFFERS-1:0] ram_en;
  logic [ BUFFERS-1:0] ram_we;
  logic [TXBUF_AW-1:0] ram_addr        [BUFFERS];
  logic [  WORD_W-1:0] ram_rdata       [BUFFERS];
  logic                host_sel_r;
  logic                builder_sel_r;
  logic                builder_valid_r;

  // Port select per buffer
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    logic host_write_here;
    logic host_read_here;
    logic builder_here;

    assign host_write_here = i_host_wr_en && i_host_wr_sel == b[0];
    assign host_read_here = i_host_rd_en && i_host_rd_sel == b[0];
    assign builder_here = i_buf_rd_en && i_buf_rd_sel == b[0];
    assign ram_en[b] = host_write_here || host_read_here || builder_here;
    assign ram_we[b] = host_write_here;
    always_comb begin
      ram_addr[b] = i_buf_rd_addr;
      if (host_write_here) begin
        ram_addr[b] = i_host_wr_addr;
      end else if (host_read_here) begin
        ram_addr[b] = i_host_rd_addr;
      end
    end

    al_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(TXBUF_WORDS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(i_host_wr_data),
        .o_rdata(ram_rdata[b])
    );

`ifndef SYNTHESIS
    // One user per RAM and cycle
    a_one_user :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     32'(host_write_here) + 32'(host_read_here) + 32'(builder_here) <= 1);
`endif
  end

  // Read data select
  always_ff @(posedge i_clk) begin
    if (i_host_rd_en) begin
      host_sel_r <= i_host_rd_sel;
    end
    if (i_buf_rd_en) begin
      builder_sel_r <= i_buf_rd_sel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      builder_valid_r <= 1'b0;
    end else begin
      builder_valid_r <= i_buf_rd_en;
    end
  end

  assign o_host_rd_data = ram_rdata[host_sel_r];
  assign o_buf_rd_data  = builder_valid_r ? ram_rdata[builder_sel_r] : '0;

endmodule
