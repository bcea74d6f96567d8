// Link control handshake properties, as proven on the formal harness
module gfl_link_ctrl_formal_checker (
    input logic clk,
    input logic rst_n,
    input logic cfg_link_rst,
    input logic cfg_link_rst_set,
    input logic [19:0] cfg_init_period,
    input logic [19:0] cfg_linkdown_timeout,
    input logic [19:0] cfg_init_guard,
    input logic al_any_locked,
    input logic ex_init_rx_valid,
    input logic [1:0] ex_init_rx_epoch,
    input logic ex_init_rx_echo_valid,
    input logic [1:0] ex_init_rx_echo_epoch,
    input logic ex_init_rx_sender_up,
    input logic lc_link_up,
    input logic [1:0] lc_link_state,
    input logic lc_flush,
    input logic [1:0] lc_epoch,
    input logic [1:0] lc_peer_epoch,
    input logic lc_peer_epoch_valid,
    input logic lc_init_send,
    input logic lc_ev_reinit
);

  localparam int COUNT_W = 21;
  localparam logic [1:0] DOWN = 2'd0;
  localparam logic [1:0] INIT = 2'd1;
  localparam logic [1:0] UP = 2'd2;
  localparam logic [COUNT_W-1:0] DOWN_MAX = 4;

  wire in_down = (lc_link_state == DOWN);
  wire in_init = (lc_link_state == INIT);
  wire in_up = (lc_link_state == UP);

  // REFERENCE OBSERVER
  logic link_rst_q;
  logic [COUNT_W-1:0] init_cycles_q;
  logic [COUNT_W-1:0] up_cycles_q;
  logic [COUNT_W-1:0] unlocked_q;
  logic echo_seen_q;
  logic wait_q;
  logic pending_q;
  logic [COUNT_W-1:0] pending_cycles_q;
  logic [COUNT_W-1:0] since_init_q;
  logic [19:0] init_period_q;

  wire rx_bad = (ex_init_rx_epoch != lc_peer_epoch) || !ex_init_rx_echo_valid ||
      (ex_init_rx_echo_epoch != lc_epoch && ex_init_rx_sender_up);

  // The UP guard is taken to end one cycle late, so that either reading of
  // the first guarded cycle counts as inside it.
  // A cause is held for one cycle before the link goes DOWN, and a cause in
  // that cycle is part of the same re-initialization.
  wire trigger_bad = in_up && ex_init_rx_valid && rx_bad && (up_cycles_q > {1'b0, cfg_init_guard});
  wire trigger_lock = in_up && !al_any_locked && (unlocked_q >= {1'b0, cfg_linkdown_timeout});
  wire trigger = !wait_q && (cfg_link_rst_set || trigger_bad || trigger_lock);

  wire echo_now = in_init && ex_init_rx_valid && ex_init_rx_echo_valid &&
      (ex_init_rx_echo_epoch == lc_epoch) && (init_cycles_q >= {1'b0, cfg_init_guard});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_rst_q       <= 1'b0;
      wait_q           <= 1'b0;
      init_cycles_q    <= '0;
      up_cycles_q      <= '0;
      unlocked_q       <= '0;
      echo_seen_q      <= 1'b0;
      pending_q        <= 1'b0;
      pending_cycles_q <= '0;
      since_init_q     <= '0;
      init_period_q    <= '0;
    end else begin
      link_rst_q <= cfg_link_rst;
      wait_q     <= trigger;

      if (!in_init || trigger) init_cycles_q <= '0;
      else if (init_cycles_q != '1) init_cycles_q <= init_cycles_q + 1'b1;

      if (!in_up || trigger) up_cycles_q <= '0;
      else if (up_cycles_q != '1) up_cycles_q <= up_cycles_q + 1'b1;

      if (!in_up || trigger || al_any_locked) unlocked_q <= '0;
      else if (unlocked_q != '1) unlocked_q <= unlocked_q + 1'b1;

      if (wait_q || in_down) echo_seen_q <= 1'b0;
      else if (echo_now) echo_seen_q <= 1'b1;

      if (trigger) begin
        pending_q <= 1'b1;
        pending_cycles_q <= '0;
      end else if (pending_q && in_init) begin
        pending_q <= 1'b0;
      end else if (cfg_link_rst) begin
        pending_cycles_q <= '0;
      end else if (pending_q && pending_cycles_q != '1) begin
        pending_cycles_q <= pending_cycles_q + 1'b1;
      end

      // A new INIT_PERIOD restarts the bound, because a timer already past a
      // lowered period sends at once rather than within the new period.
      init_period_q <= cfg_init_period;
      if (!in_init || lc_init_send || cfg_init_period != init_period_q) since_init_q <= '0;
      else if (since_init_q != '1) since_init_q <= since_init_q + 1'b1;
    end
  end

  // UP ONLY ON A VALID ECHO
  a_formal_up_echo :
  assert property (@(posedge clk) disable iff (!rst_n) in_up |-> echo_seen_q && lc_peer_epoch_valid);

  a_formal_up_flag :
  assert property (@(posedge clk) disable iff (!rst_n) lc_link_up == in_up && lc_link_state != 2'd3);

  // EVERY CAUSE LEADS TO INIT
  a_formal_trigger_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_q |=> in_down && lc_flush && lc_ev_reinit && !lc_peer_epoch_valid &&
      lc_epoch == $past(lc_epoch) + 2'd1);

  a_formal_pending_not_up :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q && !wait_q |-> !in_up);

  a_formal_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> pending_cycles_q <= DOWN_MAX);

  a_formal_down_flush :
  assert property (@(posedge clk) disable iff (!rst_n) in_down |-> lc_flush);

  // INIT FLITS WHILE IN INIT
  a_formal_init_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_init_q <= {1'b0, (cfg_init_period > init_period_q) ? cfg_init_period : init_period_q} + 21'd4);

endmodule

bind gfl_link_ctrl gfl_link_ctrl_formal_checker u_formal_chk (.*);
