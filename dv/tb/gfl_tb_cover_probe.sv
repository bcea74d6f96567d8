// Cover point probes bound to unit ports of the top-level testbench
import gfl_tb_pkg::gfl_tb_cover;

// REPLAY BUFFER
module gfl_tb_cover_replay_probe
  import gfl_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic [GFL_TIMER_W-1:0] cfg_holdoff_period,
    input logic [GFL_SLOTS-1:0] sp_rb_wr_valid,
    input logic [2*GFL_SEQ_W-1:0] sp_rb_wr_seq,
    input logic [GFL_SEQ_W-1:0] sp_next_seq,
    input logic [GFL_SEQ_W-1:0] rb_oldest,
    input logic [GFL_SLOTS-1:0] ex_peer_ack_valid,
    input logic [2*GFL_SEQ_W-1:0] ex_peer_ack,
    input logic ex_nak_rx_valid,
    input logic [GFL_SEQ_W-1:0] ex_nak_rx_base,
    input logic [GFL_NAK_MAP_W-1:0] ex_nak_rx_map,
    input logic [GFL_SLOTS-1:0] rb_rp_valid,
    input logic [GFL_SLOTS-1:0] sp_rb_rp_ready,
    input logic [2*GFL_SEQ_W-1:0] rb_rp_seq,
    input logic rb_ev_ack_timeout
);
  localparam longint NAK_RECENT = 32;

  longint cycle;
  longint last_nak_cycle;
  longint replayed_at[4096];
  logic [GFL_SEQ_W-1:0] next_last;
  logic [GFL_SEQ_W-1:0] oldest_last;
  logic [GFL_SLOTS-1:0] offer_last;
  logic flush_last;

  initial begin
    last_nak_cycle = -1;
    foreach (replayed_at[n]) replayed_at[n] = -1;
  end

  always @(posedge clk) begin
    gfl_tb_cover points;
    logic any;
    logic all_held;
    logic [511:0] held;
    int number;
    points = gfl_tb_cover::get();
    cycle++;
    if (!rst_n || lc_flush) begin
      foreach (replayed_at[n]) replayed_at[n] = -1;
      last_nak_cycle = -1;
    end else begin
      // Numbers wrapping, which can step over 0
      if (!flush_last && sp_next_seq < next_last) points.cg_seq_wrap.sample(0);
      if (!flush_last && rb_oldest < oldest_last) points.cg_seq_wrap.sample(1);

      // Replay causes
      if (offer_last == 2'b00 && rb_rp_valid != 2'b00 && last_nak_cycle >= 0 &&
          cycle - last_nak_cycle <= NAK_RECENT)
        points.cg_goback_cause.sample(0);
      if (rb_ev_ack_timeout) points.cg_goback_cause.sample(1);
      if (ex_nak_rx_valid && rb_rp_valid != 2'b00) points.cg_goback_cause.sample(2);

      // A NAK whose every number was replayed within the holdoff period
      if (ex_nak_rx_valid) begin
        any = 1'b0;
        all_held = 1'b1;
        last_nak_cycle = cycle;
        for (int i = 0; i < 512; i++) begin
          number = int'(12'(ex_nak_rx_base + 12'(i)));
          held[i] = replayed_at[number] >= 0 && cycle - replayed_at[number] < longint'(cfg_holdoff_period);
          if (ex_nak_rx_map[i]) begin
            any = 1'b1;
            if (!held[i]) all_held = 1'b0;
          end
        end
        if (any && all_held) points.cg_holdoff_skip.sample(1'b1);
        for (int i = 0; i < 512; i++) begin
          if (ex_nak_rx_map[i] && !held[i]) replayed_at[int'(12'(ex_nak_rx_base + 12'(i)))] = cycle;
        end
      end

      // Meeting events
      for (int k = 0; k < 2; k++) begin
        logic [11:0] ack;
        logic [11:0] offset;
        ack = ex_peer_ack[k*12+:12];
        offset = ack - ex_nak_rx_base;
        if (ex_peer_ack_valid[k] && ex_nak_rx_valid && offset < 12'd512 && ex_nak_rx_map[offset[8:0]])
          points.cg_meet_ack_nak.sample(1'b1);
      end
      if (ex_peer_ack_valid == 2'b11) points.cg_meet_two_acks.sample(1'b1);
      for (int r = 0; r < 2; r++) begin
        for (int w = 0; w < 2; w++) begin
          if (rb_rp_valid[r] && sp_rb_rp_ready[r] && sp_rb_wr_valid[w] &&
              rb_rp_seq[r*12+:2] == sp_rb_wr_seq[w*12+:2])
            points.cg_meet_replay_bank.sample(1'b1);
        end
      end
    end
    next_last <= sp_next_seq;
    oldest_last <= rb_oldest;
    offer_last <= rb_rp_valid;
    flush_last <= lc_flush || !rst_n;
  end
endmodule

// RESEQUENCER
module gfl_tb_cover_reseq_probe
  import gfl_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic lc_link_up,
    input logic [GFL_SLOTS-1:0] ex_rs_wr_valid,
    input logic [2*GFL_SEQ_W-1:0] ex_rs_wr_seq,
    input logic [GFL_SEQ_W-1:0] rs_expected,
    input logic [GFL_WINDOW_MAX-1:0] rs_entered
);
  logic [GFL_SEQ_W-1:0] expected_last;
  logic flush_last;

  always @(posedge clk) begin
    gfl_tb_cover points;
    points = gfl_tb_cover::get();
    if (rst_n && !lc_flush) begin
      if (!flush_last && rs_expected < expected_last) points.cg_seq_wrap.sample(2);
      if (lc_link_up && rs_entered[rs_expected[9:0]] &&
          ((ex_rs_wr_valid[0] && ex_rs_wr_seq[1:0] == rs_expected[1:0]) ||
           (ex_rs_wr_valid[1] && ex_rs_wr_seq[13:12] == rs_expected[1:0])))
        points.cg_meet_reseq_bank.sample(1'b1);
    end
    expected_last <= rs_expected;
    flush_last <= lc_flush || !rst_n;
  end
endmodule

// LINK CONTROL
module gfl_tb_cover_link_probe
  import gfl_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_link_rst,
    input logic ex_init_rx_valid,
    input logic [GFL_EPOCH_W-1:0] ex_init_rx_epoch,
    input logic ex_init_rx_echo_valid,
    input logic [GFL_EPOCH_W-1:0] ex_init_rx_echo_epoch,
    input logic ex_init_rx_sender_up,
    input logic [GFL_LINK_STATE_W-1:0] lc_link_state,
    input logic [GFL_EPOCH_W-1:0] lc_epoch,
    input logic [GFL_EPOCH_W-1:0] lc_peer_epoch,
    input logic lc_peer_epoch_valid,
    input logic lc_init_send
);
  localparam logic [1:0] STATE_INIT = 2'd1;
  localparam logic [1:0] STATE_UP = 2'd2;
  localparam longint CAUSE_WINDOW = 4;  // cycles from the cause to leaving UP
  localparam longint GUARD_SETTLE = 8;  // cycles after which an INIT counts as ignored
  localparam longint ANSWER_DELAY = 8;  // an answer later than this waited for the limit

  longint cycle;
  logic [GFL_LINK_STATE_W-1:0] state_last;
  logic [GFL_EPOCH_W-1:0] epoch_last;
  logic rst_n_last;
  int bad_kind;  // 1 soft reset, 2 new epoch, 3 missing echo, 4 wrong echo
  longint bad_cycle;
  longint init_guard_cycle;
  longint answer_due_cycle;

  initial begin
    bad_cycle = -1;
    init_guard_cycle = -1;
    answer_due_cycle = -1;
  end

  always @(posedge clk) begin
    gfl_tb_cover points;
    points = gfl_tb_cover::get();
    cycle++;
    if (!rst_n) begin
      bad_cycle = -1;
      init_guard_cycle = -1;
      answer_due_cycle = -1;
    end else begin
      // Epochs
      if (!rst_n_last || lc_epoch != epoch_last) points.cg_epoch_value.sample(int'(lc_epoch));
      if (rst_n_last && epoch_last == 2'd3 && lc_epoch == 2'd0) points.cg_epoch_value.sample(4);

      // Causes seen while UP
      if (lc_link_state == STATE_UP) begin
        if (cfg_link_rst) begin
          bad_kind = 1;
          bad_cycle = cycle;
        end else if (ex_init_rx_valid) begin
          if (ex_init_rx_epoch != lc_peer_epoch) begin
            bad_kind = 2;
            bad_cycle = cycle;
          end else if (!ex_init_rx_echo_valid) begin
            bad_kind = 3;
            bad_cycle = cycle;
          end else if (ex_init_rx_echo_epoch != lc_epoch && ex_init_rx_sender_up) begin
            bad_kind = 4;
            bad_cycle = cycle;
          end else if (!ex_init_rx_sender_up && answer_due_cycle < 0) begin
            answer_due_cycle = cycle;
          end
        end
        if (lc_init_send && answer_due_cycle >= 0) begin
          points.cg_init_answer.sample(0);
          if (cycle - answer_due_cycle > ANSWER_DELAY) points.cg_init_answer.sample(1);
          answer_due_cycle = -1;
        end
        if (bad_cycle >= 0 && bad_kind != 1 && cycle - bad_cycle >= GUARD_SETTLE) begin
          points.cg_link_state.sample(7);
          bad_cycle = -1;
        end
      end else begin
        answer_due_cycle = -1;
      end

      // State changes
      if (state_last == STATE_INIT && lc_link_state == STATE_UP) points.cg_link_state.sample(0);
      if (state_last == STATE_UP && lc_link_state != STATE_UP) begin
        if (bad_cycle >= 0 && cycle - bad_cycle <= CAUSE_WINDOW) points.cg_link_state.sample(bad_kind);
        else if (!cfg_link_rst) points.cg_link_state.sample(5);
        bad_cycle = -1;
      end

      // An INIT in INIT that left no stored peer epoch
      if (lc_link_state == STATE_INIT && ex_init_rx_valid && !lc_peer_epoch_valid && init_guard_cycle < 0)
        init_guard_cycle = cycle;
      if (init_guard_cycle >= 0) begin
        if (lc_link_state != STATE_INIT || lc_peer_epoch_valid) init_guard_cycle = -1;
        else if (cycle - init_guard_cycle >= GUARD_SETTLE) begin
          points.cg_link_state.sample(6);
          init_guard_cycle = -1;
        end
      end
    end
    state_last <= lc_link_state;
    epoch_last <= lc_epoch;
    rst_n_last <= rst_n;
  end
endmodule

// ALIGNER
module gfl_tb_cover_align_probe
  import gfl_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_lane_rst,
    input logic [GFL_LOSS_UNCORR_W-1:0] cfg_loss_uncorr,
    input logic [GFL_TIMER_W-1:0] cfg_nobeat_timeout,
    input logic pma_rx_valid,
    input logic dec_cw_done,
    input logic dec_cw_uncorr,
    input logic [GFL_LF_COUNT_W-1:0] dec_cw_count,
    input logic al_locked,
    input logic al_ev_lock_loss
);
  localparam longint RECENT = 16;

  longint cycle;
  longint last_valid_cycle;
  longint skip_cycle;
  longint run_cycle;
  int uncorr_run;
  logic [GFL_LF_COUNT_W-1:0] count_last;
  logic count_known;

  initial begin
    skip_cycle = -1;
    run_cycle = -1;
  end

  always @(posedge clk) begin
    gfl_tb_cover points;
    points = gfl_tb_cover::get();
    cycle++;
    if (pma_rx_valid) last_valid_cycle = cycle;
    if (!rst_n || cfg_lane_rst || !al_locked) begin
      count_known = 1'b0;
      uncorr_run = 0;
    end
    if (rst_n && dec_cw_done) begin
      if (count_known && dec_cw_count != count_last + 12'd1) skip_cycle = cycle;
      count_last = dec_cw_count;
      count_known = 1'b1;
      uncorr_run = dec_cw_uncorr ? uncorr_run + 1 : 0;
      if (uncorr_run > 0 && uncorr_run >= int'(cfg_loss_uncorr)) run_cycle = cycle;
    end
    if (rst_n && al_ev_lock_loss) begin
      if (cycle - last_valid_cycle >= longint'(cfg_nobeat_timeout)) points.cg_lock_loss_cause.sample(2);
      else if (run_cycle >= 0 && cycle - run_cycle <= RECENT) points.cg_lock_loss_cause.sample(1);
      else if (skip_cycle >= 0 && cycle - skip_cycle <= RECENT) points.cg_lock_loss_cause.sample(3);
      else points.cg_lock_loss_cause.sample(0);
    end
  end
endmodule

// REGISTERS
module gfl_tb_cover_regs_probe
  import gfl_ref_pkg::*;
  import gfl_tb_pkg::*;
#(
    parameter int NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [GFL_APB_ADDR_W-1:0] paddr,
    input logic [GFL_APB_DATA_W-1:0] pwdata,
    input logic [NUM_LANES-1:0] sts_lane_locked,
    input logic [NUM_LANES-1:0] ev_lane_cw,
    input logic [NUM_LANES-1:0] ev_lane_uncorr,
    input logic [NUM_LANES*GFL_CORR_COUNT_W-1:0] ev_lane_corr_count,
    input logic [NUM_LANES-1:0] ev_lane_lock_loss,
    input logic ev_link_up,
    input logic ev_link_down,
    input logic ev_reinit,
    input logic [GFL_EVENT_COUNT_W-1:0] ev_tx_flits,
    input logic [GFL_EVENT_COUNT_W-1:0] ev_replay_flits,
    input logic ev_nak_tx,
    input logic ev_nak_drop,
    input logic ev_ack_timeout,
    input logic ev_ack_err,
    input logic ev_nak_rx,
    input logic [GFL_EVENT_COUNT_W-1:0] ev_crc_err,
    input logic [GFL_EVENT_COUNT_W-1:0] ev_stale,
    input logic [GFL_EVENT_COUNT_W-1:0] ev_not_up_drop,
    input logic [GFL_LOST_INC_W-1:0] ev_lost,
    input logic [GFL_EVENT_COUNT_W-1:0] ev_rx_flits,
    input logic [GFL_EVENT_COUNT_W-1:0] ev_dup,
    input logic [GFL_EVENT_COUNT_W-1:0] ev_seq_err
);
  localparam logic [11:0] REG_IRQ_STATUS = 12'h0c0;
  localparam logic [11:0] REG_CNT_FIRST = 12'h100;
  localparam int LINK_COUNTERS = 15;
  localparam logic [11:0] REG_LANE_CNT_BASE = 12'h200;

  logic [NUM_LANES-1:0] locked_last;

  always @(posedge clk) begin
    gfl_tb_cover points;
    logic write;
    logic [11:0] word;
    logic [LINK_COUNTERS-1:0] link_event;
    logic [3:0] irq_event;
    points = gfl_tb_cover::get();
    write = psel && penable && pwrite;
    word = {paddr[11:2], 2'b00};
    if (rst_n) begin
      // Drops
      if (|ev_dup) points.cg_rx_drop_kind.sample(0);
      if (|ev_seq_err) points.cg_rx_drop_kind.sample(1);
      if (|ev_stale) points.cg_rx_drop_kind.sample(2);
      if (|ev_not_up_drop) points.cg_rx_drop_kind.sample(3);
      if (|ev_crc_err) points.cg_rx_drop_kind.sample(4);
      if (ev_ack_err) points.cg_ack_error.sample(1'b1);

      // Codewords
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (ev_lane_cw[lane]) points.cg_corrected_count.sample(ev_lane_uncorr[lane] ? 16 : int'(ev_lane_corr_count[lane*GFL_CORR_COUNT_W+:GFL_CORR_COUNT_W]));
      end

      // Writes meeting events
      link_event = {ev_not_up_drop != 0, ev_lost != 0, ev_reinit, ev_ack_err, ev_seq_err != 0, ev_dup != 0,
                    ev_stale != 0, ev_crc_err != 0, ev_ack_timeout, ev_nak_rx, ev_nak_tx, ev_nak_drop,
                    ev_replay_flits != 0, ev_rx_flits != 0, ev_tx_flits != 0};
      irq_event = {ev_ack_err || ev_seq_err != 0, sts_lane_locked != locked_last, ev_link_down, ev_link_up};
      if (write) begin
        for (int c = 0; c < LINK_COUNTERS; c++) begin
          if (word == REG_CNT_FIRST + 12'(c * 4) && link_event[c]) points.cg_meet_counter_clear.sample(0);
        end
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          logic [11:0] base;
          base = REG_LANE_CNT_BASE + 12'(lane * 16);
          if ((word == base && ev_lane_cw[lane] && ev_lane_corr_count[lane*GFL_CORR_COUNT_W+:GFL_CORR_COUNT_W] != '0) ||
              (word == base + 12'd4 && ev_lane_uncorr[lane]) ||
              (word == base + 12'd8 && ev_lane_lock_loss[lane]) ||
              (word == base + 12'd12 && ev_lane_cw[lane]))
            points.cg_meet_counter_clear.sample(1);
        end
        if (word == REG_IRQ_STATUS && (pwdata[3:0] & irq_event) != 4'd0) points.cg_meet_w1c.sample(1'b1);
      end
    end
    locked_last <= sts_lane_locked;
  end
endmodule

// BINDINGS
bind gfl_replay gfl_tb_cover_replay_probe u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .lc_flush(lc_flush),
    .cfg_holdoff_period(cfg_holdoff_period),
    .sp_rb_wr_valid(sp_rb_wr_valid),
    .sp_rb_wr_seq(sp_rb_wr_seq),
    .sp_next_seq(sp_next_seq),
    .rb_oldest(rb_oldest),
    .ex_peer_ack_valid(ex_peer_ack_valid),
    .ex_peer_ack(ex_peer_ack),
    .ex_nak_rx_valid(ex_nak_rx_valid),
    .ex_nak_rx_base(ex_nak_rx_base),
    .ex_nak_rx_map(ex_nak_rx_map),
    .rb_rp_valid(rb_rp_valid),
    .sp_rb_rp_ready(sp_rb_rp_ready),
    .rb_rp_seq(rb_rp_seq),
    .rb_ev_ack_timeout(rb_ev_ack_timeout)
);

bind gfl_reseq gfl_tb_cover_reseq_probe u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .lc_flush(lc_flush),
    .lc_link_up(lc_link_up),
    .ex_rs_wr_valid(ex_rs_wr_valid),
    .ex_rs_wr_seq(ex_rs_wr_seq),
    .rs_expected(rs_expected),
    .rs_entered(rs_entered)
);

bind gfl_link_ctrl gfl_tb_cover_link_probe u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_link_rst(cfg_link_rst),
    .ex_init_rx_valid(ex_init_rx_valid),
    .ex_init_rx_epoch(ex_init_rx_epoch),
    .ex_init_rx_echo_valid(ex_init_rx_echo_valid),
    .ex_init_rx_echo_epoch(ex_init_rx_echo_epoch),
    .ex_init_rx_sender_up(ex_init_rx_sender_up),
    .lc_link_state(lc_link_state),
    .lc_epoch(lc_epoch),
    .lc_peer_epoch(lc_peer_epoch),
    .lc_peer_epoch_valid(lc_peer_epoch_valid),
    .lc_init_send(lc_init_send)
);

bind gfl_align gfl_tb_cover_align_probe u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_lane_rst(cfg_lane_rst),
    .cfg_loss_uncorr(cfg_loss_uncorr),
    .cfg_nobeat_timeout(cfg_nobeat_timeout),
    .pma_rx_valid(pma_rx_valid),
    .dec_cw_done(dec_cw_done),
    .dec_cw_uncorr(dec_cw_uncorr),
    .dec_cw_count(dec_cw_count),
    .al_locked(al_locked),
    .al_ev_lock_loss(al_ev_lock_loss)
);

bind gfl_regs gfl_tb_cover_regs_probe #(
    .NUM_LANES(NUM_LANES)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .sts_lane_locked(sts_lane_locked),
    .ev_lane_cw(ev_lane_cw),
    .ev_lane_uncorr(ev_lane_uncorr),
    .ev_lane_corr_count(ev_lane_corr_count),
    .ev_lane_lock_loss(ev_lane_lock_loss),
    .ev_link_up(ev_link_up),
    .ev_link_down(ev_link_down),
    .ev_reinit(ev_reinit),
    .ev_tx_flits(ev_tx_flits),
    .ev_replay_flits(ev_replay_flits),
    .ev_nak_tx(ev_nak_tx),
    .ev_nak_drop(ev_nak_drop),
    .ev_ack_timeout(ev_ack_timeout),
    .ev_ack_err(ev_ack_err),
    .ev_nak_rx(ev_nak_rx),
    .ev_crc_err(ev_crc_err),
    .ev_stale(ev_stale),
    .ev_not_up_drop(ev_not_up_drop),
    .ev_lost(ev_lost),
    .ev_rx_flits(ev_rx_flits),
    .ev_dup(ev_dup),
    .ev_seq_err(ev_seq_err)
);
