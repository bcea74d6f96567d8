// RX flit CRC check and classification by type, epoch and link state
module gfl_rx_check (
    clk,
    rst_n,
    lc_flush,
    lc_link_up,
    lc_peer_epoch,
    lc_peer_epoch_valid,
    lc_lanes_idle,
    rs_expected,
    s1_valid,
    s1_flit,
    s1_lane,
    ex_rs_wr_valid,
    ex_rs_wr_seq,
    ex_rs_wr_payload,
    ex_peer_ack_valid,
    ex_peer_ack,
    ex_peer_ack_strict,
    ex_nak_rx_valid,
    ex_nak_rx_base,
    ex_nak_rx_map,
    ex_far_locked,
    ex_far_healthy,
    ex_far_last,
    ex_init_rx_valid,
    ex_init_rx_epoch,
    ex_init_rx_echo_valid,
    ex_init_rx_echo_epoch,
    ex_init_rx_sender_up,
    ex_ev_crc_err,
    ex_ev_stale,
    ex_ev_not_up_drop,
    ex_ev_nak_rx,
    mark_valid,
    mark_lane,
    mark_value
);

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lc_link_up;
  input wire [GFL_EPOCH_W-1:0] lc_peer_epoch;
  input wire lc_peer_epoch_valid;
  input wire lc_lanes_idle;
  input wire [GFL_SEQ_W-1:0] rs_expected;
  input wire [PORTS-1:0] s1_valid;
  input wire [PORTS*GFL_FLIT_W-1:0] s1_flit;
  input wire [PORTS*GFL_LANE_W-1:0] s1_lane;
  output wire [PORTS-1:0] ex_rs_wr_valid;
  output wire [PORTS*GFL_SEQ_W-1:0] ex_rs_wr_seq;
  output wire [PORTS*GFL_PAYLOAD_W-1:0] ex_rs_wr_payload;
  output wire [PORTS-1:0] ex_peer_ack_valid;
  output wire [PORTS*GFL_SEQ_W-1:0] ex_peer_ack;
  output wire [PORTS-1:0] ex_peer_ack_strict;  // from DATA or NAK, sent only while UP
  output wire ex_nak_rx_valid;
  output wire [GFL_SEQ_W-1:0] ex_nak_rx_base;
  output wire [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  output wire [GFL_STATUS_MASK_W-1:0] ex_far_locked;
  output wire [GFL_STATUS_MASK_W-1:0] ex_far_healthy;
  output wire [GFL_STATUS_LASTS_W-1:0] ex_far_last;
  output wire ex_init_rx_valid;
  output wire [GFL_EPOCH_W-1:0] ex_init_rx_epoch;
  output wire ex_init_rx_echo_valid;
  output wire [GFL_EPOCH_W-1:0] ex_init_rx_echo_epoch;
  output wire ex_init_rx_sender_up;
  output wire [GFL_EVENT_COUNT_W-1:0] ex_ev_crc_err;
  output wire [GFL_EVENT_COUNT_W-1:0] ex_ev_stale;
  output wire [GFL_EVENT_COUNT_W-1:0] ex_ev_not_up_drop;
  output wire ex_ev_nak_rx;
  output wire [PORTS-1:0] mark_valid;
  output wire [PORTS*GFL_LANE_W-1:0] mark_lane;
  output wire [PORTS*GFL_SEQ_W-1:0] mark_value;

  // LINK STATE
  wire link_ok = lc_link_up && lc_peer_epoch_valid && !lc_flush;

  // CRC AND FIELDS
  wire [PORTS-1:0] crc_ok;
  wire [PORTS-1:0] good;
  wire [PORTS-1:0] current;
  wire [PORTS-1:0] take_data;
  wire [PORTS-1:0] take_ack;
  wire [PORTS-1:0] ack_strict;
  wire [PORTS-1:0] take_mark;
  wire [PORTS-1:0] take_nak;
  wire [PORTS-1:0] take_init;
  wire [PORTS-1:0] take_status;
  wire [PORTS-1:0] crc_err;
  wire [PORTS-1:0] stale;
  wire [PORTS-1:0] not_up_drop;
  wire [PORTS*GFL_SEQ_W-1:0] seq;
  wire [PORTS*GFL_SEQ_W-1:0] ack;
  wire [PORTS*GFL_PAYLOAD_W-1:0] payload;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      wire [GFL_FLIT_W-1:0] flit = s1_flit[port*GFL_FLIT_W+:GFL_FLIT_W];
      wire [GFL_CRC_W-1:0] crc;
      wire [GFL_HDR_TYPE_W-1:0] flit_type = flit[GFL_HDR_TYPE_LSB+:GFL_HDR_TYPE_W];
      wire [GFL_EPOCH_W-1:0] flit_epoch = flit[GFL_HDR_EPOCH_LSB+:GFL_EPOCH_W];
      wire replay = flit[GFL_HDR_REPLAY_BIT];
      wire is_null = (flit_type == GFL_TYPE_NULL);
      wire is_data = (flit_type == GFL_TYPE_DATA);
      wire is_nak = (flit_type == GFL_TYPE_NAK);
      wire is_status = (flit_type == GFL_TYPE_STATUS);
      wire is_init = (flit_type == GFL_TYPE_INIT);

      assign seq[port*GFL_SEQ_W+:GFL_SEQ_W] = flit[GFL_HDR_SEQ_LSB+:GFL_SEQ_W];
      assign ack[port*GFL_SEQ_W+:GFL_SEQ_W] = flit[GFL_HDR_ACK_LSB+:GFL_SEQ_W];
      assign payload[port*GFL_PAYLOAD_W+:GFL_PAYLOAD_W] = flit[GFL_PAYLOAD_LSB+:GFL_PAYLOAD_W];

      gfl_crc32 u_crc (
          .data(flit[GFL_CRC_DATA_W-1:0]),
          .crc (crc)
      );

      assign crc_ok[port] = (crc == flit[GFL_CRC_LSB+:GFL_CRC_W]);
      assign good[port] = s1_valid[port] && crc_ok[port];
      assign current[port] = good[port] && link_ok && (flit_epoch == lc_peer_epoch);

      // A DATA flit takes its mark and ack only within a window of E as this
      // cycle sees it. E can move by two before the resequencer judges the
      // write, so a mark taken here is at most two behind its E and passes no
      // number in flight. Only a faulty peer sends a first transmission this far
      // from E, and a later flit carries the ack of a far replay.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [GFL_SEQ_W-1:0] seq_ahead = flit[GFL_HDR_SEQ_LSB+:GFL_SEQ_W] - rs_expected;
      /* verilator lint_on UNUSEDSIGNAL */
      wire data_in_window = ~|seq_ahead[GFL_SEQ_W-1:GFL_WIN_IDX_W];
      wire data_far = is_data && !data_in_window;

      // Types 5 to 7 are dropped without effect while UP.
      assign take_data[port] = current[port] && is_data;
      assign take_ack[port] = current[port] && !data_far &&
          (is_null || is_data || is_nak || is_status);
      assign ack_strict[port] = is_data || is_nak;
      assign take_mark[port] = current[port] && !data_far &&
          (is_null || (is_data && !replay) || is_nak || is_status);
      assign take_nak[port] = current[port] && is_nak;
      assign take_init[port] = good[port] && is_init && !lc_flush;

      // In INIT a STATUS is taken once the peer epoch is known, because the
      // far side goes UP and sends STATUS before its answer reaches us.
      assign take_status[port] = good[port] && is_status && !lc_flush && lc_peer_epoch_valid &&
          (flit_epoch == lc_peer_epoch);

      assign crc_err[port] = s1_valid[port] && !crc_ok[port];
      assign stale[port] = good[port] && link_ok && !is_init && (flit_epoch != lc_peer_epoch);
      assign not_up_drop[port] = good[port] && !link_ok && !is_init && !is_status;
    end
  endgenerate

  wire [GFL_SEQ_W-1:0] seq_first = seq[0+:GFL_SEQ_W];
  wire [GFL_SEQ_W-1:0] seq_second = seq[GFL_SEQ_W+:GFL_SEQ_W];
  wire [GFL_SEQ_W-1:0] ack_first = ack[0+:GFL_SEQ_W];
  wire [GFL_SEQ_W-1:0] ack_second = ack[GFL_SEQ_W+:GFL_SEQ_W];
  wire [GFL_PAYLOAD_W-1:0] payload_first = payload[0+:GFL_PAYLOAD_W];
  wire [GFL_PAYLOAD_W-1:0] payload_second = payload[GFL_PAYLOAD_W+:GFL_PAYLOAD_W];

  // RESEQUENCER WRITE AND PEER ACKS
  // Both are packed so that port 1 is valid only with port 0.
  reg [PORTS-1:0] rs_wr_valid_q;
  reg [PORTS*GFL_SEQ_W-1:0] rs_wr_seq_q;
  reg [PORTS*GFL_PAYLOAD_W-1:0] rs_wr_payload_q;
  reg [PORTS-1:0] peer_ack_valid_q;
  reg [PORTS*GFL_SEQ_W-1:0] peer_ack_q;
  reg [PORTS-1:0] peer_ack_strict_q;

  wire [GFL_SEQ_W-1:0] data_seq_low = take_data[0] ? seq_first : seq_second;
  wire [GFL_PAYLOAD_W-1:0] data_payload_low = take_data[0] ? payload_first : payload_second;
  wire [GFL_SEQ_W-1:0] ack_low = take_ack[0] ? ack_first : ack_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_wr_valid_q <= {PORTS{1'b0}};
      peer_ack_valid_q <= {PORTS{1'b0}};
    end else begin
      rs_wr_valid_q <= {&take_data, |take_data};
      peer_ack_valid_q <= {&take_ack, |take_ack};
    end
  end

  always @(posedge clk) begin
    rs_wr_seq_q <= {seq_second, data_seq_low};
    rs_wr_payload_q <= {payload_second, data_payload_low};
    peer_ack_q <= {ack_second, ack_low};
    peer_ack_strict_q <= {ack_strict[1], take_ack[0] ? ack_strict[0] : ack_strict[1]};
  end

  // LANE MARKS
  // Marks keep their merge port, which is also their place in lane order.
  reg [PORTS-1:0] mark_valid_q;
  reg [PORTS*GFL_LANE_W-1:0] mark_lane_q;
  reg [PORTS*GFL_SEQ_W-1:0] mark_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid_q <= {PORTS{1'b0}};
    end else begin
      mark_valid_q <= take_mark;
    end
  end

  always @(posedge clk) begin
    mark_lane_q  <= s1_lane;
    mark_value_q <= seq;
  end

  // NAK RECORDS
  // The merge lets at most one NAK through per cycle.
  reg nak_rx_valid_q;
  reg [GFL_SEQ_W-1:0] nak_rx_base_q;
  reg [GFL_NAK_MAP_W-1:0] nak_rx_map_q;

  wire [GFL_SEQ_W-1:0] nak_base = take_nak[0] ?
      payload_first[GFL_NAK_BASE_LSB+:GFL_SEQ_W] : payload_second[GFL_NAK_BASE_LSB+:GFL_SEQ_W];
  wire [GFL_NAK_MAP_W-1:0] nak_map_first = payload_first[GFL_NAK_MAP_LSB+:GFL_NAK_MAP_W];
  wire [GFL_NAK_MAP_W-1:0] nak_map_second = payload_second[GFL_NAK_MAP_LSB+:GFL_NAK_MAP_W];
  wire [GFL_NAK_MAP_W-1:0] nak_map = take_nak[0] ? nak_map_first : nak_map_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nak_rx_valid_q <= 1'b0;
    end else begin
      nak_rx_valid_q <= |take_nak;
    end
  end

  always @(posedge clk) begin
    nak_rx_base_q <= nak_base;
    nak_rx_map_q  <= nak_map;
  end

  // INIT CONTENTS
  // Of two INIT flits in one cycle the first port is kept.
  reg init_rx_valid_q;
  reg [GFL_EPOCH_W-1:0] init_rx_epoch_q;
  reg init_rx_echo_valid_q;
  reg [GFL_EPOCH_W-1:0] init_rx_echo_epoch_q;
  reg init_rx_sender_up_q;

  localparam integer INIT_FIELDS_W = GFL_INIT_SENDER_UP_BIT + 1;

  wire [INIT_FIELDS_W-1:0] init_fields = take_init[0] ?
      payload_first[INIT_FIELDS_W-1:0] : payload_second[INIT_FIELDS_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_rx_valid_q <= 1'b0;
    end else begin
      init_rx_valid_q <= |take_init;
    end
  end

  always @(posedge clk) begin
    init_rx_epoch_q <= init_fields[GFL_INIT_EPOCH_LSB+:GFL_EPOCH_W];
    init_rx_echo_valid_q <= init_fields[GFL_INIT_ECHO_VALID_BIT];
    init_rx_echo_epoch_q <= init_fields[GFL_INIT_ECHO_EPOCH_LSB+:GFL_EPOCH_W];
    init_rx_sender_up_q <= init_fields[GFL_INIT_SENDER_UP_BIT];
  end

  // FAR LANE STATUS
  // A STATUS passes when its number is 0 to 32767 ahead of the last one taken,
  // so a copy overtaken on a faster lane never turns the masks back. Of two
  // that pass, the newer is kept, and the second port when both carry one
  // number.
  localparam integer NUM_W = GFL_STATUS_NUM_W;

  reg [GFL_STATUS_MASK_W-1:0] far_locked_q;
  reg [GFL_STATUS_MASK_W-1:0] far_healthy_q;
  reg [GFL_STATUS_LASTS_W-1:0] far_last_q;
  reg [NUM_W-1:0] status_num_q;
  reg status_num_valid_q;
  reg [GFL_EPOCH_W-1:0] last_peer_epoch_q;
  reg last_peer_valid_q;

  // A new stored peer epoch starts a new numbering at the sender
  wire peer_epoch_changed = lc_peer_epoch_valid &&
      (!last_peer_valid_q || (last_peer_epoch_q != lc_peer_epoch));
  wire num_kept = status_num_valid_q && !peer_epoch_changed && !lc_lanes_idle;

  wire [NUM_W-1:0] num_first = payload_first[GFL_STATUS_NUM_LSB+:NUM_W];
  wire [NUM_W-1:0] num_second = payload_second[GFL_STATUS_NUM_LSB+:NUM_W];
  wire [NUM_W-1:0] ahead_first = num_first - status_num_q;
  wire [NUM_W-1:0] ahead_second = num_second - status_num_q;
  wire [NUM_W-1:0] second_ahead_first = num_second - num_first;
  wire pass_first = take_status[0] && (!num_kept || !ahead_first[NUM_W-1]);
  wire pass_second = take_status[1] && (!num_kept || !ahead_second[NUM_W-1]);
  wire keep_second = pass_second && (!pass_first || !second_ahead_first[NUM_W-1]);

  localparam integer STATUS_FIELDS_W = GFL_STATUS_HEALTHY_LSB + GFL_STATUS_MASK_W;

  wire [STATUS_FIELDS_W-1:0] status_fields = keep_second ?
      payload_second[STATUS_FIELDS_W-1:0] : payload_first[STATUS_FIELDS_W-1:0];

  // Last counts sit in 16-bit fields of the payload
  reg [GFL_STATUS_LASTS_W-1:0] status_last;
  integer id;

  always @* begin
    for (id = 0; id < GFL_STATUS_MASK_W; id = id + 1) begin
      status_last[id*GFL_STATUS_LAST_W+:GFL_STATUS_LAST_W] = keep_second ?
          payload_second[GFL_STATUS_LAST_LSB+id*GFL_STATUS_LAST_STRIDE+:GFL_STATUS_LAST_W] :
          payload_first[GFL_STATUS_LAST_LSB+id*GFL_STATUS_LAST_STRIDE+:GFL_STATUS_LAST_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_locked_q       <= {GFL_STATUS_MASK_W{1'b0}};
      far_healthy_q      <= {GFL_STATUS_MASK_W{1'b0}};
      far_last_q         <= {GFL_STATUS_LASTS_W{1'b0}};
      status_num_q       <= {NUM_W{1'b0}};
      status_num_valid_q <= 1'b0;
    end else if (lc_flush) begin
      far_locked_q       <= {GFL_STATUS_MASK_W{1'b0}};
      far_healthy_q      <= {GFL_STATUS_MASK_W{1'b0}};
      far_last_q         <= {GFL_STATUS_LASTS_W{1'b0}};
      status_num_q       <= {NUM_W{1'b0}};
      status_num_valid_q <= 1'b0;
    end else if (pass_first || pass_second) begin
      far_locked_q       <= status_fields[GFL_STATUS_LOCKED_LSB+:GFL_STATUS_MASK_W];
      far_healthy_q      <= status_fields[GFL_STATUS_HEALTHY_LSB+:GFL_STATUS_MASK_W];
      far_last_q         <= status_last;
      status_num_q       <= keep_second ? num_second : num_first;
      status_num_valid_q <= 1'b1;
    end else if (!num_kept) begin
      status_num_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_peer_epoch_q <= {GFL_EPOCH_W{1'b0}};
      last_peer_valid_q <= 1'b0;
    end else begin
      last_peer_epoch_q <= lc_peer_epoch;
      last_peer_valid_q <= lc_peer_epoch_valid;
    end
  end

  // EVENTS
  reg [GFL_EVENT_COUNT_W-1:0] ev_crc_err_q;
  reg [GFL_EVENT_COUNT_W-1:0] ev_stale_q;
  reg [GFL_EVENT_COUNT_W-1:0] ev_not_up_drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_crc_err_q <= 2'd0;
      ev_stale_q <= 2'd0;
      ev_not_up_drop_q <= 2'd0;
    end else begin
      ev_crc_err_q <= {1'b0, crc_err[0]} + {1'b0, crc_err[1]};
      ev_stale_q <= {1'b0, stale[0]} + {1'b0, stale[1]};
      ev_not_up_drop_q <= {1'b0, not_up_drop[0]} + {1'b0, not_up_drop[1]};
    end
  end

  // OUTPUTS
  assign ex_rs_wr_valid = rs_wr_valid_q;
  assign ex_rs_wr_seq = rs_wr_seq_q;
  assign ex_rs_wr_payload = rs_wr_payload_q;
  assign ex_peer_ack_valid = peer_ack_valid_q;
  assign ex_peer_ack = peer_ack_q;
  assign ex_peer_ack_strict = peer_ack_strict_q;
  assign ex_nak_rx_valid = nak_rx_valid_q;
  assign ex_nak_rx_base = nak_rx_base_q;
  assign ex_nak_rx_map = nak_rx_map_q;
  assign ex_far_locked = far_locked_q;
  assign ex_far_healthy = far_healthy_q;
  assign ex_far_last = far_last_q;
  assign ex_init_rx_valid = init_rx_valid_q;
  assign ex_init_rx_epoch = init_rx_epoch_q;
  assign ex_init_rx_echo_valid = init_rx_echo_valid_q;
  assign ex_init_rx_echo_epoch = init_rx_echo_epoch_q;
  assign ex_init_rx_sender_up = init_rx_sender_up_q;
  assign ex_ev_crc_err = ev_crc_err_q;
  assign ex_ev_stale = ev_stale_q;
  assign ex_ev_not_up_drop = ev_not_up_drop_q;
  assign ex_ev_nak_rx = nak_rx_valid_q;
  assign mark_valid = mark_valid_q;
  assign mark_lane = mark_lane_q;
  assign mark_value = mark_value_q;

endmodule
