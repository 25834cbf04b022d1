// Receiver gate-level reset check

`timescale 1ns / 1ps

module tb_gate_reset_rx;

  localparam int TIME_W = 40;
  localparam int ADC_BUS_W = 30;
  localparam int UNITS_PER_CYCLE = 80;

  logic                 i_clk = 1'b0;
  logic                 i_rst_n = 1'b0;
  logic                 i_hsel = 1'b0;
  logic [         11:0] i_haddr = '0;
  logic [          1:0] i_htrans = '0;
  logic                 i_hwrite = 1'b0;
  logic [          2:0] i_hsize = '0;
  logic [          2:0] i_hburst = '0;
  logic [          3:0] i_hprot = '0;
  logic [         31:0] i_hwdata = '0;
  logic                 i_hready = 1'b1;
  logic [         31:0] o_hrdata;
  logic                 o_hreadyout;
  logic                 o_hresp;
  logic                 o_irq;
  logic [   TIME_W-1:0] i_time = '0;
  logic                 i_tx_en = 1'b0;
  logic                 i_adc_valid = 1'b0;
  logic [ADC_BUS_W-1:0] i_adc_i = '0;
  logic [ADC_BUS_W-1:0] i_adc_q = '0;
  logic                 o_rx_en;
  logic                 o_poll_valid;
  logic                 o_poll_match;
  logic [   TIME_W-1:0] o_poll_time;
  logic [         11:0] o_poll_cfo;

  `include "gate_reset.svh"

al_uwb_rx u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hsel      (i_hsel),
      .i_haddr     (i_haddr),
      .i_htrans    (i_htrans),
      .i_hwrite    (i_hwrite),
      .i_hsize     (i_hsize),
      .i_hburst    (i_hburst),
      .i_hprot     (i_hprot),
      .i_hwdata    (i_hwdata),
      .i_hready    (i_hready),
      .o_hrdata    (o_hrdata),
      .o_hreadyout (o_hreadyout),
      .o_hresp     (o_hresp),
      .o_irq       (o_irq),
      .i_time      (i_time),
      .i_tx_en     (i_tx_en),
      .i_adc_valid (i_adc_valid),
      .i_adc_i     (i_adc_i),
      .i_adc_q     (i_adc_q),
      .o_rx_en     (o_rx_en),
      .o_poll_valid(o_poll_valid),
      .o_poll_match(o_poll_match),
      .o_poll_time (o_poll_time),
      .o_poll_cfo  (o_poll_cfo)
  );

  // Advance the system time as the time base does
  always @(posedge i_clk) i_time <= i_time + TIME_W'(UNITS_PER_CYCLE);

  // Report each output that holds an unknown bit
  task automatic check_outputs(input string phase, input int cycle);
    if ($isunknown(o_hreadyout)) report_unknown("o_hreadyout", phase, cycle);
    if ($isunknown(o_hresp)) report_unknown("o_hresp", phase, cycle);
    if ($isunknown(o_irq)) report_unknown("o_irq", phase, cycle);
    if ($isunknown(o_rx_en)) report_unknown("o_rx_en", phase, cycle);
    if ($isunknown(o_hrdata)) report_unknown("o_hrdata", phase, cycle);
    if ($isunknown(o_poll_valid)) report_unknown("o_poll_valid", phase, cycle);
    if ($isunknown(o_poll_match)) report_unknown("o_poll_match", phase, cycle);
    if ($isunknown(o_poll_time)) report_unknown("o_poll_time", phase, cycle);
    if ($isunknown(o_poll_cfo)) report_unknown("o_poll_cfo", phase, cycle);
  endtask

endmodule
