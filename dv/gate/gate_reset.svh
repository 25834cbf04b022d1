// Reset sequence of the gate-level reset benches

// The including bench declares i_clk and i_rst_n, both starting low, and a task
// check_outputs(phase, cycle) that calls report_unknown for each unknown output.

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 16;
  localparam realtime HALF_PERIOD = 1.252ns;

  int errors = 0;

  always #(HALF_PERIOD) i_clk = ~i_clk;

  task automatic report_unknown(input string name, input string phase, input int cycle);
    errors++;
    $display("gate-reset: %s unknown in %s cycle %0d", name, phase, cycle);
  endtask

  initial begin
    $display("gate-reset: holding reset for %0d cycles from unknown state", RESET_CYCLES);

    // Check each reset cycle once its edge has passed
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge i_clk);
      check_outputs("reset", cycle);
    end
    @(posedge i_clk);

    // Release reset away from the clock edge
    #(HALF_PERIOD / 2);
    i_rst_n = 1'b1;
    $display("gate-reset: reset released, checking %0d idle cycles", IDLE_CYCLES);

    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge i_clk);
      check_outputs("idle", cycle);
    end

    if (errors == 0) begin
      $display("gate-reset: every output known");
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
      $error("gate-reset: %0d unknown outputs", errors);
    end
    $finish;
  end
