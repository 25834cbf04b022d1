// RAM macro with free read data for the proofs

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  // Leave the read data undriven, so the proof takes any value in every cycle
  (* anyseq *) logic [31:0] any_data;
  logic unused;

  assign rd_out = any_data;
  assign unused = ^{clk, ce_in, we_in, addr_in, wd_in};

endmodule
