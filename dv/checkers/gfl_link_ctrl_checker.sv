// Link control state, flush and epoch invariants
module gfl_link_ctrl_checker (
    input wire       clk,
    input wire       rst_n,
    input wire       cfg_link_rst,
    input wire       lc_link_up,
    input wire [1:0] lc_link_state,
    input wire       lc_flush,
    input wire       lc_reinit_next,
    input wire       flush_q,
    input wire [1:0] lc_epoch,
    input wire       lc_peer_epoch_valid,
    input wire       lc_init_send,
    input wire       lc_init_sender_up,
    input wire       lc_status_send,
    input wire [15:0] lc_status_num,
    input wire       lc_lanes_idle,
    input wire       al_any_locked,
    input wire       lc_ev_link_up,
    input wire       lc_ev_link_down,
    input wire       lc_ev_reinit,
    input wire [19:0] cfg_init_guard,
    input wire       rx_guard_done_q
);

  `include "gfl_defs.vh"

  // STATE
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_link_state == GFL_LINK_DOWN || lc_link_state == GFL_LINK_INIT ||
      lc_link_state == GFL_LINK_UP)
  else $error("illegal link state %0d", lc_link_state);

  assert property (@(posedge clk) disable iff (!rst_n) lc_link_up == (lc_link_state == GFL_LINK_UP))
  else $error("lc_link_up outside UP");

  assert property (@(posedge clk) disable iff (!rst_n) lc_init_sender_up == lc_link_up)
  else $error("INIT sender-up flag differs from the link state");

  assert property (@(posedge clk) disable iff (!rst_n) lc_link_up |-> lc_peer_epoch_valid)
  else $error("UP without a stored peer epoch");

  // FLUSH
  // The flush starts one cycle after the bit rises, announced on lc_reinit_next
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cfg_link_rst
  ) |-> lc_reinit_next || lc_flush)
  else $error("link soft reset not announced");

  assert property (@(posedge clk) disable iff (!rst_n) cfg_link_rst && $past(
      cfg_link_rst
  ) |-> lc_flush)
  else $error("link soft reset without flush");

  assert property (@(posedge clk) disable iff (!rst_n) lc_reinit_next |=> lc_ev_reinit && !lc_reinit_next)
  else $error("announced re-initialization did not follow");

  assert property (@(posedge clk) disable iff (!rst_n) lc_ev_reinit |-> $past(lc_reinit_next))
  else $error("re-initialization without notice");

  assert property (@(posedge clk) disable iff (!rst_n) lc_reinit_next |=> lc_link_state == $past(
      lc_link_state
  ) || lc_link_state == GFL_LINK_DOWN)
  else $error("link state moved during the notice cycle");

  assert property (@(posedge clk) disable iff (!rst_n) flush_q == (lc_link_state == GFL_LINK_DOWN))
  else $error("flush and DOWN differ");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(lc_flush) |=> lc_flush)
  else $error("flush shorter than two cycles");

  // EPOCH
  assert property (@(posedge clk) disable iff (!rst_n) (lc_epoch != $past(
      lc_epoch
  )) |-> lc_ev_reinit)
  else $error("epoch changed outside a re-initialization");

  assert property (@(posedge clk) disable iff (!rst_n) lc_ev_reinit |-> lc_epoch == $past(
      lc_epoch
  ) + 2'd1 && lc_flush && !lc_peer_epoch_valid)
  else $error("re-initialization did not step the epoch and flush");

  // EVENTS
  assert property (@(posedge clk) disable iff (!rst_n) lc_ev_link_up |-> lc_link_up && $past(
      lc_link_state
  ) == GFL_LINK_INIT)
  else $error("link-up event without an INIT to UP step");

  assert property (@(posedge clk) disable iff (!rst_n) lc_ev_link_down |-> lc_ev_reinit && $past(
      lc_link_up
  ))
  else $error("link-down event without leaving UP");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(lc_link_up) |-> lc_ev_link_down)
  else $error("left UP without a link-down event");

  // CONTROL FLITS
  assert property (@(posedge clk) disable iff (!rst_n) lc_init_send |-> !flush_q)
  else $error("INIT requested while flushing");

  assert property (@(posedge clk) disable iff (!rst_n) lc_status_send |-> !flush_q)
  else $error("STATUS requested while flushing");

  // Out of UP our mark and ack are the flushed ones, so no STATUS leaves
  assert property (@(posedge clk) disable iff (!rst_n) lc_status_send |-> lc_link_up)
  else $error("STATUS requested outside UP");

  // RX INIT GUARD
  // Cycles in INIT since rst_n or the last re-initialization. The guard ends
  // in the cycle after this count first reaches INIT_GUARD, which may be
  // written meanwhile.
  logic [20:0] init_cycles;
  logic        guard_reached;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cycles   <= '0;
      guard_reached <= 1'b0;
    end else if (lc_link_state != GFL_LINK_INIT || lc_reinit_next) begin
      init_cycles   <= '0;
      guard_reached <= 1'b0;
    end else begin
      init_cycles   <= (init_cycles == '1) ? init_cycles : init_cycles + 21'd1;
      guard_reached <= guard_reached || init_cycles >= {1'b0, cfg_init_guard};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      lc_link_state == GFL_LINK_INIT |-> rx_guard_done_q == guard_reached)
  else $error("RX INIT guard %s after %0d cycles in INIT, INIT_GUARD %0d",
              rx_guard_done_q ? "ended" : "still running", init_cycles, cfg_init_guard);

  // STATUS NUMBERS
  // The first STATUS after entering UP is 0 and each later one adds one
  logic [15:0] status_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_expected <= '0;
    end else if (!lc_link_up) begin
      status_expected <= '0;
    end else if (lc_status_send) begin
      status_expected <= status_expected + 16'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) lc_status_send |-> lc_status_num == status_expected)
  else $error("STATUS number %0d where %0d is next", lc_status_num, status_expected);

  // IDLE LANES
  // lc_lanes_idle is high once the INIT_GUARD + 1 cycles before this one
  // had no RX lane locked.
  logic [20:0] unlocked_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlocked_cycles <= '0;
    end else if (al_any_locked) begin
      unlocked_cycles <= '0;
    end else if (unlocked_cycles != '1) begin
      unlocked_cycles <= unlocked_cycles + 21'd1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      lc_lanes_idle == (unlocked_cycles >= {1'b0, cfg_init_guard} + 21'd1))
  else $error("lanes idle flag %0d after %0d cycles without a locked lane, INIT_GUARD %0d",
              lc_lanes_idle, unlocked_cycles, cfg_init_guard);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {lc_link_state, lc_flush, lc_epoch, lc_init_send, lc_status_send, lc_lanes_idle}
  ))
  else $error("unknown link control output");

endmodule

bind gfl_link_ctrl gfl_link_ctrl_checker u_chk (.*);
