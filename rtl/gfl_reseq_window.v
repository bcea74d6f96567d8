// Resequencer window: write check, occupancy bitmap and release reads
module gfl_reseq_window (
    clk,
    rst_n,
    lc_flush,
    lc_link_up,
    ex_rs_wr_valid,
    ex_rs_wr_seq,
    bank_wr_busy,
    rd_room,
    expected,
    entered,
    wr_take,
    rd_take,
    rd_index,
    ev_dup,
    ev_seq_err
);

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam integer DIST_TOP_W = GFL_SEQ_W - GFL_WIN_IDX_W;
  localparam [DIST_TOP_W-1:0] DIST_AHEAD = 2'b00;  // [E, E+1024)
  localparam [GFL_WIN_IDX_W-1:0] INDEX_ONE = 1;
  localparam [GFL_WINDOW_MAX-1:0] BIT_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_link_up;
  input wire [PORTS-1:0] ex_rs_wr_valid;
  input wire [PORTS*GFL_SEQ_W-1:0] ex_rs_wr_seq;
  input wire [GFL_BANKS-1:0] bank_wr_busy;
  input wire [PORTS-1:0] rd_room;  // bit k: room for k+1 more flits
  output wire [GFL_SEQ_W-1:0] expected;
  output wire [GFL_WINDOW_MAX-1:0] entered;
  output wire [PORTS-1:0] wr_take;
  output wire [PORTS-1:0] rd_take;
  output wire [PORTS*GFL_WIN_IDX_W-1:0] rd_index;
  output wire [GFL_EVENT_COUNT_W-1:0] ev_dup;
  output wire [GFL_EVENT_COUNT_W-1:0] ev_seq_err;

  // WINDOW STATE
  reg [GFL_SEQ_W-1:0] expected_q;  // E, next number to read out of the RAM
  reg [GFL_WINDOW_MAX-1:0] entered_q;

  // WRITE CHECK
  // A write offered during a flush belongs to the old session, so it is
  // dropped without an event.
  wire [PORTS-1:0] wr_valid = lc_flush ? {PORTS{1'b0}} : ex_rs_wr_valid;
  wire [GFL_SEQ_W-1:0] wr_seq0 = ex_rs_wr_seq[0+:GFL_SEQ_W];
  wire [GFL_SEQ_W-1:0] wr_seq1 = ex_rs_wr_seq[GFL_SEQ_W+:GFL_SEQ_W];

  // Only the top two bits of (S - E) mod 4096 matter, and they are the
  // difference of the top bits less the borrow out of the index bits.
  wire [GFL_WIN_IDX_W-1:0] expected_index = expected_q[GFL_WIN_IDX_W-1:0];
  wire [DIST_TOP_W-1:0] expected_top = expected_q[GFL_SEQ_W-1-:DIST_TOP_W];
  wire [DIST_TOP_W-1:0] wr_top0 = wr_seq0[GFL_SEQ_W-1-:DIST_TOP_W] - expected_top -
      {{(DIST_TOP_W - 1) {1'b0}}, wr_seq0[GFL_WIN_IDX_W-1:0] < expected_index};
  wire [DIST_TOP_W-1:0] wr_top1 = wr_seq1[GFL_SEQ_W-1-:DIST_TOP_W] - expected_top -
      {{(DIST_TOP_W - 1) {1'b0}}, wr_seq1[GFL_WIN_IDX_W-1:0] < expected_index};
  wire [PORTS-1:0] wr_ahead = {wr_top1 == DIST_AHEAD, wr_top0 == DIST_AHEAD};
  // A replay can still be in flight after E has moved more than a window past
  // it, so the whole half of the sequence space behind E counts as duplicate.
  wire [PORTS-1:0] wr_behind = {wr_top1[1], wr_top0[1]};
  wire [PORTS-1:0] wr_seen = {
    entered_q[wr_seq1[GFL_WIN_IDX_W-1:0]], entered_q[wr_seq0[GFL_WIN_IDX_W-1:0]]
  };

  assign wr_take = wr_valid & wr_ahead & ~wr_seen;
  wire [PORTS-1:0] wr_dup = wr_valid & ((wr_ahead & wr_seen) | wr_behind);
  wire [PORTS-1:0] wr_error = wr_valid & ~wr_ahead & ~wr_behind;

  // RELEASE READS
  // A read waits whenever either write port addresses its bank, taken or not,
  // which keeps the window check out of the read enable path.
  wire [GFL_WIN_IDX_W-1:0] rd_index0 = expected_index;
  wire [GFL_WIN_IDX_W-1:0] rd_index1 = expected_index + INDEX_ONE;
  wire [GFL_BANK_W-1:0] rd_bank0 = rd_index0[GFL_BANK_W-1:0];
  wire [GFL_BANK_W-1:0] rd_bank1 = rd_index1[GFL_BANK_W-1:0];
  wire rd_enable = lc_link_up && !lc_flush;

  assign rd_take[0] = rd_enable && rd_room[0] && entered_q[rd_index0] && !bank_wr_busy[rd_bank0];
  assign rd_take[1] = rd_take[0] && rd_room[1] && entered_q[rd_index1] && !bank_wr_busy[rd_bank1];

  wire [GFL_SEQ_W-1:0] rd_count = {{(GFL_SEQ_W - 1) {1'b0}}, rd_take[0]} +
      {{(GFL_SEQ_W - 1) {1'b0}}, rd_take[1]};

  // OCCUPANCY
  // A number's bit clears when E passes it, so the same index then stands for
  // the number 1024 higher.
  wire [GFL_WINDOW_MAX-1:0] set_mask = ({GFL_WINDOW_MAX{wr_take[0]}} &
      (BIT_ONE << wr_seq0[GFL_WIN_IDX_W-1:0])) | ({GFL_WINDOW_MAX{wr_take[1]}} &
      (BIT_ONE << wr_seq1[GFL_WIN_IDX_W-1:0]));
  wire [GFL_WINDOW_MAX-1:0] clear_mask = ({GFL_WINDOW_MAX{rd_take[0]}} &
      (BIT_ONE << rd_index0)) | ({GFL_WINDOW_MAX{rd_take[1]}} &
      (BIT_ONE << rd_index1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= {GFL_SEQ_W{1'b0}};
      entered_q  <= {GFL_WINDOW_MAX{1'b0}};
    end else if (lc_flush) begin
      expected_q <= {GFL_SEQ_W{1'b0}};
      entered_q  <= {GFL_WINDOW_MAX{1'b0}};
    end else begin
      expected_q <= expected_q + rd_count;
      entered_q  <= (entered_q & ~clear_mask) | set_mask;
    end
  end

  // EVENTS
  reg [GFL_EVENT_COUNT_W-1:0] ev_dup_q;
  reg [GFL_EVENT_COUNT_W-1:0] ev_seq_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_dup_q     <= {GFL_EVENT_COUNT_W{1'b0}};
      ev_seq_err_q <= {GFL_EVENT_COUNT_W{1'b0}};
    end else begin
      ev_dup_q     <= {{(GFL_EVENT_COUNT_W - 1) {1'b0}}, wr_dup[0]} +
          {{(GFL_EVENT_COUNT_W - 1) {1'b0}}, wr_dup[1]};
      ev_seq_err_q <= {{(GFL_EVENT_COUNT_W - 1) {1'b0}}, wr_error[0]} +
          {{(GFL_EVENT_COUNT_W - 1) {1'b0}}, wr_error[1]};
    end
  end

  // OUTPUTS
  assign expected = expected_q;
  assign entered = entered_q;
  assign rd_index = {rd_index1, rd_index0};
  assign ev_dup = ev_dup_q;
  assign ev_seq_err = ev_seq_err_q;

endmodule
