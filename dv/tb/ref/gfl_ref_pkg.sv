package gfl_ref_pkg;

  `include "gfl_defs.vh"

  // DPI-C
  import "DPI-C" function int unsigned gfl_ref_dpi_crc32(input bit [GFL_CRC_DATA_W-1:0] data);
  import "DPI-C" function void gfl_ref_dpi_rs_encode(
    input bit [GFL_MSG_W-1:0] message,
    output bit [GFL_CW_W-1:0] codeword
  );
  import "DPI-C" function int gfl_ref_dpi_rs_decode(
    input bit [GFL_CW_W-1:0] received,
    output bit [GFL_CW_W-1:0] corrected
  );
  import "DPI-C" function int gfl_ref_dpi_rs_syndrome_zero(input bit [GFL_CW_W-1:0] received);

  // STATUS LAST COUNTS
  // Testbench copies of the payload layout, per far lane ID j at 32 + 16j
  localparam integer GFL_TB_STATUS_LAST_LSB = 32;
  localparam integer GFL_TB_STATUS_LAST_STRIDE = 16;
  localparam integer GFL_TB_STATUS_LAST_W = 13;  // count [11:0], valid bit [12]
  localparam integer GFL_TB_STATUS_LASTS_W = GFL_STATUS_MASK_W * GFL_TB_STATUS_LAST_W;

  typedef struct {
    int lane;
    int cw_count;
    int slot;
    bit [2:0] ftype;
    bit [11:0] seq;  // sequence number, or the lane mark of a NULL or control flit
    bit [11:0] ack;
    bit replay;
    bit [1:0] epoch;
    bit [959:0] payload;
    bit crc_ok;
    bit slot_valid;
    longint cycle;  // beat that carried the last bit of the flit
    longint first_cycle;  // beat that carried its first bit
  } gfl_ref_flit_t;

  // CODEC
  function automatic bit [GFL_CRC_W-1:0] gfl_ref_crc32(input bit [GFL_CRC_DATA_W-1:0] data);
    return gfl_ref_dpi_crc32(data);
  endfunction

  function automatic bit [GFL_CW_W-1:0] gfl_ref_rs_encode(input bit [GFL_MSG_W-1:0] msg);
    bit [GFL_CW_W-1:0] codeword;
    gfl_ref_dpi_rs_encode(msg, codeword);
    return codeword;
  endfunction

  // Returns -1 for an uncorrectable word, which is then passed through unchanged.
  function automatic int gfl_ref_rs_decode(input bit [GFL_CW_W-1:0] rx,
                                           output bit [GFL_CW_W-1:0] corrected);
    return gfl_ref_dpi_rs_decode(rx, corrected);
  endfunction

  function automatic bit gfl_ref_rs_is_codeword(input bit [GFL_CW_W-1:0] word);
    return gfl_ref_dpi_rs_syndrome_zero(word) != 0;
  endfunction

  // FORMAT BUILDERS
  function automatic bit [GFL_FLIT_W-1:0] gfl_ref_make_flit(
      input bit [2:0] ftype, input bit [11:0] seq, input bit [11:0] ack, input bit replay,
      input bit [1:0] epoch, input bit [GFL_PAYLOAD_W-1:0] payload);
    bit [GFL_FLIT_W-1:0] flit;
    flit = '0;
    flit[GFL_HDR_SEQ_LSB+:GFL_SEQ_W] = seq;
    flit[GFL_HDR_ACK_LSB+:GFL_SEQ_W] = ack;
    flit[GFL_HDR_TYPE_LSB+:GFL_HDR_TYPE_W] = ftype;
    flit[GFL_HDR_REPLAY_BIT] = replay;
    flit[GFL_HDR_EPOCH_LSB+:GFL_EPOCH_W] = epoch;
    flit[GFL_PAYLOAD_LSB+:GFL_PAYLOAD_W] = payload;
    flit[GFL_CRC_LSB+:GFL_CRC_W] = gfl_ref_crc32(flit[GFL_CRC_DATA_W-1:0]);
    return flit;
  endfunction

  function automatic bit [GFL_CW_W-1:0] gfl_ref_make_codeword(
      input bit [GFL_FLITS_PER_CW*GFL_FLIT_W-1:0] flits, input int lane,
      input bit [GFL_FLITS_PER_CW-1:0] slot_valid, input int count);
    bit [GFL_MSG_W-1:0] message;
    message = '0;
    message[GFL_FLITS_PER_CW*GFL_FLIT_W-1:0] = flits;
    message[GFL_LF_LSB+GFL_LF_LANE_LSB+:GFL_LF_LANE_W] = GFL_LF_LANE_W'(lane);
    message[GFL_LF_LSB+GFL_LF_SLOTS_LSB+:GFL_FLITS_PER_CW] = slot_valid;
    message[GFL_LF_LSB+GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W] = GFL_LF_COUNT_W'(count);
    return gfl_ref_rs_encode(message);
  endfunction

  function automatic bit [GFL_BEAT_W-1:0] gfl_ref_marker_beat(input int lane);
    bit [GFL_BEAT_W-1:0] beat;
    beat[GFL_MARKER_CMP_W-1:0] = GFL_MARKER_PATTERN;
    beat[GFL_MARKER_LANE_LSB+:GFL_LANE_W] = GFL_LANE_W'(lane);
    beat[GFL_BEAT_W-1-:5] = GFL_MARKER_TAG;
    return beat;
  endfunction

  // Count and valid bit of far lane ID j in a STATUS payload
  function automatic bit [GFL_TB_STATUS_LAST_W-1:0] gfl_ref_status_last(input bit [GFL_PAYLOAD_W-1:0] payload,
                                                                         input int j);
    return payload[GFL_TB_STATUS_LAST_LSB+j*GFL_TB_STATUS_LAST_STRIDE+:GFL_TB_STATUS_LAST_W];
  endfunction

  // Every last count and valid bit, far lane ID 0 lowest
  function automatic bit [GFL_TB_STATUS_LASTS_W-1:0] gfl_ref_status_lasts(input bit [GFL_PAYLOAD_W-1:0] payload);
    bit [GFL_TB_STATUS_LASTS_W-1:0] lasts;
    for (int j = 0; j < GFL_STATUS_MASK_W; j++) begin
      lasts[j*GFL_TB_STATUS_LAST_W+:GFL_TB_STATUS_LAST_W] = gfl_ref_status_last(payload, j);
    end
    return lasts;
  endfunction

  // Slot-valid value a flit of this type must have in the lane field
  function automatic bit gfl_ref_type_valid(input bit [2:0] ftype);
    return ftype != GFL_TYPE_NULL;
  endfunction

  // LANE STREAM DECODER
  class gfl_lane_decoder;
    string name;
    int lane;
    int marker_ivl;
    gfl_ref_flit_t flits[$];  // oldest first, the testbench pops them
    int errors;  // format violations
    int codewords;
    int markers;
    int flit_total;
    int error_kinds[string];
    int max_messages;  // violations printed before the decoder goes quiet

    // Position of the last beat pushed
    bit beat_is_marker;
    int beat_index;  // codeword beat 0 to 33, or -1 for a marker or a discarded beat
    int beat_cw_count;  // expected lane field count of the codeword the beat belongs to
    bit in_sync;

    local bit marker_due;
    local int beat_in_cw;
    local int cw_since_marker;
    local bit count_known;
    local int next_count;
    local bit [GFL_CW_W-1:0] cw_buffer;
    local longint beat_cycles[GFL_CW_BEATS];

    // Count the next restarted stream must carry in its first lane field
    local bit resume_known;
    local int resume_count;
    local bit started;  // a marker since the lane last started
    local bit first_cw;  // the next lane field is the first of the stream

    function new(string name, int lane, int marker_ivl);
      this.name = name;
      this.lane = lane;
      this.marker_ivl = marker_ivl;
      max_messages = 20;
      restart(1'b1);
    endfunction

    function void set_marker_ivl(int n);
      marker_ivl = n;
    endfunction

    // Lane started, by rst_n or after a stop. A partial codeword is dropped
    // without complaint.
    function void restart(bit from_reset);
      if (from_reset) begin
        resume_known = 1;
        resume_count = 0;
      end
      in_sync = 1;
      marker_due = 1;
      beat_in_cw = 0;
      cw_since_marker = 0;
      count_known = resume_known;
      next_count = resume_count;
      started = 0;
      first_cw = 1;
      beat_is_marker = 0;
      beat_index = -1;
      beat_cw_count = 0;
    endfunction

    // Lane stopped after the beats pushed so far, so the next beat is the one
    // shown in the first stopped cycle. The framer builds one beat ahead, so
    // when that is beat 31 to 33 the cut codeword has used its count and the
    // restarted stream takes the next one. A marker belongs to the codeword
    // after it, and a lane that stops before its first marker keeps its count.
    function void stop();
      if (!started) return;
      resume_known = in_sync && count_known;
      if (!marker_due && beat_in_cw >= GFL_PAR_BEAT - 1) resume_count = (next_count + 1) % (1 << GFL_LF_COUNT_W);
      else resume_count = next_count;
    endfunction

    // The stream position was lost, beats are dropped until the next marker
    function void lose_sync();
      in_sync = 0;
      count_known = 0;
    endfunction

    function int error_count(string kind);
      return error_kinds.exists(kind) ? error_kinds[kind] : 0;
    endfunction

    function void clear_errors();
      errors = 0;
      error_kinds.delete();
    endfunction

    local function void flag(string kind, string detail, longint cycle);
      errors++;
      if (error_kinds.exists(kind)) error_kinds[kind]++;
      else error_kinds[kind] = 1;
      if (errors <= max_messages) begin
        $display("%s: lane %0d cycle %0d: %s: %s", name, lane, cycle, kind, detail);
      end
    endfunction

    local function int marker_distance(bit [GFL_BEAT_W-1:0] beat);
      return $countones(beat[GFL_MARKER_CMP_W-1:0] ^ GFL_MARKER_PATTERN);
    endfunction

    // MARKER
    local function void take_marker(bit [GFL_BEAT_W-1:0] beat, int distance, longint cycle);
      markers++;
      started = 1;
      beat_is_marker = 1;
      in_sync = 1;
      marker_due = 0;
      beat_in_cw = 0;
      cw_since_marker = 0;
      if (distance != 0) flag("marker_pattern", $sformatf("%0d bits differ", distance), cycle);
      if (beat[GFL_BEAT_W-1-:5] != GFL_MARKER_TAG) begin
        flag("marker_pattern", $sformatf("tag %b", beat[GFL_BEAT_W-1-:5]), cycle);
      end
      if (int'(beat[GFL_MARKER_LANE_LSB+:GFL_LANE_W]) != lane) begin
        flag("marker_lane", $sformatf("lane ID %0d", beat[GFL_MARKER_LANE_LSB+:GFL_LANE_W]),
             cycle);
      end
    endfunction

    function void push_beat(bit [GFL_BEAT_W-1:0] beat, longint cycle);
      int distance;
      distance = marker_distance(beat);
      beat_is_marker = 0;
      beat_index = -1;

      // After a lost marker, beats are dropped until the next one because a slipped
      // stream cannot be decoded.
      if (!in_sync) begin
        if (distance <= GFL_MARKER_MAX_ERR) take_marker(beat, distance, cycle);
        return;
      end

      if (marker_due) begin
        if (distance <= GFL_MARKER_MAX_ERR) begin
          take_marker(beat, distance, cycle);
        end else begin
          flag("marker_missing", $sformatf("after %0d codewords", cw_since_marker), cycle);
          in_sync = 0;
          count_known = 0;
        end
        return;
      end

      if (distance <= GFL_MARKER_MAX_ERR) begin
        flag("marker_misplaced", $sformatf("at beat %0d of codeword %0d after the marker",
                                           beat_in_cw, cw_since_marker), cycle);
        take_marker(beat, distance, cycle);
        count_known = 0;
        return;
      end

      // CODEWORD BEAT
      cw_buffer[beat_in_cw*GFL_BEAT_W+:GFL_BEAT_W] = beat;
      beat_cycles[beat_in_cw] = cycle;
      beat_index = beat_in_cw;
      beat_cw_count = next_count;
      beat_in_cw++;
      if (beat_in_cw == GFL_CW_BEATS) begin
        beat_in_cw = 0;
        decode_codeword(cycle);
        cw_since_marker++;
        if (cw_since_marker >= marker_ivl) marker_due = 1;
      end
    endfunction

    // CODEWORD
    local function void decode_codeword(longint cycle);
      bit [GFL_CW_W-1:0] expected;
      bit [GFL_LF_W-1:0] lane_field;
      int count;
      bit [GFL_FLITS_PER_CW-1:0] slot_bits;

      codewords++;
      expected = gfl_ref_rs_encode(cw_buffer[GFL_MSG_W-1:0]);
      if (expected[GFL_CW_W-1:GFL_MSG_W] != cw_buffer[GFL_CW_W-1:GFL_MSG_W]) begin
        flag("parity", $sformatf("codeword %0d", codewords - 1), cycle);
      end

      lane_field = cw_buffer[GFL_LF_LSB+:GFL_LF_W];
      if (int'(lane_field[GFL_LF_LANE_LSB+:GFL_LF_LANE_W]) != lane) begin
        flag("lane_id", $sformatf("lane field ID %0d", lane_field[GFL_LF_LANE_LSB+:GFL_LF_LANE_W]),
             cycle);
      end
      count = int'(lane_field[GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W]);
      if (count_known && count != next_count && first_cw) begin
        flag("restart_count", $sformatf("first codeword after the lane started, expected %0d, seen %0d",
                                        next_count, count), cycle);
      end else if (count_known && count != next_count) begin
        flag("count", $sformatf("expected %0d, seen %0d", next_count, count), cycle);
      end
      first_cw = 0;
      next_count = (count + 1) % (1 << GFL_LF_COUNT_W);
      count_known = 1;
      slot_bits = lane_field[GFL_LF_SLOTS_LSB+:GFL_FLITS_PER_CW];

      for (int slot = 0; slot < GFL_FLITS_PER_CW; slot++) begin
        take_flit(cw_buffer[slot*GFL_FLIT_W+:GFL_FLIT_W], slot, count, slot_bits[slot]);
      end
    endfunction

    // FLIT
    // Formatted only for a flit that breaks a rule, since every flit passes here
    local function string place(int count, int slot);
      return $sformatf("count %0d slot %0d", count, slot);
    endfunction

    local function void take_flit(bit [GFL_FLIT_W-1:0] flit, int slot, int count, bit slot_valid);
      gfl_ref_flit_t record;
      bit [GFL_PAYLOAD_W-1:0] payload;
      bit [GFL_PAYLOAD_W-1:0] allowed;
      longint cycle;

      cycle = beat_cycles[(slot * GFL_FLIT_W + GFL_FLIT_W - 1) / GFL_BEAT_W];
      record.first_cycle = beat_cycles[slot * GFL_FLIT_W / GFL_BEAT_W];
      payload = flit[GFL_PAYLOAD_LSB+:GFL_PAYLOAD_W];

      record.lane = lane;
      record.cw_count = count;
      record.slot = slot;
      record.ftype = flit[GFL_HDR_TYPE_LSB+:GFL_HDR_TYPE_W];
      record.seq = flit[GFL_HDR_SEQ_LSB+:GFL_SEQ_W];
      record.ack = flit[GFL_HDR_ACK_LSB+:GFL_SEQ_W];
      record.replay = flit[GFL_HDR_REPLAY_BIT];
      record.epoch = flit[GFL_HDR_EPOCH_LSB+:GFL_EPOCH_W];
      record.payload = payload;
      record.crc_ok = gfl_ref_crc32(flit[GFL_CRC_DATA_W-1:0]) == flit[GFL_CRC_LSB+:GFL_CRC_W];
      record.slot_valid = slot_valid;
      record.cycle = cycle;

      if (!record.crc_ok) flag("crc", place(count, slot), cycle);
      if (record.ftype > GFL_TYPE_INIT) begin
        flag("type", $sformatf("%s: type %0d", place(count, slot), record.ftype), cycle);
      end else if (slot_valid != gfl_ref_type_valid(record.ftype)) begin
        flag("slot_valid", $sformatf("%s: type %0d with slot-valid %0d", place(count, slot),
                                     record.ftype, slot_valid), cycle);
      end
      if (flit[GFL_HDR_RSVD_LSB+:2] != 2'b00) flag("reserved", place(count, slot), cycle);

      // Payload bits each type may set
      allowed = '1;
      case (record.ftype)
        GFL_TYPE_NULL: allowed = '0;
        GFL_TYPE_NAK: begin
          allowed = '0;
          allowed[GFL_NAK_BASE_LSB+:GFL_SEQ_W] = '1;
          allowed[GFL_NAK_MAP_LSB+:GFL_NAK_MAP_W] = '1;
        end
        GFL_TYPE_STATUS: begin
          allowed = '0;
          allowed[GFL_STATUS_LOCKED_LSB+:GFL_STATUS_MASK_W] = '1;
          allowed[GFL_STATUS_HEALTHY_LSB+:GFL_STATUS_MASK_W] = '1;
          allowed[GFL_STATUS_NUM_LSB+:GFL_STATUS_NUM_W] = '1;
          for (int j = 0; j < GFL_STATUS_MASK_W; j++) begin
            allowed[GFL_TB_STATUS_LAST_LSB+j*GFL_TB_STATUS_LAST_STRIDE+:GFL_TB_STATUS_LAST_W] = '1;
          end
        end
        GFL_TYPE_INIT: begin
          allowed = '0;
          allowed[GFL_INIT_SENDER_UP_BIT:0] = '1;
        end
        default: ;
      endcase
      if ((payload & ~allowed) != '0) begin
        flag("payload", $sformatf("%s: type %0d sets payload bits it does not own",
                                  place(count, slot), record.ftype), cycle);
      end
      if (record.ftype == GFL_TYPE_STATUS) begin
        for (int j = 0; j < GFL_STATUS_MASK_W; j++) begin
          bit [GFL_TB_STATUS_LAST_W-1:0] last = gfl_ref_status_last(payload, j);
          if (last[GFL_LF_COUNT_W] && !payload[GFL_STATUS_LOCKED_LSB+j]) begin
            flag("status_last", $sformatf("%s: valid last count %0d of far lane ID %0d, which is not locked",
                                          place(count, slot), last[GFL_LF_COUNT_W-1:0], j), cycle);
          end
        end
      end
      if (record.ftype == GFL_TYPE_NAK && int'(payload[GFL_NAK_BASE_LSB+:GFL_SEQ_W]) % GFL_NAK_ALIGN != 0)
      begin
        flag("payload", $sformatf("%s: NAK base %0d not a multiple of %0d", place(count, slot),
                                  payload[GFL_NAK_BASE_LSB+:GFL_SEQ_W], GFL_NAK_ALIGN), cycle);
      end

      flit_total++;
      flits.push_back(record);
    endfunction

    function void report();
      $display("%s: lane %0d: %0d markers, %0d codewords, %0d flits, %0d format errors", name,
               lane, markers, codewords, flit_total, errors);
      foreach (error_kinds[kind]) $display("%s:   %s: %0d", name, kind, error_kinds[kind]);
    endfunction
  endclass

endpackage
