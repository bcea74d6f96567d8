module tb_enc_align;

  `include "gfl_defs.vh"

  localparam int LANE_ID = 3;
  localparam int IVL = 3;
  localparam int OFFSET = 57;
  localparam int LANE_DELAY = 7;
  localparam int DEC_DELAY = 6;
  localparam int LOSS_BOUND = 200;  // cycles from a framer disable to lock loss
  localparam logic [GFL_BEAT_W-1:0] MARKER_BEAT = {GFL_MARKER_TAG, 3'(LANE_ID), GFL_MARKER_PATTERN};

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic cfg_lane_tx_en;
  logic enc_slot_req;
  logic sp_slot_valid;
  logic [GFL_FLIT_W-1:0] sp_slot_flit;
  logic pma_tx_strobe;
  logic [GFL_BEAT_W-1:0] pma_tx_data;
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

  gfl_fec_enc #(
      .LANE_ID(LANE_ID)
  ) u_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_lane_rst  (1'b0),
      .cfg_lane_tx_en(cfg_lane_tx_en),
      .cfg_marker_ivl(12'(IVL)),
      .enc_slot_req  (enc_slot_req),
      .sp_slot_valid (sp_slot_valid),
      .sp_slot_flit  (sp_slot_flit),
      .pma_tx_strobe (pma_tx_strobe),
      .pma_tx_data   (pma_tx_data)
  );

  gfl_align u_align (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_lane_rst      (1'b0),
      .cfg_marker_ivl    (12'(IVL)),
      .cfg_lock_good     (4'd2),
      .cfg_loss_bad      (4'd3),
      .cfg_loss_uncorr   (8'd8),
      .cfg_nobeat_timeout(GFL_TIMER_W'(1024)),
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

  int seed;
  int errors;
  longint cycle;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("ERROR seed %0d test enc_loop cycle %0d: %s", seed, cycle, what);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // SPRAYER MODEL AND STROBES
  logic req_d1;

  always @(posedge clk) begin
    req_d1 <= enc_slot_req;
    for (int w = 0; w < GFL_FLIT_W / 32; w++) sp_slot_flit[w*32+:32] <= $urandom;
    sp_slot_valid <= 1'($urandom);
    pma_tx_strobe <= ($urandom_range(0, 99) < 92);
  end

  // TX RECORD
  // Every codeword the framer sends is kept by its count, and the lane
  // carries each beat taken by a strobe to the aligner after a fixed delay.
  logic [GFL_CW_W-1:0] sent[int unsigned];
  logic [GFL_CW_W-1:0] tx_cw;
  int tx_beat;
  bit tx_streaming;
  int unsigned tx_markers;
  logic [GFL_BEAT_W-1:0] lane_q[$];
  logic [GFL_BEAT_W-1:0] lane_prev;
  longint lane_due[$];

  always @(posedge clk) begin
    if (pma_tx_strobe && rst_n) begin
      if (pma_tx_data == MARKER_BEAT) begin
        if (tx_streaming && tx_beat != 0) fail("marker inside a codeword");
        tx_streaming = 1;
        tx_beat = 0;
        tx_markers++;
      end else if (tx_streaming) begin
        tx_cw[tx_beat*GFL_BEAT_W+:GFL_BEAT_W] = pma_tx_data;
        tx_beat++;
        if (tx_beat == GFL_CW_BEATS) begin
          automatic int unsigned count = 32'(tx_cw[GFL_LF_LSB+GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W]);
          sent[count] = tx_cw;
          tx_beat = 0;
        end
      end
      lane_q.push_back(pma_tx_data);
      lane_due.push_back(cycle + longint'(LANE_DELAY));
    end
    if (!cfg_lane_tx_en) tx_streaming = 0;

    pma_rx_valid <= 1'b0;
    pma_rx_data  <= '0;
    if (lane_due.size() > 0 && lane_due[0] <= cycle) begin
      automatic logic [  GFL_BEAT_W-1:0] beat = lane_q.pop_front();
      automatic logic [2*GFL_BEAT_W-1:0] pair = {beat, lane_prev} >> (GFL_BEAT_W - OFFSET);
      void'(lane_due.pop_front());
      lane_prev = beat;
      pma_rx_valid <= 1'b1;
      pma_rx_data  <= pair[GFL_BEAT_W-1:0];
    end
  end

  // RX CHECK AND DECODER MODEL
  logic [GFL_CW_W-1:0] rx_cw;
  int rx_beat;
  bit rx_in_cw;
  bit checking;
  bit have_prev;
  int unsigned prev_count;
  int unsigned cw_ok;
  int lock_count;
  int loss_count;
  longint loss_cycle;
  longint verdict_due[$];
  logic [GFL_LF_COUNT_W-1:0] verdict_count[$];
  logic locked_q;

  always @(posedge clk) begin
    locked_q <= al_locked;
    if (al_locked && !locked_q) lock_count++;
    if (al_ev_lock_loss) begin
      loss_count++;
      loss_cycle = cycle;
    end
    if (!al_locked) begin
      rx_in_cw  = 0;
      have_prev = 0;
    end
    if (al_valid) begin
      if (al_start) begin
        rx_in_cw = 1;
        rx_beat  = 0;
      end
      if (rx_in_cw) begin
        rx_cw[rx_beat*GFL_BEAT_W+:GFL_BEAT_W] = al_data;
        rx_beat++;
        if (rx_beat == GFL_CW_BEATS) begin
          automatic int unsigned count = 32'(rx_cw[GFL_LF_LSB+GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W]);
          rx_in_cw = 0;
          verdict_due.push_back(cycle + longint'(DEC_DELAY));
          verdict_count.push_back(GFL_LF_COUNT_W'(count));
          if (checking) begin
            if (rx_cw[GFL_LF_LSB+:GFL_LF_LANE_W] != 3'(LANE_ID)) fail("wrong lane ID");
            if (!sent.exists(count) || sent[count] != rx_cw) begin
              fail($sformatf("codeword with count %0d differs from the one sent", count));
            end
            if (have_prev && count != prev_count + 1) begin
              fail($sformatf("count %0d follows %0d", count, prev_count));
            end
            have_prev  = 1;
            prev_count = count;
            cw_ok++;
          end
        end
      end
    end

    dec_cw_done   <= 1'b0;
    dec_cw_uncorr <= 1'b0;
    if (verdict_due.size() > 0 && verdict_due[0] <= cycle) begin
      void'(verdict_due.pop_front());
      dec_cw_done  <= 1'b1;
      dec_cw_count <= verdict_count.pop_front();
    end
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_lock_and_check(int codewords);
    longint limit = cycle + 160 * (GFL_CW_BEATS * IVL + 2) * 2;
    while (!al_locked) begin
      tick();
      if (cycle > limit) begin
        fail("no lock");
        return;
      end
    end
    checking = 1;
    limit = cycle + codewords * GFL_CW_BEATS * 3;
    while (cw_ok < codewords) begin
      tick();
      if (cycle > limit) begin
        fail("codewords not delivered");
        return;
      end
    end
  endtask

  initial begin
    longint off_cycle;
    errors = 0;
    cycle = 0;
    cw_ok = 0;
    lock_count = 0;
    loss_count = 0;
    tx_streaming = 0;
    tx_markers = 0;
    checking = 0;
    lane_prev = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cfg_lane_tx_en = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    wait_lock_and_check(20);

    // a disabled framer sends zeros, whose count 0 ends the lock at once
    checking = 0;
    cfg_lane_tx_en <= 1'b0;
    off_cycle = cycle;
    while (loss_count == 0 && cycle < off_cycle + longint'(LOSS_BOUND)) tick();
    if (loss_count != 1) fail($sformatf("%0d lock losses after the framer stopped", loss_count));
    else $display("framer disabled, lock lost after %0d cycles", loss_cycle - off_cycle);
    repeat (100) tick();

    // a fresh stream relocks from count 0
    sent.delete();
    cw_ok = 0;
    cfg_lane_tx_en <= 1'b1;
    wait_lock_and_check(20);
    if (loss_count != 1) fail($sformatf("%0d lock losses, expected 1", loss_count));

    $display("locks %0d, lock losses %0d, markers sent %0d", lock_count, loss_count, tx_markers);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
