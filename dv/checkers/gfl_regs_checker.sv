// APB response, interrupt and configuration invariants of the register file
module gfl_regs_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] prdata,
    input wire        pready,
    input wire        pslverr,
    input wire        irq,
    input wire [10:0] cfg_window,
    input wire [11:0] cfg_marker_ivl,
    input wire        addr_mapped,
    input wire        reg_read_only,
    input wire [ 3:0] irq_status_q,
    input wire [ 3:0] irq_enable_q,
    input wire [ 3:0] irq_event
);

  `include "gfl_defs.vh"
  `include "gfl_regs.vh"

  wire setup = psel && !penable;

  // RESET
  // Checked without the reset disable, from the second clock edge of a reset,
  // because flops that power up in reset are unknown until the first edge.
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !irq && !pslverr)
  else $error("APB or irq active during reset");

  assert property (@(posedge clk) disable iff (!rst_n) pready |=> pready)
  else $error("wait state inserted");

  // A transfer caught by reset completes in the second cycle after it, and
  // read data and the error flag stay 0 until then.
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> pready)
  else $error("transfer held by reset did not complete");

  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> prdata == 32'd0 && !pslverr)
  else $error("prdata or pslverr set before the first access after reset");

  // APB
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("pslverr outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) setup && !addr_mapped |=> pslverr)
  else $error("unmapped access without pslverr");

  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !pwrite && !addr_mapped |=> prdata == 32'd0)
  else $error("unmapped read returned nonzero data");

  assert property (@(posedge clk) disable iff (!rst_n) setup && pwrite && reg_read_only |=> pslverr)
  else $error("write to a read-only register without pslverr");

  assert property (@(posedge clk) disable iff (!rst_n)
      setup && addr_mapped && !(pwrite && reg_read_only) |=> !pslverr)
  else $error("pslverr on a legal access");

  // INTERRUPTS
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE");

  assert property (@(posedge clk) disable iff (!rst_n) irq_event[GFL_IRQ_LINK_UP] |=> irq_status_q[GFL_IRQ_LINK_UP])
  else $error("link-up event lost");

  assert property (@(posedge clk) disable iff (!rst_n) irq_event[GFL_IRQ_LINK_DOWN] |=> irq_status_q[GFL_IRQ_LINK_DOWN])
  else $error("link-down event lost");

  assert property (@(posedge clk) disable iff (!rst_n) irq_event[GFL_IRQ_LANE] |=> irq_status_q[GFL_IRQ_LANE])
  else $error("lane lock event lost");

  assert property (@(posedge clk) disable iff (!rst_n) irq_event[GFL_IRQ_PROTOCOL] |=> irq_status_q[GFL_IRQ_PROTOCOL])
  else $error("protocol error event lost");

  // CONFIGURATION
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_window >= GFL_WINDOW_MIN && cfg_window <= GFL_RST_WINDOW)
  else $error("cfg_window %0d outside 2 to 1024", cfg_window);

  assert property (@(posedge clk) disable iff (!rst_n) cfg_marker_ivl != 12'd0)
  else $error("cfg_marker_ivl is zero");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({prdata, pready, pslverr, irq}))
  else $error("unknown APB or irq output");

endmodule

bind gfl_regs gfl_regs_checker u_chk (.*);
