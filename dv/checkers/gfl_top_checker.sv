module gfl_top_checker #(
    parameter integer NUM_LANES = 8
) (
    input wire clk,
    input wire rst_n,
    input wire s_axis_tvalid,
    input wire s_axis_tready,
    input wire [1919:0] s_axis_tdata,
    input wire [1:0] s_axis_tuser,
    input wire m_axis_tvalid,
    input wire m_axis_tready,
    input wire [1919:0] m_axis_tdata,
    input wire [1:0] m_axis_tuser,
    input wire [NUM_LANES*160-1:0] pma_tx_data,
    input wire [NUM_LANES-1:0] pma_tx_strobe,
    input wire [NUM_LANES*160-1:0] pma_rx_data,
    input wire [NUM_LANES-1:0] pma_rx_valid,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [31:0] prdata,
    input wire pready,
    input wire pslverr,
    input wire irq,
    input wire cfg_link_rst,
    input wire lc_link_up
);

  // OUTPUTS IN RESET
  // Checked from the second edge of a reset on, because flops that start
  // from random values at time zero see no falling edge of rst_n.
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready)
  else $error("pready high in reset");

  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !irq)
  else $error("irq high in reset");

  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> pma_tx_data == '0)
  else $error("pma_tx_data not zero in reset");

  // RX STREAM
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("m_axis_tvalid withdrawn before tready");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> $stable(m_axis_tdata) && $stable(m_axis_tuser))
  else $error("m_axis beat changed before tready");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tuser == 2'b01 || m_axis_tuser == 2'b11)
  else $error("m_axis_tuser %b is not 01 or 11", m_axis_tuser);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid))
  else $error("m_axis_tvalid unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> !$isunknown(m_axis_tdata) && !$isunknown(m_axis_tuser))
  else $error("m_axis beat unknown");

  // No new RX beat is offered while the link is not UP or in a link soft
  // reset, and TX beats are refused in a link soft reset from the cycle
  // after the register write.
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_link_rst || !lc_link_up) && !m_axis_tvalid |=> !m_axis_tvalid)
  else $error("m_axis_tvalid rose while the link was not UP or in a link soft reset");

  assert property (@(posedge clk) disable iff (!rst_n) cfg_link_rst |-> !s_axis_tready)
  else $error("s_axis_tready high in a link soft reset");

  // TX STREAM
  // The testbench source must hold its beat, and tready is never unknown.
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(s_axis_tdata) && $stable(s_axis_tuser))
  else $error("s_axis beat changed before tready");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tready))
  else $error("s_axis_tready unknown");

  // APB
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by access phase");

  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(paddr) && $stable(pwrite) && $stable(pwdata))
  else $error("APB request changed during wait");

  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(paddr) && $stable(pwrite))
  else $error("APB address changed between setup and access");

  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready |-> !$isunknown(pslverr) && (pwrite || !$isunknown(prdata)))
  else $error("APB response unknown");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pready) && !$isunknown(irq))
  else $error("pready or irq unknown");

  // CLIENT COVER
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && s_axis_tready && s_axis_tuser == 2'b11);
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && s_axis_tready && s_axis_tuser == 2'b01);
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && s_axis_tready && s_axis_tuser == 2'b10);
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && s_axis_tready && s_axis_tuser == 2'b00);
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready && m_axis_tuser == 2'b01);
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready && m_axis_tuser == 2'b11);

  // PMA
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pma_tx_data))
  else $error("pma_tx_data unknown");
endmodule

bind gfl_top gfl_top_checker #(.NUM_LANES(NUM_LANES)) u_chk (.*);
