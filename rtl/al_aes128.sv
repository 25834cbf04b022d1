// AES-128 block encryptor

module al_aes128
  import al_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_abort,
    input  logic                   i_start,
    input  logic [AES_BLOCK_W-1:0] i_key,
    input  logic [AES_BLOCK_W-1:0] i_block,
    output logic                   o_busy,
    output logic                   o_done,
    output logic [AES_BLOCK_W-1:0] o_block
);

  localparam int ROUNDS = 10;
  localparam int LATENCY = ROUNDS + 1;
  localparam int ROUND_W = $clog2(ROUNDS + 1);
  localparam int BYTES = AES_BLOCK_W / 8;
  localparam int WORDS = 4;
  localparam logic [ROUND_W-1:0] FIRST_ROUND = ROUND_W'(1);
  localparam logic [ROUND_W-1:0] LAST_ROUND = ROUND_W'(ROUNDS);

  typedef logic [7:0] byte_t;
  typedef logic [31:0] word_t;

  // Forward S-box, entry x at index x, kept in the 16 x 16 layout of FIPS-197
  // verilog_format: off
  localparam byte_t SBOX[256] = '{
      8'h63, 8'h7c, 8'h77, 8'h7b, 8'hf2, 8'h6b, 8'h6f, 8'hc5, 8'h30, 8'h01, 8'h67, 8'h2b, 8'hfe, 8'hd7, 8'hab, 8'h76,
      8'hca, 8'h82, 8'hc9, 8'h7d, 8'hfa, 8'h59, 8'h47, 8'hf0, 8'had, 8'hd4, 8'ha2, 8'haf, 8'h9c, 8'ha4, 8'h72, 8'hc0,
      8'hb7, 8'hfd, 8'h93, 8'h26, 8'h36, 8'h3f, 8'hf7, 8'hcc, 8'h34, 8'ha5, 8'he5, 8'hf1, 8'h71, 8'hd8, 8'h31, 8'h15,
      8'h04, 8'hc7, 8'h23, 8'hc3, 8'h18, 8'h96, 8'h05, 8'h9a, 8'h07, 8'h12, 8'h80, 8'he2, 8'heb, 8'h27, 8'hb2, 8'h75,
      8'h09, 8'h83, 8'h2c, 8'h1a, 8'h1b, 8'h6e, 8'h5a, 8'ha0, 8'h52, 8'h3b, 8'hd6, 8'hb3, 8'h29, 8'he3, 8'h2f, 8'h84,
      8'h53, 8'hd1, 8'h00, 8'hed, 8'h20, 8'hfc, 8'hb1, 8'h5b, 8'h6a, 8'hcb, 8'hbe, 8'h39, 8'h4a, 8'h4c, 8'h58, 8'hcf,
      8'hd0, 8'hef, 8'haa, 8'hfb, 8'h43, 8'h4d, 8'h33, 8'h85, 8'h45, 8'hf9, 8'h02, 8'h7f, 8'h50, 8'h3c, 8'h9f, 8'ha8,
      8'h51, 8'ha3, 8'h40, 8'h8f, 8'h92, 8'h9d, 8'h38, 8'hf5, 8'hbc, 8'hb6, 8'hda, 8'h21, 8'h10, 8'hff, 8'hf3, 8'hd2,
      8'hcd, 8'h0c, 8'h13, 8'hec, 8'h5f, 8'h97, 8'h44, 8'h17, 8'hc4, 8'ha7, 8'h7e, 8'h3d, 8'h64, 8'h5d, 8'h19, 8'h73,
      8'h60, 8'h81, 8'h4f, 8'hdc, 8'h22, 8'h2a, 8'h90, 8'h88, 8'h46, 8'hee, 8'hb8, 8'h14, 8'hde, 8'h5e, 8'h0b, 8'hdb,
      8'he0, 8'h32, 8'h3a, 8'h0a, 8'h49, 8'h06, 8'h24, 8'h5c, 8'hc2, 8'hd3, 8'hac, 8'h62, 8'h91, 8'h95, 8'he4, 8'h79,
      8'he7, 8'hc8, 8'h37, 8'h6d, 8'h8d, 8'hd5, 8'h4e, 8'ha9, 8'h6c, 8'h56, 8'hf4, 8'hea, 8'h65, 8'h7a, 8'hae, 8'h08,
      8'hba, 8'h78, 8'h25, 8'h2e, 8'h1c, 8'ha6, 8'hb4, 8'hc6, 8'he8, 8'hdd, 8'h74, 8'h1f, 8'h4b, 8'hbd, 8'h8b, 8'h8a,
      8'h70, 8'h3e, 8'hb5, 8'h66, 8'h48, 8'h03, 8'hf6, 8'h0e, 8'h61, 8'h35, 8'h57, 8'hb9, 8'h86, 8'hc1, 8'h1d, 8'h9e,
      8'he1, 8'hf8, 8'h98, 8'h11, 8'h69, 8'hd9, 8'h8e, 8'h94, 8'h9b, 8'h1e, 8'h87, 8'he9, 8'hce, 8'h55, 8'h28, 8'hdf,
      8'h8c, 8'ha1, 8'h89, 8'h0d, 8'hbf, 8'he6, 8'h42, 8'h68, 8'h41, 8'h99, 8'h2d, 8'h0f, 8'hb0, 8'h54, 8'hbb, 8'h16
  };
  // verilog_format: on

  // Byte i of a block, byte 0 in the top bits
  function automatic byte_t block_byte(logic [AES_BLOCK_W-1:0] block, int index);
    block_byte = block[AES_BLOCK_W-1-8*index-:8];
  endfunction

  // Multiply by x in GF(2^8)
  function automatic byte_t xtime(byte_t value);
    xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // Round constant of a round, 1 to 10
  function automatic byte_t round_constant(logic [ROUND_W-1:0] round);
    case (round)
      4'd1: round_constant = 8'h01;
      4'd2: round_constant = 8'h02;
      4'd3: round_constant = 8'h04;
      4'd4: round_constant = 8'h08;
      4'd5: round_constant = 8'h10;
      4'd6: round_constant = 8'h20;
      4'd7: round_constant = 8'h40;
      4'd8: round_constant = 8'h80;
      4'd9: round_constant = 8'h1b;
      default: round_constant = 8'h36;
    endcase
  endfunction

  logic                    busy_r;
  logic                    busy_nxt;
  logic                    done_r;
  logic                    done_nxt;
  logic  [    ROUND_W-1:0] round_r;
  logic  [    ROUND_W-1:0] round_nxt;
  logic  [AES_BLOCK_W-1:0] state_r;
  logic  [AES_BLOCK_W-1:0] state_nxt;
  logic  [AES_BLOCK_W-1:0] key_r;
  logic  [AES_BLOCK_W-1:0] key_nxt;

  logic                    take_start;
  logic                    last_round;
  word_t                   key_word      [WORDS];
  word_t                   key_feedback;
  word_t                   next_key_word [WORDS];
  logic  [AES_BLOCK_W-1:0] round_key;
  byte_t                   shifted       [BYTES];
  byte_t                   mixed         [BYTES];
  logic  [AES_BLOCK_W-1:0] shifted_block;
  logic  [AES_BLOCK_W-1:0] mixed_block;

  // Expand the next round key from the current one
  always_comb begin
    for (int w = 0; w < WORDS; w++) key_word[w] = key_r[AES_BLOCK_W-1-32*w-:32];

    key_feedback = {
      SBOX[key_word[3][23:16]] ^ round_constant(round_r),
      SBOX[key_word[3][15:8]],
      SBOX[key_word[3][7:0]],
      SBOX[key_word[3][31:24]]
    };

    next_key_word[0] = key_word[0] ^ key_feedback;
    for (int w = 1; w < WORDS; w++) next_key_word[w] = key_word[w] ^ next_key_word[w-1];

    round_key = {next_key_word[0], next_key_word[1], next_key_word[2], next_key_word[3]};
  end

  // Substitute bytes and shift rows, byte 4c+r taken from column c+r
  always_comb begin
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        shifted[4*column+row] = SBOX[block_byte(state_r, 4*((column+row)%4)+row)];
      end
    end

    for (int index = 0; index < BYTES; index++) begin
      shifted_block[AES_BLOCK_W-1-8*index-:8] = shifted[index];
    end
  end

  // Mix columns
  always_comb begin
    for (int column = 0; column < 4; column++) begin
      for (int row = 0; row < 4; row++) begin
        mixed[4*column+row] = xtime(shifted[4*column+row]) ^ xtime(shifted[4*column+(row+1)%4]) ^
            shifted[4*column+(row+1)%4] ^ shifted[4*column+(row+2)%4] ^ shifted[4*column+(row+3)%4];
      end
    end

    for (int index = 0; index < BYTES; index++) begin
      mixed_block[AES_BLOCK_W-1-8*index-:8] = mixed[index];
    end
  end

  // Sequence the rounds
  always_comb begin
    take_start = i_start && !busy_r;
    last_round = round_r == LAST_ROUND;

    busy_nxt   = busy_r;
    done_nxt   = 1'b0;
    round_nxt  = round_r;
    state_nxt  = state_r;
    key_nxt    = key_r;

    // Run one round and step the key schedule
    if (busy_r) begin
      state_nxt = (last_round ? shifted_block : mixed_block) ^ round_key;
      key_nxt   = round_key;
      round_nxt = round_r + 1'b1;
      if (last_round) begin
        busy_nxt = 1'b0;
        done_nxt = 1'b1;
      end
    end

    // Load a block with the initial round key added
    if (take_start) begin
      busy_nxt  = 1'b1;
      round_nxt = FIRST_ROUND;
      state_nxt = i_block ^ i_key;
      key_nxt   = i_key;
    end

    if (i_abort) begin
      busy_nxt = 1'b0;
      done_nxt = 1'b0;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      round_r <= '0;
    end else begin
      busy_r  <= busy_nxt;
      done_r  <= done_nxt;
      round_r <= round_nxt;
    end
  end

  // Block and round key
  always_ff @(posedge i_clk) begin
    state_r <= state_nxt;
    key_r   <= key_nxt;
  end

  // Outputs
  always_comb begin
    o_busy  = busy_r;
    o_done  = done_r;
    o_block = state_r;
  end

`ifndef SYNTHESIS
  // Start only while idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_abort |-> !busy_r);

  // Round count within 1 to 10 while busy
  a_round_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> round_r >= FIRST_ROUND && round_r <= LAST_ROUND);

  // Round 1 follows a start
  a_first_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_start && !i_abort |=> busy_r && round_r == FIRST_ROUND);

  // Done exactly one cycle after the last round
  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && last_round && !i_abort |=> done_r && !busy_r);

  a_done_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> $past(
      busy_r && last_round && !i_abort
  ));

  // Done is a single-cycle pulse outside busy
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> !busy_r ##1 !done_r);

  // Idle after an abort
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !busy_r && !done_r);

  // Result exactly LATENCY cycles after a start that runs without abort
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_start && !i_abort ##1 !i_abort [* LATENCY - 1] |=> done_r);
`endif

endmodule
