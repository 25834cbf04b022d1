// AHB-Lite slave of the host port

module al_ahb_slave
  import al_pkg::*;
#(
    localparam int HADDR_W = 12,
    localparam int REG_ADDR_W = 11,
    localparam int REG_INDEX_W = REG_ADDR_W - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // AHB-Lite
    input  logic               i_hsel,
    input  logic [HADDR_W-1:0] i_haddr,
    input  logic [        1:0] i_htrans,
    input  logic               i_hwrite,
    input  logic [        2:0] i_hsize,
    input  logic [        2:0] i_hburst,
    input  logic [        3:0] i_hprot,
    input  logic [       31:0] i_hwdata,
    input  logic               i_hready,
    output logic [       31:0] o_hrdata,
    output logic               o_hreadyout,
    output logic               o_hresp,

    // Register file
    output logic [REG_INDEX_W-1:0] o_decode_index,
    input  logic                   i_decode_mapped,
    output logic                   o_reg_req,
    output logic                   o_reg_write,
    output logic [REG_INDEX_W-1:0] o_reg_index,
    output logic [           31:0] o_reg_wdata,
    input  logic                   i_reg_wait,
    input  logic                   i_reg_error,
    input  logic [           31:0] i_reg_rdata,
    output logic                   o_err_bad_access,
    output logic                   o_err_buf_owned,

    // Host buffers
    input  logic [         1:0] i_owned,
    output logic                o_buf_wr_en,
    output logic                o_buf_wr_sel,
    output logic [TXBUF_AW-1:0] o_buf_wr_addr,
    output logic [        31:0] o_buf_wr_data,
    output logic                o_buf_rd_en,
    output logic                o_buf_rd_sel,
    output logic [TXBUF_AW-1:0] o_buf_rd_addr,
    input  logic [        31:0] i_buf_rd_data
);

  localparam logic [2:0] SIZE_BYTE = 3'd0;
  localparam logic [2:0] SIZE_HALF = 3'd1;
  localparam logic [2:0] SIZE_WORD = 3'd2;
  localparam int BUF_BIT = 11;
  localparam int SEL_BIT = 10;
  localparam int BYTES = 4;
  localparam logic [1:0] HTRANS_NONSEQ = 2'b10;
  localparam logic [1:0] HTRANS_SEQ = 2'b11;

  typedef enum logic [1:0] {
    PHASE_FIRST,
    PHASE_ERROR,
    PHASE_RMW,
    PHASE_READ
  } phase_e;

  // Address phase
  logic                 ap_active;
  logic                 ap_take;
  logic                 ap_is_buf;
  logic                 ap_misaligned;
  logic                 ap_bad;
  logic                 ap_read_issue;

  // Data phase
  logic                 dp_valid_r;
  logic   [HADDR_W-1:0] dp_addr_r;
  logic                 dp_write_r;
  logic   [        2:0] dp_size_r;
  logic                 dp_bad_r;
  logic                 dp_owned_ap_r;
  logic                 dp_issued_r;
  phase_e               phase_r;
  phase_e               phase_nxt;

  logic                 dp_first;
  logic                 dp_is_buf;
  logic                 dp_sel;
  logic                 dp_owned;
  logic                 buf_ok;
  logic                 buf_word_write;
  logic                 buf_rmw_read;
  logic                 buf_late_read;
  logic                 first_error;
  logic                 reg_waiting;
  logic                 ram_write_now;
  logic   [  BYTES-1:0] strobe;
  logic   [       31:0] merged;
  logic                 unused_ahb;

  // Burst type and protection are not used
  assign unused_ahb = ^{i_hburst, i_hprot};

  assign ap_active = i_hsel && (i_htrans == HTRANS_NONSEQ || i_htrans == HTRANS_SEQ);
  assign ap_take = i_hready && ap_active;
  assign ap_is_buf = i_haddr[BUF_BIT];
  assign o_decode_index = i_haddr[REG_ADDR_W-1:2];

  // Address-phase checks
  always_comb begin
    case (i_hsize)
      SIZE_BYTE: ap_misaligned = 1'b0;
      SIZE_HALF: ap_misaligned = i_haddr[0];
      default:   ap_misaligned = i_haddr[1:0] != 2'b00;
    endcase
    ap_bad = i_hsize > SIZE_WORD || ap_misaligned;
    if (!ap_is_buf && (!i_decode_mapped || (i_hwrite && i_hsize != SIZE_WORD))) begin
      ap_bad = 1'b1;
    end
  end

  // Start a buffer read in its address phase unless the RAM is writing for this data phase
  assign ap_read_issue = i_rst_n && ap_take && ap_is_buf && !i_hwrite && !ap_bad
      && !i_owned[i_haddr[SEL_BIT]] && !(ram_write_now && dp_sel == i_haddr[SEL_BIT]);

  // Capture the address phase, also in reset
  // These flops are left out of reset on purpose. A transfer whose data phase is stalled by this
  // block's reset must survive it and complete afterwards, and i_hready decides when they load.
  always_ff @(posedge i_clk) begin
    if (i_hready) begin
      dp_valid_r <= ap_active;
      dp_addr_r  <= i_haddr;
      dp_write_r <= i_hwrite;
      dp_size_r  <= i_hsize;
      dp_bad_r   <= ap_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_owned_ap_r <= 1'b0;
      dp_issued_r <= 1'b0;
      phase_r <= PHASE_FIRST;
    end else begin
      if (i_hready) begin
        dp_owned_ap_r <= ap_take && ap_is_buf && i_owned[i_haddr[SEL_BIT]];
        dp_issued_r   <= ap_read_issue;
      end
      phase_r <= phase_nxt;
    end
  end

  // Data-phase decisions
  assign dp_first = i_rst_n && dp_valid_r && phase_r == PHASE_FIRST;
  assign dp_is_buf = dp_addr_r[BUF_BIT];
  assign dp_sel = dp_addr_r[SEL_BIT];
  assign dp_owned = dp_owned_ap_r || i_owned[dp_sel];
  assign buf_ok = dp_first && dp_is_buf && !dp_bad_r && !dp_owned;
  assign buf_word_write = buf_ok && dp_write_r && dp_size_r == SIZE_WORD;
  assign buf_rmw_read = buf_ok && dp_write_r && dp_size_r != SIZE_WORD;
  assign buf_late_read = buf_ok && !dp_write_r && !dp_issued_r;

  // A register request stays in PHASE_FIRST while the register file asks for waits, so the
  // access is offered again every cycle and performed in the first cycle without a wait.
  assign o_reg_req = dp_first && !dp_is_buf && !dp_bad_r;
  assign o_reg_write = dp_write_r;
  assign o_reg_index = dp_addr_r[REG_ADDR_W-1:2];
  assign o_reg_wdata = i_hwdata;
  assign reg_waiting = o_reg_req && i_reg_wait;

  assign o_err_bad_access = dp_first && dp_bad_r;
  assign o_err_buf_owned = dp_first && dp_is_buf && !dp_bad_r && dp_owned;
  assign first_error = o_err_bad_access || o_err_buf_owned || (o_reg_req && i_reg_error);

  always_comb begin
    phase_nxt = PHASE_FIRST;
    if (first_error) begin
      phase_nxt = PHASE_ERROR;
    end else if (buf_rmw_read) begin
      phase_nxt = PHASE_RMW;
    end else if (buf_late_read) begin
      phase_nxt = PHASE_READ;
    end
  end

  // Byte lanes of a narrow write
  always_comb begin
    case (dp_size_r)
      SIZE_BYTE: strobe = 4'b0001 << dp_addr_r[1:0];
      SIZE_HALF: strobe = dp_addr_r[1] ? 4'b1100 : 4'b0011;
      default:   strobe = 4'b1111;
    endcase
    for (int i = 0; i < BYTES; i++) begin
      merged[8*i+:8] = strobe[i] ? i_hwdata[8*i+:8] : i_buf_rd_data[8*i+:8];
    end
  end

  // RAM requests, a write of this data phase beside a read for the next
  assign ram_write_now = i_rst_n && (buf_word_write || (dp_valid_r && phase_r == PHASE_RMW));
  assign o_buf_wr_en   = ram_write_now;
  assign o_buf_wr_sel  = dp_sel;
  assign o_buf_wr_addr = dp_addr_r[2+:TXBUF_AW];
  assign o_buf_wr_data = (phase_r == PHASE_RMW) ? merged : i_hwdata;

  always_comb begin
    o_buf_rd_en   = 1'b0;
    o_buf_rd_sel  = dp_sel;
    o_buf_rd_addr = dp_addr_r[2+:TXBUF_AW];
    if (buf_rmw_read || buf_late_read) begin
      o_buf_rd_en = 1'b1;
    end else if (ap_read_issue) begin
      o_buf_rd_en   = 1'b1;
      o_buf_rd_sel  = i_haddr[SEL_BIT];
      o_buf_rd_addr = i_haddr[2+:TXBUF_AW];
    end
  end

  // Response
  always_comb begin
    o_hreadyout = i_rst_n;
    o_hresp = 1'b0;
    o_hrdata = '0;
    if (first_error || buf_rmw_read || buf_late_read || reg_waiting) begin
      o_hreadyout = 1'b0;
    end
    if (i_rst_n && (first_error || (dp_valid_r && phase_r == PHASE_ERROR))) begin
      o_hresp = 1'b1;
    end
    if (o_reg_req && !o_reg_write && !i_reg_error && !i_reg_wait) begin
      o_hrdata = i_reg_rdata;
    end
    if ((buf_ok && !dp_write_r && dp_issued_r)
        || (i_rst_n && dp_valid_r && phase_r == PHASE_READ)) begin
      o_hrdata = i_buf_rd_data;
    end
  end

`ifndef SYNTHESIS
  // Own OKAY wait
  // A low HREADY alone does not bind the master, because it can be the first cycle of an ERROR
  // (this block's own or another slave's) in which the waiting transfer may be cancelled.
  logic okay_wait;
  assign okay_wait = ap_active && !i_hready && dp_valid_r && !o_hreadyout && !o_hresp;

  // Master holds a transfer waited by OKAY
  // One term a property, because the simulator takes a far slower engine for
  // a consequent that joins several $stable terms.
  a_ap_stable_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) okay_wait |=> $stable(i_haddr));
  a_ap_stable_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) okay_wait |=> $stable(i_hwrite));
  a_ap_stable_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) okay_wait |=> $stable(i_hsize));
  a_ap_stable_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) okay_wait |=> ap_active);
  a_wdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dp_valid_r && dp_write_r && !o_hreadyout |=> $stable(
      i_hwdata
  ));

  // Waited data phase holds the bus
  a_hready_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dp_valid_r |-> i_hready == o_hreadyout);

  // Two-cycle ERROR
  a_error_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_hresp && !o_hreadyout |=> o_hresp && o_hreadyout);
  a_error_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hresp && o_hreadyout |-> $past(
      o_hresp && !o_hreadyout
  ));

  // IDLE and BUSY get a zero-wait OKAY
  a_idle_okay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dp_valid_r |-> o_hreadyout && !o_hresp);

  // Register waits are plain OKAY waits on an unchanged request
  a_wait_no_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_waiting |-> !i_reg_error && !o_hresp);
  a_wait_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_waiting |=> o_reg_req && $stable(
      o_reg_index
  ) && $stable(
      o_reg_write
  ));
  a_wait_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_waiting [* REPEAT_PUSH_WAIT] |=> !reg_waiting);

  // Host buffer traffic never reaches an owned buffer
  a_host_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_buf_wr_en |-> !i_owned[o_buf_wr_sel]);

  // Data-phase reads never meet the next address phase
  a_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (buf_rmw_read || buf_late_read) |-> !ap_read_issue && !ram_write_now);

  // Only a read returns data
  a_rdata_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(dp_valid_r && !dp_write_r) |-> o_hrdata == '0);
`endif

endmodule
