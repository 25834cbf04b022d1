// Tag system bench top

module al_sys_tb
  import al_pkg::*;
  import al_rx_pkg::*;
#(
    parameter int HADDR_W = 13
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host bus, transmitter at 0x0000 and receiver at 0x1000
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
    output logic               o_tx_irq,
    output logic               o_rx_irq,

    // ADC bus from the channel model
    input logic                            i_adc_valid,
    input logic [ADC_LANES-1:0][ADC_W-1:0] i_adc_i,
    input logic [ADC_LANES-1:0][ADC_W-1:0] i_adc_q,

    // Transmitter lane bus and enables
    output logic [ LANES-1:0][SAMPLE_W-1:0] o_dac_data,
    output logic                            o_rmarker,
    output logic [LANE_W-1:0]               o_rmarker_lane,
    output logic                            o_tx_en,
    output logic                            o_pa_en,
    output logic                            o_lo_en,

    // Receiver enable and the time that links the two blocks
    output logic              o_rx_en,
    output logic [TIME_W-1:0] o_time,

    // Each block's own AHB-Lite response, observed ahead of the decoder
    output logic [31:0] o_tx_hrdata,
    output logic        o_tx_hreadyout,
    output logic        o_tx_hresp,
    output logic [31:0] o_rx_hrdata,
    output logic        o_rx_hreadyout,
    output logic        o_rx_hresp,

    // Receiver's event port, as the transmitter takes it
    output logic                         o_poll_valid,
    output logic                         o_poll_match,
    output logic        [    TIME_W-1:0] o_poll_time,
    output logic signed [POLL_CFO_W-1:0] o_poll_cfo
);

  localparam int SLAVE_BIT = HADDR_W - 1;
  localparam int SLAVE_ADDR_W = HADDR_W - 1;

  typedef enum logic [1:0] {
    DATA_NONE = 2'b00,
    DATA_TX   = 2'b01,
    DATA_RX   = 2'b10
  } data_owner_e;

  // Slave selects and the shared ready
  logic                         tx_hsel;
  logic                         rx_hsel;
  logic                         hready;
  logic                         phase_taken;
  data_owner_e                  data_owner_r;
  data_owner_e                  data_owner_nxt;

  // Slave responses
  logic        [          31:0] tx_hrdata;
  logic                         tx_hreadyout;
  logic                         tx_hresp;
  logic        [          31:0] rx_hrdata;
  logic                         rx_hreadyout;
  logic                         rx_hresp;

  // Links between the blocks
  logic        [    TIME_W-1:0] system_time;
  logic                         tx_en;
  logic                         poll_valid;
  logic                         poll_match;
  logic        [    TIME_W-1:0] poll_time;
  logic signed [POLL_CFO_W-1:0] poll_cfo;

  // Decode the address phase
  always_comb begin
    tx_hsel = i_hsel && !i_haddr[SLAVE_BIT];
    rx_hsel = i_hsel && i_haddr[SLAVE_BIT];
    data_owner_nxt = data_owner_r;
    if (phase_taken) begin
      if (tx_hsel) begin
        data_owner_nxt = DATA_TX;
      end else if (rx_hsel) begin
        data_owner_nxt = DATA_RX;
      end else begin
        data_owner_nxt = DATA_NONE;
      end
    end
  end

  // Take the master's ready in reset. The owner that the flop holds at power-up may name a
  // slave whose ready is low in reset, and would otherwise stay until reset ends.
  always_comb begin
    phase_taken = i_rst_n ? hready : i_hready;
  end

  // Follow the data phase through reset as well. Both slaves take an address phase in reset
  // and answer it once reset ends, so reset must not hand its data phase to DATA_NONE.
  always_ff @(posedge i_clk) begin
    data_owner_r <= data_owner_nxt;
  end

  // Return the data phase of the slave that owns it
  always_comb begin
    unique case (data_owner_r)
      DATA_TX: begin
        o_hrdata = tx_hrdata;
        hready   = tx_hreadyout;
        o_hresp  = tx_hresp;
      end
      DATA_RX: begin
        o_hrdata = rx_hrdata;
        hready   = rx_hreadyout;
        o_hresp  = rx_hresp;
      end
      default: begin
        o_hrdata = '0;
        hready   = 1'b1;
        o_hresp  = 1'b0;
      end
    endcase
    o_hreadyout = hready;
  end

  al_uwb_tx u_tx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hsel        (tx_hsel),
      .i_haddr       (i_haddr[SLAVE_ADDR_W-1:0]),
      .i_htrans      (i_htrans),
      .i_hwrite      (i_hwrite),
      .i_hsize       (i_hsize),
      .i_hburst      (i_hburst),
      .i_hprot       (i_hprot),
      .i_hwdata      (i_hwdata),
      .i_hready      (hready),
      .o_hrdata      (tx_hrdata),
      .o_hreadyout   (tx_hreadyout),
      .o_hresp       (tx_hresp),
      .o_irq         (o_tx_irq),
      .o_dac_data    (o_dac_data),
      .o_rmarker     (o_rmarker),
      .o_rmarker_lane(o_rmarker_lane),
      .o_tx_en       (tx_en),
      .o_pa_en       (o_pa_en),
      .o_lo_en       (o_lo_en),
      .o_time        (system_time),
      .i_poll_valid  (poll_valid),
      .i_poll_match  (poll_match),
      .i_poll_time   (poll_time),
      .i_poll_cfo    (poll_cfo)
  );

  al_uwb_rx u_rx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hsel      (rx_hsel),
      .i_haddr     (i_haddr[SLAVE_ADDR_W-1:0]),
      .i_htrans    (i_htrans),
      .i_hwrite    (i_hwrite),
      .i_hsize     (i_hsize),
      .i_hburst    (i_hburst),
      .i_hprot     (i_hprot),
      .i_hwdata    (i_hwdata),
      .i_hready    (hready),
      .o_hrdata    (rx_hrdata),
      .o_hreadyout (rx_hreadyout),
      .o_hresp     (rx_hresp),
      .o_irq       (o_rx_irq),
      .i_time      (system_time),
      .i_tx_en     (tx_en),
      .i_adc_valid (i_adc_valid),
      .i_adc_i     (i_adc_i),
      .i_adc_q     (i_adc_q),
      .o_rx_en     (o_rx_en),
      .o_poll_valid(poll_valid),
      .o_poll_match(poll_match),
      .o_poll_time (poll_time),
      .o_poll_cfo  (poll_cfo)
  );

  // Observed links
  always_comb begin
    o_tx_en        = tx_en;
    o_time         = system_time;
    o_tx_hrdata    = tx_hrdata;
    o_tx_hreadyout = tx_hreadyout;
    o_tx_hresp     = tx_hresp;
    o_rx_hrdata    = rx_hrdata;
    o_rx_hreadyout = rx_hreadyout;
    o_rx_hresp     = rx_hresp;
    o_poll_valid   = poll_valid;
    o_poll_match   = poll_match;
    o_poll_time    = poll_time;
    o_poll_cfo     = poll_cfo;
  end

`ifndef SYNTHESIS
  // One slave owns a data phase at a time
  a_owner_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(data_owner_r));

  // The master returns the ready of the slave that owns the data phase
  a_ready_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hready == hready);

  // A stalled data phase keeps its owner
  a_owner_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hready |=> $stable(data_owner_r));

  // The event port reads 0 outside an event
  a_poll_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !poll_valid |-> !poll_match && poll_time == '0 && poll_cfo == '0);

  // The transmitter has priority, so the receive AFE is never on in the cycle after tx_en
  a_rx_yields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_en |=> !o_rx_en);

  // Keep the reset of the last three cycles, the time load of the last two and the last time.
  // The history is kept in registers, because the simulator takes a far slower engine for a
  // $past of more than one cycle.
  logic [       2:0] reset_history_r;
  logic [       1:0] load_history_r;
  logic [TIME_W-1:0] time_before_r;

  always_ff @(posedge i_clk) begin
    reset_history_r <= {reset_history_r[1:0], i_rst_n};
    load_history_r  <= {load_history_r[0], u_tx.time_load};
    time_before_r   <= system_time;
  end

  // The shared time advances by one cycle's units between loads
  a_time_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reset_history_r == 3'b111 && !load_history_r[1] |-> system_time == time_before_r + TIME_W'(UNITS_PER_CYCLE));
`endif

endmodule
