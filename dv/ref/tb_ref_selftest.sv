module tb_ref_selftest;

  import gfl_ref_pkg::*;

  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int MARKER_CYCLE_IVL = 1024;

  bit clk;
  longint cycle;
  int failures;
  int checks;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 30) $display("cycle %0d: check failed: %s", cycle, what);
    end
  endfunction

  function automatic void fail(string what);
    check(0, what);
  endfunction

  // RANDOM VECTORS
  function automatic bit [GFL_MSG_W-1:0] random_message();
    bit [GFL_MSG_W+31:0] bits;
    for (int w = 0; w < (GFL_MSG_W + 31) / 32; w++) bits[w*32+:32] = $urandom();
    return bits[GFL_MSG_W-1:0];
  endfunction

  function automatic bit [GFL_PAYLOAD_W-1:0] random_payload();
    bit [GFL_PAYLOAD_W-1:0] bits;
    for (int w = 0; w < GFL_PAYLOAD_W / 32; w++) bits[w*32+:32] = $urandom();
    return bits;
  endfunction

  // Adds errors at distinct random symbols and returns how many symbols differ
  function automatic int add_symbol_errors(inout bit [GFL_CW_W-1:0] word, input int count);
    bit hit[GFL_CW_SYMS];
    int placed;
    placed = 0;
    while (placed < count) begin
      int symbol;
      symbol = $urandom_range(GFL_CW_SYMS - 1);
      if (!hit[symbol]) begin
        hit[symbol] = 1;
        word[symbol*GFL_SYM_W+:GFL_SYM_W] ^= GFL_SYM_W'($urandom_range(1, (1 << GFL_SYM_W) - 1));
        placed++;
      end
    end
    return placed;
  endfunction

  function automatic int symbol_distance(bit [GFL_CW_W-1:0] a, bit [GFL_CW_W-1:0] b);
    int distance;
    distance = 0;
    for (int s = 0; s < GFL_CW_SYMS; s++) begin
      if (a[s*GFL_SYM_W+:GFL_SYM_W] != b[s*GFL_SYM_W+:GFL_SYM_W]) distance++;
    end
    return distance;
  endfunction

  // CODEC AGAINST GALOIS AND ZLIB VECTORS
  task automatic codec_vectors();
    string path;
    string token;
    string name;
    string result;
    int fd;
    int encodes;
    int decodes;
    int crcs;
    int miscorrections;
    int same_miscorrections;
    bit [GFL_MSG_W-1:0] message;
    bit [GFL_CW_W-1:0] codeword;
    bit [GFL_CW_W-1:0] received;
    bit [GFL_CW_W-1:0] corrected;
    bit [GFL_CW_W-1:0] galois_word;
    bit [GFL_CRC_DATA_W-1:0] data;
    bit [GFL_CRC_W-1:0] crc;
    int galois_count;
    int symbol_errors;
    int symbol;
    bit [GFL_SYM_W-1:0] value;
    int count;
    bit have_codeword;

    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/ref/gfl_ref_vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end

    while ($fscanf(fd, "%s", token) == 1) begin
      @(posedge clk);
      if (token.substr(0, 0) == "#") begin
        void'($fgets(result, fd));
        continue;
      end
      case (token)
        "E": begin
          if ($fscanf(fd, "%h %h", message, codeword) != 2) begin
            fail("short E vector");
            break;
          end
          have_codeword = 1;
          encodes++;
          check(gfl_ref_rs_encode(message) == codeword, $sformatf("encode of E vector %0d",
                                                                   encodes));
          check(gfl_ref_rs_is_codeword(codeword), $sformatf("syndromes of E vector %0d", encodes));
        end

        "D": begin
          if ($fscanf(fd, "%s %d %d", name, galois_count, symbol_errors) != 3 || !have_codeword)
          begin
            fail("short D vector");
            break;
          end
          received = codeword;
          for (int i = 0; i < symbol_errors; i++) begin
            void'($fscanf(fd, "%d %h", symbol, value));
            received[symbol*GFL_SYM_W+:GFL_SYM_W] ^= value;
          end
          void'($fscanf(fd, "%s", result));
          decodes++;
          count = gfl_ref_rs_decode(received, corrected);

          if (result == "=") begin
            check(count == galois_count && corrected == codeword,
                  $sformatf("decode %s (E %0d): galois %0d, C %0d%s", name, encodes, galois_count,
                            count, corrected == codeword ? "" : ", word differs"));
          end else if (result == "-") begin
            check(count == -1 && corrected == received,
                  $sformatf("decode %s (E %0d): galois uncorrectable, C %0d", name, encodes, count));
          end else begin
            void'($sscanf(result, "%h", galois_word));
            miscorrections++;
            if (count == galois_count && corrected == galois_word) same_miscorrections++;
            check(count == -1 || (count == galois_count && corrected == galois_word),
                  $sformatf("decode %s (E %0d): galois miscorrects with %0d, C %0d", name, encodes,
                            galois_count, count));
          end
        end

        "C": begin
          if ($fscanf(fd, "%h %h", data, crc) != 2) begin
            fail("short C vector");
            break;
          end
          crcs++;
          check(gfl_ref_crc32(data) == crc, $sformatf("CRC vector %0d: zlib %08h, DPI %08h", crcs,
                                                      crc, gfl_ref_crc32(data)));
        end

        default: begin
          fail($sformatf("unknown vector kind %s", token));
          break;
        end
      endcase
    end
    $fclose(fd);

    check(encodes > 0 && decodes > 0 && crcs > 0, "every vector section present");
    $display("vectors: %0d encodes, %0d decodes, %0d CRCs", encodes, decodes, crcs);
    $display("galois miscorrections: %0d, of which the C decoder made the same %0d",
             miscorrections, same_miscorrections);
  endtask

  // CODEC ROUND TRIPS
  task automatic codec_random(int rounds);
    bit [GFL_CW_W-1:0] codeword;
    bit [GFL_CW_W-1:0] received;
    bit [GFL_CW_W-1:0] corrected;
    int placed;
    int count;
    int flagged;
    int miscorrected;

    for (int round = 0; round < rounds; round++) begin
      @(posedge clk);
      codeword = gfl_ref_rs_encode(random_message());
      check(gfl_ref_rs_is_codeword(codeword), $sformatf("round %0d: encoder output", round));

      received = codeword;
      placed = add_symbol_errors(received, $urandom_range(GFL_T));
      count = gfl_ref_rs_decode(received, corrected);
      check(count == placed && corrected == codeword,
            $sformatf("round %0d: %0d errors, decoder returned %0d", round, placed, count));

      received = codeword;
      placed = add_symbol_errors(received, $urandom_range(GFL_T + 1, 2 * GFL_T + 10));
      count = gfl_ref_rs_decode(received, corrected);
      if (count < 0) begin
        flagged++;
        check(corrected == received, $sformatf("round %0d: uncorrectable word altered", round));
      end else begin
        miscorrected++;
        check(gfl_ref_rs_is_codeword(corrected) && count <= GFL_T &&
              symbol_distance(corrected, received) == count,
              $sformatf("round %0d: %0d errors miscorrected to a non-codeword", round, placed));
      end
    end
    $display("round trips: %0d, past the limit %0d flagged and %0d miscorrected", rounds, flagged,
             miscorrected);
  endtask

  // LANE STREAM BUILDER
  typedef enum {
    FAULT_NONE,
    FAULT_PARITY,
    FAULT_CRC,
    FAULT_SLOT_VALID,
    FAULT_COUNT_SKIP,
    FAULT_LANE_ID,
    FAULT_TYPE,
    FAULT_RESERVED,
    FAULT_PAYLOAD,
    FAULT_NAK_BASE,
    FAULT_MARKER_MISSING,
    FAULT_MARKER_EARLY,
    FAULT_MARKER_INSIDE,
    FAULT_MARKER_BITS,
    FAULT_MARKER_LANE
  } fault_e;

  class lane_stream;
    int lane;
    int marker_ivl;
    int count;
    int cw_since_marker;
    bit [GFL_BEAT_W-1:0] beats[$];
    gfl_ref_flit_t expected[$];
    int last_beat[$];  // stream beat that carries the last bit of each expected flit
    bit dropped[$];  // expected flit the decoder cannot see

    function new(int lane, int marker_ivl);
      this.lane = lane;
      this.marker_ivl = marker_ivl;
      cw_since_marker = marker_ivl;
    endfunction

    local function bit [GFL_PAYLOAD_W-1:0] payload_for(bit [2:0] ftype);
      bit [GFL_PAYLOAD_W-1:0] payload;
      payload = '0;
      case (ftype)
        GFL_TYPE_DATA: payload = random_payload();
        GFL_TYPE_NAK: begin
          payload[GFL_NAK_BASE_LSB+:GFL_SEQ_W] = GFL_SEQ_W'($urandom_range(127) * GFL_NAK_ALIGN);
          for (int w = 0; w < GFL_NAK_MAP_W / 32; w++) begin
            payload[GFL_NAK_MAP_LSB+w*32+:32] = $urandom();
          end
        end
        GFL_TYPE_STATUS: payload[31:0] = $urandom();
        GFL_TYPE_INIT: payload[GFL_INIT_SENDER_UP_BIT:0] = 6'($urandom());
        default: ;
      endcase
      return payload;
    endfunction

    local function bit [2:0] random_type();
      int pick;
      pick = $urandom_range(99);
      if (pick < 50) return GFL_TYPE_DATA;
      if (pick < 80) return GFL_TYPE_NULL;
      if (pick < 87) return GFL_TYPE_NAK;
      if (pick < 94) return GFL_TYPE_STATUS;
      return GFL_TYPE_INIT;
    endfunction

    function void add_codeword(fault_e fault = FAULT_NONE, bit drop = 0);
      bit [GFL_FLITS_PER_CW*GFL_FLIT_W-1:0] flits;
      bit [GFL_FLITS_PER_CW-1:0] slot_bits;
      bit [GFL_CW_W-1:0] codeword;
      bit [GFL_BEAT_W-1:0] marker;
      int lane_id;
      int first_beat;

      // Marker
      if (fault == FAULT_MARKER_EARLY) cw_since_marker = marker_ivl;
      if (cw_since_marker >= marker_ivl) begin
        marker = gfl_ref_marker_beat(lane);
        if (fault == FAULT_MARKER_BITS) marker[$urandom_range(GFL_MARKER_CMP_W - 1)] ^= 1'b1;
        if (fault == FAULT_MARKER_LANE) marker[GFL_MARKER_LANE_LSB+:GFL_LANE_W] ^= 3'd1;
        if (fault != FAULT_MARKER_MISSING) beats.push_back(marker);
        cw_since_marker = 0;
      end

      // Flits
      if (fault == FAULT_COUNT_SKIP) count = (count + 1) % (1 << GFL_LF_COUNT_W);
      first_beat = beats.size();
      for (int slot = 0; slot < GFL_FLITS_PER_CW; slot++) begin
        gfl_ref_flit_t record;
        bit [GFL_FLIT_W-1:0] flit;
        record.lane = lane;
        record.cw_count = count;
        record.slot = slot;
        record.ftype = random_type();
        record.seq = 12'($urandom());
        record.ack = 12'($urandom());
        record.replay = record.ftype == GFL_TYPE_DATA ? 1'($urandom()) : 1'b0;
        record.epoch = 2'($urandom());
        if (fault == FAULT_TYPE && slot == 1) record.ftype = 3'd5;
        if (fault == FAULT_PAYLOAD && slot == 4) record.ftype = GFL_TYPE_NULL;
        if (fault == FAULT_NAK_BASE && slot == 4) record.ftype = GFL_TYPE_NAK;
        if (fault == FAULT_CRC && slot == 2) record.ftype = GFL_TYPE_DATA;
        record.payload = payload_for(record.ftype);
        if (fault == FAULT_PAYLOAD && slot == 4) record.payload[700] = 1'b1;
        if (fault == FAULT_NAK_BASE && slot == 4) record.payload[GFL_NAK_BASE_LSB+4] = 1'b1;
        flit = gfl_ref_make_flit(record.ftype, record.seq, record.ack, record.replay, record.epoch,
                                 record.payload);
        if (fault == FAULT_RESERVED && slot == 0) begin
          flit[GFL_HDR_RSVD_LSB] = 1'b1;
          flit[GFL_CRC_LSB+:GFL_CRC_W] = gfl_ref_crc32(flit[GFL_CRC_DATA_W-1:0]);
        end
        record.crc_ok = 1;
        if (fault == FAULT_CRC && slot == 2) begin
          flit[GFL_PAYLOAD_LSB+100] ^= 1'b1;
          record.payload[100] ^= 1'b1;
          record.crc_ok = 0;
        end
        record.slot_valid = record.ftype != GFL_TYPE_NULL;
        if (fault == FAULT_SLOT_VALID && slot == 3) record.slot_valid = !record.slot_valid;
        flits[slot*GFL_FLIT_W+:GFL_FLIT_W] = flit;
        slot_bits[slot] = record.slot_valid;
        expected.push_back(record);
        last_beat.push_back(first_beat + (slot * GFL_FLIT_W + GFL_FLIT_W - 1) / GFL_BEAT_W);
        dropped.push_back(drop);
      end

      // Codeword and beats
      lane_id = fault == FAULT_LANE_ID ? lane ^ 1 : lane;
      codeword = gfl_ref_make_codeword(flits, lane_id, slot_bits, count);
      if (fault == FAULT_PARITY) codeword[GFL_CW_W-7] ^= 1'b1;
      for (int b = 0; b < GFL_CW_BEATS; b++) begin
        if (fault == FAULT_MARKER_INSIDE && b == 10) beats.push_back(gfl_ref_marker_beat(lane));
        beats.push_back(codeword[b*GFL_BEAT_W+:GFL_BEAT_W]);
      end
      count = (count + 1) % (1 << GFL_LF_COUNT_W);
      cw_since_marker++;
    endfunction
  endclass

  // LANE DECODER DRIVE AND COMPARE
  longint beat_cycles[$];

  task automatic drive(gfl_lane_decoder decoder, lane_stream stream, int beats = -1);
    int limit;
    limit = beats < 0 ? stream.beats.size() : beats;
    beat_cycles.delete();
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      decoder.push_beat(stream.beats[i], cycle);
      beat_cycles.push_back(cycle);
    end
  endtask

  function automatic bit same_flit(gfl_ref_flit_t seen, gfl_ref_flit_t want);
    return seen.lane == want.lane && seen.cw_count == want.cw_count && seen.slot == want.slot &&
        seen.ftype == want.ftype && seen.seq == want.seq && seen.ack == want.ack &&
        seen.replay == want.replay && seen.epoch == want.epoch && seen.payload == want.payload &&
        seen.crc_ok == want.crc_ok && seen.slot_valid == want.slot_valid && seen.cycle == want.cycle;
  endfunction

  // Compares every flit the decoder must have seen, in order, and empties its queue
  function automatic void compare_flits(string what, gfl_lane_decoder decoder, lane_stream stream);
    int next;
    int mismatches;
    next = 0;
    mismatches = 0;
    for (int i = 0; i < stream.expected.size(); i++) begin
      gfl_ref_flit_t want;
      if (stream.dropped[i]) continue;
      want = stream.expected[i];
      want.cycle = beat_cycles[stream.last_beat[i]];
      if (next >= decoder.flits.size()) begin
        fail($sformatf("%s: flit %0d (count %0d slot %0d) missing", what, i, want.cw_count,
                       want.slot));
        return;
      end
      if (!same_flit(decoder.flits[next], want)) begin
        mismatches++;
        if (mismatches <= 3) begin
          fail($sformatf("%s: flit %0d (count %0d slot %0d): seen count %0d slot %0d type %0d seq %0d cycle %0d, expected type %0d seq %0d cycle %0d",
                         what, i, want.cw_count, want.slot, decoder.flits[next].cw_count,
                         decoder.flits[next].slot, decoder.flits[next].ftype,
                         decoder.flits[next].seq, decoder.flits[next].cycle, want.ftype,
                         want.seq, want.cycle));
        end
      end
      next++;
    end
    check(mismatches == 0, $sformatf("%s: %0d flits differ", what, mismatches));
    check(next == decoder.flits.size(), $sformatf("%s: %0d flits decoded, %0d expected", what,
                                                  decoder.flits.size(), next));
    decoder.flits.delete();
  endfunction

  // CLEAN STREAMS
  task automatic lane_clean();
    gfl_lane_decoder decoder;
    lane_stream stream;
    int wrap_index;

    // Long run through the count wrap at the reset interval
    decoder = new("dec_long", 5, MARKER_CYCLE_IVL);
    stream = new(5, MARKER_CYCLE_IVL);
    for (int c = 0; c < 4100; c++) stream.add_codeword();
    drive(decoder, stream);
    decoder.report();
    check(decoder.errors == 0, "long run: no format errors");
    check(decoder.codewords == 4100 && decoder.markers == 5,
          $sformatf("long run: %0d codewords and %0d markers", decoder.codewords,
                    decoder.markers));
    wrap_index = 4096 * GFL_FLITS_PER_CW;
    check(decoder.flits.size() > wrap_index && decoder.flits[wrap_index].cw_count == 0,
          "long run: count wraps to 0");
    compare_flits("long run", decoder, stream);

    // Short intervals, changed between restarts
    decoder = new("dec_short", 0, 1);
    stream = new(0, 1);
    for (int c = 0; c < 12; c++) stream.add_codeword();
    drive(decoder, stream);
    check(decoder.errors == 0 && decoder.markers == 12, "interval 1: no errors, 12 markers");
    compare_flits("interval 1", decoder, stream);

    decoder.set_marker_ivl(7);
    decoder.restart(1'b1);
    stream = new(0, 7);
    for (int c = 0; c < 30; c++) stream.add_codeword();
    drive(decoder, stream);
    check(decoder.errors == 0 && decoder.markers == 12 + 5, "interval 7: no errors, 5 markers");
    compare_flits("interval 7", decoder, stream);

    // Codeword cut by a restart
    decoder = new("dec_cut", 3, 4);
    stream = new(3, 4);
    for (int c = 0; c < 6; c++) stream.add_codeword(FAULT_NONE, c == 5);
    drive(decoder, stream, stream.beats.size() - 17);
    decoder.restart(1'b1);
    check(decoder.codewords == 5, "cut: partial codeword not decoded");
    compare_flits("cut, before", decoder, stream);
    stream = new(3, 4);
    for (int c = 0; c < 6; c++) stream.add_codeword();
    drive(decoder, stream);
    check(decoder.errors == 0, "cut: no errors after restart");
    compare_flits("cut, after", decoder, stream);
  endtask

  // PLANTED FAULTS
  task automatic lane_fault(fault_e fault, string kind, int kind_errors, int total_errors,
                            int first_dropped = -1, int last_dropped = -1);
    gfl_lane_decoder decoder;
    lane_stream stream;
    string what;
    what = fault.name();
    decoder = new($sformatf("dec_%s", what), 6, 3);
    decoder.max_messages = 4;
    stream = new(6, 3);
    for (int c = 0; c < 10; c++) begin
      fault_e planted;
      planted = FAULT_NONE;
      if ((c == 4 && fault != FAULT_MARKER_MISSING && fault != FAULT_MARKER_BITS &&
           fault != FAULT_MARKER_LANE) || (c == 3 && fault inside {FAULT_MARKER_MISSING,
           FAULT_MARKER_BITS, FAULT_MARKER_LANE})) begin
        planted = fault;
      end
      stream.add_codeword(planted, c >= first_dropped && c <= last_dropped);
    end
    drive(decoder, stream);
    check(decoder.error_count(kind) == kind_errors,
          $sformatf("%s: %0d %s errors, expected %0d", what, decoder.error_count(kind), kind,
                    kind_errors));
    if (total_errors >= 0) begin
      check(decoder.errors == total_errors, $sformatf("%s: %0d errors in all, expected %0d", what,
                                                      decoder.errors, total_errors));
      compare_flits(what, decoder, stream);
    end else begin
      check(decoder.errors >= kind_errors, $sformatf("%s: errors counted", what));
    end
  endtask

  task automatic lane_faults();
    lane_fault(FAULT_PARITY, "parity", 1, 1);
    lane_fault(FAULT_CRC, "crc", 1, 1);
    lane_fault(FAULT_SLOT_VALID, "slot_valid", 1, 1);
    lane_fault(FAULT_COUNT_SKIP, "count", 1, 1);
    lane_fault(FAULT_LANE_ID, "lane_id", 1, 1);
    lane_fault(FAULT_TYPE, "type", 1, 1);
    lane_fault(FAULT_RESERVED, "reserved", 1, 1);
    lane_fault(FAULT_PAYLOAD, "payload", 1, 1);
    lane_fault(FAULT_NAK_BASE, "payload", 1, 1);
    lane_fault(FAULT_MARKER_BITS, "marker_pattern", 1, 1);
    lane_fault(FAULT_MARKER_LANE, "marker_lane", 1, 1);
    lane_fault(FAULT_MARKER_EARLY, "marker_misplaced", 1, 1);
    // The decoder hunts from codeword 3 to the marker ahead of codeword 6.
    lane_fault(FAULT_MARKER_MISSING, "marker_missing", 1, 1, 3, 5);
    lane_fault(FAULT_MARKER_INSIDE, "marker_misplaced", 2, -1);
  endtask

  // TEST SELECTION
  initial begin
    string test_name;
    int unsigned seed;
    int rounds;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2000;
    void'($urandom(seed));
    $display("test %s, seed %0d", test_name, seed);

    case (test_name)
      "ref_codec_selftest": begin
        codec_vectors();
        codec_random(rounds);
      end
      "ref_lane_decoder_selftest": begin
        lane_clean();
        lane_faults();
      end
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase

    if (failures == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED: %0d of %0d checks failed", failures, checks);
    $finish;
  end

endmodule
