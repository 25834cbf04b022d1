// RS(63,55) decoder

module al_rx_rs_dec
  import al_pkg::*;
  import al_rx_pkg::*;
  import al_rx_rs_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_abort,
    input  logic       i_cmd_valid,
    output logic       o_cmd_ready,
    input  block_k_t   i_cmd_k,
    input  logic       i_sym_valid,
    output logic       o_sym_ready,
    input  rx_sym_t    i_sym,
    output logic       o_sym_valid,
    input  logic       i_sym_ready,
    output rx_sym_t    o_sym,
    output rs_status_t o_status
);

  localparam int BANKS = 2;
  localparam int BANK_DEPTH = 1 << POS_W;
  localparam pos_t PARITY_LAST = pos_t'(RS_PARITY - 1);
  localparam pos_t DATA_LAST_POS = pos_t'(RS_PARITY);

  // Roots alpha^1 .. alpha^8 of g(x)
  function automatic syndromes_t root_powers();
    syndromes_t powers;
    for (int j = 0; j < RS_PARITY; j++) powers[j] = gf_alpha_pow(j + 1);
    return powers;
  endfunction

  localparam syndromes_t ROOTS = root_powers();

  logic run_r;

  // Command of the block being received
  logic cmd_valid_r;
  logic cmd_valid_nxt;
  block_k_t cmd_k_r;
  block_k_t cmd_k_nxt;

  // Input stage
  pos_t in_count_r;
  pos_t in_count_nxt;
  syndromes_t syn_r;
  syndromes_t syn_nxt;
  logic wr_bank_r;
  logic wr_bank_nxt;
  logic in_done_r;
  logic in_done_nxt;
  block_k_t done_k_r;
  block_k_t done_k_nxt;
  logic done_bank_r;
  logic done_bank_nxt;
  logic [BANKS-1:0] bank_held_r;
  logic [BANKS-1:0] bank_held_nxt;

  // Solver stage
  logic solver_busy_r;
  logic solver_busy_nxt;
  block_k_t solver_k_r;
  block_k_t solver_k_nxt;
  logic solver_bank_r;
  logic solver_bank_nxt;

  // Output stage, read issue
  logic out_active_r;
  logic out_active_nxt;
  pos_t rd_index_r;
  pos_t rd_index_nxt;
  pos_t rd_pos_r;
  pos_t rd_pos_nxt;
  logic rd_bank_r;
  logic rd_bank_nxt;
  rs_fix_t rd_fix_r;
  rs_fix_t rd_fix_nxt;
  rs_status_t rd_status_r;
  rs_status_t rd_status_nxt;

  // Output stage, read data
  logic s1_valid_r;
  logic s1_valid_nxt;
  logic s1_bank_r;
  logic s1_bank_nxt;
  gf_t s1_error_r;
  gf_t s1_error_nxt;
  logic s1_last_r;
  logic s1_last_nxt;
  rs_status_t s1_status_r;
  rs_status_t s1_status_nxt;

  // Output register
  logic out_valid_r;
  logic out_valid_nxt;
  rx_sym_t out_sym_r;
  rx_sym_t out_sym_nxt;
  rs_status_t out_status_r;
  rs_status_t out_status_nxt;

  logic port_open;
  logic cmd_fire;
  block_k_t block_k;
  pos_t in_last;
  logic in_fire;
  logic in_final;
  syndromes_t syn_step;
  logic solver_start;
  logic bm_busy;
  logic bm_done;
  locator_t bm_locator;
  evaluator_t bm_evaluator;
  len_t bm_length;
  logic chien_busy;
  logic fix_valid;
  rs_fix_t fix;
  logic fix_take;
  logic advance;
  logic rd_issue;
  logic rd_final;
  gf_t rd_error;
  logic [BANKS-1:0] bank_en;
  logic [BANKS-1:0] bank_we;
  pos_t [BANKS-1:0] bank_addr;
  gf_t [BANKS-1:0] bank_rdata;

  // Close the ports in reset and in the first cycle after it
  assign port_open = i_rst_n && run_r;

  // Handshakes
  assign o_cmd_ready = port_open && !cmd_valid_r;
  assign cmd_fire = i_cmd_valid && o_cmd_ready;
  assign block_k = cmd_valid_r ? cmd_k_r : i_cmd_k;
  assign o_sym_ready = port_open && !in_done_r && !bank_held_r[wr_bank_r] && (cmd_valid_r || cmd_fire);
  assign in_fire = i_sym_valid && o_sym_ready;
  assign in_last = pos_t'(block_k) + PARITY_LAST;
  assign in_final = (in_count_r == in_last);

  // Horner step of every syndrome, first symbol highest power
  always_comb begin
    for (int j = 0; j < RS_PARITY; j++) syn_step[j] = gf_mul(syn_r[j], ROOTS[j]) ^ i_sym.data;
  end

  // Solver takes a finished block while it holds none
  assign solver_start = in_done_r && !solver_busy_r;

  al_rx_rs_bm u_bm (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (solver_start),
      .i_syndromes(syn_r),
      .o_busy     (bm_busy),
      .o_done     (bm_done),
      .o_locator  (bm_locator),
      .o_evaluator(bm_evaluator),
      .o_length   (bm_length)
  );

  al_rx_rs_chien u_chien (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (bm_done),
      .i_locator  (bm_locator),
      .i_evaluator(bm_evaluator),
      .i_length   (bm_length),
      .i_last_pos (pos_t'(solver_k_r) + PARITY_LAST),
      .o_busy     (chien_busy),
      .o_fix_valid(fix_valid),
      .o_fix      (fix),
      .i_fix_take (fix_take)
  );

  // Output pipeline moves when its register is free or taken
  assign advance  = !out_valid_r || i_sym_ready;
  assign rd_issue = out_active_r && advance;
  assign rd_final = rd_issue && (rd_pos_r == DATA_LAST_POS);
  assign fix_take = fix_valid && (!out_active_r || rd_final);

  // Error value of the symbol being read
  always_comb begin
    rd_error = '0;
    for (int s = 0; s < RS_T; s++) begin
      if (rd_fix_r.hit[s] && (rd_fix_r.pos[s] == rd_pos_r)) rd_error = rd_error ^ rd_fix_r.value[s];
    end
  end

  // Block buffers, written by the input and read by the output
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_we[b]   = in_fire && (wr_bank_r == 1'(b));
    assign bank_en[b]   = bank_we[b] || (rd_issue && (rd_bank_r == 1'(b)));
    assign bank_addr[b] = bank_we[b] ? in_count_r : rd_index_r;

    al_ram_sp #(
        .WIDTH(RS_SYM_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(i_sym.data),
        .o_rdata(bank_rdata[b])
    );
  end

  always_comb begin
    cmd_valid_nxt = cmd_valid_r;
    cmd_k_nxt = cmd_k_r;
    in_count_nxt = in_count_r;
    syn_nxt = syn_r;
    wr_bank_nxt = wr_bank_r;
    in_done_nxt = in_done_r;
    done_k_nxt = done_k_r;
    done_bank_nxt = done_bank_r;
    bank_held_nxt = bank_held_r;
    solver_busy_nxt = solver_busy_r;
    solver_k_nxt = solver_k_r;
    solver_bank_nxt = solver_bank_r;
    out_active_nxt = out_active_r;
    rd_index_nxt = rd_index_r;
    rd_pos_nxt = rd_pos_r;
    rd_bank_nxt = rd_bank_r;
    rd_fix_nxt = rd_fix_r;
    rd_status_nxt = rd_status_r;
    s1_valid_nxt = s1_valid_r;
    s1_bank_nxt = s1_bank_r;
    s1_error_nxt = s1_error_r;
    s1_last_nxt = s1_last_r;
    s1_status_nxt = s1_status_r;
    out_valid_nxt = out_valid_r;
    out_sym_nxt = out_sym_r;
    out_status_nxt = out_status_r;

    // Take the command
    if (cmd_fire) begin
      cmd_valid_nxt = 1'b1;
      cmd_k_nxt = i_cmd_k;
    end

    // Store the symbol and update the syndromes
    if (in_fire) begin
      syn_nxt = syn_step;
      in_count_nxt = in_count_r + 1'b1;
      if (in_final) begin
        cmd_valid_nxt = 1'b0;
        in_count_nxt = '0;
        in_done_nxt = 1'b1;
        done_k_nxt = block_k;
        done_bank_nxt = wr_bank_r;
        wr_bank_nxt = !wr_bank_r;
        bank_held_nxt[wr_bank_r] = 1'b1;
      end
    end

    // Hand the syndromes to the solver
    if (solver_start) begin
      in_done_nxt = 1'b0;
      syn_nxt = '0;
      solver_busy_nxt = 1'b1;
      solver_k_nxt = done_k_r;
      solver_bank_nxt = done_bank_r;
    end

    // Issue a read, data symbols in order
    if (rd_issue) begin
      s1_valid_nxt = 1'b1;
      s1_bank_nxt = rd_bank_r;
      s1_error_nxt = rd_error;
      s1_last_nxt = (rd_pos_r == DATA_LAST_POS);
      s1_status_nxt = rd_status_r;
      rd_index_nxt = rd_index_r + 1'b1;
      rd_pos_nxt = rd_pos_r - 1'b1;
      if (rd_final) begin
        out_active_nxt = 1'b0;
        bank_held_nxt[rd_bank_r] = 1'b0;
      end
    end else if (advance) begin
      s1_valid_nxt = 1'b0;
    end

    // Start reading the next solved block
    if (fix_take) begin
      out_active_nxt = 1'b1;
      rd_index_nxt = '0;
      rd_pos_nxt = pos_t'(solver_k_r) + PARITY_LAST;
      rd_bank_nxt = solver_bank_r;
      rd_fix_nxt = fix;
      rd_status_nxt.fail = fix.fail;
      rd_status_nxt.corrections = 3'(fix.count);
      solver_busy_nxt = 1'b0;
    end

    // Correct the symbol on its way out
    if (advance) begin
      out_valid_nxt = s1_valid_r;
      out_sym_nxt.last = s1_last_r;
      out_sym_nxt.data = bank_rdata[s1_bank_r] ^ s1_error_r;
      out_status_nxt = s1_status_r;
    end

    if (i_abort) begin
      cmd_valid_nxt = 1'b0;
      in_count_nxt = '0;
      syn_nxt = '0;
      wr_bank_nxt = 1'b0;
      in_done_nxt = 1'b0;
      bank_held_nxt = '0;
      solver_busy_nxt = 1'b0;
      out_active_nxt = 1'b0;
      s1_valid_nxt = 1'b0;
      out_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      cmd_valid_r <= 1'b0;
      in_count_r <= '0;
      syn_r <= '0;
      wr_bank_r <= 1'b0;
      in_done_r <= 1'b0;
      bank_held_r <= '0;
      solver_busy_r <= 1'b0;
      out_active_r <= 1'b0;
      s1_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
      cmd_valid_r <= cmd_valid_nxt;
      in_count_r <= in_count_nxt;
      syn_r <= syn_nxt;
      wr_bank_r <= wr_bank_nxt;
      in_done_r <= in_done_nxt;
      bank_held_r <= bank_held_nxt;
      solver_busy_r <= solver_busy_nxt;
      out_active_r <= out_active_nxt;
      s1_valid_r <= s1_valid_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cmd_k_r <= cmd_k_nxt;
    done_k_r <= done_k_nxt;
    done_bank_r <= done_bank_nxt;
    solver_k_r <= solver_k_nxt;
    solver_bank_r <= solver_bank_nxt;
    rd_index_r <= rd_index_nxt;
    rd_pos_r <= rd_pos_nxt;
    rd_bank_r <= rd_bank_nxt;
    rd_fix_r <= rd_fix_nxt;
    rd_status_r <= rd_status_nxt;
    s1_bank_r <= s1_bank_nxt;
    s1_error_r <= s1_error_nxt;
    s1_last_r <= s1_last_nxt;
    s1_status_r <= s1_status_nxt;
    out_sym_r <= out_sym_nxt;
    out_status_r <= out_status_nxt;
  end

  assign o_sym_valid = i_rst_n && out_valid_r;
  assign o_sym = out_sym_r;
  assign o_status = out_status_r;

`ifndef SYNTHESIS
  // Handshake rules
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd_k
  ));
  a_sym_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_sym_valid && !o_sym_ready |=> i_sym_valid && $stable(
      i_sym
  ));
  a_sym_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    o_sym_valid && !i_sym_ready |=> o_sym_valid && $stable(
      o_sym
  ) && $stable(
      o_status
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_sym_valid && !o_cmd_ready && !o_sym_ready);
  a_quiet_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_cmd_ready && !o_sym_ready);

  // Block format
  a_cmd_k_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_cmd_valid |-> i_cmd_k >= block_k_t'(1) && i_cmd_k <= block_k_t'(RS_K));
  a_last_on_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) in_fire |-> i_sym.last == in_final);

  // Buffer ownership
  a_write_free_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_fire |-> !bank_held_r[wr_bank_r]);
  a_read_held_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> bank_held_r[rd_bank_r]);
  a_one_port_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(in_fire && rd_issue && (wr_bank_r == rd_bank_r)));
  a_done_bank_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_done_r |-> bank_held_r[done_bank_r]);
  a_solver_bank_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) solver_busy_r |-> bank_held_r[solver_bank_r]);

  // Solver holds one block at a time
  a_solver_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bm_busy || bm_done || chien_busy |-> solver_busy_r);

  // Outcome of a block
  a_status_fail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sym_valid && o_status.fail |-> o_status.corrections == '0);
  a_status_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sym_valid |-> o_status.corrections <= 3'(RS_T));
`endif

endmodule
