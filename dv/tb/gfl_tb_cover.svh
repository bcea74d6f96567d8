typedef class gfl_tb_env;

// COVER POINTS
// One shared object holds a covergroup per cover point of the test plan. The
// environment samples the client and flit events, and the probes bound into
// the units (gfl_tb_cover_probe.sv) sample the events seen on unit ports.
class gfl_tb_cover;
  static gfl_tb_cover shared;

  // CLIENT PORTS
  covergroup cg_tx_tuser with function sample (bit [1:0] tuser);
    tx_tuser: coverpoint tuser {
      bins both = {2'b11};
      bins first = {2'b01};
      bins second = {2'b10};
      bins none = {2'b00};
    }
  endgroup

  covergroup cg_rx_tuser with function sample (bit [1:0] tuser);
    rx_tuser: coverpoint tuser {
      bins first = {2'b01};
      bins both = {2'b11};
    }
  endgroup

  // (lane * 5 + slot) * 5 + flit type
  covergroup cg_slot_type with function sample (int position);
    slot_type: coverpoint position {bins position[] = {[0 : 199]};}
  endgroup

  covergroup cg_window_full with function sample (bit full);
    window_full: coverpoint full {bins full = {1'b1};}
  endgroup

  // REPLAY
  covergroup cg_seq_wrap with function sample (int which);
    seq_wrap: coverpoint which {
      bins next = {0};
      bins oldest = {1};
      bins expected = {2};
    }
  endgroup

  covergroup cg_goback_cause with function sample (int cause);
    goback_cause: coverpoint cause {
      bins nak = {0};
      bins ack_timeout = {1};
      bins nak_while_replaying = {2};
    }
  endgroup

  covergroup cg_holdoff_skip with function sample (bit skipped);
    holdoff_skip: coverpoint skipped {bins skipped = {1'b1};}
  endgroup

  covergroup cg_nak_repeat with function sample (bit repeated);
    nak_repeat: coverpoint repeated {bins repeated = {1'b1};}
  endgroup

  covergroup cg_rx_drop_kind with function sample (int kind);
    rx_drop_kind: coverpoint kind {
      bins duplicate = {0};
      bins window_error = {1};
      bins stale = {2};
      bins not_up = {3};
      bins crc_error = {4};
    }
  endgroup

  covergroup cg_ack_error with function sample (bit error);
    ack_error: coverpoint error {bins past_next = {1'b1};}
  endgroup

  // LINK CONTROL
  covergroup cg_link_state with function sample (int change);
    link_state: coverpoint change {
      bins init_to_up = {0};
      bins up_soft_reset = {1};
      bins up_new_epoch = {2};
      bins up_missing_echo = {3};
      bins up_wrong_echo = {4};
      bins up_linkdown_timeout = {5};
      bins ignored_in_init_guard = {6};
      bins ignored_in_up_guard = {7};
    }
  endgroup

  // 0 to 3 an epoch taken, 4 a wrap from 3 to 0
  covergroup cg_epoch_value with function sample (int value);
    epoch_value: coverpoint value {
      bins epoch[] = {[0 : 3]};
      bins wrap = {4};
    }
  endgroup

  covergroup cg_init_answer with function sample (int kind);
    init_answer: coverpoint kind {
      bins answered = {0};
      bins waited_for_limit = {1};
    }
  endgroup

  // LANES
  covergroup cg_lock_loss_cause with function sample (int cause);
    lock_loss_cause: coverpoint cause {
      bins bad_markers = {0};
      bins uncorrectable_run = {1};
      bins nobeat_timeout = {2};
      bins count_skip = {3};
    }
  endgroup

  // 16 for an uncorrectable codeword
  covergroup cg_corrected_count with function sample (int symbols);
    corrected_count: coverpoint symbols {
      bins corrected[] = {[0 : 15]};
      bins uncorrectable = {16};
    }
  endgroup

  covergroup cg_marker_straddle with function sample (bit straddle);
    marker_straddle: coverpoint straddle {bins straddle = {1'b1};}
  endgroup

  // RESETS
  covergroup cg_reset_under_traffic with function sample (int kind);
    reset_under_traffic: coverpoint kind {
      bins rst_n = {0};
      bins link_soft_reset = {1};
      bins lane_soft_reset = {2};
    }
  endgroup

  covergroup cg_rx_hold with function sample (bit held);
    rx_hold: coverpoint held {bins held = {1'b1};}
  endgroup

  // MEETING EVENTS
  covergroup cg_meet_ack_nak with function sample (bit met);
    meet_ack_nak: coverpoint met {bins met = {1'b1};}
  endgroup

  covergroup cg_meet_two_acks with function sample (bit met);
    meet_two_acks: coverpoint met {bins met = {1'b1};}
  endgroup

  covergroup cg_meet_replay_bank with function sample (bit met);
    meet_replay_bank: coverpoint met {bins met = {1'b1};}
  endgroup

  covergroup cg_meet_reseq_bank with function sample (bit met);
    meet_reseq_bank: coverpoint met {bins met = {1'b1};}
  endgroup

  covergroup cg_meet_counter_clear with function sample (int kind);
    meet_counter_clear: coverpoint kind {
      bins link_counter = {0};
      bins lane_counter = {1};
    }
  endgroup

  covergroup cg_meet_w1c with function sample (bit met);
    meet_w1c: coverpoint met {bins met = {1'b1};}
  endgroup

  // ENVIRONMENT STATE
  longint marker_straddle_seen;
  longint rx_hold_seen;
  bit rst_n_last[2];
  bit soft_reset_last[2];
  bit [7:0] lane_rst_last[2];
  longint nak_count[2][longint];  // NAKs naming each number, by sending end

  function new();
    cg_tx_tuser = new();
    cg_rx_tuser = new();
    cg_slot_type = new();
    cg_window_full = new();
    cg_seq_wrap = new();
    cg_goback_cause = new();
    cg_holdoff_skip = new();
    cg_nak_repeat = new();
    cg_rx_drop_kind = new();
    cg_ack_error = new();
    cg_link_state = new();
    cg_epoch_value = new();
    cg_init_answer = new();
    cg_lock_loss_cause = new();
    cg_corrected_count = new();
    cg_marker_straddle = new();
    cg_reset_under_traffic = new();
    cg_rx_hold = new();
    cg_meet_ack_nak = new();
    cg_meet_two_acks = new();
    cg_meet_replay_bank = new();
    cg_meet_reseq_bank = new();
    cg_meet_counter_clear = new();
    cg_meet_w1c = new();
  endfunction

  static function gfl_tb_cover get();
    if (shared == null) shared = new();
    return shared;
  endfunction

  // Called by the environment on every rising edge
  static function void sample_cycle(gfl_tb_env env);
    gfl_tb_cover points = get();
    for (int id = 0; id < 2; id++) begin
      virtual gfl_tb_port_if vif = env.vif[id];
      bit busy = env.outstanding(id) > 0 || env.outstanding(1 - id) > 0;

      if (vif.s_axis_tvalid === 1'b1 && vif.s_axis_tready === 1'b1) points.cg_tx_tuser.sample(vif.s_axis_tuser);
      if (vif.m_axis_tvalid === 1'b1 && vif.m_axis_tready === 1'b1) points.cg_rx_tuser.sample(vif.m_axis_tuser);
      if (vif.rst_n === 1'b1 && !env.soft_reset[id] && vif.s_axis_tvalid === 1'b1 &&
          vif.s_axis_tready === 1'b0 && env.outstanding(id) >= env.window)
        points.cg_window_full.sample(1'b1);

      if (points.rst_n_last[id] && vif.rst_n === 1'b0 && busy) points.cg_reset_under_traffic.sample(0);
      if (!points.soft_reset_last[id] && env.soft_reset[id] && busy) points.cg_reset_under_traffic.sample(1);
      if ((env.lane_rst_shadow[id] & ~points.lane_rst_last[id]) != 0 && busy)
        points.cg_reset_under_traffic.sample(2);
      points.rst_n_last[id] = vif.rst_n === 1'b1;
      points.soft_reset_last[id] = env.soft_reset[id];
      points.lane_rst_last[id] = env.lane_rst_shadow[id];
    end

    if (env.cover_marker_straddle != points.marker_straddle_seen) points.cg_marker_straddle.sample(1'b1);
    if (env.cover_rx_hold != points.rx_hold_seen) points.cg_rx_hold.sample(1'b1);
    points.marker_straddle_seen = env.cover_marker_straddle;
    points.rx_hold_seen = env.cover_rx_hold;
  endfunction

  // Called by the environment for every flit a TX lane sent
  static function void sample_flit(gfl_tb_env env, int dir, int lane, gfl_ref_flit_t flit);
    gfl_tb_cover points = get();
    points.cg_slot_type.sample((lane * 5 + flit.slot) * 5 + int'(flit.ftype));

    // NAK bits are unwrapped against the numbering of the direction they name
    if (flit.ftype == GFL_TYPE_NAK && env.model[1-dir].anchored) begin
      bit [11:0] base = flit.payload[11:0];
      for (int i = 0; i < 512; i++) begin
        if (flit.payload[32+i]) begin
          longint index = env.model[1-dir].unwrap(base + 12'(i));
          if (points.nak_count[dir].exists(index)) begin
            points.cg_nak_repeat.sample(1'b1);
            points.nak_count[dir][index]++;
          end else begin
            points.nak_count[dir][index] = 1;
          end
        end
      end
    end
  endfunction
endclass
