// Simulation model of the ASAP7 64x25 one-port RAM macro

module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  logic [24:0] mem_r[64];

  // Scramble the read register on a write, so a user that relies on read data after a write fails
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
        rd_out <= ~wd_in;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

endmodule
