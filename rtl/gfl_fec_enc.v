// Lane framer and systematic RS(544,514) encoder
module gfl_fec_enc #(
    parameter integer LANE_ID = 0
) (
    clk,
    rst_n,
    cfg_lane_rst,
    cfg_lane_tx_en,
    cfg_marker_ivl,
    enc_slot_req,
    sp_slot_valid,
    sp_slot_flit,
    pma_tx_strobe,
    pma_tx_data,
    enc_next_count
);

  `include "gfl_defs.vh"
  `include "gfl_rs_enc_tables.vh"

  input wire clk;
  input wire rst_n;
  input wire cfg_lane_rst;
  input wire cfg_lane_tx_en;
  input wire [GFL_MARKER_IVL_W-1:0] cfg_marker_ivl;
  output wire enc_slot_req;
  input wire sp_slot_valid;
  input wire [GFL_FLIT_W-1:0] sp_slot_flit;
  input wire pma_tx_strobe;
  output wire [GFL_BEAT_W-1:0] pma_tx_data;
  output wire [GFL_LF_COUNT_W-1:0] enc_next_count;  // count of the next lane field built

  localparam integer PAR_W = GFL_PAR_SYMS * GFL_SYM_W;
  localparam integer FOLD16_W = GFL_BEAT_SYMS * GFL_SYM_W;
  localparam integer FOLD2_W = GFL_LF_W;
  localparam integer LF_PAR_W = GFL_BEAT_W - GFL_LF_W;  // parity bits in beat 32
  localparam integer FLIT_BEATS = GFL_PAR_BEAT;  // beats 0 to 31 hold flits only
  localparam integer FLIT_BEAT_IDX_W = 5;
  localparam integer SLOT_IDX_W = 3;
  localparam integer PREV_TAIL_W = 128;  // most of a flit that shares a beat with the next
  localparam integer REQ_LEAD = 4;  // beats from a slot request to the slot's first beat
  localparam [1:0] BEATS_AHEAD = 2'd2;  // beats held between the builder and the PMA
  localparam [GFL_LANE_W-1:0] LANE = LANE_ID[GFL_LANE_W-1:0];
  localparam [GFL_BEAT_IDX_W-1:0] LF_BEAT = GFL_PAR_BEAT[GFL_BEAT_IDX_W-1:0];
  localparam [GFL_BEAT_IDX_W-1:0] LAST_BEAT = GFL_CW_BEATS[GFL_BEAT_IDX_W-1:0] - 1'b1;
  localparam [GFL_BEAT_IDX_W-1:0] SLOT0_REQ_BEAT = LAST_BEAT - REQ_LEAD[GFL_BEAT_IDX_W-1:0] + 1'b1;
  localparam [SLOT_IDX_W-1:0] LAST_SLOT = GFL_FLITS_PER_CW[SLOT_IDX_W-1:0] - 1'b1;
  localparam [1:0] START_WAIT_LAST = REQ_LEAD[1:0] - 2'd2;
  localparam [GFL_BEAT_W-1:0] MARKER_BEAT = {GFL_MARKER_TAG, LANE, GFL_MARKER_PATTERN};

  localparam [1:0] KIND_MARKER = 2'd0;
  localparam [1:0] KIND_FLIT = 2'd1;
  localparam [1:0] KIND_LANE_FIELD = 2'd2;
  localparam [1:0] KIND_PARITY = 2'd3;

  // LANE CONTROL
  wire running = cfg_lane_tx_en && !cfg_lane_rst;
  reg started;
  reg [1:0] start_wait;

  // STREAM POSITION
  reg at_marker;
  reg [GFL_BEAT_IDX_W-1:0] beat_idx;
  reg [GFL_MARKER_IVL_W-1:0] cw_idx;
  reg [GFL_MARKER_IVL_W-1:0] marker_ivl;
  reg [GFL_LF_COUNT_W-1:0] cw_count;

  // SLOTS
  reg enc_slot_req_r;
  reg [1:0] req_pipe;
  reg [SLOT_IDX_W-1:0] arrival_slot;
  reg [GFL_FLITS_PER_CW-2:0] slot_valid;
  reg [GFL_FLITS_PER_CW-1:0] lf_slots;
  reg cur_sel;
  reg [GFL_FLIT_W-1:0] flit_0;
  reg [GFL_FLIT_W-1:0] flit_1;

  // BUILT BEAT
  reg s1_valid;
  reg [1:0] s1_kind;
  reg s1_first;
  reg [GFL_BEAT_W-1:0] s1_beat;

  // ENCODER AND BEAT BUFFER
  reg [PAR_W-1:0] parity;
  reg [1:0] buf_count;
  reg [GFL_BEAT_W-1:0] buf_head;
  reg [GFL_BEAT_W-1:0] buf_next;

  // ISSUE
  wire pop = pma_tx_strobe && (buf_count != 2'd0);
  wire [1:0] beats_ahead = buf_count + {1'b0, s1_valid};
  wire room = (beats_ahead < BEATS_AHEAD) || ((beats_ahead == BEATS_AHEAD) && pop);
  wire issue = running && started && room;

  wire at_flit_beat = !at_marker && (beat_idx < LF_BEAT);
  wire at_lane_field = !at_marker && (beat_idx == LF_BEAT);
  wire at_last_beat = !at_marker && (beat_idx == LAST_BEAT);
  wire last_cw = (cw_idx == marker_ivl - 1'b1);
  wire [FLIT_BEAT_IDX_W-1:0] flit_beat = beat_idx[FLIT_BEAT_IDX_W-1:0];

  // BEAT SLICES
  // Beat b takes 160 bits of {current flit, tail of the previous flit}, and
  // flit_starts[b] marks the beat where a new flit begins.
  wire [FLIT_BEATS-1:0] flit_starts;
  wire [FLIT_BEATS-1:0] req_beats;
  wire [GFL_BEAT_W-1:0] beat_slices[0:FLIT_BEATS-1];
  wire new_flit = at_flit_beat && flit_starts[flit_beat];
  wire cur_now = cur_sel ^ new_flit;
  wire [GFL_FLIT_W-1:0] cur_flit = cur_now ? flit_1 : flit_0;
  wire [PREV_TAIL_W-1:0] prev_tail = cur_now ? flit_0[GFL_FLIT_W-1:GFL_FLIT_W-PREV_TAIL_W] :
      flit_1[GFL_FLIT_W-1:GFL_FLIT_W-PREV_TAIL_W];
  wire [GFL_FLIT_W+PREV_TAIL_W-1:0] flit_window = {cur_flit, prev_tail};

  genvar b;
  generate
    for (b = 0; b < FLIT_BEATS; b = b + 1) begin : g_slice
      localparam integer LAST_FLIT = (GFL_BEAT_W * (b + 1) - 1) / GFL_FLIT_W;
      localparam integer OFFSET = GFL_BEAT_W * b + PREV_TAIL_W - GFL_FLIT_W * LAST_FLIT;
      assign beat_slices[b] = flit_window[OFFSET+:GFL_BEAT_W];
      assign flit_starts[b] = (GFL_FLIT_W * LAST_FLIT >= GFL_BEAT_W * b);
    end
    for (b = 0; b < FLIT_BEATS; b = b + 1) begin : g_req_beat
      if (b + REQ_LEAD < FLIT_BEATS) begin : g_ahead
        assign req_beats[b] = flit_starts[b+REQ_LEAD];
      end else begin : g_none
        assign req_beats[b] = 1'b0;
      end
    end
  endgenerate

  // SLOT REQUESTS
  // Slot 0 of the next codeword is asked for REQ_LEAD beats ahead, counting
  // the marker when one comes between.
  wire [GFL_BEAT_IDX_W-1:0] slot0_req_beat = last_cw ? SLOT0_REQ_BEAT + 1'b1 : SLOT0_REQ_BEAT;
  wire start_req = running && !started && (start_wait == 2'd0);
  wire beat_req = issue && !at_marker && ((at_flit_beat && req_beats[flit_beat]) ||
      (beat_idx == slot0_req_beat));
  wire arrival = req_pipe[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_slot_req_r <= 1'b0;
      req_pipe <= 2'b00;
      arrival_slot <= {SLOT_IDX_W{1'b0}};
      slot_valid <= {(GFL_FLITS_PER_CW - 1) {1'b0}};
      lf_slots <= {GFL_FLITS_PER_CW{1'b0}};
    end else if (!running) begin
      enc_slot_req_r <= 1'b0;
      req_pipe <= 2'b00;
      arrival_slot <= {SLOT_IDX_W{1'b0}};
    end else begin
      enc_slot_req_r <= start_req || beat_req;
      req_pipe <= {req_pipe[0], enc_slot_req_r};
      if (arrival) begin
        if (arrival_slot == LAST_SLOT) begin
          lf_slots <= {sp_slot_valid, slot_valid};
          arrival_slot <= {SLOT_IDX_W{1'b0}};
        end else begin
          slot_valid[arrival_slot[1:0]] <= sp_slot_valid;
          arrival_slot <= arrival_slot + 1'b1;
        end
      end
    end
  end

  // An arriving flit replaces the one before the current flit. That flit's
  // last beat is the first beat of the current flit, which is already built.
  always @(posedge clk) begin
    if (arrival && running) begin
      if (cur_sel) begin
        flit_0 <= sp_slot_flit;
      end else begin
        flit_1 <= sp_slot_flit;
      end
    end
  end

  // POSITION AND START
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      start_wait <= 2'd0;
      at_marker <= 1'b1;
      beat_idx <= {GFL_BEAT_IDX_W{1'b0}};
      cw_idx <= {GFL_MARKER_IVL_W{1'b0}};
      marker_ivl <= {GFL_MARKER_IVL_W{1'b0}};
      cw_count <= {GFL_LF_COUNT_W{1'b0}};
      cur_sel <= 1'b0;
    end else if (!running) begin
      // The count runs on, so the far RX can tell the restarted stream's
      // codewords from the old one's.
      started <= 1'b0;
      start_wait <= 2'd0;
      at_marker <= 1'b1;
      beat_idx <= {GFL_BEAT_IDX_W{1'b0}};
      cw_idx <= {GFL_MARKER_IVL_W{1'b0}};
    end else begin
      // wait for slot 0 to arrive before the first marker
      if (!started) begin
        start_wait <= start_wait + 1'b1;
        if (start_wait == START_WAIT_LAST) begin
          started <= 1'b1;
        end
      end

      if (issue) begin
        if (at_marker) begin
          at_marker  <= 1'b0;
          marker_ivl <= cfg_marker_ivl;
        end else if (at_last_beat) begin
          beat_idx <= {GFL_BEAT_IDX_W{1'b0}};
          if (last_cw) begin
            at_marker <= 1'b1;
            cw_idx <= {GFL_MARKER_IVL_W{1'b0}};
          end else begin
            cw_idx <= cw_idx + 1'b1;
          end
        end else begin
          beat_idx <= beat_idx + 1'b1;
        end
        if (at_lane_field) begin
          cw_count <= cw_count + 1'b1;
        end
        if (new_flit) begin
          cur_sel <= !cur_sel;
        end
      end
    end
  end

  // BEAT BUILDER
  reg [GFL_BEAT_W-1:0] built_beat;
  reg [1:0] built_kind;

  always @(*) begin
    built_beat = {GFL_BEAT_W{1'b0}};
    if (at_marker) begin
      built_kind = KIND_MARKER;
      built_beat = MARKER_BEAT;
    end else if (at_flit_beat) begin
      built_kind = KIND_FLIT;
      built_beat = beat_slices[flit_beat];
    end else if (at_lane_field) begin
      built_kind = KIND_LANE_FIELD;
      built_beat[GFL_LF_W-1:0] = {cw_count, lf_slots, LANE};
    end else begin
      built_kind = KIND_PARITY;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_kind  <= KIND_MARKER;
      s1_first <= 1'b0;
    end else begin
      s1_valid <= issue;
      if (issue) begin
        s1_kind  <= built_kind;
        s1_first <= !at_marker && (beat_idx == {GFL_BEAT_IDX_W{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_beat <= built_beat;
    end
  end

  // PARITY
  // Folding 16 symbols is the shifted register plus the table applied to the
  // top 16 parity symbols XOR the beat. Beat 0 starts from a clear register.
  wire [FOLD16_W-1:0] fold16_in = (s1_first ? {FOLD16_W{1'b0}} : parity[FOLD16_W-1:0]) ^ s1_beat;
  wire [PAR_W-1:0] shift16 = s1_first ? {PAR_W{1'b0}} :
      {{FOLD16_W{1'b0}}, parity[PAR_W-1:FOLD16_W]};
  wire [FOLD2_W-1:0] fold2_in = parity[FOLD2_W-1:0] ^ s1_beat[FOLD2_W-1:0];
  wire [PAR_W-1:0] shift2 = {{FOLD2_W{1'b0}}, parity[PAR_W-1:FOLD2_W]};
  wire [PAR_W-1:0] fold16_out;
  wire [PAR_W-1:0] fold2_out;

  genvar i;
  generate
    for (i = 0; i < PAR_W; i = i + 1) begin : g_fold
      assign fold16_out[i] = ^(GFL_RS_ENC_FOLD16[i*FOLD16_W+:FOLD16_W] & fold16_in);
      assign fold2_out[i]  = ^(GFL_RS_ENC_FOLD2[i*FOLD2_W+:FOLD2_W] & fold2_in);
    end
  endgenerate

  wire [PAR_W-1:0] parity_flit = shift16 ^ fold16_out;
  wire [PAR_W-1:0] parity_lf = shift2 ^ fold2_out;

  always @(posedge clk) begin
    if (s1_valid && (s1_kind == KIND_FLIT)) begin
      parity <= parity_flit;
    end else if (s1_valid && (s1_kind == KIND_LANE_FIELD)) begin
      parity <= parity_lf;
    end
  end

  // BEAT BUFFER
  reg [GFL_BEAT_W-1:0] push_beat;
  wire [1:0] buf_op = {s1_valid, pop};

  always @(*) begin
    case (s1_kind)
      KIND_LANE_FIELD: push_beat = {parity_lf[LF_PAR_W-1:0], s1_beat[GFL_LF_W-1:0]};
      KIND_PARITY: push_beat = parity[PAR_W-1:LF_PAR_W];
      default: push_beat = s1_beat;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_count <= 2'd0;
      buf_head  <= {GFL_BEAT_W{1'b0}};
    end else if (!running) begin
      buf_count <= 2'd0;
      buf_head  <= {GFL_BEAT_W{1'b0}};
    end else begin
      case (buf_op)
        2'b11:   buf_head <= (buf_count == 2'd1) ? push_beat : buf_next;
        2'b10: begin
          if (buf_count == 2'd0) begin
            buf_head <= push_beat;
          end
          buf_count <= buf_count + 1'b1;
        end
        2'b01: begin
          buf_head  <= (buf_count == 2'd2) ? buf_next : {GFL_BEAT_W{1'b0}};
          buf_count <= buf_count - 1'b1;
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (s1_valid && ((buf_count == 2'd2) || ((buf_count == 2'd1) && !pop))) begin
      buf_next <= push_beat;
    end
  end

  assign enc_slot_req   = enc_slot_req_r;
  assign pma_tx_data    = buf_head;
  assign enc_next_count = cw_count;

endmodule
