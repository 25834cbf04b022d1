// Interrupt and error registers

module al_irq_bank #(
    parameter int IRQ_W = 1,
    parameter int ERR_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register writes in the data phase
    input logic             i_status_write,
    input logic             i_enable_write,
    input logic             i_error_write,
    input logic [IRQ_W-1:0] i_irq_wdata,
    input logic [ERR_W-1:0] i_error_wdata,

    // Events of this cycle
    input logic [IRQ_W-1:0] i_irq_set,
    input logic [ERR_W-1:0] i_error_set,

    output logic [IRQ_W-1:0] o_irq_status,
    output logic [IRQ_W-1:0] o_irq_enable,
    output logic [ERR_W-1:0] o_error,
    output logic             o_irq
);

  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic [ERR_W-1:0] error_r;
  logic [ERR_W-1:0] error_nxt;
  logic             irq_r;

  // Clear on a written one, set wins over clear
  always_comb begin
    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    error_nxt = error_r;
    if (i_status_write) begin
      irq_status_nxt = irq_status_r & ~i_irq_wdata;
    end
    if (i_enable_write) begin
      irq_enable_nxt = i_irq_wdata;
    end
    if (i_error_write) begin
      error_nxt = error_r & ~i_error_wdata;
    end
    irq_status_nxt = irq_status_nxt | i_irq_set;
    error_nxt = error_nxt | i_error_set;
  end

  // Register update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      error_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      error_r <= error_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  assign o_irq_status = irq_status_r;
  assign o_irq_enable = irq_enable_r;
  assign o_error = error_r;
  assign o_irq = irq_r;

`ifndef SYNTHESIS
  // Interrupt follows its sources
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  // An event sets its bit, even beside a clear
  a_status_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (irq_status_nxt & i_irq_set) == i_irq_set);
  a_error_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (error_nxt & i_error_set) == i_error_set);

  // A bit falls only on a written one
  a_status_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (irq_status_r & ~irq_status_nxt & ~({IRQ_W{i_status_write}} & i_irq_wdata)) == '0);
  a_error_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (error_r & ~error_nxt & ~({ERR_W{i_error_write}} & i_error_wdata)) == '0);

  // A bit rises only on its event
  a_status_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (~irq_status_r & irq_status_nxt & ~i_irq_set) == '0);
  a_error_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (~error_r & error_nxt & ~i_error_set) == '0);
`endif

endmodule
