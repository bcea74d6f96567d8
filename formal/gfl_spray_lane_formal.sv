// Lane queue proof harness: flits leave in the order written, none twice
module gfl_spray_lane_formal (
    clk,
    rst_n,
    lc_flush,
    lane_running,
    write_nak,
    write_init,
    write_status,
    data_write,
    data_select,
    nak_flit,
    init_flit,
    status_flit,
    first_flit,
    second_flit,
    first_replay,
    second_replay,
    enc_slot_req,
    lc_epoch,
    rs_delivered_ack,
    lane_mark
);

  `include "gfl_defs.vh"

  localparam integer TAG_W = 8;
  localparam [TAG_W-1:0] TAG_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire lane_running;
  input wire write_nak;
  input wire write_init;
  input wire write_status;
  input wire data_write;
  input wire data_select;
  input wire [GFL_FLIT_W-1:0] nak_flit;
  input wire [GFL_FLIT_W-1:0] init_flit;
  input wire [GFL_FLIT_W-1:0] status_flit;
  input wire [GFL_FLIT_W-1:0] first_flit;
  input wire [GFL_FLIT_W-1:0] second_flit;
  input wire first_replay;
  input wire second_replay;
  input wire enc_slot_req;
  input wire [GFL_EPOCH_W-1:0] lc_epoch;
  input wire [GFL_SEQ_W-1:0] rs_delivered_ack;
  input wire [GFL_SEQ_W-1:0] lane_mark;

  wire [1:0] queue_count;
  wire sp_slot_valid;
  wire [GFL_FLIT_W-1:0] sp_slot_flit;

  gfl_spray_lane u_lane (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .lc_epoch        (lc_epoch),
      .rs_delivered_ack(rs_delivered_ack),
      .lane_running    (lane_running),
      .lane_mark       (lane_mark),
      .write_nak       (write_nak),
      .write_init      (write_init),
      .write_status    (write_status),
      .nak_flit        (nak_flit),
      .init_flit       (init_flit),
      .status_flit     (status_flit),
      .fill_init       (1'b0),
      .fill_flit       ({GFL_FLIT_W{1'b0}}),
      .data_write      (data_write),
      .data_select     (data_select),
      .first_flit      (first_flit),
      .first_replay    (first_replay),
      .second_flit     (second_flit),
      .second_replay   (second_replay),
      .queue_count     (queue_count),
      .enc_slot_req    (enc_slot_req),
      .sp_slot_valid   (sp_slot_valid),
      .sp_slot_flit    (sp_slot_flit)
  );

`ifdef FORMAL

  reg started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  // INPUTS
  // Every flit offered carries the count of writes so far in its payload.
  // The sprayer writes one flit at most per lane and cycle, and only into a
  // queue with room.
  reg [TAG_W-1:0] written_q;
  wire ctrl_write = write_nak || write_init || write_status;
  wire write = ctrl_write || data_write;

  function [TAG_W-1:0] tag_of(input [GFL_FLIT_W-1:0] flit);
    tag_of = flit[GFL_PAYLOAD_LSB+:TAG_W];
  endfunction

  always @* begin
    if (!started_q) assume (!rst_n);
    else assume (rst_n);
    assume ({2'b00, write_nak} + {2'b00, write_init} + {2'b00, write_status} +
        {2'b00, data_write} <= 3'd1);
    assume (!write || queue_count != 2'd2);
    assume (tag_of(nak_flit) == written_q);
    assume (tag_of(init_flit) == written_q);
    assume (tag_of(status_flit) == written_q);
    assume (tag_of(first_flit) == written_q);
    assume (tag_of(second_flit) == written_q);
  end

  // REFERENCE QUEUE
  // The reference pops on every slot request that finds a flit, counting one
  // written in the same cycle, and follows each popped flit through the two
  // slot stages.
  reg [1:0] count_q;
  reg stage1_valid_q;
  reg [TAG_W-1:0] stage1_tag_q;
  reg stage2_valid_q;
  reg [TAG_W-1:0] stage2_tag_q;
  wire clear = lc_flush || !lane_running;
  wire pop = enc_slot_req && (count_q != 2'd0 || write);
  wire [TAG_W-1:0] head_tag = written_q - {{(TAG_W - 2) {1'b0}}, count_q};

  always @(posedge clk) begin
    if (!rst_n) begin
      written_q      <= {TAG_W{1'b0}};
      count_q        <= 2'd0;
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      if (write && !clear) written_q <= written_q + TAG_ONE;
      if (clear) count_q <= 2'd0;
      else count_q <= count_q + {1'b0, write} - {1'b0, pop};
      stage1_valid_q <= pop && !clear;
      stage1_tag_q   <= head_tag;
      stage2_valid_q <= stage1_valid_q && !lc_flush;
      stage2_tag_q   <= stage1_tag_q;
    end
  end

  // PROPERTIES
  wire [TAG_W-1:0] out_tag = tag_of(sp_slot_flit);

  always @(posedge clk) begin
    if (started_q && rst_n) begin
      // no overflow, no underflow, flits out in the order written
      assert (queue_count == count_q);
      assert (count_q <= 2'd2);
      assert (sp_slot_valid == stage2_valid_q);
      if (sp_slot_valid) assert (out_tag == stage2_tag_q);
    end
  end

  // HELPER INVARIANTS
  // Where each queued flit sits, for induction. They name internal registers.
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (u_lane.wr_ptr_q == (u_lane.rd_ptr_q ^ count_q[0]));
      assert (u_lane.slot_take_q == stage1_valid_q);
      if (stage1_valid_q) assert (u_lane.slot_req_q);
    end
  end

`endif

endmodule
