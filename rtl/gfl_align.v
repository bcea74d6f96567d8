// Lane aligner: bit slip, marker lock and codeword framing
module gfl_align (
    clk,
    rst_n,
    cfg_lane_rst,
    cfg_marker_ivl,
    cfg_lock_good,
    cfg_loss_bad,
    cfg_loss_uncorr,
    cfg_nobeat_timeout,
    pma_rx_valid,
    pma_rx_data,
    dec_cw_done,
    dec_cw_uncorr,
    dec_cw_count,
    al_valid,
    al_start,
    al_data,
    al_locked,
    al_ev_lock_loss,
    al_cw_stale,
    al_cw_kept
);

  `include "gfl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_lane_rst;
  input wire [GFL_MARKER_IVL_W-1:0] cfg_marker_ivl;
  input wire [GFL_MARKER_COUNT_W-1:0] cfg_lock_good;
  input wire [GFL_MARKER_COUNT_W-1:0] cfg_loss_bad;
  input wire [GFL_LOSS_UNCORR_W-1:0] cfg_loss_uncorr;
  input wire [GFL_TIMER_W-1:0] cfg_nobeat_timeout;
  input wire pma_rx_valid;
  input wire [GFL_BEAT_W-1:0] pma_rx_data;
  input wire dec_cw_done;
  input wire dec_cw_uncorr;
  input wire [GFL_LF_COUNT_W-1:0] dec_cw_count;
  output wire al_valid;
  output wire al_start;
  output wire [GFL_BEAT_W-1:0] al_data;
  output wire al_locked;
  output wire al_ev_lock_loss;
  output wire al_cw_stale;
  output wire al_cw_kept;  // the verdict of the cycle before kept the count rule

  localparam integer WINDOW_W = 2 * GFL_BEAT_W;
  localparam integer OFFSET_W = 8;
  localparam integer GOOD_W = GFL_MARKER_COUNT_W;
  localparam integer UNCORR_W = GFL_LOSS_UNCORR_W;
  localparam integer INFLIGHT_W = 3;
  localparam integer ERR_GROUPS = 8;
  localparam integer ERR_GROUP_W = GFL_MARKER_CMP_W / ERR_GROUPS;
  localparam integer GROUP_SUM_W = 5;
  localparam integer ERR_SUM_W = 8;
  localparam [OFFSET_W-1:0] LAST_OFFSET = GFL_BEAT_W[OFFSET_W-1:0] - 1'b1;
  localparam [GFL_BEAT_IDX_W-1:0] LAST_BEAT = GFL_CW_BEATS[GFL_BEAT_IDX_W-1:0] - 1'b1;
  localparam [ERR_SUM_W-1:0] MAX_ERR = GFL_MARKER_MAX_ERR[ERR_SUM_W-1:0];

  localparam [1:0] ST_HUNT = 2'd0;
  localparam [1:0] ST_VERIFY = 2'd1;
  localparam [1:0] ST_LOCKED = 2'd2;

  // ALIGNED BEAT
  // The aligned beat is bits [offset+159:offset] of {newest beat, previous beat}.
  reg  [GFL_BEAT_W-1:0] prev_beat;
  reg  [  OFFSET_W-1:0] offset;
  wire [  WINDOW_W-1:0] window = {pma_rx_data, prev_beat};
  wire [GFL_BEAT_W-1:0] aligned = window[{1'b0, offset}+:GFL_BEAT_W];

  always @(posedge clk) begin
    if (pma_rx_valid) begin
      prev_beat <= pma_rx_data;
    end
  end

  // MARKER ERRORS, FIRST HALF
  wire [GFL_MARKER_CMP_W-1:0] marker_diff = aligned[GFL_MARKER_CMP_W-1:0] ^ GFL_MARKER_PATTERN;
  reg [ERR_GROUPS*GROUP_SUM_W-1:0] group_errs;
  integer g;
  integer k;

  always @(*) begin
    group_errs = {(ERR_GROUPS * GROUP_SUM_W) {1'b0}};
    for (g = 0; g < ERR_GROUPS; g = g + 1) begin
      for (k = 0; k < ERR_GROUP_W; k = k + 1) begin
        group_errs[g*GROUP_SUM_W+:GROUP_SUM_W] = group_errs[g*GROUP_SUM_W+:GROUP_SUM_W] +
            {{(GROUP_SUM_W - 1) {1'b0}}, marker_diff[g*ERR_GROUP_W+k]};
      end
    end
  end

  // STAGE 1 REGISTERS
  reg s1_valid;
  reg s1_skip;
  reg s1_marker_pos;
  reg s1_start;
  reg s1_last;
  reg s1_period_end;
  reg [GFL_BEAT_W-1:0] s1_data;
  reg [ERR_GROUPS*GROUP_SUM_W-1:0] s1_group_errs;

  // MARKER ERRORS, SECOND HALF
  reg [ERR_SUM_W-1:0] err_sum;
  integer n;

  always @(*) begin
    err_sum = {ERR_SUM_W{1'b0}};
    for (n = 0; n < ERR_GROUPS; n = n + 1) begin
      err_sum = err_sum + {{(ERR_SUM_W - GROUP_SUM_W) {1'b0}},
                           s1_group_errs[n*GROUP_SUM_W+:GROUP_SUM_W]};
    end
  end

  // LOCK STATE
  reg [1:0] state;
  reg [GOOD_W-1:0] good_cnt;
  reg [GOOD_W-1:0] bad_cnt;
  reg [UNCORR_W-1:0] uncorr_cnt;
  reg [GFL_TIMER_W-1:0] nobeat_cnt;
  reg have_count;
  reg [GFL_LF_COUNT_W-1:0] next_count;
  reg stale;  // the verdict leaving the decoder belongs to an earlier lock

  // A zero in a count register acts as 1.
  wire [GOOD_W-1:0] lock_good = (cfg_lock_good == 0) ? 1 : cfg_lock_good;
  wire [GOOD_W-1:0] loss_bad = (cfg_loss_bad == 0) ? 1 : cfg_loss_bad;
  wire [UNCORR_W-1:0] loss_uncorr = (cfg_loss_uncorr == 0) ? 1 : cfg_loss_uncorr;
  wire [GFL_TIMER_W-1:0] nobeat_timeout = (cfg_nobeat_timeout == 0) ? 1 : cfg_nobeat_timeout;

  wire hunting = (state == ST_HUNT);
  wire verifying = (state == ST_VERIFY);
  wire locked = (state == ST_LOCKED);

  wire checked = s1_valid && !s1_skip;
  wire match = checked && (err_sum <= MAX_ERR);
  wire hunt_hit = hunting && match;
  wire hunt_slip = hunting && checked && !match && s1_period_end;
  wire expect_check = checked && s1_marker_pos && !hunting;
  wire good_marker = expect_check && match;
  wire bad_marker = expect_check && !match;

  wire [GOOD_W:0] good_next = {1'b0, good_cnt} + 1'b1;
  wire [GOOD_W:0] bad_next = {1'b0, bad_cnt} + 1'b1;
  wire [UNCORR_W:0] uncorr_next = {1'b0, uncorr_cnt} + 1'b1;
  wire [GFL_TIMER_W:0] nobeat_next = {1'b0, nobeat_cnt} + 1'b1;

  wire lock_on_hit = hunt_hit && (lock_good == 1);
  wire verify_lock = verifying && good_marker && (good_next >= {1'b0, lock_good});
  wire verify_fail = verifying && bad_marker;

  // LOSS RULES
  wire verdict = dec_cw_done && !stale;
  wire correctable = verdict && !dec_cw_uncorr;
  wire loss_markers = locked && bad_marker && (bad_next >= {1'b0, loss_bad});
  wire loss_uncorr_run = locked && verdict && dec_cw_uncorr &&
      (uncorr_next >= {1'b0, loss_uncorr});
  wire loss_count = locked && correctable && have_count && (dec_cw_count != next_count);
  wire loss_nobeat = locked && !pma_rx_valid && (nobeat_next >= {1'b0, nobeat_timeout});
  wire loss = loss_markers || loss_uncorr_run || loss_count || loss_nobeat;

  // A new hunt period starts after a slip, a failed check or a loss. The beat
  // entering stage 1 in that cycle is skipped, because it was aligned at the
  // old offset or before the new period.
  wire restart = hunt_slip || verify_fail || loss;
  wire resync = hunt_hit;

  reg [1:0] state_next;

  always @(*) begin
    state_next = state;
    if (restart) begin
      state_next = ST_HUNT;
    end else if (lock_on_hit || verify_lock) begin
      state_next = ST_LOCKED;
    end else if (hunt_hit) begin
      state_next = ST_VERIFY;
    end
  end

  wire locked_next = (state_next == ST_LOCKED);

  // POSITION OF THE ENTERING BEAT
  reg pos_marker;
  reg [GFL_BEAT_IDX_W-1:0] pos_beat;
  reg [GFL_MARKER_IVL_W-1:0] pos_cw;
  reg [GFL_MARKER_IVL_W-1:0] marker_ivl;

  wire eff_marker = restart || (!resync && pos_marker);
  wire [GFL_BEAT_IDX_W-1:0] eff_beat = (restart || resync) ? {GFL_BEAT_IDX_W{1'b0}} : pos_beat;
  wire [GFL_MARKER_IVL_W-1:0] eff_cw = (restart || resync) ? {GFL_MARKER_IVL_W{1'b0}} : pos_cw;
  wire eff_last_beat = !eff_marker && (eff_beat == LAST_BEAT);
  wire eff_last_cw = (eff_cw == marker_ivl - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_marker <= 1'b1;
      pos_beat <= {GFL_BEAT_IDX_W{1'b0}};
      pos_cw <= {GFL_MARKER_IVL_W{1'b0}};
      marker_ivl <= {GFL_MARKER_IVL_W{1'b0}};
    end else if (cfg_lane_rst) begin
      pos_marker <= 1'b1;
      pos_beat <= {GFL_BEAT_IDX_W{1'b0}};
      pos_cw <= {GFL_MARKER_IVL_W{1'b0}};
      marker_ivl <= cfg_marker_ivl;
    end else begin
      if (restart || resync || (pma_rx_valid && eff_marker)) begin
        marker_ivl <= cfg_marker_ivl;
      end

      if (restart || !pma_rx_valid) begin
        pos_marker <= eff_marker;
        pos_beat <= eff_beat;
        pos_cw <= eff_cw;
      end else if (eff_marker) begin
        pos_marker <= 1'b0;
        pos_beat <= {GFL_BEAT_IDX_W{1'b0}};
        pos_cw <= {GFL_MARKER_IVL_W{1'b0}};
      end else if (eff_last_beat) begin
        pos_beat <= {GFL_BEAT_IDX_W{1'b0}};
        pos_marker <= eff_last_cw;
        pos_cw <= eff_last_cw ? {GFL_MARKER_IVL_W{1'b0}} : eff_cw + 1'b1;
      end else begin
        pos_marker <= 1'b0;
        pos_beat <= eff_beat + 1'b1;
        pos_cw <= eff_cw;
      end
    end
  end

  // STAGE 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_skip <= 1'b0;
      s1_marker_pos <= 1'b0;
      s1_start <= 1'b0;
      s1_last <= 1'b0;
      s1_period_end <= 1'b0;
    end else if (cfg_lane_rst) begin
      s1_valid <= 1'b0;
      s1_skip <= 1'b0;
      s1_marker_pos <= 1'b0;
      s1_start <= 1'b0;
      s1_last <= 1'b0;
      s1_period_end <= 1'b0;
    end else begin
      s1_valid <= pma_rx_valid;
      s1_skip <= restart;
      s1_marker_pos <= eff_marker;
      s1_start <= !eff_marker && (eff_beat == {GFL_BEAT_IDX_W{1'b0}});
      s1_last <= eff_last_beat;
      s1_period_end <= eff_last_beat && eff_last_cw;
    end
  end

  always @(posedge clk) begin
    if (pma_rx_valid) begin
      s1_data <= aligned;
      s1_group_errs <= group_errs;
    end
  end

  // OFFSET AND HYSTERESIS COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_HUNT;
      offset <= {OFFSET_W{1'b0}};
      good_cnt <= {GOOD_W{1'b0}};
      bad_cnt <= {GOOD_W{1'b0}};
      uncorr_cnt <= {UNCORR_W{1'b0}};
      nobeat_cnt <= {GFL_TIMER_W{1'b0}};
      have_count <= 1'b0;
      next_count <= {GFL_LF_COUNT_W{1'b0}};
    end else if (cfg_lane_rst) begin
      state <= ST_HUNT;
      offset <= {OFFSET_W{1'b0}};
      good_cnt <= {GOOD_W{1'b0}};
      bad_cnt <= {GOOD_W{1'b0}};
      uncorr_cnt <= {UNCORR_W{1'b0}};
      nobeat_cnt <= {GFL_TIMER_W{1'b0}};
      have_count <= 1'b0;
    end else begin
      state <= state_next;

      if (hunt_slip) begin
        offset <= (offset == LAST_OFFSET) ? {OFFSET_W{1'b0}} : offset + 1'b1;
      end

      if (hunt_hit) begin
        good_cnt <= 1;
      end else if (verifying && good_marker) begin
        good_cnt <= good_next[GOOD_W-1:0];
      end

      if (!locked_next || !locked) begin
        bad_cnt <= {GOOD_W{1'b0}};
      end else if (bad_marker) begin
        bad_cnt <= bad_next[GOOD_W-1:0];
      end else if (good_marker) begin
        bad_cnt <= {GOOD_W{1'b0}};
      end

      if (!locked_next || !locked) begin
        uncorr_cnt <= {UNCORR_W{1'b0}};
      end else if (verdict && dec_cw_uncorr) begin
        uncorr_cnt <= uncorr_next[UNCORR_W-1:0];
      end else if (correctable) begin
        uncorr_cnt <= {UNCORR_W{1'b0}};
      end

      if (pma_rx_valid) begin
        nobeat_cnt <= {GFL_TIMER_W{1'b0}};
      end else if (!nobeat_next[GFL_TIMER_W]) begin
        nobeat_cnt <= nobeat_next[GFL_TIMER_W-1:0];
      end

      // The first correctable codeword after lock sets the count. An
      // uncorrectable one still moves the expected count on, so a single bad
      // codeword is left to the uncorrectable-run rule.
      if (!locked_next || !locked) begin
        have_count <= 1'b0;
      end else if (correctable) begin
        have_count <= 1'b1;
        next_count <= dec_cw_count + 1'b1;
      end else if (verdict) begin
        next_count <= next_count + 1'b1;
      end
    end
  end

  // OUTPUT
  reg al_valid_r;
  reg al_start_r;
  reg al_last_r;
  reg [GFL_BEAT_W-1:0] al_data_r;
  reg al_locked_r;
  reg al_ev_lock_loss_r;
  reg al_cw_kept_r;

  wire pass = s1_valid && !s1_marker_pos && locked && locked_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_valid_r <= 1'b0;
      al_start_r <= 1'b0;
      al_last_r <= 1'b0;
      al_locked_r <= 1'b0;
      al_ev_lock_loss_r <= 1'b0;
      al_cw_kept_r <= 1'b0;
    end else if (cfg_lane_rst) begin
      al_valid_r <= 1'b0;
      al_start_r <= 1'b0;
      al_last_r <= 1'b0;
      al_locked_r <= 1'b0;
      al_ev_lock_loss_r <= 1'b0;
      al_cw_kept_r <= 1'b0;
    end else begin
      al_valid_r <= pass;
      al_start_r <= pass && s1_start;
      al_last_r <= pass && s1_last;
      al_locked_r <= locked_next;
      al_ev_lock_loss_r <= loss;
      al_cw_kept_r <= locked && correctable && !loss_count;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      al_data_r <= s1_data;
    end
  end

  // CODEWORDS IN THE DECODER
  // A correcting codeword leaves the decoder 107 cycles after its last beat,
  // so verdicts of codewords passed before a loss of lock can arrive after a
  // quick relock. At a loss every codeword still in the decoder is marked
  // stale, and its verdict is ignored by the loss rules and the health window.
  reg [INFLIGHT_W-1:0] inflight;
  reg [INFLIGHT_W-1:0] stale_cnt;

  wire cw_passed = al_valid_r && al_last_r;
  wire [INFLIGHT_W-1:0] inflight_next = inflight + {{(INFLIGHT_W - 1) {1'b0}}, cw_passed} -
      {{(INFLIGHT_W - 1) {1'b0}}, dec_cw_done};
  wire stale_done = dec_cw_done && stale;
  wire [INFLIGHT_W-1:0] stale_next = loss ? inflight_next :
      stale_cnt - {{(INFLIGHT_W - 1) {1'b0}}, stale_done};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= {INFLIGHT_W{1'b0}};
      stale_cnt <= {INFLIGHT_W{1'b0}};
      stale <= 1'b0;
    end else if (cfg_lane_rst) begin
      inflight <= {INFLIGHT_W{1'b0}};
      stale_cnt <= {INFLIGHT_W{1'b0}};
      stale <= 1'b0;
    end else begin
      inflight <= inflight_next;
      stale_cnt <= stale_next;
      stale <= (stale_next != {INFLIGHT_W{1'b0}});
    end
  end

  assign al_valid = al_valid_r;
  assign al_start = al_start_r;
  assign al_data = al_data_r;
  assign al_locked = al_locked_r;
  assign al_ev_lock_loss = al_ev_lock_loss_r;
  assign al_cw_stale = stale;
  assign al_cw_kept = al_cw_kept_r;

endmodule
