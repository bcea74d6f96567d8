module tb_fec_enc;

  `include "gfl_defs.vh"

  localparam int LANE_ID = 5;
  localparam int VEC_CW = 64;
  localparam int COUNT_BITS = 12;
  localparam int REQ_RING = 256;
  localparam int FULL_LATENCY = 5;  // slot request to first beat with a strobe every cycle
  localparam logic [GFL_BEAT_W-1:0] MARKER_BEAT = {GFL_MARKER_TAG, 3'(LANE_ID), GFL_MARKER_PATTERN};

  localparam int STROBE_FULL = 0;
  localparam int STROBE_PAM4 = 1;
  localparam int STROBE_NRZ = 2;
  localparam int STROBE_RANDOM = 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic cfg_lane_rst;
  logic cfg_lane_tx_en;
  logic [11:0] cfg_marker_ivl;
  logic enc_slot_req;
  logic sp_slot_valid;
  logic [GFL_FLIT_W-1:0] sp_slot_flit;
  logic pma_tx_strobe;
  logic [GFL_BEAT_W-1:0] pma_tx_data;

  gfl_fec_enc #(
      .LANE_ID(LANE_ID)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_lane_rst  (cfg_lane_rst),
      .cfg_lane_tx_en(cfg_lane_tx_en),
      .cfg_marker_ivl(cfg_marker_ivl),
      .enc_slot_req  (enc_slot_req),
      .sp_slot_valid (sp_slot_valid),
      .sp_slot_flit  (sp_slot_flit),
      .pma_tx_strobe (pma_tx_strobe),
      .pma_tx_data   (pma_tx_data)
  );

  // VECTORS
  logic [GFL_FLIT_W-1:0] vec_flits[VEC_CW*GFL_FLITS_PER_CW];
  logic [7:0] vec_slots[VEC_CW];
  logic [GFL_BEAT_W-1:0] vec_beats[VEC_CW*GFL_CW_BEATS];
  logic [2*GFL_BEAT_W-1:0] vec_count_delta[COUNT_BITS];

  string test_name;
  string cases_dir;
  int seed;
  int errors;
  longint cycle;
  int strobe_mode;

  function automatic int slot_first_beat(int slot);
    return slot * GFL_FLIT_W / GFL_BEAT_W;
  endfunction

  // Codeword cw of the stream takes the flits of vector cw and carries count
  function automatic logic [GFL_BEAT_W-1:0] expected_beat(int unsigned cw, int beat,
                                                          int unsigned count);
    int unsigned v = cw % VEC_CW;
    logic [GFL_BEAT_W-1:0] e = vec_beats[v*GFL_CW_BEATS+beat];
    logic [COUNT_BITS-1:0] flipped = COUNT_BITS'(count) ^ COUNT_BITS'(v);
    if (beat >= GFL_PAR_BEAT) begin
      for (int j = 0; j < COUNT_BITS; j++) begin
        if (flipped[j]) begin
          e ^= vec_count_delta[j][(beat-GFL_PAR_BEAT)*GFL_BEAT_W+:GFL_BEAT_W];
        end
      end
    end
    return e;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("ERROR seed %0d test %s cycle %0d: %s", seed, test_name, cycle, what);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  wire running = rst_n && cfg_lane_tx_en && !cfg_lane_rst;

  // SPRAYER MODEL
  // Answers every request two cycles later with the next flit of the vectors,
  // and drives noise in every other cycle.
  int unsigned spray_idx;
  logic req_d1;
  int unsigned req_d1_idx;
  longint req_cycle[REQ_RING];

  always @(posedge clk) begin
    req_d1 <= enc_slot_req;
    if (!running) begin
      spray_idx <= 0;
    end else if (enc_slot_req) begin
      req_d1_idx <= spray_idx;
      req_cycle[spray_idx%REQ_RING] <= cycle;
      spray_idx <= spray_idx + 1;
    end
    if (req_d1) begin
      sp_slot_flit <= vec_flits[req_d1_idx%(VEC_CW*GFL_FLITS_PER_CW)];
      sp_slot_valid <= vec_slots[(req_d1_idx/GFL_FLITS_PER_CW)%VEC_CW][req_d1_idx%GFL_FLITS_PER_CW];
    end else begin
      for (int w = 0; w < GFL_FLIT_W / 32; w++) sp_slot_flit[w*32+:32] <= $urandom;
      sp_slot_valid <= 1'($urandom);
    end
  end

  // STROBE PATTERNS
  function automatic int burst_kind();
    return $urandom_range(0, 4);
  endfunction

  int strobe_acc;
  int burst_left;
  int burst_pct;

  always @(posedge clk) begin
    case (strobe_mode)
      STROBE_FULL: pma_tx_strobe <= 1'b1;
      STROBE_PAM4, STROBE_NRZ: begin
        // evenly spread gearbox pattern, 23 of 25 or 23 of 50 cycles
        automatic int period = (strobe_mode == STROBE_PAM4) ? 25 : 50;
        if (strobe_acc + 23 >= period) begin
          strobe_acc <= strobe_acc + 23 - period;
          pma_tx_strobe <= 1'b1;
        end else begin
          strobe_acc <= strobe_acc + 23;
          pma_tx_strobe <= 1'b0;
        end
      end
      default: begin
        if (burst_left == 0) begin
          burst_left <= 20 + int'($urandom_range(0, 200));
          case (burst_kind())
            0: burst_pct <= 0;
            1: burst_pct <= 30;
            2: burst_pct <= 60;
            3: burst_pct <= 90;
            default: burst_pct <= 100;
          endcase
        end else begin
          burst_left <= burst_left - 1;
        end
        pma_tx_strobe <= ($urandom_range(0, 99) < burst_pct);
      end
    endcase
  end

  // BEAT MONITOR
  logic running_prev;
  logic streaming;
  logic exp_at_marker;
  int exp_beat;
  int unsigned exp_cw;
  logic [COUNT_BITS-1:0] exp_count;
  logic [COUNT_BITS-1:0] start_count;  // count of the next stream's first codeword
  int exp_cw_in_ivl;
  int exp_ivl;
  int unsigned cw_checked;
  int unsigned markers_checked;
  int unsigned starts_seen;
  longint enable_cycle;
  longint start_lat_max;
  int lat_min;
  int lat_max;
  longint lat_sum;
  int lat_count;

  // The count runs on across a stop. The framer builds one beat ahead of
  // the beat it shows, so a stop that shows beat 31 or later has already
  // built that codeword's lane field and moved the count on.
  always @(posedge clk) begin
    if (!rst_n) begin
      start_count <= '0;
    end else if (running_prev && !running && streaming) begin
      start_count <= exp_count + COUNT_BITS'(!exp_at_marker && exp_beat >= GFL_PAR_BEAT - 1);
    end
  end

  always @(posedge clk) begin
    running_prev <= running;
    if (running && !running_prev) enable_cycle <= cycle;

    if (!running_prev) begin
      streaming <= 1'b0;
      if (pma_tx_data != '0) fail($sformatf("lane not running, beat %h is not zero", pma_tx_data));
      if (enc_slot_req) fail("lane not running, slot request seen");
    end else if (pma_tx_strobe && running) begin
      if (!streaming) begin
        if (pma_tx_data == MARKER_BEAT) begin
          streaming <= 1'b1;
          starts_seen <= starts_seen + 1;
          markers_checked <= markers_checked + 1;
          if (cycle - enable_cycle > start_lat_max) start_lat_max <= cycle - enable_cycle;
          exp_at_marker <= 1'b0;
          exp_beat <= 0;
          exp_cw <= 0;
          exp_count <= start_count;
          exp_cw_in_ivl <= 0;
          exp_ivl <= (cfg_marker_ivl == 0) ? 4096 : int'(cfg_marker_ivl);
        end else if (pma_tx_data != '0) begin
          fail($sformatf("stream starts with %h, expected a marker", pma_tx_data));
        end
      end else if (exp_at_marker) begin
        if (pma_tx_data != MARKER_BEAT) begin
          fail($sformatf(
               "codeword %0d: expected marker %h, seen %h", exp_cw, MARKER_BEAT, pma_tx_data));
        end
        markers_checked <= markers_checked + 1;
        exp_at_marker <= 1'b0;
        exp_ivl <= (cfg_marker_ivl == 0) ? 4096 : int'(cfg_marker_ivl);
      end else begin
        automatic logic [GFL_BEAT_W-1:0] e = expected_beat(exp_cw, exp_beat, exp_count);
        if (pma_tx_data != e) begin
          fail($sformatf(
               "codeword %0d beat %0d: expected %h, seen %h", exp_cw, exp_beat, e, pma_tx_data));
        end
        for (int k = 0; k < GFL_FLITS_PER_CW; k++) begin
          if (exp_beat == slot_first_beat(k)) begin
            automatic int lat = int'(cycle - req_cycle[(exp_cw*GFL_FLITS_PER_CW+k)%REQ_RING]);
            if (lat < lat_min) lat_min <= lat;
            if (lat > lat_max) lat_max <= lat;
            lat_sum   <= lat_sum + longint'(lat);
            lat_count <= lat_count + 1;
            if (strobe_mode == STROBE_FULL && lat > FULL_LATENCY) begin
              fail($sformatf(
                   "codeword %0d slot %0d: request to first beat %0d cycles", exp_cw, k, lat));
            end
          end
        end
        if (exp_beat == GFL_CW_BEATS - 1) begin
          exp_beat <= 0;
          exp_cw <= exp_cw + 1;
          exp_count <= exp_count + 1'b1;
          cw_checked <= cw_checked + 1;
          if (exp_cw_in_ivl + 1 == exp_ivl) begin
            exp_cw_in_ivl <= 0;
            exp_at_marker <= 1'b1;
          end else begin
            exp_cw_in_ivl <= exp_cw_in_ivl + 1;
          end
        end else begin
          exp_beat <= exp_beat + 1;
        end
      end
    end
  end

  // TEST STEPS
  task automatic run_codewords(int n);
    int unsigned target = cw_checked + n;
    longint limit = cycle + 200 * n + 2000;
    while (cw_checked < target) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf("stream stalled, %0d of %0d codewords seen", n - (target - cw_checked), n));
        return;
      end
    end
  endtask

  task automatic wait_beat(int beat);
    longint limit = cycle + 20000;
    while (!(streaming && !exp_at_marker && exp_beat == beat)) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf("beat %0d never reached", beat));
        return;
      end
    end
  endtask

  task automatic wait_marker_next();
    longint limit = cycle + 400000;
    while (!(streaming && exp_at_marker)) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail("marker never reached");
        return;
      end
    end
  endtask

  task automatic set_ivl(int n);
    wait_beat(10);
    cfg_marker_ivl <= 12'(n);
  endtask

  task automatic lane_off(bit use_rst, int cycles);
    if (use_rst) cfg_lane_rst <= 1'b1;
    else cfg_lane_tx_en <= 1'b0;
    repeat (cycles) @(posedge clk);
    cfg_lane_rst   <= 1'b0;
    cfg_lane_tx_en <= 1'b1;
  endtask

  task automatic lane_control();
    int restarts = starts_seen;
    cfg_marker_ivl <= 12'd2;
    run_codewords(5);

    // disable in the middle of a flit beat
    wait_beat(17);
    lane_off(0, 20);
    run_codewords(4);

    // one-cycle lane reset on the second parity beat
    wait_beat(33);
    lane_off(1, 1);
    run_codewords(4);

    // disable while the marker is next
    wait_marker_next();
    lane_off(0, 3);
    run_codewords(3);

    // long lane reset during a lane field beat, with the lane also disabled
    wait_beat(32);
    cfg_lane_tx_en <= 1'b0;
    lane_off(1, 10);
    run_codewords(3);

    // rst_n away from the clock edge, in the middle of traffic
    wait_beat(5);
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    run_codewords(3);

    // restart under NRZ strobes with a marker before every codeword
    strobe_mode = STROBE_NRZ;
    wait_beat(20);
    cfg_marker_ivl <= 12'd1;
    lane_off(0, 5);
    run_codewords(6);
    if (starts_seen - restarts != 7) begin
      fail($sformatf("%0d stream starts seen, expected 7", starts_seen - restarts));
    end
  endtask

  initial begin
    int ivl;
    int codewords;
    errors = 0;
    cycle = 0;
    cw_checked = 0;
    markers_checked = 0;
    starts_seen = 0;
    start_lat_max = 0;
    lat_min = 1 << 30;
    lat_max = 0;
    lat_sum = 0;
    lat_count = 0;
    strobe_acc = 0;
    burst_left = 0;
    burst_pct = 100;
    if (!$value$plusargs("test=%s", test_name)) test_name = "strobe_full";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases/fec_enc";
    void'($urandom(seed));
    $readmemh({cases_dir, "/flits.hex"}, vec_flits);
    $readmemh({cases_dir, "/slots.hex"}, vec_slots);
    $readmemh({cases_dir, "/beats.hex"}, vec_beats);
    $readmemh({cases_dir, "/count_delta.hex"}, vec_count_delta);

    case (test_name)
      "strobe_full": begin
        strobe_mode = STROBE_FULL;
        ivl = 2;
      end
      "strobe_pam4": begin
        strobe_mode = STROBE_PAM4;
        ivl = 3;
      end
      "strobe_nrz": begin
        strobe_mode = STROBE_NRZ;
        ivl = 5;
      end
      "count_wrap": begin
        strobe_mode = STROBE_FULL;
        ivl = 1024;
      end
      default: begin
        strobe_mode = STROBE_RANDOM;
        ivl = 4;
      end
    endcase

    rst_n = 1'b0;
    cfg_lane_rst = 1'b0;
    cfg_lane_tx_en = 1'b1;
    cfg_marker_ivl = 12'(ivl);
    pma_tx_strobe = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "lane_control": begin
        strobe_mode = STROBE_FULL;
        lane_control();
      end
      "count_wrap": begin
        codewords = 4100;
        run_codewords(codewords);
        if (markers_checked != 5) fail($sformatf("%0d markers, expected 5", markers_checked));
      end
      default: begin
        run_codewords(40);
        set_ivl(1);
        run_codewords(30);
        set_ivl(ivl + 2);
        run_codewords(60);
      end
    endcase

    repeat (10) @(posedge clk);
    $display("codewords %0d, markers %0d, stream starts %0d", cw_checked, markers_checked,
             starts_seen);
    $display("slot request to first beat: min %0d, max %0d, mean %0.2f cycles over %0d slots",
             lat_min, lat_max, real'(lat_sum) / real'(lat_count), lat_count);
    $display("lane enable to first marker taken: at most %0d cycles", start_lat_max);
    if (errors == 0 && cw_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
