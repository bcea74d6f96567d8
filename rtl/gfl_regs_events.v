// Interrupt registers and event counters behind the APB register file
module gfl_regs_events #(
    parameter integer NUM_LANES = 8
) (
    clk,
    rst_n,
    apb_write,
    addr_word,
    pwdata,
    cfg_lane_rst,
    sts_lane_locked,
    sts_lane_healthy,
    ev_lane_cw,
    ev_lane_uncorr,
    ev_lane_corr_count,
    ev_lane_lock_loss,
    ev_lane_tx_data,
    ev_link_up,
    ev_link_down,
    ev_reinit,
    ev_tx_flits,
    ev_replay_flits,
    ev_nak_tx,
    ev_nak_drop,
    ev_ack_timeout,
    ev_ack_err,
    ev_nak_rx,
    ev_crc_err,
    ev_stale,
    ev_not_up_drop,
    ev_lost,
    ev_rx_flits,
    ev_dup,
    ev_seq_err,
    event_hit,
    event_read,
    irq
);

  `include "gfl_defs.vh"
  `include "gfl_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire apb_write;  // access cycle of a completing write
  input wire [GFL_APB_ADDR_W-1:0] addr_word;
  // Only the interrupt fields of the write data are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GFL_APB_DATA_W-1:0] pwdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NUM_LANES-1:0] cfg_lane_rst;
  input wire [NUM_LANES-1:0] sts_lane_locked;
  input wire [NUM_LANES-1:0] sts_lane_healthy;
  input wire [NUM_LANES-1:0] ev_lane_cw;
  input wire [NUM_LANES-1:0] ev_lane_uncorr;
  input wire [NUM_LANES*GFL_CORR_COUNT_W-1:0] ev_lane_corr_count;
  input wire [NUM_LANES-1:0] ev_lane_lock_loss;
  input wire [NUM_LANES-1:0] ev_lane_tx_data;
  input wire ev_link_up;
  input wire ev_link_down;
  input wire ev_reinit;
  input wire [GFL_EVENT_COUNT_W-1:0] ev_tx_flits;
  input wire [GFL_EVENT_COUNT_W-1:0] ev_replay_flits;
  input wire ev_nak_tx;
  input wire ev_nak_drop;
  input wire ev_ack_timeout;
  input wire ev_ack_err;
  input wire ev_nak_rx;
  input wire [GFL_EVENT_COUNT_W-1:0] ev_crc_err;
  input wire [GFL_EVENT_COUNT_W-1:0] ev_stale;
  input wire [GFL_EVENT_COUNT_W-1:0] ev_not_up_drop;
  input wire [GFL_LOST_INC_W-1:0] ev_lost;
  input wire [GFL_EVENT_COUNT_W-1:0] ev_rx_flits;
  input wire [GFL_EVENT_COUNT_W-1:0] ev_dup;
  input wire [GFL_EVENT_COUNT_W-1:0] ev_seq_err;
  output wire event_hit;  // addr_word is a counter or an interrupt register
  output wire [GFL_APB_DATA_W-1:0] event_read;  // zero unless event_hit
  output wire irq;

  localparam integer CNT_W = GFL_COUNTER_W;
  localparam integer ADDR_W = GFL_APB_ADDR_W;
  localparam integer DATA_W = GFL_APB_DATA_W;
  localparam integer LINK_CNT_NUM = 15;
  localparam integer LINK_INC_W = GFL_LOST_INC_W;
  localparam integer LANE_CNT_FIELDS = 4;
  localparam integer LANE_CNT_NUM = NUM_LANES * LANE_CNT_FIELDS;
  localparam integer LANE_INC_W = GFL_CORR_COUNT_W;
  localparam integer LANE_IRQ_N = 3 * NUM_LANES;  // gained, lost, health per lane
  localparam [GFL_IRQ_W-1:0] IRQ_W1C_MASK = ~({{(GFL_IRQ_W - 1) {1'b0}}, 1'b1} << GFL_IRQ_LANE);
  localparam [LANE_IRQ_N-1:0] LANE_IRQ_ENABLE_RST = {
    GFL_RST_LANE_IRQ_ENABLE[GFL_LANE_IRQ_HEALTH_LSB+:NUM_LANES],
    GFL_RST_LANE_IRQ_ENABLE[GFL_LANE_IRQ_LOCK_LOST_LSB+:NUM_LANES],
    GFL_RST_LANE_IRQ_ENABLE[GFL_LANE_IRQ_LOCK_GAINED_LSB+:NUM_LANES]
  };
  localparam integer ADDR_PAD_W = 32 - ADDR_W;
  localparam integer LANE_CNT_BASE = {{ADDR_PAD_W{1'b0}}, GFL_REG_LANE_CNT_BASE};
  localparam integer DATA_CNT_BASE = {{ADDR_PAD_W{1'b0}}, GFL_REG_LANE_TX_DATA_BASE};
  localparam integer LANE_CORRECTED = {{ADDR_PAD_W{1'b0}}, GFL_REG_LANE_CNT_CORRECTED} >> 2;
  localparam integer LANE_UNCORR = {{ADDR_PAD_W{1'b0}}, GFL_REG_LANE_CNT_UNCORR} >> 2;
  localparam integer LANE_LOCK_LOSS = {{ADDR_PAD_W{1'b0}}, GFL_REG_LANE_CNT_LOCK_LOSS} >> 2;
  localparam integer LANE_CODEWORDS = {{ADDR_PAD_W{1'b0}}, GFL_REG_LANE_CNT_CODEWORDS} >> 2;

  // LINK COUNTER ADDRESSES
  localparam [LINK_CNT_NUM*ADDR_W-1:0] LINK_CNT_ADDR = {
    GFL_REG_CNT_NOT_UP_DROP,
    GFL_REG_CNT_LOST,
    GFL_REG_CNT_REINIT,
    GFL_REG_CNT_ACK_ERR,
    GFL_REG_CNT_SEQ_ERR,
    GFL_REG_CNT_DUP,
    GFL_REG_CNT_STALE,
    GFL_REG_CNT_CRC_ERR,
    GFL_REG_CNT_ACK_TIMEOUT,
    GFL_REG_CNT_NAK_RX,
    GFL_REG_CNT_NAK_TX,
    GFL_REG_CNT_NAK_DROP,
    GFL_REG_CNT_REPLAY_FLITS,
    GFL_REG_CNT_RX_FLITS,
    GFL_REG_CNT_TX_FLITS
  };

  // INTERRUPT STATE
  reg     [              GFL_IRQ_W-1:0] irq_status_q;
  reg     [              GFL_IRQ_W-1:0] irq_enable_q;
  reg                                   irq_q;
  reg     [              NUM_LANES-1:0] lane_locked_q;
  reg     [              NUM_LANES-1:0] lane_healthy_q;
  reg     [             LANE_IRQ_N-1:0] lane_irq_status_q;
  reg     [             LANE_IRQ_N-1:0] lane_irq_enable_q;

  wire    [              GFL_IRQ_W-1:0] irq_event;
  wire    [              GFL_IRQ_W-1:0] irq_clear;
  wire    [              GFL_IRQ_W-1:0] irq_status_next;
  wire    [              GFL_IRQ_W-1:0] irq_enable_next;
  wire    [             LANE_IRQ_N-1:0] lane_irq_event;
  wire    [             LANE_IRQ_N-1:0] lane_irq_clear;
  wire    [             LANE_IRQ_N-1:0] lane_irq_status_next;
  wire    [             LANE_IRQ_N-1:0] lane_irq_enable_next;
  wire                                  lane_irq_pending_next;
  wire    [              NUM_LANES-1:0] lane_uncorr_counted;

  wire    [             LANE_IRQ_N-1:0] lane_irq_wdata;  // gained, lost, health from bit 0

  // COUNTER WIRES
  wire    [LINK_CNT_NUM*LINK_INC_W-1:0] link_inc;
  wire    [LANE_CNT_NUM*LANE_INC_W-1:0] lane_inc;
  wire    [           LINK_CNT_NUM-1:0] link_hit;
  wire    [           LANE_CNT_NUM-1:0] lane_hit;
  wire    [     LINK_CNT_NUM*CNT_W-1:0] link_read;
  wire    [     LANE_CNT_NUM*CNT_W-1:0] lane_read;
  wire    [              NUM_LANES-1:0] data_hit;
  wire    [        NUM_LANES*CNT_W-1:0] data_read;

  // EVENT REGISTER READS
  reg     [                 DATA_W-1:0] irq_read;
  reg     [                 DATA_W-1:0] count_value;
  reg                                   irq_hit;

  integer                               index;

  always @(*) begin
    irq_read = {DATA_W{1'b0}};
    irq_hit  = 1'b1;
    case (addr_word)
      GFL_REG_IRQ_STATUS: irq_read[GFL_IRQ_W-1:0] = irq_status_q;
      GFL_REG_IRQ_ENABLE: irq_read[GFL_IRQ_W-1:0] = irq_enable_q;
      GFL_REG_LANE_IRQ_STATUS: begin
        irq_read[GFL_LANE_IRQ_LOCK_GAINED_LSB+:NUM_LANES] = lane_irq_status_q[0+:NUM_LANES];
        irq_read[GFL_LANE_IRQ_LOCK_LOST_LSB+:NUM_LANES] = lane_irq_status_q[NUM_LANES+:NUM_LANES];
        irq_read[GFL_LANE_IRQ_HEALTH_LSB+:NUM_LANES] = lane_irq_status_q[2*NUM_LANES+:NUM_LANES];
      end
      GFL_REG_LANE_IRQ_ENABLE: begin
        irq_read[GFL_LANE_IRQ_LOCK_GAINED_LSB+:NUM_LANES] = lane_irq_enable_q[0+:NUM_LANES];
        irq_read[GFL_LANE_IRQ_LOCK_LOST_LSB+:NUM_LANES] = lane_irq_enable_q[NUM_LANES+:NUM_LANES];
        irq_read[GFL_LANE_IRQ_HEALTH_LSB+:NUM_LANES] = lane_irq_enable_q[2*NUM_LANES+:NUM_LANES];
      end
      default: irq_hit = 1'b0;
    endcase
  end

  always @(*) begin
    count_value = {DATA_W{1'b0}};
    for (index = 0; index < LINK_CNT_NUM; index = index + 1) begin
      count_value = count_value | link_read[index*CNT_W+:CNT_W];
    end
    for (index = 0; index < LANE_CNT_NUM; index = index + 1) begin
      count_value = count_value | lane_read[index*CNT_W+:CNT_W];
    end
    for (index = 0; index < NUM_LANES; index = index + 1) begin
      count_value = count_value | data_read[index*CNT_W+:CNT_W];
    end
  end

  assign event_hit = irq_hit || (|link_hit) || (|lane_hit) || (|data_hit);
  assign event_read = irq_read | count_value;

  // LANE INTERRUPTS
  // A new cause wins over a W1C clear of the same bit in the same cycle.
  assign lane_irq_wdata = {
    pwdata[GFL_LANE_IRQ_HEALTH_LSB+:NUM_LANES],
    pwdata[GFL_LANE_IRQ_LOCK_LOST_LSB+:NUM_LANES],
    pwdata[GFL_LANE_IRQ_LOCK_GAINED_LSB+:NUM_LANES]
  };
  assign lane_irq_event = {
    sts_lane_healthy ^ lane_healthy_q,
    ~sts_lane_locked & lane_locked_q,
    sts_lane_locked & ~lane_locked_q
  };

  assign lane_irq_clear = (apb_write && addr_word == GFL_REG_LANE_IRQ_STATUS) ?
      lane_irq_wdata : {LANE_IRQ_N{1'b0}};
  assign lane_irq_status_next = (lane_irq_status_q & ~lane_irq_clear) | lane_irq_event;
  assign lane_irq_enable_next = (apb_write && addr_word == GFL_REG_LANE_IRQ_ENABLE) ?
      lane_irq_wdata : lane_irq_enable_q;
  assign lane_irq_pending_next = |(lane_irq_status_next & lane_irq_enable_next);

  // INTERRUPTS
  // Bit 2 is no event but the lane interrupt level of the same cycle, so it
  // ignores W1C writes.
  assign irq_event[GFL_IRQ_LINK_UP] = ev_link_up;
  assign irq_event[GFL_IRQ_LINK_DOWN] = ev_link_down;
  assign irq_event[GFL_IRQ_LANE] = lane_irq_pending_next;
  assign irq_event[GFL_IRQ_PROTOCOL] = ev_ack_err || (|ev_seq_err);
  assign irq_event[GFL_IRQ_ACK_TIMEOUT] = ev_ack_timeout;
  assign irq_event[GFL_IRQ_NAK_DROP] = ev_nak_drop;
  assign irq_event[GFL_IRQ_CRC_ERR] = |ev_crc_err;
  assign irq_event[GFL_IRQ_UNCORR] = |lane_uncorr_counted;

  assign irq_clear = (apb_write && addr_word == GFL_REG_IRQ_STATUS) ?
      pwdata[GFL_IRQ_W-1:0] : {GFL_IRQ_W{1'b0}};
  assign irq_status_next = (irq_status_q & ~irq_clear & IRQ_W1C_MASK) | irq_event;
  assign irq_enable_next = (apb_write && addr_word == GFL_REG_IRQ_ENABLE) ?
      pwdata[GFL_IRQ_W-1:0] : irq_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q      <= {GFL_IRQ_W{1'b0}};
      irq_enable_q      <= {GFL_IRQ_W{1'b0}};
      irq_q             <= 1'b0;
      lane_locked_q     <= {NUM_LANES{1'b0}};
      lane_healthy_q    <= {NUM_LANES{1'b0}};
      lane_irq_status_q <= {LANE_IRQ_N{1'b0}};
      lane_irq_enable_q <= LANE_IRQ_ENABLE_RST;
    end else begin
      irq_status_q      <= irq_status_next;
      irq_enable_q      <= irq_enable_next;
      irq_q             <= |(irq_status_next & irq_enable_next);
      lane_locked_q     <= sts_lane_locked;
      lane_healthy_q    <= sts_lane_healthy;
      lane_irq_status_q <= lane_irq_status_next;
      lane_irq_enable_q <= lane_irq_enable_next;
    end
  end

  // LINK COUNTER INCREMENTS
  assign link_inc = {
    {(LINK_INC_W - GFL_EVENT_COUNT_W) {1'b0}},
    ev_not_up_drop,
    ev_lost,
    {(LINK_INC_W - 1) {1'b0}},
    ev_reinit,
    {(LINK_INC_W - 1) {1'b0}},
    ev_ack_err,
    {(LINK_INC_W - GFL_EVENT_COUNT_W) {1'b0}},
    ev_seq_err,
    {(LINK_INC_W - GFL_EVENT_COUNT_W) {1'b0}},
    ev_dup,
    {(LINK_INC_W - GFL_EVENT_COUNT_W) {1'b0}},
    ev_stale,
    {(LINK_INC_W - GFL_EVENT_COUNT_W) {1'b0}},
    ev_crc_err,
    {(LINK_INC_W - 1) {1'b0}},
    ev_ack_timeout,
    {(LINK_INC_W - 1) {1'b0}},
    ev_nak_rx,
    {(LINK_INC_W - 1) {1'b0}},
    ev_nak_tx,
    {(LINK_INC_W - 1) {1'b0}},
    ev_nak_drop,
    {(LINK_INC_W - GFL_EVENT_COUNT_W) {1'b0}},
    ev_replay_flits,
    {(LINK_INC_W - GFL_EVENT_COUNT_W) {1'b0}},
    ev_rx_flits,
    {(LINK_INC_W - GFL_EVENT_COUNT_W) {1'b0}},
    ev_tx_flits
  };

  // LANE COUNTER INCREMENTS
  // The decoder's last beat can still show in the first cycle of a lane soft
  // reset, and it is not counted.
  assign lane_uncorr_counted = ev_lane_uncorr & ~cfg_lane_rst;

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane_inc
      localparam integer FIRST = lane * LANE_CNT_FIELDS;

      wire lane_cw = ev_lane_cw[lane] && !cfg_lane_rst[lane];
      wire lane_uncorr = lane_uncorr_counted[lane];

      assign lane_inc[(FIRST+LANE_CORRECTED)*LANE_INC_W+:LANE_INC_W] =
          lane_cw ? ev_lane_corr_count[lane*LANE_INC_W+:LANE_INC_W] : {LANE_INC_W{1'b0}};
      assign lane_inc[(FIRST+LANE_UNCORR)*LANE_INC_W+:LANE_INC_W] = {
        {(LANE_INC_W - 1) {1'b0}}, lane_uncorr
      };
      assign lane_inc[(FIRST+LANE_LOCK_LOSS)*LANE_INC_W+:LANE_INC_W] = {
        {(LANE_INC_W - 1) {1'b0}}, ev_lane_lock_loss[lane]
      };
      assign lane_inc[(FIRST+LANE_CODEWORDS)*LANE_INC_W+:LANE_INC_W] = {
        {(LANE_INC_W - 1) {1'b0}}, lane_cw
      };
    end
  endgenerate

  // COUNTERS
  genvar counter;
  generate
    for (counter = 0; counter < LINK_CNT_NUM; counter = counter + 1) begin : g_link_cnt
      gfl_regs_counter #(
          .COUNT_W(CNT_W),
          .INC_W  (LINK_INC_W),
          .ADDR_W (ADDR_W),
          .ADDR   (LINK_CNT_ADDR[counter*ADDR_W+:ADDR_W])
      ) u_counter (
          .clk      (clk),
          .rst_n    (rst_n),
          .apb_write(apb_write),
          .addr_word(addr_word),
          .increment(link_inc[counter*LINK_INC_W+:LINK_INC_W]),
          .hit      (link_hit[counter]),
          .read_data(link_read[counter*CNT_W+:CNT_W])
      );
    end

    for (counter = 0; counter < LANE_CNT_NUM; counter = counter + 1) begin : g_lane_cnt
      localparam integer LANE = counter / LANE_CNT_FIELDS;
      localparam integer FIELD = counter % LANE_CNT_FIELDS;
      localparam [31:0] ADDR_FULL = LANE_CNT_BASE + LANE * GFL_REG_LANE_CNT_STRIDE + FIELD * 4;

      gfl_regs_counter #(
          .COUNT_W(CNT_W),
          .INC_W  (LANE_INC_W),
          .ADDR_W (ADDR_W),
          .ADDR   (ADDR_FULL[ADDR_W-1:0])
      ) u_counter (
          .clk      (clk),
          .rst_n    (rst_n),
          .apb_write(apb_write),
          .addr_word(addr_word),
          .increment(lane_inc[counter*LANE_INC_W+:LANE_INC_W]),
          .hit      (lane_hit[counter]),
          .read_data(lane_read[counter*CNT_W+:CNT_W])
      );
    end

    for (counter = 0; counter < NUM_LANES; counter = counter + 1) begin : g_data_cnt
      localparam [31:0] ADDR_FULL = DATA_CNT_BASE + counter * GFL_REG_LANE_TX_DATA_STRIDE;

      gfl_regs_counter #(
          .COUNT_W(CNT_W),
          .INC_W  (1),
          .ADDR_W (ADDR_W),
          .ADDR   (ADDR_FULL[ADDR_W-1:0])
      ) u_counter (
          .clk      (clk),
          .rst_n    (rst_n),
          .apb_write(apb_write),
          .addr_word(addr_word),
          .increment(ev_lane_tx_data[counter]),
          .hit      (data_hit[counter]),
          .read_data(data_read[counter*CNT_W+:CNT_W])
      );
    end
  endgenerate

  assign irq = irq_q;

endmodule
