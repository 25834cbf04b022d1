// One-port RAM wrapper checker

module al_ram_sp_check #(
    parameter  int    WIDTH       = 32,
    parameter  int    DEPTH       = 256,
    parameter  int    MEMORY_BITS = WIDTH * DEPTH,
    parameter  int    ACCESSES    = 3000,
    parameter  int    SEED        = 1,
    parameter  string NAME        = "ram",
    localparam int    ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_checks
);

  logic                     en;
  logic                     we;
  logic        [ADDR_W-1:0] addr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] rdata;

  logic        [ WIDTH-1:0] model        [DEPTH];
  logic                     read_pending;
  logic        [ WIDTH-1:0] read_expect;
  int unsigned              state;
  string                    fault;

  al_ram_sp #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .MEMORY_BITS(MEMORY_BITS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // Draw 32 random bits from the checker's own generator
  function automatic logic [31:0] draw();
    state = state * 1664525 + 1013904223;
    return state ^ (state >> 15);
  endfunction

  function automatic logic [WIDTH-1:0] draw_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) word = {word, draw()};
    return word;
  endfunction

  // Check the read of the last cycle after the clock edge
  always @(negedge i_clk) begin
    if (read_pending) begin
      o_checks++;
      if (rdata !== read_expect) begin
        o_errors++;
        if (o_errors <= 5) $display("%s: read gave %h, expected %h", NAME, rdata, read_expect);
      end
    end
  end

  task automatic access (input logic enable, input logic write, input int address,
                         input logic [WIDTH-1:0] data);
    @(negedge i_clk);
    en    = enable;
    we    = write;
    addr  = ADDR_W'(address);
    wdata = data;
    @(posedge i_clk);
    // Expect the read data in the next cycle and held through idle cycles until the next access
    if (enable && !write) begin
      read_pending = 1'b1;
      read_expect  = model[address];
    end else if (enable) begin
      read_pending   = 1'b0;
      model[address] = data;
    end
  endtask

  task automatic write_word(input int address, input logic [WIDTH-1:0] data);
    access (1'b1, 1'b1, address, data);
  endtask

  task automatic read_word(input int address);
    access (1'b1, 1'b0, address, '0);
  endtask

  task automatic idle();
    access (1'b0, 1'b0, 0, '0);
  endtask

  initial begin
    int address;
    int hot;
    o_done       = 1'b0;
    o_errors     = 0;
    o_checks     = 0;
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    read_pending = 1'b0;
    state        = SEED;
    if (!$value$plusargs("fault=%s", fault)) fault = "";
    repeat (2) @(posedge i_clk);

    // Fill every word, then read it back on consecutive cycles
    for (int a = 0; a < DEPTH; a++) write_word(a, draw_word());
    for (int a = 0; a < DEPTH; a++) read_word(a);

    // Overwrite whole words with their complement and with the walking bits, then read each back at once
    for (int a = 0; a < DEPTH; a++) begin
      write_word(a, ~model[a]);
      read_word(a);
      write_word(a, WIDTH'(1) << (a % WIDTH));
      read_word(a);
      write_word(a, ~(WIDTH'(1) << (a % WIDTH)));
      read_word(a);
    end

    // Random reads, writes and idle cycles, half of them on four hot addresses
    hot = int'(draw() % DEPTH);
    for (int i = 0; i < ACCESSES; i++) begin
      logic [31:0] pick;
      pick    = draw();
      address = pick[8] ? int'((hot + pick[11:10]) % DEPTH) : int'(draw() % DEPTH);
      case (pick[2:0])
        3'd0, 3'd1, 3'd2: write_word(address, draw_word());
        3'd3, 3'd4, 3'd5: read_word(address);
        default: idle();
      endcase
    end
    repeat (3) idle();
    @(negedge i_clk);
    read_pending = 1'b0;

    // Make one access that the macro cannot take, in its own run
    if (fault == {NAME, ":unknown_enable"}) begin
      $display("%s: access with an unknown enable", NAME);
      @(negedge i_clk);
      en   = 1'bx;
      we   = 1'b0;
      addr = '0;
      @(posedge i_clk);
    end else if (fault == {NAME, ":unknown_address"}) begin
      $display("%s: read at an unknown address", NAME);
      @(negedge i_clk);
      en   = 1'b1;
      we   = 1'b0;
      addr = 'x;
      @(posedge i_clk);
    end else if (fault == {NAME, ":unknown_write"}) begin
      $display("%s: access with an unknown write enable", NAME);
      @(negedge i_clk);
      en   = 1'b1;
      we   = 1'bx;
      addr = '0;
      @(posedge i_clk);
    end else if (fault == {NAME, ":address_range"}) begin
      $display("%s: read at address %0d of %0d", NAME, DEPTH, DEPTH);
      @(negedge i_clk);
      en   = 1'b1;
      we   = 1'b0;
      addr = ADDR_W'(DEPTH);
      @(posedge i_clk);
    end
    @(negedge i_clk);
    en = 1'b0;
    we = 1'b0;
    @(negedge i_clk);
    o_done = 1'b1;
  end

endmodule
