// RX lane health windows and received lane IDs
module gfl_rx_health #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    cfg_lane_rst,
    cfg_health_window,
    cfg_health_uncorr,
    cfg_health_corr,
    cfg_health_clean,
    al_locked,
    al_ev_lock_loss,
    al_cw_stale,
    al_cw_kept,
    dec_valid,
    dec_last,
    dec_uncorr,
    dec_corr_count,
    dec_lane_field,
    ex_lane_healthy,
    ex_lane_id,
    ex_local_locked,
    ex_local_healthy,
    ex_local_last
);

  `include "gfl_defs.vh"

  localparam integer NL = NUM_LANES;
  localparam integer COUNT_W = GFL_HEALTH_WINDOW_W;
  localparam integer CORR_W = GFL_HEALTH_CORR_W;
  localparam integer CORR_COUNT_W = GFL_CORR_COUNT_W;
  localparam integer UNCORR_LIMIT_W = GFL_HEALTH_UNCORR_W;
  localparam integer RUN_W = GFL_HEALTH_CLEAN_W;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [RUN_W-1:0] RUN_FULL = {RUN_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [NL-1:0] cfg_lane_rst;
  input wire [GFL_HEALTH_WINDOW_W-1:0] cfg_health_window;
  input wire [GFL_HEALTH_UNCORR_W-1:0] cfg_health_uncorr;
  input wire [GFL_HEALTH_CORR_W-1:0] cfg_health_corr;
  input wire [GFL_HEALTH_CLEAN_W-1:0] cfg_health_clean;
  input wire [NL-1:0] al_locked;
  input wire [NL-1:0] al_ev_lock_loss;
  input wire [NL-1:0] al_cw_stale;
  input wire [NL-1:0] al_cw_kept;
  input wire [NL-1:0] dec_valid;
  input wire [NL-1:0] dec_last;
  input wire [NL-1:0] dec_uncorr;
  input wire [NL*GFL_CORR_COUNT_W-1:0] dec_corr_count;
  input wire [NL*GFL_LF_W-1:0] dec_lane_field;
  output wire [NL-1:0] ex_lane_healthy;
  output wire [NL*GFL_LANE_W-1:0] ex_lane_id;
  output wire [GFL_STATUS_MASK_W-1:0] ex_local_locked;
  output wire [GFL_STATUS_MASK_W-1:0] ex_local_healthy;
  output wire [GFL_STATUS_LASTS_W-1:0] ex_local_last;  // last good count per far lane ID

  wire [COUNT_W-1:0] uncorr_limit = {{(COUNT_W - UNCORR_LIMIT_W) {1'b0}}, cfg_health_uncorr};
  wire [CORR_W:0] corr_limit = {1'b0, cfg_health_corr};
  wire [RUN_W:0] clean_limit = {1'b0, cfg_health_clean};

  reg [NL-1:0] health_q;  // the health bit
  reg [NL-1:0] healthy_q;  // locked with the health bit set
  reg [NL-1:0] id_valid_q;
  reg [GFL_LANE_W-1:0] id_q[0:NL-1];
  reg [NL-1:0] last_valid_q;
  reg [GFL_LF_COUNT_W-1:0] last_q[0:NL-1];

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < NL; lane_index = lane_index + 1) begin : g_lane
      reg [COUNT_W-1:0] codewords_q;
      reg [CORR_W-1:0] corr_q;
      reg [COUNT_W-1:0] uncorr_q;
      reg bad_q;
      reg [RUN_W-1:0] run_q;  // clean windows in a row

      // WINDOW STEP
      wire codeword_done = dec_valid[lane_index] && dec_last[lane_index] &&
          !al_cw_stale[lane_index];
      wire [CORR_COUNT_W-1:0] corr_count = dec_corr_count[lane_index*CORR_COUNT_W+:CORR_COUNT_W];
      wire [CORR_W:0] corr_next = {1'b0, corr_q} + {{(CORR_W + 1 - CORR_COUNT_W) {1'b0}}, corr_count};
      wire [COUNT_W-1:0] uncorr_next = uncorr_q + {{(COUNT_W - 1) {1'b0}}, dec_uncorr[lane_index]};
      wire bad_next = bad_q || (corr_next > corr_limit) || (uncorr_next > uncorr_limit);
      wire window_end = (codewords_q + COUNT_ONE >= cfg_health_window);
      wire [RUN_W:0] run_next = {1'b0, run_q} + 1'b1;
      wire run_done = (run_next >= clean_limit);

      // WINDOW AND HEALTH BIT
      // The window is held restarted while the lane is unlocked, and the
      // aligner flags codewords passed to the decoder before the last loss of
      // lock, so no codeword of an earlier lock counts in a window.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          codewords_q          <= {COUNT_W{1'b0}};
          corr_q               <= {CORR_W{1'b0}};
          uncorr_q             <= {COUNT_W{1'b0}};
          bad_q                <= 1'b0;
          run_q                <= {RUN_W{1'b0}};
          health_q[lane_index] <= 1'b1;
        end else if (cfg_lane_rst[lane_index]) begin
          codewords_q          <= {COUNT_W{1'b0}};
          corr_q               <= {CORR_W{1'b0}};
          uncorr_q             <= {COUNT_W{1'b0}};
          bad_q                <= 1'b0;
          run_q                <= {RUN_W{1'b0}};
          health_q[lane_index] <= 1'b0;
        end else if (!al_locked[lane_index]) begin
          codewords_q <= {COUNT_W{1'b0}};
          corr_q      <= {CORR_W{1'b0}};
          uncorr_q    <= {COUNT_W{1'b0}};
          bad_q       <= 1'b0;
          if (al_ev_lock_loss[lane_index]) begin
            run_q                <= {RUN_W{1'b0}};
            health_q[lane_index] <= 1'b0;
          end
        end else if (codeword_done) begin
          if (window_end) begin
            codewords_q <= {COUNT_W{1'b0}};
            corr_q      <= {CORR_W{1'b0}};
            uncorr_q    <= {COUNT_W{1'b0}};
            bad_q       <= 1'b0;
          end else begin
            codewords_q <= codewords_q + COUNT_ONE;
            corr_q      <= corr_next[CORR_W-1:0];
            uncorr_q    <= uncorr_next;
            bad_q       <= bad_next;
          end

          if (bad_next) begin
            run_q                <= {RUN_W{1'b0}};
            health_q[lane_index] <= 1'b0;
          end else if (window_end) begin
            run_q <= (run_q == RUN_FULL) ? RUN_FULL : run_next[RUN_W-1:0];
            if (run_done) begin
              health_q[lane_index] <= 1'b1;
            end
          end
        end
      end

      // LANE ID AND HEALTHY LANE
      wire [GFL_LANE_W-1:0] field_id =
          dec_lane_field[lane_index*GFL_LF_W+GFL_LF_LANE_LSB+:GFL_LANE_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          healthy_q[lane_index]  <= 1'b0;
          id_valid_q[lane_index] <= 1'b0;
          id_q[lane_index]       <= {GFL_LANE_W{1'b0}};
        end else begin
          healthy_q[lane_index] <= al_locked[lane_index] && health_q[lane_index];
          if (!al_locked[lane_index]) begin
            id_valid_q[lane_index] <= 1'b0;
          end else if (codeword_done && !dec_uncorr[lane_index] && !id_valid_q[lane_index]) begin
            id_valid_q[lane_index] <= 1'b1;
            id_q[lane_index]       <= field_id;
          end
        end
      end

      assign ex_lane_id[lane_index*GFL_LANE_W+:GFL_LANE_W] = id_q[lane_index];

      // LAST GOOD COUNT
      // The aligner judges the count rule a cycle after the verdict, so the
      // count waits a cycle here. A zero lane field is what a stopped far TX
      // lane leaves, and its count 0 can match the expected count once.
      wire [GFL_LF_W-1:0] field = dec_lane_field[lane_index*GFL_LF_W+:GFL_LF_W];
      reg candidate_q;
      reg [GFL_LF_COUNT_W-1:0] candidate_count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          candidate_q <= 1'b0;
        end else begin
          candidate_q <= codeword_done && !dec_uncorr[lane_index] && (field != {GFL_LF_W{1'b0}});
        end
      end

      always @(posedge clk) begin
        if (codeword_done) begin
          candidate_count_q <= field[GFL_LF_COUNT_LSB+:GFL_LF_COUNT_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_valid_q[lane_index] <= 1'b0;
          last_q[lane_index]       <= {GFL_LF_COUNT_W{1'b0}};
        end else if (cfg_lane_rst[lane_index] || !al_locked[lane_index]) begin
          last_valid_q[lane_index] <= 1'b0;
        end else if (candidate_q && al_cw_kept[lane_index]) begin
          last_valid_q[lane_index] <= 1'b1;
          last_q[lane_index]       <= candidate_count_q;
        end
      end
    end
  endgenerate

  // MASKS BY FAR LANE ID
  // healthy_q falls a cycle after al_locked, so it is gated here to drop both
  // bits of a lane in the same cycle.
  reg [GFL_STATUS_MASK_W-1:0] local_locked_q;
  reg [GFL_STATUS_MASK_W-1:0] local_healthy_q;
  reg [GFL_STATUS_MASK_W-1:0] locked_by_id;
  reg [GFL_STATUS_MASK_W-1:0] healthy_by_id;
  integer lane;
  integer id;

  always @* begin
    locked_by_id  = {GFL_STATUS_MASK_W{1'b0}};
    healthy_by_id = {GFL_STATUS_MASK_W{1'b0}};
    for (lane = 0; lane < NL; lane = lane + 1) begin
      for (id = 0; id < GFL_STATUS_MASK_W; id = id + 1) begin
        if (id_valid_q[lane] && id_q[lane] == id[GFL_LANE_W-1:0]) begin
          locked_by_id[id]  = locked_by_id[id] | al_locked[lane];
          healthy_by_id[id] = healthy_by_id[id] | (healthy_q[lane] & al_locked[lane]);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_locked_q  <= {GFL_STATUS_MASK_W{1'b0}};
      local_healthy_q <= {GFL_STATUS_MASK_W{1'b0}};
    end else begin
      local_locked_q  <= locked_by_id;
      local_healthy_q <= healthy_by_id;
    end
  end

  // LAST COUNTS BY FAR LANE ID
  // The first lane in order that learnt the ID gives its count. The count
  // and the mask change at the same edge for the first codeword after lock.
  reg [GFL_STATUS_LASTS_W-1:0] last_by_id;
  reg [GFL_STATUS_MASK_W-1:0] last_found;

  always @* begin
    last_by_id = {GFL_STATUS_LASTS_W{1'b0}};
    last_found = {GFL_STATUS_MASK_W{1'b0}};
    for (lane = 0; lane < NL; lane = lane + 1) begin
      for (id = 0; id < GFL_STATUS_MASK_W; id = id + 1) begin
        if (id_valid_q[lane] && id_q[lane] == id[GFL_LANE_W-1:0] && !last_found[id]) begin
          last_found[id] = 1'b1;
          last_by_id[id*GFL_STATUS_LAST_W+:GFL_STATUS_LAST_W] = {last_valid_q[lane], last_q[lane]};
        end
      end
    end
  end

  // OUTPUTS
  assign ex_lane_healthy  = healthy_q;
  assign ex_local_locked  = local_locked_q;
  assign ex_local_healthy = local_healthy_q;
  assign ex_local_last    = last_by_id;

endmodule
