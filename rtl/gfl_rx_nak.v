// RX NAK request generator with per-number NAK timers
module gfl_rx_nak (
    clk,
    rst_n,
    lc_flush,
    cfg_nak_period,
    rs_expected,
    rs_entered,
    lost,
    passed,
    ex_nak_req_valid,
    sp_nak_req_ready,
    ex_nak_req_base,
    ex_nak_req_map
);

  `include "gfl_defs.vh"

  localparam integer ALIGN_W = 5;  // bases are multiples of 32
  localparam integer ROTATE_STEPS = GFL_WIN_IDX_W - ALIGN_W;
  localparam integer REGION_W = GFL_NAK_MAP_W;
  localparam [GFL_SEQ_W-1:0] REGION_STEP = GFL_NAK_MAP_W[GFL_SEQ_W-1:0];
  localparam [GFL_TIMER_W-1:0] TIMER_ONE = 1;
  localparam [GFL_NAK_ALIGN-1:0] HEAD_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire [GFL_TIMER_W-1:0] cfg_nak_period;
  input wire [GFL_SEQ_W-1:0] rs_expected;
  input wire [GFL_WINDOW_MAX-1:0] rs_entered;
  input wire [GFL_WINDOW_MAX-1:0] lost;
  input wire [GFL_WINDOW_MAX-1:0] passed;
  output wire ex_nak_req_valid;
  input wire sp_nak_req_ready;
  output wire [GFL_SEQ_W-1:0] ex_nak_req_base;
  output wire [GFL_NAK_MAP_W-1:0] ex_nak_req_map;

  // TIMER VECTORS
  reg [GFL_WINDOW_MAX-1:0] naked_this_q;  // NAKed in this period
  reg [GFL_WINDOW_MAX-1:0] naked_last_q;  // NAKed in the last period
  reg [GFL_TIMER_W-1:0] period_timer_q;

  wire [GFL_WINDOW_MAX-1:0] lost_live = lost & ~passed;
  wire [GFL_WINDOW_MAX-1:0] this_live = naked_this_q & ~passed;
  wire [GFL_WINDOW_MAX-1:0] last_live = naked_last_q & ~passed;
  wire [GFL_WINDOW_MAX-1:0] due = lost_live & ~rs_entered & ~this_live & ~last_live;

  // REGIONS
  // Region 0 starts at E rounded down to a multiple of 32 and region 1 512
  // numbers later. Rotating the due vector by that base lines both up.
  wire [GFL_SEQ_W-1:0] region_base = {rs_expected[GFL_SEQ_W-1:ALIGN_W], {ALIGN_W{1'b0}}};
  reg [GFL_WINDOW_MAX-1:0] rotate_stage[0:ROTATE_STEPS];
  integer level;

  always @* begin
    rotate_stage[0] = due;
    for (level = 0; level < ROTATE_STEPS; level = level + 1) begin
      if (region_base[ALIGN_W+level]) begin
        rotate_stage[level+1] = (rotate_stage[level] >> (GFL_NAK_ALIGN << level)) |
            (rotate_stage[level] << (GFL_WINDOW_MAX - (GFL_NAK_ALIGN << level)));
      end else begin
        rotate_stage[level+1] = rotate_stage[level];
      end
    end
  end

  // The first bits of region 0 lie below E. Their indexes already belong to
  // numbers 1024 later, past the end of region 1, so they are left out.
  wire [GFL_NAK_ALIGN-1:0] head_start = HEAD_ONE << rs_expected[ALIGN_W-1:0];
  wire [GFL_NAK_ALIGN-1:0] head_keep;

  genvar head_bit;
  generate
    for (head_bit = 0; head_bit < GFL_NAK_ALIGN; head_bit = head_bit + 1) begin : g_head
      localparam [GFL_NAK_ALIGN-1:0] UP_TO = (2 << head_bit) - 1;

      assign head_keep[head_bit] = |(head_start & UP_TO);
    end
  endgenerate

  wire [REGION_W-1:0] region_low = rotate_stage[ROTATE_STEPS][REGION_W-1:0] &
      {{(REGION_W - GFL_NAK_ALIGN) {1'b1}}, head_keep};
  wire [REGION_W-1:0] region_high = rotate_stage[ROTATE_STEPS][GFL_WINDOW_MAX-1:REGION_W];
  wire region_low_due = |region_low;
  wire region_high_due = |region_high;

  // REQUEST
  // A new request is formed only with no request held, which is also the
  // cycle after an acceptance, so it always sees the updated timers.
  reg req_valid_q;
  reg [GFL_SEQ_W-1:0] req_base_q;
  reg [GFL_NAK_MAP_W-1:0] req_map_q;

  wire accept = req_valid_q && sp_nak_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (lc_flush) begin
      req_valid_q <= 1'b0;
    end else if (accept) begin
      req_valid_q <= 1'b0;
    end else if (!req_valid_q) begin
      req_valid_q <= region_low_due || region_high_due;
    end
  end

  always @(posedge clk) begin
    if (!req_valid_q) begin
      req_base_q <= region_low_due ? region_base : region_base + REGION_STEP;
      req_map_q  <= region_low_due ? region_low : region_high;
    end
  end

  // ACCEPTED NUMBERS
  // The held map is rotated back to window indexes. Only numbers still in
  // the lost set are marked, so a number E passed while the request waited
  // does not start a timer for the number that now shares its index.
  reg [GFL_WINDOW_MAX-1:0] unrotate_stage[0:ROTATE_STEPS];
  integer back;

  always @* begin
    unrotate_stage[0] = {{(GFL_WINDOW_MAX - REGION_W) {1'b0}}, req_map_q};
    for (back = 0; back < ROTATE_STEPS; back = back + 1) begin
      if (req_base_q[ALIGN_W+back]) begin
        unrotate_stage[back+1] = (unrotate_stage[back] << (GFL_NAK_ALIGN << back)) |
            (unrotate_stage[back] >> (GFL_WINDOW_MAX - (GFL_NAK_ALIGN << back)));
      end else begin
        unrotate_stage[back+1] = unrotate_stage[back];
      end
    end
  end

  wire [GFL_WINDOW_MAX-1:0] naked_now = unrotate_stage[ROTATE_STEPS] & lost_live &
      {GFL_WINDOW_MAX{accept}};

  // PERIOD
  wire period_end = (period_timer_q + TIMER_ONE >= cfg_nak_period);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_timer_q <= {GFL_TIMER_W{1'b0}};
      naked_this_q   <= {GFL_WINDOW_MAX{1'b0}};
      naked_last_q   <= {GFL_WINDOW_MAX{1'b0}};
    end else if (lc_flush) begin
      period_timer_q <= {GFL_TIMER_W{1'b0}};
      naked_this_q   <= {GFL_WINDOW_MAX{1'b0}};
      naked_last_q   <= {GFL_WINDOW_MAX{1'b0}};
    end else if (period_end) begin
      period_timer_q <= {GFL_TIMER_W{1'b0}};
      naked_this_q   <= naked_now;
      naked_last_q   <= this_live;
    end else begin
      period_timer_q <= period_timer_q + TIMER_ONE;
      naked_this_q   <= this_live | naked_now;
      naked_last_q   <= last_live;
    end
  end

  // OUTPUTS
  assign ex_nak_req_valid = req_valid_q;
  assign ex_nak_req_base  = req_base_q;
  assign ex_nak_req_map   = req_map_q;

endmodule
