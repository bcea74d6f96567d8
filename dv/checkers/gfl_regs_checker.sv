// APB response, interrupt and configuration invariants of the register file and its events block
module gfl_regs_checker #(
    parameter int NUM_LANES = 8,
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32,
    parameter int WINDOW_W = 11,
    parameter int MARKER_IVL_W = 12,
    parameter int EVENT_COUNT_W = 2,
    parameter int IRQ_W = 8
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     psel,
    input wire                     penable,
    input wire                     pwrite,
    input wire [       ADDR_W-1:0] paddr,
    input wire [       DATA_W-1:0] pwdata,
    input wire [       DATA_W-1:0] prdata,
    input wire                     pready,
    input wire                     pslverr,
    input wire                     irq,
    input wire [     WINDOW_W-1:0] cfg_window,
    input wire [ MARKER_IVL_W-1:0] cfg_marker_ivl,
    input wire [    NUM_LANES-1:0] cfg_lane_rst,
    input wire                     addr_mapped,
    input wire                     reg_read_only,
    input wire [    NUM_LANES-1:0] sts_lane_locked,
    input wire [    NUM_LANES-1:0] sts_lane_healthy,
    input wire [    NUM_LANES-1:0] ev_lane_uncorr,
    input wire                     ev_link_up,
    input wire                     ev_link_down,
    input wire                     ev_ack_err,
    input wire [EVENT_COUNT_W-1:0] ev_seq_err,
    input wire                     ev_ack_timeout,
    input wire                     ev_nak_drop,
    input wire [EVENT_COUNT_W-1:0] ev_crc_err,
    input wire [        IRQ_W-1:0] irq_status_q,
    input wire [        IRQ_W-1:0] irq_enable_q,
    input wire [  3*NUM_LANES-1:0] lane_irq_status_q,
    input wire [  3*NUM_LANES-1:0] lane_irq_enable_q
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

  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> prdata == '0 && !pslverr)
  else $error("prdata or pslverr set before the first access after reset");

  // APB
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else $error("pslverr outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) setup && !addr_mapped |=> pslverr)
  else $error("unmapped access without pslverr");

  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !pwrite && !addr_mapped |=> prdata == '0)
  else $error("unmapped read returned nonzero data");

  assert property (@(posedge clk) disable iff (!rst_n) setup && pwrite && reg_read_only |=> pslverr)
  else $error("write to a read-only register without pslverr");

  assert property (@(posedge clk) disable iff (!rst_n)
      setup && addr_mapped && !(pwrite && reg_read_only) |=> !pslverr)
  else $error("pslverr on a legal access");

  // INTERRUPT CAUSES
  // Worked out here from the event ports and the lane status inputs. The lane
  // causes are packed as the register keeps them, gained, lost and health
  // changed, NUM_LANES bits each.
  localparam int LANE_IRQ_N = 3 * NUM_LANES;

  logic [NUM_LANES-1:0] locked_last;
  logic [NUM_LANES-1:0] healthy_last;
  logic [IRQ_W-1:0] cause;
  logic [LANE_IRQ_N-1:0] lane_cause;
  logic [LANE_IRQ_N-1:0] lane_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_last  <= '0;
      healthy_last <= '0;
    end else begin
      locked_last  <= sts_lane_locked;
      healthy_last <= sts_lane_healthy;
    end
  end

  always_comb begin
    cause = '0;
    cause[GFL_IRQ_LINK_UP] = ev_link_up;
    cause[GFL_IRQ_LINK_DOWN] = ev_link_down;
    cause[GFL_IRQ_PROTOCOL] = ev_ack_err || ev_seq_err != '0;
    cause[GFL_IRQ_ACK_TIMEOUT] = ev_ack_timeout;
    cause[GFL_IRQ_NAK_DROP] = ev_nak_drop;
    cause[GFL_IRQ_CRC_ERR] = ev_crc_err != '0;
    cause[GFL_IRQ_UNCORR] = (ev_lane_uncorr & ~cfg_lane_rst) != '0;
    lane_cause = {
      sts_lane_healthy ^ healthy_last,
      ~sts_lane_locked & locked_last,
      sts_lane_locked & ~locked_last
    };
    lane_wdata = {
      pwdata[GFL_LANE_IRQ_HEALTH_LSB+:NUM_LANES],
      pwdata[GFL_LANE_IRQ_LOCK_LOST_LSB+:NUM_LANES],
      pwdata[GFL_LANE_IRQ_LOCK_GAINED_LSB+:NUM_LANES]
    };
  end

  wire [ADDR_W-1:0] word = {paddr[ADDR_W-1:2], 2'b00};
  wire write = psel && penable && pready && pwrite;
  wire [IRQ_W-1:0] irq_clear = (write && word == GFL_REG_IRQ_STATUS) ? pwdata[IRQ_W-1:0] : '0;
  wire [LANE_IRQ_N-1:0] lane_clear = (write && word == GFL_REG_LANE_IRQ_STATUS) ? lane_wdata : '0;
  wire lane_pending = (lane_irq_status_q & lane_irq_enable_q) != '0;

  // IRQ_STATUS
  // Every bit but 2 is set by its cause, cleared by a W1C write only without a
  // cause in the same cycle, and otherwise holds.
  for (genvar b = 0; b < IRQ_W; b++) begin : g_irq_bit
    if (b != GFL_IRQ_LANE) begin : g_cause
      a_irq_cause_sets :
      assert property (@(posedge clk) disable iff (!rst_n) cause[b] |=> irq_status_q[b])
      else $error("IRQ_STATUS bit %0d not set by its cause", b);

      a_irq_w1c_clears :
      assert property (@(posedge clk) disable iff (!rst_n) irq_clear[b] && !cause[b] |=> !irq_status_q[b])
      else $error("IRQ_STATUS bit %0d not cleared by a W1C write", b);

      a_irq_holds :
      assert property (@(posedge clk) disable iff (!rst_n)
          !irq_clear[b] && !cause[b] |=> irq_status_q[b] == $past(
          irq_status_q[b]
      ))
      else $error("IRQ_STATUS bit %0d changed with no cause and no W1C write", b);
    end
  end

  a_irq_lane_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq_status_q[GFL_IRQ_LANE] == lane_pending)
  else $error("IRQ_STATUS bit 2 differs from LANE_IRQ_STATUS & LANE_IRQ_ENABLE");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ((irq_status_q & irq_enable_q) != '0))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE");

  // LANE_IRQ_STATUS
  for (genvar b = 0; b < LANE_IRQ_N; b++) begin : g_lane_bit
    a_lane_cause_sets :
    assert property (@(posedge clk) disable iff (!rst_n) lane_cause[b] |=> lane_irq_status_q[b])
    else $error("LANE_IRQ_STATUS field bit %0d not set by its cause", b);

    a_lane_w1c_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_clear[b] && !lane_cause[b] |=> !lane_irq_status_q[b])
    else $error("LANE_IRQ_STATUS field bit %0d not cleared by a W1C write", b);

    a_lane_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        !lane_clear[b] && !lane_cause[b] |=> lane_irq_status_q[b] == $past(
        lane_irq_status_q[b]
    ))
    else $error("LANE_IRQ_STATUS field bit %0d changed with no cause and no W1C write", b);
  end

  // A read of either lane register returns the fields at bits 0, 8 and 16,
  // and 0 in the bits of missing lanes.
  function automatic logic [DATA_W-1:0] lane_word(logic [LANE_IRQ_N-1:0] fields);
    lane_word = '0;
    lane_word[GFL_LANE_IRQ_LOCK_GAINED_LSB+:NUM_LANES] = fields[0+:NUM_LANES];
    lane_word[GFL_LANE_IRQ_LOCK_LOST_LSB+:NUM_LANES] = fields[NUM_LANES+:NUM_LANES];
    lane_word[GFL_LANE_IRQ_HEALTH_LSB+:NUM_LANES] = fields[2*NUM_LANES+:NUM_LANES];
  endfunction

  a_lane_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !pwrite && word == GFL_REG_LANE_IRQ_STATUS |=> prdata == lane_word(
      $past(lane_irq_status_q)
  ))
  else $error("LANE_IRQ_STATUS read 0x%08h", prdata);

  a_lane_enable_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup && !pwrite && word == GFL_REG_LANE_IRQ_ENABLE |=> prdata == lane_word(
      $past(lane_irq_enable_q)
  ))
  else $error("LANE_IRQ_ENABLE read 0x%08h", prdata);

  // CONFIGURATION
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_window >= GFL_WINDOW_MIN && cfg_window <= GFL_RST_WINDOW)
  else $error("cfg_window %0d outside 2 to 1024", cfg_window);

  assert property (@(posedge clk) disable iff (!rst_n) cfg_marker_ivl != '0)
  else $error("cfg_marker_ivl is zero");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({prdata, pready, pslverr, irq}))
  else $error("unknown APB or irq output");

endmodule

// The interrupt registers are held in the events block
bind gfl_regs gfl_regs_checker #(
    .NUM_LANES(NUM_LANES),
    .ADDR_W(GFL_APB_ADDR_W),
    .DATA_W(GFL_APB_DATA_W),
    .WINDOW_W(GFL_WINDOW_W),
    .MARKER_IVL_W(GFL_MARKER_IVL_W),
    .EVENT_COUNT_W(GFL_EVENT_COUNT_W),
    .IRQ_W(GFL_IRQ_W)
) u_chk (
    .irq_status_q(u_events.irq_status_q),
    .irq_enable_q(u_events.irq_enable_q),
    .lane_irq_status_q(u_events.lane_irq_status_q),
    .lane_irq_enable_q(u_events.lane_irq_enable_q),
    .*
);
