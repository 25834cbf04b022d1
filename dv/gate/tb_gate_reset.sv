// Gate-level reset check

`timescale 1ns / 1ps

module tb_gate_reset;

  logic        i_clk = 1'b0;
  logic        i_rst_n = 1'b0;
  logic        i_hsel = 1'b0;
  logic [11:0] i_haddr = '0;
  logic [ 1:0] i_htrans = '0;
  logic        i_hwrite = 1'b0;
  logic [ 2:0] i_hsize = '0;
  logic [ 2:0] i_hburst = '0;
  logic [ 3:0] i_hprot = '0;
  logic [31:0] i_hwdata = '0;
  logic        i_hready = 1'b1;
  logic [31:0] o_hrdata;
  logic        o_hreadyout;
  logic        o_hresp;
  logic        o_irq;
  logic [39:0] o_dac_data;
  logic        o_rmarker;
  logic [ 2:0] o_rmarker_lane;
  logic        o_tx_en;
  logic        o_pa_en;
  logic        o_lo_en;
  logic [39:0] o_time;
  logic        i_poll_valid = 1'b0;
  logic        i_poll_match = 1'b0;
  logic [39:0] i_poll_time = '0;
  logic [11:0] i_poll_cfo = '0;

  `include "gate_reset.svh"

al_uwb_tx u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hsel        (i_hsel),
      .i_haddr       (i_haddr),
      .i_htrans      (i_htrans),
      .i_hwrite      (i_hwrite),
      .i_hsize       (i_hsize),
      .i_hburst      (i_hburst),
      .i_hprot       (i_hprot),
      .i_hwdata      (i_hwdata),
      .i_hready      (i_hready),
      .o_hrdata      (o_hrdata),
      .o_hreadyout   (o_hreadyout),
      .o_hresp       (o_hresp),
      .o_irq         (o_irq),
      .o_dac_data    (o_dac_data),
      .o_rmarker     (o_rmarker),
      .o_rmarker_lane(o_rmarker_lane),
      .o_tx_en       (o_tx_en),
      .o_pa_en       (o_pa_en),
      .o_lo_en       (o_lo_en),
      .o_time        (o_time),
      .i_poll_valid  (i_poll_valid),
      .i_poll_match  (i_poll_match),
      .i_poll_time   (i_poll_time),
      .i_poll_cfo    (i_poll_cfo)
  );

  // Report each output that holds an unknown bit
  task automatic check_outputs(input string phase, input int cycle);
    if ($isunknown(o_hreadyout)) report_unknown("o_hreadyout", phase, cycle);
    if ($isunknown(o_hresp)) report_unknown("o_hresp", phase, cycle);
    if ($isunknown(o_irq)) report_unknown("o_irq", phase, cycle);
    if ($isunknown(o_rmarker)) report_unknown("o_rmarker", phase, cycle);
    if ($isunknown(o_rmarker_lane)) report_unknown("o_rmarker_lane", phase, cycle);
    if ($isunknown(o_tx_en)) report_unknown("o_tx_en", phase, cycle);
    if ($isunknown(o_pa_en)) report_unknown("o_pa_en", phase, cycle);
    if ($isunknown(o_lo_en)) report_unknown("o_lo_en", phase, cycle);
    if ($isunknown(o_dac_data)) report_unknown("o_dac_data", phase, cycle);
    if ($isunknown(o_hrdata)) report_unknown("o_hrdata", phase, cycle);
    if ($isunknown(o_time)) report_unknown("o_time", phase, cycle);
  endtask

endmodule
