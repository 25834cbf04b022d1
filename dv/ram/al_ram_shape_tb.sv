// RAM shapes without a macro

module al_ram_shape_tb;

  logic       clk = 1'b0;
  logic [4:0] wide_addr = '0;
  logic [6:0] deep_addr = '0;

  // A 64-word bank wider than every 64-word macro
  al_ram_sp #(
      .WIDTH      (30),
      .DEPTH      (64),
      .MEMORY_BITS(8 * 64 * 30)
  ) u_wide (
      .i_clk  (clk),
      .i_en   (1'b0),
      .i_we   (1'b0),
      .i_addr ({1'b0, wide_addr}),
      .i_wdata('0),
      .o_rdata()
  );

  // A 128-word bank narrow enough for a 64-word macro
  al_ram_sp #(
      .WIDTH      (20),
      .DEPTH      (128),
      .MEMORY_BITS(4 * 128 * 20)
  ) u_deep (
      .i_clk  (clk),
      .i_en   (1'b0),
      .i_we   (1'b0),
      .i_addr (deep_addr),
      .i_wdata('0),
      .o_rdata()
  );

  initial begin
    #10;
    $display("both shapes elaborated");
    $finish;
  end

endmodule
