// RX lane flit assembly and release queue
module gfl_rx_lane (
    clk,
    rst_n,
    cfg_lane_rst,
    dec_valid,
    dec_data,
    dec_first,
    dec_last,
    dec_uncorr,
    pop,
    head_valid,
    head_flit,
    head_slot
);

  `include "gfl_defs.vh"

  localparam integer QUEUE_DEPTH = 2;  // derived in the architecture notes, RX lane queues
  localparam integer QUEUE_PTR_W = 1;
  localparam integer SLOT_W = 3;
  localparam integer WORDS = 6;  // full 160-bit words of a flit, the rest is the tail
  localparam integer WORDS_W = WORDS * GFL_BEAT_W;
  localparam integer TAIL_W = GFL_FLIT_W - WORDS_W;
  localparam integer PREV_LSB = 32;  // lowest nonzero flit offset in a beat
  localparam integer WINDOW_W = 2 * GFL_BEAT_W - PREV_LSB;
  localparam [GFL_BEAT_IDX_W-1:0] LAST_BEAT = GFL_CW_BEATS[GFL_BEAT_IDX_W-1:0] - 1'b1;
  localparam [GFL_BEAT_IDX_W-1:0] BEAT_ONE = 1;
  localparam [QUEUE_PTR_W:0] PTR_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire cfg_lane_rst;
  input wire dec_valid;
  input wire [GFL_BEAT_W-1:0] dec_data;
  input wire dec_first;
  input wire dec_last;
  input wire dec_uncorr;
  input wire pop;
  output wire head_valid;
  output wire [GFL_FLIT_W-1:0] head_flit;
  output wire [SLOT_W-1:0] head_slot;

  // BEAT COUNT
  reg in_codeword_q;
  reg [GFL_BEAT_IDX_W-1:0] beat_q;  // index of the next beat

  wire beat_take = dec_valid && !cfg_lane_rst && (dec_first || in_codeword_q);
  wire [GFL_BEAT_IDX_W-1:0] beat_index = dec_first ? {GFL_BEAT_IDX_W{1'b0}} : beat_q;
  wire codeword_end = beat_take && (dec_last || beat_index == LAST_BEAT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_codeword_q <= 1'b0;
      beat_q <= {GFL_BEAT_IDX_W{1'b0}};
    end else if (cfg_lane_rst) begin
      in_codeword_q <= 1'b0;
      beat_q <= {GFL_BEAT_IDX_W{1'b0}};
    end else if (beat_take) begin
      in_codeword_q <= !codeword_end;
      beat_q <= beat_index + BEAT_ONE;
    end
  end

  // BEAT WINDOW
  // The current beat above the upper part of the previous one. Every word
  // and tail of a flit is a fixed slice of this window, one slice per flit
  // of the codeword.
  reg [GFL_BEAT_W-1:PREV_LSB] prev_q;

  wire [WINDOW_W-1:0] window = {dec_data, prev_q};

  always @(posedge clk) begin
    if (beat_take) begin
      prev_q <= dec_data[GFL_BEAT_W-1:PREV_LSB];
    end
  end

  // WORD SCHEDULE
  // Flit k starts at bit 1024k of the codeword, so at bit 0, 64, 128, 32 or
  // 96 of a beat. Its word j is complete with the beat that holds bit
  // 1024k + 160j + 159, and its 64-bit tail with the beat that ends the flit.
  wire [GFL_FLITS_PER_CW-1:0] word_flit;
  wire [GFL_FLITS_PER_CW-1:0] end_flit;
  wire [GFL_FLITS_PER_CW-1:0] word5_now;
  wire [WORDS-1:0] word_hit;
  wire [GFL_BEAT_W-1:0] word_part[0:GFL_FLITS_PER_CW-1];
  wire [TAIL_W-1:0] tail_part[0:GFL_FLITS_PER_CW-1];
  wire [WORDS-1:0] word_hit_part[0:GFL_FLITS_PER_CW-1];

  genvar flit;
  genvar word;
  generate
    for (flit = 0; flit < GFL_FLITS_PER_CW; flit = flit + 1) begin : g_flit
      localparam integer START = flit * GFL_FLIT_W;
      localparam integer OFFSET = START % GFL_BEAT_W;
      localparam integer FIRST_WORD_BEAT = START / GFL_BEAT_W + ((OFFSET != 0) ? 1 : 0);
      localparam integer END_BEAT = (START + GFL_FLIT_W - 1) / GFL_BEAT_W;
      localparam integer WORD_LSB = START + GFL_BEAT_W - GFL_BEAT_W * FIRST_WORD_BEAT - PREV_LSB;
      localparam integer TAIL_LSB = START + WORDS_W + GFL_BEAT_W - GFL_BEAT_W * END_BEAT - PREV_LSB;
      localparam [GFL_BEAT_IDX_W-1:0] END_INDEX = END_BEAT[GFL_BEAT_IDX_W-1:0];

      wire [WORDS-1:0] hits;

      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        localparam integer WORD_BEAT = FIRST_WORD_BEAT + word;
        localparam [GFL_BEAT_IDX_W-1:0] WORD_INDEX = WORD_BEAT[GFL_BEAT_IDX_W-1:0];

        assign hits[word] = (beat_index == WORD_INDEX);
      end

      assign word_hit_part[flit] = hits;
      assign word_flit[flit] = |hits;
      assign end_flit[flit] = (beat_index == END_INDEX);
      assign word5_now[flit] = end_flit[flit] && hits[WORDS-1];
      assign word_part[flit] = window[WORD_LSB+:GFL_BEAT_W] & {GFL_BEAT_W{word_flit[flit]}};
      assign tail_part[flit] = window[TAIL_LSB+:TAIL_W] & {TAIL_W{end_flit[flit]}};
    end
  endgenerate

  // FIVE-WAY SELECT
  reg [GFL_BEAT_W-1:0] word_data;
  reg [TAIL_W-1:0] tail_data;
  reg [WORDS-1:0] word_hit_any;
  reg [SLOT_W-1:0] flit_slot;
  integer part;

  always @* begin
    word_data = {GFL_BEAT_W{1'b0}};
    tail_data = {TAIL_W{1'b0}};
    word_hit_any = {WORDS{1'b0}};
    flit_slot = {SLOT_W{1'b0}};
    for (part = 0; part < GFL_FLITS_PER_CW; part = part + 1) begin
      word_data = word_data | word_part[part];
      tail_data = tail_data | tail_part[part];
      word_hit_any = word_hit_any | word_hit_part[part];
      flit_slot = flit_slot | (part[SLOT_W-1:0] & {SLOT_W{end_flit[part]}});
    end
  end

  assign word_hit = word_hit_any;

  // ASSEMBLY
  reg [WORDS_W-1:0] build_q;
  reg [WORDS-1:0] word_zero_q;

  wire word_take = beat_take && (|word_flit);
  wire word_zero = ~|word_data;
  wire last_word_now = |word5_now;
  wire [GFL_BEAT_W-1:0] last_word = last_word_now ?
      word_data : build_q[WORDS_W-GFL_BEAT_W+:GFL_BEAT_W];
  wire last_word_zero = last_word_now ? word_zero : word_zero_q[WORDS-1];
  wire [GFL_FLIT_W-1:0] flit_built = {tail_data, last_word, build_q[WORDS_W-GFL_BEAT_W-1:0]};
  wire flit_blank = (~|tail_data) && last_word_zero && (&word_zero_q[WORDS-2:0]);

  genvar slice;
  generate
    for (slice = 0; slice < WORDS; slice = slice + 1) begin : g_build
      always @(posedge clk) begin
        if (word_take && word_hit[slice]) begin
          build_q[slice*GFL_BEAT_W+:GFL_BEAT_W] <= word_data;
          word_zero_q[slice] <= word_zero;
        end
      end
    end
  endgenerate

  // RELEASE QUEUE
  // A flit enters as soon as it is assembled unless its codeword is flagged
  // uncorrectable. An all-zero flit is what a cut TX lane decodes to and is
  // dropped here without a count.
  reg [GFL_FLIT_W-1:0] entry_flit_q[0:QUEUE_DEPTH-1];
  reg [SLOT_W-1:0] entry_slot_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W:0] wr_q;
  reg [QUEUE_PTR_W:0] rd_q;

  wire [QUEUE_PTR_W:0] used = wr_q - rd_q;
  wire flit_done = beat_take && (|end_flit);
  wire push = flit_done && !dec_uncorr && !flit_blank;
  wire pop_take = pop && head_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= {(QUEUE_PTR_W + 1) {1'b0}};
      rd_q <= {(QUEUE_PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_q <= wr_q + PTR_ONE;
      end

      if (pop_take) begin
        rd_q <= rd_q + PTR_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      entry_flit_q[wr_q[QUEUE_PTR_W-1:0]] <= flit_built;
      entry_slot_q[wr_q[QUEUE_PTR_W-1:0]] <= flit_slot;
    end
  end

  // OUTPUTS
  assign head_valid = (used != {(QUEUE_PTR_W + 1) {1'b0}});
  assign head_flit  = entry_flit_q[rd_q[QUEUE_PTR_W-1:0]];
  assign head_slot  = entry_slot_q[rd_q[QUEUE_PTR_W-1:0]];

endmodule
