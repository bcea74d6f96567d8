// Gate-level reset check of gfl_rx_check, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_rx_check;

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam integer RUN_CYCLES = 600;
  localparam [31:0] ZLIB_POLY = 32'hedb88320;  // CRC-32, reflected

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg lc_link_up;
  reg [GFL_EPOCH_W-1:0] lc_peer_epoch;
  reg lc_peer_epoch_valid;
  reg lc_lanes_idle;
  reg [GFL_SEQ_W-1:0] rs_expected;
  reg [PORTS-1:0] s1_valid;
  reg [PORTS*GFL_FLIT_W-1:0] s1_flit;
  reg [PORTS*GFL_LANE_W-1:0] s1_lane;

  // OUTPUTS
  wire [PORTS-1:0] ex_rs_wr_valid;
  wire [PORTS*GFL_SEQ_W-1:0] ex_rs_wr_seq;
  wire [PORTS*GFL_PAYLOAD_W-1:0] ex_rs_wr_payload;
  wire [PORTS-1:0] ex_peer_ack_valid;
  wire [PORTS*GFL_SEQ_W-1:0] ex_peer_ack;
  wire [PORTS-1:0] ex_peer_ack_strict;
  wire ex_nak_rx_valid;
  wire [GFL_SEQ_W-1:0] ex_nak_rx_base;
  wire [GFL_NAK_MAP_W-1:0] ex_nak_rx_map;
  wire [GFL_STATUS_MASK_W-1:0] ex_far_locked;
  wire [GFL_STATUS_MASK_W-1:0] ex_far_healthy;
  wire [GFL_STATUS_LASTS_W-1:0] ex_far_last;
  wire ex_init_rx_valid;
  wire [GFL_EPOCH_W-1:0] ex_init_rx_epoch;
  wire ex_init_rx_echo_valid;
  wire [GFL_EPOCH_W-1:0] ex_init_rx_echo_epoch;
  wire ex_init_rx_sender_up;
  wire [GFL_EVENT_COUNT_W-1:0] ex_ev_crc_err;
  wire [GFL_EVENT_COUNT_W-1:0] ex_ev_stale;
  wire [GFL_EVENT_COUNT_W-1:0] ex_ev_not_up_drop;
  wire ex_ev_nak_rx;
  wire [PORTS-1:0] mark_valid;
  wire [PORTS*GFL_LANE_W-1:0] mark_lane;
  wire [PORTS*GFL_SEQ_W-1:0] mark_value;

  gfl_rx_check u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lc_flush             (lc_flush),
      .lc_link_up           (lc_link_up),
      .lc_peer_epoch        (lc_peer_epoch),
      .lc_peer_epoch_valid  (lc_peer_epoch_valid),
      .lc_lanes_idle        (lc_lanes_idle),
      .rs_expected          (rs_expected),
      .s1_valid             (s1_valid),
      .s1_flit              (s1_flit),
      .s1_lane              (s1_lane),
      .ex_rs_wr_valid       (ex_rs_wr_valid),
      .ex_rs_wr_seq         (ex_rs_wr_seq),
      .ex_rs_wr_payload     (ex_rs_wr_payload),
      .ex_peer_ack_valid    (ex_peer_ack_valid),
      .ex_peer_ack          (ex_peer_ack),
      .ex_peer_ack_strict   (ex_peer_ack_strict),
      .ex_nak_rx_valid      (ex_nak_rx_valid),
      .ex_nak_rx_base       (ex_nak_rx_base),
      .ex_nak_rx_map        (ex_nak_rx_map),
      .ex_far_locked        (ex_far_locked),
      .ex_far_healthy       (ex_far_healthy),
      .ex_far_last          (ex_far_last),
      .ex_init_rx_valid     (ex_init_rx_valid),
      .ex_init_rx_epoch     (ex_init_rx_epoch),
      .ex_init_rx_echo_valid(ex_init_rx_echo_valid),
      .ex_init_rx_echo_epoch(ex_init_rx_echo_epoch),
      .ex_init_rx_sender_up (ex_init_rx_sender_up),
      .ex_ev_crc_err        (ex_ev_crc_err),
      .ex_ev_stale          (ex_ev_stale),
      .ex_ev_not_up_drop    (ex_ev_not_up_drop),
      .ex_ev_nak_rx         (ex_ev_nak_rx),
      .mark_valid           (mark_valid),
      .mark_lane            (mark_lane),
      .mark_value           (mark_value)
  );

  // Sequence numbers, payloads, acks, NAK bodies, INIT fields and marks are
  // data, each checked only with its valid bit
  localparam integer CONTROL_W = 3 * PORTS + 2 * GFL_STATUS_MASK_W + GFL_STATUS_LASTS_W +
      3 * GFL_EVENT_COUNT_W + 3;

  wire [CONTROL_W-1:0] control_all = {
    ex_rs_wr_valid,
    ex_peer_ack_valid,
    ex_nak_rx_valid,
    ex_far_locked,
    ex_far_healthy,
    ex_far_last,
    ex_init_rx_valid,
    ex_ev_crc_err,
    ex_ev_stale,
    ex_ev_not_up_drop,
    ex_ev_nak_rx,
    mark_valid
  };
  localparam integer WRITE_W = GFL_SEQ_W + GFL_PAYLOAD_W;
  localparam integer ACK_W = GFL_SEQ_W + 1;
  localparam integer MARK_W = GFL_LANE_W + GFL_SEQ_W;
  localparam integer INIT_W = 2 * GFL_EPOCH_W + 2;
  localparam integer NAK_W = GFL_SEQ_W + GFL_NAK_MAP_W;

  reg [PORTS*WRITE_W-1:0] writes_defined;
  reg [PORTS*(ACK_W+MARK_W)-1:0] acks_defined;
  reg [NAK_W+INIT_W-1:0] records_defined;
  integer port;
  integer data_writes;
  integer nak_records;
  integer init_records;
  integer crc_errors;

  task check_known;
    input [8*48-1:0] what;
    begin
      writes_defined = {PORTS * WRITE_W{1'b0}};
      acks_defined   = {PORTS * (ACK_W + MARK_W) {1'b0}};
      for (port = 0; port < PORTS; port = port + 1) begin
        if (ex_rs_wr_valid[port] === 1'b1) begin
          writes_defined[port*WRITE_W+:WRITE_W] = {
            ex_rs_wr_seq[port*GFL_SEQ_W+:GFL_SEQ_W],
            ex_rs_wr_payload[port*GFL_PAYLOAD_W+:GFL_PAYLOAD_W]
          };
        end
        if (ex_peer_ack_valid[port] === 1'b1) begin
          acks_defined[port*ACK_W+:ACK_W] = {
            ex_peer_ack_strict[port], ex_peer_ack[port*GFL_SEQ_W+:GFL_SEQ_W]
          };
        end
        if (mark_valid[port] === 1'b1) begin
          acks_defined[PORTS*ACK_W+port*MARK_W+:MARK_W] = {
            mark_lane[port*GFL_LANE_W+:GFL_LANE_W], mark_value[port*GFL_SEQ_W+:GFL_SEQ_W]
          };
        end
      end
      records_defined = {
        (ex_nak_rx_valid === 1'b1) ? {ex_nak_rx_base, ex_nak_rx_map} : {NAK_W{1'b0}},
        (ex_init_rx_valid === 1'b1) ? {
          ex_init_rx_epoch, ex_init_rx_echo_valid, ex_init_rx_echo_epoch, ex_init_rx_sender_up
        } : {INIT_W{1'b0}}
      };

      if (^control_all === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d (%b)", what, cycle, control_all);
        errors = errors + 1;
      end else if (^{writes_defined, acks_defined, records_defined} === 1'bx) begin
        $display("TEST FAILED: data unknown with its valid bit at cycle %0d", cycle);
        errors = errors + 1;
      end

      fold_signature({
                     {(SIGNATURE_IN_W - PORTS * WRITE_W - PORTS * (ACK_W + MARK_W)) {1'b0}},
                     acks_defined,
                     writes_defined
                     });
      fold_signature(
          {{(SIGNATURE_IN_W - NAK_W - INIT_W - CONTROL_W) {1'b0}}, control_all, records_defined});

      data_writes = data_writes + (ex_rs_wr_valid[0] === 1'b1 ? 1 : 0) +
          (ex_rs_wr_valid[1] === 1'b1 ? 1 : 0);
      nak_records = nak_records + (ex_nak_rx_valid === 1'b1 ? 1 : 0);
      init_records = init_records + (ex_init_rx_valid === 1'b1 ? 1 : 0);
      crc_errors = crc_errors + ex_ev_crc_err;
    end
  endtask

  // ZLIB CRC
  // Bitwise over bytes 0 to 123, least significant bit first, so the flits
  // of this testbench do not rely on the unit's own CRC tables
  function [GFL_CRC_W-1:0] zlib_crc;
    input [GFL_CRC_DATA_W-1:0] data;
    reg [31:0] state;
    integer index;
    begin
      state = 32'hffff_ffff;
      for (index = 0; index < GFL_CRC_DATA_W; index = index + 1) begin
        state = (state >> 1) ^ ((state[0] ^ data[index]) ? ZLIB_POLY : 32'd0);
      end
      zlib_crc = ~state;
    end
  endfunction

  // Flits of every type with a good CRC and the peer epoch most of the time.
  // DATA numbers sit near E, STATUS numbers count up.
  integer word;
  integer flip;
  reg [GFL_FLIT_W-1:0] flit;
  reg [2:0] kind;
  reg [GFL_STATUS_NUM_W-1:0] status_num;

  task make_flit;
    output [GFL_FLIT_W-1:0] made;
    begin
      for (word = 0; word < GFL_FLIT_W / 32; word = word + 1) begin
        made[word*32+:32] = $random(seed);
      end
      kind = {$random(seed)} % 7;
      made[GFL_HDR_TYPE_LSB+:GFL_HDR_TYPE_W] = kind > 4 ? GFL_TYPE_DATA : kind;
      made[GFL_HDR_RSVD_LSB+:2] = 2'b00;
      if (({$random(seed)} % 8) != 0) begin
        made[GFL_HDR_EPOCH_LSB+:GFL_EPOCH_W] = lc_peer_epoch;
      end
      if (({$random(seed)} % 16) != 0) begin
        made[GFL_HDR_SEQ_LSB+:GFL_SEQ_W] = rs_expected + ({$random(seed)} % 64);
      end
      if (made[GFL_HDR_TYPE_LSB+:GFL_HDR_TYPE_W] == GFL_TYPE_STATUS) begin
        status_num = status_num + ({$random(seed)} % 3);
        made[GFL_PAYLOAD_LSB+GFL_STATUS_NUM_LSB+:GFL_STATUS_NUM_W] = status_num;
      end
      made[GFL_CRC_LSB+:GFL_CRC_W] = zlib_crc(made[GFL_CRC_DATA_W-1:0]);
      if (({$random(seed)} % 10) == 0) begin
        flip = {$random(seed)} % GFL_FLIT_W;
        made[flip] = !made[flip];
      end
    end
  endtask

  task drive_inputs;
    begin
      lc_flush   = ({$random(seed)} % 150) == 0 || (lc_flush && ({$random(seed)} % 2) == 0);
      lc_link_up = step > 40 && !lc_flush && ({$random(seed)} % 100) != 0;
      if (({$random(seed)} % 200) == 0) begin
        lc_peer_epoch = lc_peer_epoch + 1'b1;
      end
      lc_peer_epoch_valid = step > 20;
      lc_lanes_idle = ({$random(seed)} % 100) == 0;
      rs_expected = rs_expected + ({$random(seed)} % 3);

      s1_valid[0] = ({$random(seed)} % 4) != 0;
      s1_valid[1] = s1_valid[0] && $random(seed);
      make_flit(flit);
      s1_flit[0+:GFL_FLIT_W] = flit;
      make_flit(flit);
      s1_flit[GFL_FLIT_W+:GFL_FLIT_W] = flit;
      s1_lane = $random(seed);
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    data_writes = 0;
    nak_records = 0;
    init_records = 0;
    crc_errors = 0;
    status_num = {GFL_STATUS_NUM_W{1'b0}};

    // The worked example of the flit format, a DATA flit with seq 5, ack
    // 4095, epoch 1 and a zero payload
    if (zlib_crc({{GFL_PAYLOAD_W{1'b0}}, 32'h11ff_f005}) !== 32'hae75_0621) begin
      $display("TEST FAILED: testbench CRC gives %h for the worked example", zlib_crc(
               {{GFL_PAYLOAD_W{1'b0}}, 32'h11ff_f005}));
      errors = errors + 1;
    end

    lc_flush = 1'b0;
    lc_link_up = 1'b0;
    lc_peer_epoch = 2'd1;
    lc_peer_epoch_valid = 1'b0;
    lc_lanes_idle = 1'b0;
    rs_expected = {GFL_SEQ_W{1'b0}};
    s1_valid = {PORTS{1'b0}};
    s1_flit = {PORTS * GFL_FLIT_W{1'b0}};
    s1_lane = {PORTS * GFL_LANE_W{1'b0}};

    reset_unit;

    run_random;

    if (data_writes == 0 || nak_records == 0 || init_records == 0 || crc_errors == 0) begin
      $display("TEST FAILED: %0d DATA writes, %0d NAK and %0d INIT records, %0d CRC errors",
               data_writes, nak_records, init_records, crc_errors);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_rx_check, %0d cycles, %0d DATA writes, %0d NAK and %0d INIT records, %0d CRC errors, signature %h",
          cycle, data_writes, nak_records, init_records, crc_errors, signature);
    end
    $finish;
  end

endmodule
