module tb_align;

  `include "gfl_defs.vh"

  localparam int LANE = 2;
  localparam int DEC_DELAY = 6;  // last beat to decoder verdict
  localparam int MATCHING_ERRS = GFL_MARKER_MAX_ERR;
  localparam logic [GFL_BEAT_W-1:0] MARKER_BEAT = {GFL_MARKER_TAG, 3'(LANE), GFL_MARKER_PATTERN};

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic cfg_lane_rst;
  logic [11:0] cfg_marker_ivl;
  logic [3:0] cfg_lock_good;
  logic [3:0] cfg_loss_bad;
  logic [7:0] cfg_loss_uncorr;
  logic [GFL_TIMER_W-1:0] cfg_nobeat_timeout;
  logic pma_rx_valid;
  logic [GFL_BEAT_W-1:0] pma_rx_data;
  logic dec_cw_done;
  logic dec_cw_uncorr;
  logic [GFL_LF_COUNT_W-1:0] dec_cw_count;
  logic al_valid;
  logic al_start;
  logic [GFL_BEAT_W-1:0] al_data;
  logic al_locked;
  logic al_ev_lock_loss;
  logic al_cw_stale;

  gfl_align u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_lane_rst      (cfg_lane_rst),
      .cfg_marker_ivl    (cfg_marker_ivl),
      .cfg_lock_good     (cfg_lock_good),
      .cfg_loss_bad      (cfg_loss_bad),
      .cfg_loss_uncorr   (cfg_loss_uncorr),
      .cfg_nobeat_timeout(cfg_nobeat_timeout),
      .pma_rx_valid      (pma_rx_valid),
      .pma_rx_data       (pma_rx_data),
      .dec_cw_done       (dec_cw_done),
      .dec_cw_uncorr     (dec_cw_uncorr),
      .dec_cw_count      (dec_cw_count),
      .al_valid          (al_valid),
      .al_start          (al_start),
      .al_data           (al_data),
      .al_locked         (al_locked),
      .al_ev_lock_loss   (al_ev_lock_loss),
      .al_cw_stale       (al_cw_stale)
  );

  // HEALTH WINDOW AND LANE ID
  logic [GFL_HEALTH_WINDOW_W-1:0] cfg_health_window;
  logic [GFL_HEALTH_UNCORR_W-1:0] cfg_health_uncorr;
  logic [GFL_HEALTH_CORR_W-1:0] cfg_health_corr;
  logic [GFL_HEALTH_CLEAN_W-1:0] cfg_health_clean;
  logic [GFL_CORR_COUNT_W-1:0] dec_corr_count;
  logic [GFL_LF_W-1:0] dec_lane_field;
  logic ex_lane_healthy;
  logic [GFL_LANE_W-1:0] ex_lane_id;
  logic [GFL_STATUS_MASK_W-1:0] ex_local_locked;
  logic [GFL_STATUS_MASK_W-1:0] ex_local_healthy;

  gfl_rx_health #(
      .NUM_LANES(1)
  ) u_health (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_lane_rst     (cfg_lane_rst),
      .cfg_health_window(cfg_health_window),
      .cfg_health_uncorr(cfg_health_uncorr),
      .cfg_health_corr  (cfg_health_corr),
      .cfg_health_clean (cfg_health_clean),
      .al_locked        (al_locked),
      .al_ev_lock_loss  (al_ev_lock_loss),
      .al_cw_stale      (al_cw_stale),
      .dec_valid        (dec_cw_done),
      .dec_last         (dec_cw_done),
      .dec_uncorr       (dec_cw_uncorr),
      .dec_corr_count   (dec_corr_count),
      .dec_lane_field   (dec_lane_field),
      .ex_lane_healthy  (ex_lane_healthy),
      .ex_lane_id       (ex_lane_id),
      .ex_local_locked  (ex_local_locked),
      .ex_local_healthy (ex_local_healthy)
  );

  string test_name;
  int seed;
  int errors;
  longint cycle;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR seed %0d test %s cycle %0d: %s", seed, test_name, cycle, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // CODEWORD BEATS
  // Beat 0 carries the codeword number and beat 32 its count, the rest is a
  // hash of the seed, the number and the beat.
  function automatic logic [63:0] mix64(logic [63:0] x);
    x = x + 64'h9e3779b97f4a7c15;
    x = (x ^ (x >> 30)) * 64'hbf58476d1ce4e5b9;
    x = (x ^ (x >> 27)) * 64'h94d049bb133111eb;
    return x ^ (x >> 31);
  endfunction

  function automatic logic [GFL_BEAT_W-1:0] cw_beat(int unsigned cw, int beat);
    logic [63:0] key = {16'(seed), 32'(cw), 16'(beat)} << 2;
    logic [63:0] w2 = mix64(key + 2);
    logic [GFL_BEAT_W-1:0] v = {w2[31:0], mix64(key + 1), mix64(key)};
    if (beat == 0) v[31:0] = cw;
    if (beat == GFL_PAR_BEAT) v[GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W] = GFL_LF_COUNT_W'(cw);
    return v;
  endfunction

  // SOURCE AND LANE MODEL
  int ivl;
  int lane_offset;
  int valid_pct;
  int gap_len;
  int pause_len;
  int marker_errs_min;
  int marker_errs_max;
  int err_plan[$];
  bit src_on;

  bit tx_at_marker;
  int tx_beat;
  int unsigned tx_cw;
  int tx_cw_in_ivl;
  int unsigned markers_sent;
  int marker_errs_log[int unsigned];
  logic [GFL_BEAT_W-1:0] tx_prev;
  longint beats_sent;
  int gap_left;

  function automatic void next_tx_beat(output logic [GFL_BEAT_W-1:0] beat, output bit is_marker);
    is_marker = tx_at_marker;
    if (tx_at_marker) begin
      int errs;
      int flipped[$];
      beat = MARKER_BEAT;
      if (err_plan.size() > 0) errs = err_plan.pop_front();
      else errs = $urandom_range(marker_errs_min, marker_errs_max);
      while (flipped.size() < errs) begin
        int b = $urandom_range(0, GFL_MARKER_CMP_W - 1);
        bit seen = 0;
        foreach (flipped[i]) if (flipped[i] == b) seen = 1;
        if (!seen) begin
          flipped.push_back(b);
          beat[b] = !beat[b];
        end
      end
      marker_errs_log[markers_sent] = errs;
      markers_sent++;
      tx_at_marker = 0;
    end else begin
      beat = cw_beat(tx_cw, tx_beat);
      tx_beat++;
      if (tx_beat == GFL_CW_BEATS) begin
        tx_beat = 0;
        tx_cw++;
        tx_cw_in_ivl++;
        if (tx_cw_in_ivl == ivl) begin
          tx_cw_in_ivl = 0;
          tx_at_marker = 1;
        end
      end
    end
  endfunction

  function automatic logic [GFL_BEAT_W-1:0] noise();
    logic [GFL_BEAT_W-1:0] v;
    for (int w = 0; w < GFL_BEAT_W / 32; w++) v[w*32+:32] = $urandom;
    return v;
  endfunction

  // Received beat r is bits [319-d:160-d] of {sent beat r, sent beat r-1},
  // so the stream arrives d bits late.
  always @(posedge clk) begin
    if (!src_on) begin
      pma_rx_valid <= 1'b0;
      pma_rx_data  <= noise();
    end else if (pause_len > 0) begin
      pause_len <= pause_len - 1;
      pma_rx_valid <= 1'b0;
      pma_rx_data <= noise();
    end else if (gap_left > 0) begin
      gap_left <= gap_left - 1;
      pma_rx_valid <= 1'b0;
      pma_rx_data <= noise();
    end else if ($urandom_range(0, 99) < valid_pct) begin
      logic [GFL_BEAT_W-1:0] beat;
      logic [2*GFL_BEAT_W-1:0] pair;
      bit is_marker;
      next_tx_beat(beat, is_marker);
      pair = {beat, tx_prev} >> (GFL_BEAT_W - lane_offset);
      tx_prev = beat;
      pma_rx_valid <= 1'b1;
      pma_rx_data  <= pair[GFL_BEAT_W-1:0];
      beats_sent   <= beats_sent + 1;
      if (is_marker && gap_len > 0) gap_left <= gap_len;
    end else begin
      pma_rx_valid <= 1'b0;
      pma_rx_data  <= noise();
    end
  end

  // OUTPUT MONITOR AND DECODER MODEL
  // Each verdict records the lock its codeword was passed in, so the
  // testbench knows which verdicts belong to the present lock.
  typedef struct {
    longint due;
    bit uncorr;
    bit skipped;
    logic [GFL_LF_COUNT_W-1:0] count;
    logic [GFL_LANE_W-1:0] lane_id;
    logic [GFL_CORR_COUNT_W-1:0] corr;
    int lock;
  } verdict_t;

  verdict_t verdicts[$];
  int uncorr_plan[$];
  int count_bias;
  bit count_skip_once;
  int skip_by;
  int dec_delay;
  logic [GFL_LANE_W-1:0] far_lane_id;
  int corr_symbols;
  int fresh_done;
  int lock_number;
  longint skip_verdict_cycle;
  longint uncorr_loss_cycle;
  int uncorr_run;

  logic locked_q;
  bit first_after_lock;
  bit in_cw;
  int mon_beat;
  logic [GFL_LF_COUNT_W-1:0] mon_count;
  int unsigned mon_cw;
  bit have_prev;
  int unsigned prev_cw;
  int unsigned cw_ok;
  int unsigned first_cw;
  int unsigned last_done_cw;
  bit have_done;
  int lock_count;
  int loss_count;
  longint loss_cycle;
  int unsigned loss_last_cw;
  bit loss_had_done;
  int invalid_run;
  int loss_invalid_run;

  always @(posedge clk) begin
    locked_q <= al_locked;
    invalid_run <= pma_rx_valid ? 0 : invalid_run + 1;
    if (al_locked && !locked_q) begin
      lock_count <= lock_count + 1;
      first_after_lock = 1;
      lock_number++;
      fresh_done = 0;
    end
    if (al_ev_lock_loss) begin
      loss_count <= loss_count + 1;
      loss_cycle <= cycle;
      loss_last_cw <= last_done_cw;
      loss_had_done <= have_done;
      loss_invalid_run <= invalid_run;
    end
    if (!al_locked) begin
      in_cw = 0;
      have_prev = 0;
    end

    if (al_valid) begin
      if (al_start) begin
        if (in_cw) fail($sformatf("start inside codeword %0d at beat %0d", mon_cw, mon_beat));
        mon_cw = al_data[31:0];
        if (first_after_lock) begin
          if (mon_cw % ivl != 0)
            fail($sformatf("codeword %0d after lock follows no marker", mon_cw));
          first_after_lock = 0;
          first_cw = mon_cw;
        end else if (have_prev && mon_cw != prev_cw + 1) begin
          fail($sformatf("codeword %0d follows codeword %0d", mon_cw, prev_cw));
        end
        mon_beat = 0;
        in_cw = 1;
      end
      if (!in_cw) begin
        fail("beat outside a codeword");
      end else begin
        automatic logic [GFL_BEAT_W-1:0] e = cw_beat(mon_cw, mon_beat);
        if (al_data !== e) begin
          fail($sformatf("cw %0d beat %0d: expected %h, seen %h", mon_cw, mon_beat, e, al_data));
        end
        if (mon_beat == GFL_PAR_BEAT) mon_count = al_data[GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W];
        mon_beat++;
        if (mon_beat == GFL_CW_BEATS) begin
          automatic verdict_t v;
          in_cw = 0;
          have_prev = 1;
          prev_cw = mon_cw;
          last_done_cw = mon_cw;
          have_done = 1;
          cw_ok <= cw_ok + 1;
          v.due = cycle + longint'(dec_delay);
          v.uncorr = (uncorr_plan.size() > 0) ? bit'(uncorr_plan.pop_front()) : 1'b0;
          v.count = GFL_LF_COUNT_W'(int'(mon_count) + count_bias);
          v.lane_id = far_lane_id;
          v.corr = v.uncorr ? '0 : GFL_CORR_COUNT_W'(corr_symbols);
          v.lock = lock_number;
          v.skipped = count_skip_once && !v.uncorr;
          if (v.skipped) begin
            v.count = v.count + GFL_LF_COUNT_W'(skip_by);
            count_skip_once = 0;
          end
          verdicts.push_back(v);
        end
      end
    end

    // A lane reset empties the decoder, as in gfl_rs_dec.
    dec_cw_done    <= 1'b0;
    dec_cw_uncorr  <= 1'($urandom);
    dec_cw_count   <= GFL_LF_COUNT_W'($urandom);
    dec_corr_count <= GFL_CORR_COUNT_W'($urandom);
    dec_lane_field <= GFL_LF_W'($urandom);
    if (cfg_lane_rst) begin
      verdicts.delete();
    end else if (verdicts.size() > 0 && verdicts[0].due <= cycle) begin
      automatic verdict_t v = verdicts.pop_front();
      dec_cw_done    <= 1'b1;
      dec_cw_uncorr  <= v.uncorr;
      dec_corr_count <= v.corr;
      if (!v.uncorr) begin
        dec_cw_count <= v.count;
        dec_lane_field[GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W] <= v.count;
        dec_lane_field[GFL_LF_LANE_LSB+:GFL_LANE_W] <= v.lane_id;
      end
      if (v.lock == lock_number && al_locked) fresh_done++;
      if (v.skipped) skip_verdict_cycle = cycle;
      uncorr_run = v.uncorr ? uncorr_run + 1 : 0;
      if (uncorr_run == int'(cfg_loss_uncorr)) uncorr_loss_cycle = cycle;
    end
  end

  // TEST STEPS
  // Test steps read the design after its registers have settled.
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  function automatic longint period_beats();
    return longint'(GFL_CW_BEATS * ivl + 1);
  endfunction

  task automatic lane_reset();
    tick();
    cfg_lane_rst <= 1'b1;
    tick();
    cfg_lane_rst <= 1'b0;
  endtask

  // A hunt from offset 0 checks one marker period at each offset, plus the
  // skipped beat at every slip, and then needs lock_good markers.
  task automatic wait_lock(int from_offset);
    longint start = beats_sent;
    int slip_count = (lane_offset - from_offset + GFL_BEAT_W) % GFL_BEAT_W;
    longint slips = longint'(slip_count);
    longint good = longint'(cfg_lock_good);
    longint bound = (slips + 1) * (period_beats() + 1) + (good - 1) * period_beats() + 8;
    tick();
    while (!al_locked) begin
      tick();
      if (beats_sent - start > bound) begin
        fail($sformatf("no lock at offset %0d within %0d beats", lane_offset, bound));
        return;
      end
    end
  endtask

  task automatic wait_codewords(int n);
    int unsigned target = cw_ok + n;
    longint waits = longint'(n) + 2;
    longint limit = cycle + waits * (period_beats() + longint'(GFL_CW_BEATS)) * 4;
    while (cw_ok < target) begin
      tick();
      if (cycle > limit) begin
        fail($sformatf("%0d codewords not delivered", n));
        return;
      end
    end
  endtask

  task automatic wait_markers(int n);
    int unsigned target = markers_sent + n;
    while (markers_sent < target) tick();
  endtask

  task automatic configure(int n, int good, int bad, int uncorr, int timeout);
    ivl = n;
    cfg_marker_ivl = 12'(n);
    cfg_lock_good = 4'(good);
    cfg_loss_bad = 4'(bad);
    cfg_loss_uncorr = 8'(uncorr);
    cfg_nobeat_timeout = GFL_TIMER_W'(timeout);
  endtask

  task automatic check_losses(int expected, string where);
    if (loss_count != expected) begin
      fail($sformatf("%s: %0d lock losses, expected %0d", where, loss_count, expected));
    end
  endtask

  task automatic test_offsets(int first, int last);
    configure(2, 2, 3, 8, 1024);
    valid_pct = 85;
    marker_errs_max = MATCHING_ERRS;
    src_on = 1;
    for (int d = first; d <= last; d++) begin
      tick();
      cfg_lane_rst <= 1'b1;
      lane_offset = d;
      tick();
      cfg_lane_rst <= 1'b0;
      wait_lock(0);
      wait_codewords(2);
    end
    check_losses(0, "offsets");
  endtask

  task automatic test_gap_marker();
    int offsets[3] = '{1, 80, 159};
    configure(2, 2, 3, 8, 1024);
    valid_pct = 100;
    lane_offset = offsets[0];
    src_on = 1;
    foreach (offsets[i]) begin
      for (int gap = 1; gap <= 3; gap += 2) begin
        gap_len = gap;
        marker_errs_min = (i == 1) ? MATCHING_ERRS : 0;
        marker_errs_max = MATCHING_ERRS;
        tick();
        cfg_lane_rst <= 1'b1;
        lane_offset = offsets[i];
        tick();
        cfg_lane_rst <= 1'b0;
        wait_lock(0);
        wait_codewords(4);
      end
    end
    check_losses(0, "gap inside marker");
  endtask

  task automatic test_hysteresis();
    int unsigned m3;
    configure(4, 3, 3, 8, 1024);
    valid_pct = 90;
    lane_offset = 37;
    src_on = 1;

    // lock through a mix of good and bad markers
    marker_errs_max = 12;
    lane_reset();
    while (!al_locked) tick();
    marker_errs_max = MATCHING_ERRS;
    wait_codewords(1);
    for (int j = 0; j < int'(cfg_lock_good); j++) begin
      int unsigned m = first_cw / ivl - j;
      if (marker_errs_log[m] > MATCHING_ERRS) begin
        fail($sformatf("locked at marker %0d after bad marker %0d", first_cw / ivl, m));
      end
    end

    // markers with the most errors allowed
    marker_errs_min = MATCHING_ERRS;
    wait_markers(8);
    marker_errs_min = 0;
    check_losses(0, "markers within the error limit");

    // runs of bad markers shorter than loss_bad
    err_plan = '{9, 9, 0, 12, 9, 8, 9, 9, 3};
    wait_markers(10);
    check_losses(0, "short bad marker runs");

    // three bad markers in a row lose lock at the third
    err_plan = '{9, 20, 9};
    wait_markers(4);
    repeat (5) tick();
    check_losses(1, "bad marker run");
    m3 = (loss_last_cw + 1) / ivl;
    if ((loss_last_cw + 1) % ivl != 0 || marker_errs_log[m3] <= MATCHING_ERRS ||
        marker_errs_log[m3-1] <= MATCHING_ERRS || marker_errs_log[m3-2] <= MATCHING_ERRS) begin
      fail($sformatf("lock lost after codeword %0d, not at the third bad marker", loss_last_cw));
    end
    wait_lock(lane_offset);
    wait_codewords(3);
    check_losses(1, "relock");
  endtask

  task automatic test_dec_feedback();
    configure(2, 2, 3, 4, 1024);
    valid_pct = 90;
    lane_offset = 20;
    src_on = 1;
    lane_reset();
    wait_lock(0);

    // the first count after lock is taken as it is, and 4095 is followed by 0
    tick();
    while (first_after_lock) tick();
    count_bias = 4093 - int'(first_cw % 4096);
    wait_codewords(8);
    check_losses(0, "count bias and wrap");

    // a count that skips one loses lock at once
    count_skip_once = 1;
    skip_verdict_cycle = 0;
    while (skip_verdict_cycle == 0) tick();
    repeat (4) tick();
    check_losses(1, "count skip");
    if (loss_cycle != skip_verdict_cycle + 2) begin
      fail($sformatf("count skip at cycle %0d, lock lost at %0d", skip_verdict_cycle, loss_cycle));
    end

    // uncorrectable runs one short of the limit, then a run at the limit
    wait_lock(lane_offset);
    uncorr_plan = '{1, 1, 1, 0, 1, 0, 1, 1, 1, 0};
    wait_codewords(12);
    check_losses(1, "short uncorrectable runs");
    uncorr_plan = '{1, 1, 1, 1};
    while (loss_count < 2) tick();
    tick();
    if (loss_cycle != uncorr_loss_cycle + 2) begin
      fail($sformatf(
           "fourth uncorrectable at cycle %0d, lock lost at %0d", uncorr_loss_cycle, loss_cycle));
    end
    wait_lock(lane_offset);
    wait_codewords(3);
    check_losses(2, "relock");
  endtask

  task automatic test_timeout();
    configure(2, 2, 3, 8, 50);
    valid_pct = 100;
    lane_offset = 5;
    src_on = 1;
    lane_reset();
    wait_lock(0);
    wait_codewords(2);
    pause_len = 49;
    wait_codewords(3);
    check_losses(0, "49 cycles without a beat");
    pause_len = 50;
    while (loss_count == 0) tick();
    tick();
    if (loss_invalid_run != 50) begin
      fail($sformatf("lock lost after %0d cycles without a beat", loss_invalid_run));
    end
    wait_lock(lane_offset);
    wait_codewords(2);
    check_losses(1, "relock");
  endtask

  task automatic test_lane_reset();
    configure(2, 2, 3, 8, 1024);
    valid_pct = 85;
    lane_offset = 100;
    src_on = 1;
    lane_reset();
    wait_lock(0);
    wait_codewords(2);
    while (!(in_cw && mon_beat == 17)) tick();
    lane_reset();
    tick();
    if (al_locked || al_valid) fail("lane reset left the lane locked");
    wait_lock(0);
    wait_codewords(2);
    cfg_lane_rst <= 1'b1;
    tick();
    repeat (100) begin
      tick();
      if (al_locked || al_valid) fail("locked while in lane reset");
    end
    cfg_lane_rst <= 1'b0;
    wait_lock(0);
    wait_codewords(2);
    check_losses(0, "lane reset");
  endtask

  task automatic test_ivl1024();
    configure(1024, 2, 3, 8, 1024);
    valid_pct = 100;
    lane_offset = 3;
    src_on = 1;
    lane_reset();
    wait_lock(0);
    wait_codewords(3);
    check_losses(0, "interval 1024");
  endtask

  // A loss of lock with verdicts still in the decoder and a quick relock.
  // The verdicts of the old lock arrive after the relock, with corrected
  // symbols or uncorrectable flags that would spoil the first health window,
  // and with the old counts and lane ID. Only the first loss may count, and
  // the count rule, lane ID and health window start from the new lock.
  task automatic test_stale_verdicts();
    int stale_late = 0;
    valid_pct = 95;
    dec_delay = 150;
    cfg_health_window = 4;
    cfg_health_uncorr = 0;
    cfg_health_corr = 10;
    cfg_health_clean = 1;
    for (int run = 0; run < 32; run++) begin
      int n = 1 + run % 2;
      int good = 1 + (run / 2) % 2;
      int uncorr = (run / 4) % 4;
      bit by_count = (run / 16) % 2;
      bit stale_uncorr = run % 3 == 0;
      int losses;
      int old_lock;
      logic [GFL_LANE_W-1:0] new_id;
      string where;

      // the stream restarts at a marker for the new interval
      src_on = 0;
      tick();
      configure(n, good, 3, uncorr, 1024);
      tx_cw = (tx_cw + 2) / 2 * 2;
      tx_beat = 0;
      tx_cw_in_ivl = 0;
      tx_at_marker = 1;
      src_on = 1;
      where = $sformatf("interval %0d, lock_good %0d, loss_uncorr %0d, %s", n, good, uncorr,
                        by_count ? "count jump" : "uncorrectable run");
      lane_offset = $urandom_range(0, 7);
      far_lane_id = GFL_LANE_W'($urandom);
      corr_symbols = 0;
      uncorr_plan.delete();
      lane_reset();
      wait_lock(0);
      wait_codewords(6);
      losses = loss_count;
      old_lock = lock_number;

      // codewords in flight at the loss spoil a window if counted
      if (by_count) begin
        corr_symbols = 4;
        skip_by = 3;
        count_skip_once = 1;
        uncorr_plan.push_back(0);
      end else begin
        repeat ((uncorr == 0) ? 1 : uncorr) uncorr_plan.push_back(1);
      end
      repeat (6) uncorr_plan.push_back(stale_uncorr ? 1 : 0);
      if (!stale_uncorr) corr_symbols = 15;
      while (loss_count == losses) tick();
      uncorr_plan.delete();
      corr_symbols = 0;
      skip_by = 1;
      new_id = far_lane_id + 1'b1;
      far_lane_id = new_id;

      wait_lock(lane_offset);
      foreach (verdicts[i]) if (verdicts[i].lock == old_lock) stale_late++;
      if (ex_lane_healthy) fail({where, ": healthy at relock"});
      while (!ex_lane_healthy && loss_count == losses + 1) begin
        tick();
        if (fresh_done > int'(cfg_health_window)) begin
          fail($sformatf("%s: not healthy after %0d codewords of the new lock", where, fresh_done));
          break;
        end
      end
      if (ex_lane_healthy && fresh_done != int'(cfg_health_window)) begin
        fail($sformatf("%s: healthy after %0d codewords of the new lock", where, fresh_done));
      end
      if (ex_local_locked != GFL_STATUS_MASK_W'(1) << new_id) begin
        fail($sformatf("%s: lane ID mask %02h, far lane %0d", where, ex_local_locked, new_id));
      end
      wait_codewords(4);
      if (!al_locked) fail({where, ": unlocked after the relock"});
      check_losses(losses + 1, where);

      // the count rule runs from the first codeword of the new lock
      losses = loss_count;
      count_skip_once = 1;
      skip_verdict_cycle = 0;
      while (skip_verdict_cycle == 0) tick();
      repeat (4) tick();
      check_losses(losses + 1, {where, ", count skip after the relock"});
      if (loss_cycle != skip_verdict_cycle + 2) begin
        fail($sformatf("%s: count skip at cycle %0d, lock lost at %0d", where, skip_verdict_cycle,
                       loss_cycle));
      end
    end
    $display("verdicts of an earlier lock still in the decoder at a relock: %0d", stale_late);
    if (stale_late == 0) fail("no verdict of an earlier lock arrived after a relock");
  endtask

  // WATCHDOG
  initial begin
    longint max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    wait (cycle > max_cycles);
    $display("TEST FAILED: seed %0d test %s stopped after %0d cycles", seed, test_name, cycle);
    $finish;
  end

  initial begin
    errors = 0;
    cycle = 0;
    src_on = 0;
    valid_pct = 100;
    gap_len = 0;
    pause_len = 0;
    gap_left = 0;
    marker_errs_min = 0;
    marker_errs_max = 0;
    tx_at_marker = 1;
    tx_beat = 0;
    tx_cw = 0;
    tx_cw_in_ivl = 0;
    markers_sent = 0;
    tx_prev = '0;
    beats_sent = 0;
    count_bias = 0;
    count_skip_once = 0;
    skip_by = 1;
    dec_delay = DEC_DELAY;
    far_lane_id = '0;
    corr_symbols = 0;
    fresh_done = 0;
    lock_number = 0;
    cfg_health_window = 8;
    cfg_health_uncorr = 1;
    cfg_health_corr = 100;
    cfg_health_clean = 1;
    uncorr_run = 0;
    lock_count = 0;
    loss_count = 0;
    cw_ok = 0;
    in_cw = 0;
    have_prev = 0;
    have_done = 0;
    first_after_lock = 0;
    invalid_run = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "offsets_low";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    cfg_lane_rst = 1'b0;
    configure(2, 2, 3, 8, 1024);
    lane_offset = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "offsets_low": test_offsets(0, 79);
      "offsets_high": test_offsets(80, 159);
      "gap_marker": test_gap_marker();
      "hysteresis": test_hysteresis();
      "dec_feedback": test_dec_feedback();
      "timeout": test_timeout();
      "lane_reset": test_lane_reset();
      "ivl1024": test_ivl1024();
      "stale_verdicts": test_stale_verdicts();
      default: fail({"unknown test ", test_name});
    endcase

    repeat (10) @(posedge clk);
    $display("locks %0d, lock losses %0d, codewords checked %0d, beats sent %0d, markers %0d",
             lock_count, loss_count, cw_ok, beats_sent, markers_sent);
    if (errors == 0 && cw_ok > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
