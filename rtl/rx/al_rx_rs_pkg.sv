// GF(64) arithmetic of the RS decoder

package al_rx_rs_pkg;

  import al_pkg::*;

  typedef logic [RS_SYM_W-1:0] gf_t;

  localparam int RS_T = RS_PARITY / 2;
  localparam int RS_N_MAX = RS_K + RS_PARITY;
  localparam int GF_ORDER = (1 << RS_SYM_W) - 1;
  localparam int POS_W = $clog2(RS_N_MAX);
  localparam int LEN_W = $clog2(RS_PARITY + 1);
  localparam int COUNT_W = $clog2(RS_T + 1);
  localparam int BLOCK_K_W = $clog2(RS_K + 1);
  localparam gf_t GF_POLY_LOW = 6'b000011;
  localparam gf_t GF_ONE = gf_t'(1);
  localparam gf_t GF_ALPHA = gf_t'(2);

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BLOCK_K_W-1:0] block_k_t;

  // Syndromes S_1 .. S_8 in elements 0 .. 7
  typedef gf_t [RS_PARITY-1:0] syndromes_t;

  // Locator to degree 4 and evaluator to degree 3, low coefficient first
  typedef gf_t [RS_T:0] locator_t;
  typedef gf_t [RS_T-1:0] evaluator_t;

  // Corrections of one block, each slot a position and its error value
  typedef struct packed {
    logic            fail;
    count_t          count;
    logic [RS_T-1:0] hit;
    pos_t [RS_T-1:0] pos;
    gf_t [RS_T-1:0]  value;
  } rs_fix_t;

  // Multiply with x^6+x+1
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t acc;
    gf_t shifted;
    acc = '0;
    shifted = a;
    for (int i = 0; i < RS_SYM_W; i++) begin
      if (b[i]) acc = acc ^ shifted;
      shifted = shifted[RS_SYM_W-1] ? ({shifted[RS_SYM_W-2:0], 1'b0} ^ GF_POLY_LOW) :
          {shifted[RS_SYM_W-2:0], 1'b0};
    end
    return acc;
  endfunction

  // Power of alpha, exponent taken mod 63
  function automatic gf_t gf_alpha_pow(int exponent);
    gf_t value;
    int  reduced;
    reduced = exponent % GF_ORDER;
    if (reduced < 0) reduced = reduced + GF_ORDER;
    value = GF_ONE;
    for (int i = 0; i < reduced; i++) value = gf_mul(value, GF_ALPHA);
    return value;
  endfunction

  // Inverse table, zero mapped to zero
  function automatic gf_t [GF_ORDER:0] gf_inv_table();
    gf_t [GF_ORDER:0] table_out;
    table_out = '0;
    for (int a = 1; a <= GF_ORDER; a++) begin
      for (int b = 1; b <= GF_ORDER; b++) begin
        if (gf_mul(gf_t'(a), gf_t'(b)) == GF_ONE) table_out[a] = gf_t'(b);
      end
    end
    return table_out;
  endfunction

  localparam gf_t [GF_ORDER:0] GF_INV = gf_inv_table();

endpackage
