// Link control proof harness with 4-bit timers
module gfl_link_ctrl_formal (
    input wire clk,
    input wire rst_n,
    input wire cfg_link_rst,
    input wire cfg_link_rst_set,
    input wire [3:0] cfg_init_period,
    input wire [3:0] cfg_status_period,
    input wire [3:0] cfg_linkdown_timeout,
    input wire [3:0] cfg_init_guard,
    input wire al_any_locked,
    input wire [7:0] ex_local_locked,
    input wire [7:0] ex_local_healthy,
    input wire ex_init_rx_valid,
    input wire [1:0] ex_init_rx_epoch,
    input wire ex_init_rx_echo_valid,
    input wire [1:0] ex_init_rx_echo_epoch,
    input wire ex_init_rx_sender_up
);

  `include "gfl_defs.vh"

  localparam integer COUNT_W = GFL_TIMER_W + 1;
  localparam [COUNT_W-1:0] COUNT_FULL = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] DOWN_MAX = 4;  // cycles from a cause, or the end of a soft reset, to INIT

  wire lc_link_up;
  wire [1:0] lc_link_state;
  wire lc_flush;
  wire [1:0] lc_epoch;
  wire [1:0] lc_peer_epoch;
  wire lc_peer_epoch_valid;
  wire lc_init_send;
  wire lc_init_echo_valid;
  wire [1:0] lc_init_echo_epoch;
  wire lc_init_sender_up;
  wire lc_status_send;
  wire [GFL_STATUS_NUM_W-1:0] lc_status_num;
  wire lc_lanes_idle;
  wire lc_ev_link_up;
  wire lc_ev_link_down;
  wire lc_ev_reinit;
  wire lc_reinit_next;

  gfl_link_ctrl u_link_ctrl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_link_rst         (cfg_link_rst),
      .cfg_link_rst_set     (cfg_link_rst_set),
      .cfg_init_period      (cfg_init_period),
      .cfg_status_period    (cfg_status_period),
      .cfg_linkdown_timeout (cfg_linkdown_timeout),
      .cfg_init_guard       (cfg_init_guard),
      .al_any_locked        (al_any_locked),
      .ex_local_locked      (ex_local_locked),
      .ex_local_healthy     (ex_local_healthy),
      .ex_init_rx_valid     (ex_init_rx_valid),
      .ex_init_rx_epoch     (ex_init_rx_epoch),
      .ex_init_rx_echo_valid(ex_init_rx_echo_valid),
      .ex_init_rx_echo_epoch(ex_init_rx_echo_epoch),
      .ex_init_rx_sender_up (ex_init_rx_sender_up),
      .lc_link_up           (lc_link_up),
      .lc_link_state        (lc_link_state),
      .lc_flush             (lc_flush),
      .lc_epoch             (lc_epoch),
      .lc_peer_epoch        (lc_peer_epoch),
      .lc_peer_epoch_valid  (lc_peer_epoch_valid),
      .lc_init_send         (lc_init_send),
      .lc_init_echo_valid   (lc_init_echo_valid),
      .lc_init_echo_epoch   (lc_init_echo_epoch),
      .lc_init_sender_up    (lc_init_sender_up),
      .lc_status_send       (lc_status_send),
      .lc_status_num        (lc_status_num),
      .lc_lanes_idle        (lc_lanes_idle),
      .lc_ev_link_up        (lc_ev_link_up),
      .lc_ev_link_down      (lc_ev_link_down),
      .lc_ev_reinit         (lc_ev_reinit),
      .lc_reinit_next       (lc_reinit_next)
  );

`ifdef FORMAL

  reg started_q;
  reg [3:0] init_period_q;
  reg [3:0] status_period_q;
  reg [3:0] linkdown_timeout_q;
  reg [3:0] init_guard_q;
  reg rst_level_q;  // cfg_link_rst in the last cycle
  reg rst_set_prev_q;  // cfg_link_rst_set in the last cycle

  initial started_q = 1'b0;
  always @(posedge clk) begin
    started_q          <= 1'b1;
    rst_level_q        <= cfg_link_rst;
    rst_set_prev_q     <= cfg_link_rst_set;
    init_period_q      <= cfg_init_period;
    status_period_q    <= cfg_status_period;
    linkdown_timeout_q <= cfg_linkdown_timeout;
    init_guard_q       <= cfg_init_guard;
  end

  // INPUTS
  // rst_n is applied once at the start, and the configuration is static.
  always @* begin
    if (!started_q) begin
      assume (!rst_n);
      assume (!cfg_link_rst && !cfg_link_rst_set);
    end else begin
      assume (rst_n);
      // As gfl_regs drives them, LINK_CTRL bit 0 rises exactly one cycle after
      // the set warning, which comes only while the bit is 0.
      assume (!cfg_link_rst_set || !cfg_link_rst);
      assume ((cfg_link_rst && !rst_level_q) == rst_set_prev_q);
      assume (cfg_init_period == init_period_q);
      assume (cfg_status_period == status_period_q);
      assume (cfg_linkdown_timeout == linkdown_timeout_q);
      assume (cfg_init_guard == init_guard_q);
    end
  end

  // REFERENCE OBSERVER
  wire in_down = (lc_link_state == GFL_LINK_DOWN);
  wire in_init = (lc_link_state == GFL_LINK_INIT);
  wire in_up = (lc_link_state == GFL_LINK_UP);

  reg link_rst_q;
  reg [COUNT_W-1:0] init_cycles_q;  // cycles in INIT since the re-initialization
  reg [COUNT_W-1:0] up_cycles_q;  // cycles in UP
  reg [COUNT_W-1:0] unlocked_q;  // UP cycles with no lane locked, in a row
  reg echo_seen_q;  // a valid echo of our epoch taken after the init guard
  reg wait_q;  // a cause was taken, the re-initialization starts at the next edge
  reg pending_q;  // a re-initialization has not yet reached INIT
  reg [COUNT_W-1:0] pending_cycles_q;
  reg [COUNT_W-1:0] since_init_q;  // INIT cycles since the last INIT flit was requested

  wire rx_bad = (ex_init_rx_epoch != lc_peer_epoch) || !ex_init_rx_echo_valid ||
      (ex_init_rx_echo_epoch != lc_epoch && ex_init_rx_sender_up);

  // The UP guard is taken to end one cycle late, so that either reading of
  // the first guarded cycle counts as inside it.
  // A cause is held for one cycle before the link goes DOWN, and a cause in
  // that cycle is part of the same re-initialization.
  wire trigger_bad = in_up && ex_init_rx_valid && rx_bad && (up_cycles_q > {1'b0, init_guard_q});
  wire trigger_lock = in_up && !al_any_locked && (unlocked_q >= {1'b0, linkdown_timeout_q});
  wire trigger = !wait_q && (cfg_link_rst_set || trigger_bad || trigger_lock);

  wire echo_now = in_init && ex_init_rx_valid && ex_init_rx_echo_valid &&
      (ex_init_rx_echo_epoch == lc_epoch) && (init_cycles_q >= {1'b0, init_guard_q});

  always @(posedge clk) begin
    if (!rst_n) begin
      link_rst_q       <= 1'b0;
      wait_q           <= 1'b0;
      init_cycles_q    <= {COUNT_W{1'b0}};
      up_cycles_q      <= {COUNT_W{1'b0}};
      unlocked_q       <= {COUNT_W{1'b0}};
      echo_seen_q      <= 1'b0;
      pending_q        <= 1'b0;
      pending_cycles_q <= {COUNT_W{1'b0}};
      since_init_q     <= {COUNT_W{1'b0}};
    end else begin
      link_rst_q <= cfg_link_rst;
      wait_q     <= trigger;

      if (!in_init || trigger) init_cycles_q <= {COUNT_W{1'b0}};
      else if (init_cycles_q != COUNT_FULL) init_cycles_q <= init_cycles_q + COUNT_ONE;

      if (!in_up || trigger) up_cycles_q <= {COUNT_W{1'b0}};
      else if (up_cycles_q != COUNT_FULL) up_cycles_q <= up_cycles_q + COUNT_ONE;

      if (!in_up || trigger || al_any_locked) unlocked_q <= {COUNT_W{1'b0}};
      else if (unlocked_q != COUNT_FULL) unlocked_q <= unlocked_q + COUNT_ONE;

      if (wait_q || in_down) echo_seen_q <= 1'b0;
      else if (echo_now) echo_seen_q <= 1'b1;

      if (trigger) begin
        pending_q <= 1'b1;
        pending_cycles_q <= {COUNT_W{1'b0}};
      end else if (pending_q && in_init) begin
        pending_q <= 1'b0;
      end else if (cfg_link_rst) begin
        pending_cycles_q <= {COUNT_W{1'b0}};
      end else if (pending_q && pending_cycles_q != COUNT_FULL) begin
        pending_cycles_q <= pending_cycles_q + COUNT_ONE;
      end

      if (!in_init || lc_init_send) since_init_q <= {COUNT_W{1'b0}};
      else if (since_init_q != COUNT_FULL) since_init_q <= since_init_q + COUNT_ONE;
    end
  end

  // PROPERTIES
  reg start_q;
  reg [1:0] epoch_q;
  always @(posedge clk) begin
    start_q <= rst_n && wait_q;
    epoch_q <= lc_epoch;
  end

  always @(posedge clk) begin
    if (started_q && rst_n) begin
      // UP only on a valid echo of the current epoch since the re-initialization
      assert (!in_up || echo_seen_q);
      assert (!in_up || lc_peer_epoch_valid);
      assert (lc_link_up == in_up);
      assert (lc_link_state != 2'd3);

      // every cause leads to DOWN, then INIT
      if (start_q) begin
        assert (in_down && lc_flush && lc_ev_reinit && !lc_peer_epoch_valid);
        assert (lc_epoch == epoch_q + 2'd1);
      end
      assert (!pending_q || wait_q || !in_up);
      assert (!pending_q || pending_cycles_q <= DOWN_MAX);
      assert (!in_down || lc_flush);

      // INIT flits while in INIT, with two more cycles while a cause is held
      assert (since_init_q <= {1'b0, init_period_q} + COUNT_ONE + COUNT_ONE + COUNT_ONE + COUNT_ONE);
    end
  end

`endif

endmodule
