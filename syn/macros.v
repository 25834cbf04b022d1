// ASAP7 macro ports for the design read

module fakeram7_256x32 (
    input         clk,
    output [31:0] rd_out,
    input         we_in,
    input         ce_in,
    input  [ 7:0] addr_in,
    input  [31:0] wd_in
);
endmodule

module fakeram7_64x25 (
    input         clk,
    output [24:0] rd_out,
    input         we_in,
    input         ce_in,
    input  [ 5:0] addr_in,
    input  [24:0] wd_in
);
endmodule

module fakeram7_64x28 (
    input         clk,
    output [27:0] rd_out,
    input         we_in,
    input         ce_in,
    input  [ 5:0] addr_in,
    input  [27:0] wd_in
);
endmodule
