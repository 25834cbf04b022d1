// RAM wrapper testbench

module al_ram_tb;

  localparam int CHECKERS = 5;

  logic clk = 1'b0;
  logic [CHECKERS-1:0] done;
  int errors[CHECKERS];
  int checks[CHECKERS];
  string names[CHECKERS] = '{
      "64x24 bank of a 12,192-bit memory",
      "64x28 bank of a 14,336-bit memory",
      "64x14 bank of a 14,336-bit memory",
      "256x32 memory",
      "48x14 flop memory"
  };

  always #1 clk = ~clk;

  al_ram_sp_check #(
      .WIDTH      (24),
      .DEPTH      (64),
      .MEMORY_BITS(508 * 24),
      .SEED       (11),
      .NAME       ("energy")
  ) u_energy (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  al_ram_sp_check #(
      .WIDTH      (28),
      .DEPTH      (64),
      .MEMORY_BITS(512 * 28),
      .SEED       (12),
      .NAME       ("result")
  ) u_result (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  al_ram_sp_check #(
      .WIDTH      (14),
      .DEPTH      (64),
      .MEMORY_BITS(16 * 64 * 14),
      .SEED       (13),
      .NAME       ("chips")
  ) u_chips (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  al_ram_sp_check #(
      .WIDTH(32),
      .DEPTH(256),
      .SEED (14),
      .NAME ("buffer")
  ) u_buffer (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3]),
      .o_checks(checks[3])
  );

  al_ram_sp_check #(
      .WIDTH(14),
      .DEPTH(48),
      .SEED (15),
      .NAME ("flops")
  ) u_flops (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_errors(errors[4]),
      .o_checks(checks[4])
  );

  // Report each checker once all are done
  initial begin
    int passed;
    int failed;
    passed = 0;
    failed = 0;
    wait (&done);
    for (int c = 0; c < CHECKERS; c++) begin
      if (errors[c] == 0 && checks[c] > 0) begin
        passed++;
        $display("PASS: %s, %0d read cycles checked", names[c], checks[c]);
      end else begin
        failed++;
        $display("FAIL: %s, %0d of %0d read cycles wrong", names[c], errors[c], checks[c]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("RAM wrapper checks failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #2000000;
    $display("watchdog: the checkers did not finish");
    $display("0 passed, %0d failed", CHECKERS);
    $fatal(1, "watchdog");
  end

endmodule
