// RX lane flit assembly and release queue
module gfl_rx_lane (
    clk,
    rst_n,
    cfg_lane_rst,
    dec_valid,
    dec_data,
    dec_first,
    dec_last,
    dec_clean,
    dec_uncorr,
    pop,
    head_valid,
    head_flit,
    head_slot
);

  `include "gfl_defs.vh"

  localparam integer QUEUE_DEPTH = 8;
  localparam integer QUEUE_PTR_W = 3;
  localparam integer SLOT_W = 3;
  localparam integer MSG_BEATS = 32;  // beats 0 to 31 hold the five flits
  localparam integer PLACE_W = GFL_FLIT_W + GFL_BEAT_W;
  localparam [GFL_BEAT_IDX_W-1:0] LAST_BEAT = GFL_CW_BEATS[GFL_BEAT_IDX_W-1:0] - 1'b1;
  localparam [GFL_BEAT_IDX_W-1:0] BEAT_ONE = 1;
  localparam [QUEUE_PTR_W:0] PTR_ONE = 1;
  localparam [QUEUE_PTR_W:0] QUEUE_FULL = QUEUE_DEPTH[QUEUE_PTR_W:0];

  input wire clk;
  input wire rst_n;
  input wire cfg_lane_rst;
  input wire dec_valid;
  input wire [GFL_BEAT_W-1:0] dec_data;
  input wire dec_first;
  input wire dec_last;
  input wire dec_clean;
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

  // BEAT PLACEMENT
  // Each message beat lands at a fixed offset in the flit being built. The
  // part past bit 1023 starts the next flit.
  wire [PLACE_W-1:0] place_chain[0:MSG_BEATS];
  wire [GFL_FLIT_W-1:0] mask_chain[0:MSG_BEATS];
  wire [MSG_BEATS:0] end_chain;
  wire [SLOT_W-1:0] slot_chain[0:MSG_BEATS];
  wire [PLACE_W-1:0] beat_wide = {{GFL_FLIT_W{1'b0}}, dec_data};

  assign place_chain[0] = {PLACE_W{1'b0}};
  assign mask_chain[0]  = {GFL_FLIT_W{1'b0}};
  assign end_chain[0]   = 1'b0;
  assign slot_chain[0]  = {SLOT_W{1'b0}};

  genvar beat;
  generate
    for (beat = 0; beat < MSG_BEATS; beat = beat + 1) begin : g_beat
      localparam integer OFFSET = (beat * GFL_BEAT_W) % GFL_FLIT_W;
      localparam integer FLIT = (beat * GFL_BEAT_W) / GFL_FLIT_W;
      localparam [SLOT_W-1:0] SLOT = FLIT[SLOT_W-1:0];
      localparam ENDS = (OFFSET + GFL_BEAT_W >= GFL_FLIT_W) ? 1'b1 : 1'b0;
      localparam [GFL_BEAT_IDX_W-1:0] INDEX = beat;
      localparam [PLACE_W-1:0] MASK_WIDE = {{GFL_FLIT_W{1'b0}}, {GFL_BEAT_W{1'b1}}} << OFFSET;
      localparam [GFL_FLIT_W-1:0] MASK = MASK_WIDE[GFL_FLIT_W-1:0];

      wire hit = (beat_index == INDEX);
      wire [PLACE_W-1:0] shifted = beat_wide << OFFSET;

      assign place_chain[beat+1] = place_chain[beat] | (shifted & {PLACE_W{hit}});
      assign mask_chain[beat+1]  = mask_chain[beat] | (MASK & {GFL_FLIT_W{hit}});
      assign end_chain[beat+1]   = end_chain[beat] | (ENDS & hit);
      assign slot_chain[beat+1]  = slot_chain[beat] | (SLOT & {SLOT_W{hit}});
    end
  endgenerate

  wire [PLACE_W-1:0] placed = place_chain[MSG_BEATS];
  wire [GFL_FLIT_W-1:0] place_mask = mask_chain[MSG_BEATS];
  wire [SLOT_W-1:0] flit_slot = slot_chain[MSG_BEATS];

  // ASSEMBLY
  reg [GFL_FLIT_W-1:0] build_q;

  wire [GFL_FLIT_W-1:0] flit_merged = (build_q & ~place_mask) | placed[GFL_FLIT_W-1:0];
  wire flit_end = end_chain[MSG_BEATS];

  always @(posedge clk) begin
    if (beat_take) begin
      if (flit_end) begin
        build_q <= {flit_merged[GFL_FLIT_W-1:GFL_BEAT_W], placed[PLACE_W-1:GFL_FLIT_W]};
      end else begin
        build_q <= flit_merged;
      end
    end
  end

  // RELEASE QUEUE
  // Entries between commit_q and wr_q belong to a codeword still waiting for
  // its verdict and are not offered to the merge. A clean codeword commits
  // each flit as it is written.
  reg [GFL_FLIT_W-1:0] entry_flit_q[0:QUEUE_DEPTH-1];
  reg [SLOT_W-1:0] entry_slot_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W:0] wr_q;
  reg [QUEUE_PTR_W:0] commit_q;
  reg [QUEUE_PTR_W:0] rd_q;

  wire [QUEUE_PTR_W:0] used = wr_q - rd_q;
  wire queue_full = (used == QUEUE_FULL);
  wire flit_done = beat_take && flit_end;
  wire [QUEUE_PTR_W:0] ready_count = commit_q - rd_q;
  wire push = flit_done && !queue_full;
  wire restart = beat_take && dec_first && in_codeword_q;
  wire verdict = beat_take && dec_last;
  wire discard = cfg_lane_rst || restart || (verdict && dec_uncorr);
  wire commit = verdict && !dec_uncorr;
  wire pop_take = pop && head_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= {(QUEUE_PTR_W + 1) {1'b0}};
      commit_q <= {(QUEUE_PTR_W + 1) {1'b0}};
      rd_q <= {(QUEUE_PTR_W + 1) {1'b0}};
    end else begin
      if (discard) begin
        wr_q <= commit_q;
      end else if (push) begin
        wr_q <= wr_q + PTR_ONE;
      end

      if (push && dec_clean) begin
        commit_q <= wr_q + PTR_ONE;
      end else if (commit) begin
        commit_q <= wr_q;
      end

      if (pop_take) begin
        rd_q <= rd_q + PTR_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      entry_flit_q[wr_q[QUEUE_PTR_W-1:0]] <= flit_merged;
      entry_slot_q[wr_q[QUEUE_PTR_W-1:0]] <= flit_slot;
    end
  end

  // OUTPUTS
  assign head_valid = (ready_count != {(QUEUE_PTR_W + 1) {1'b0}});
  assign head_flit  = entry_flit_q[rd_q[QUEUE_PTR_W-1:0]];
  assign head_slot  = entry_slot_q[rd_q[QUEUE_PTR_W-1:0]];

endmodule
