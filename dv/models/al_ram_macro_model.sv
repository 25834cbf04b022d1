// One-port RAM macro model

module al_ram_macro_model #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Scramble the read register on a write, so a user that relies on read data after a write fails
  always_ff @(posedge i_clk) begin
    if (i_ce) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
        rdata_r <= ~i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

endmodule
