// TX lane queue and slot stage
module gfl_spray_lane (
    clk,
    rst_n,
    lc_flush,
    lc_epoch,
    rs_delivered_ack,
    lane_running,
    lane_mark,
    write_nak,
    write_init,
    write_status,
    nak_flit,
    init_flit,
    status_flit,
    fill_init,
    fill_flit,
    data_write,
    data_select,
    first_flit,
    first_replay,
    second_flit,
    second_replay,
    queue_count,
    queue_count_next,
    tail_banks,
    tail_banks_next,
    tail_nak,
    tail_nak_next,
    tail_init,
    tail_init_next,
    enc_slot_req,
    sp_slot_valid,
    sp_slot_flit
);

  `include "gfl_defs.vh"
  `include "gfl_crc_tables.vh"

  localparam integer QUEUE_COUNT_W = 2;
  localparam [QUEUE_COUNT_W-1:0] COUNT_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire [GFL_EPOCH_W-1:0] lc_epoch;
  input wire [GFL_SEQ_W-1:0] rs_delivered_ack;
  input wire lane_running;
  input wire [GFL_SEQ_W-1:0] lane_mark;  // G
  input wire write_nak;
  input wire write_init;
  input wire write_status;
  input wire [GFL_FLIT_W-1:0] nak_flit;
  input wire [GFL_FLIT_W-1:0] init_flit;
  input wire [GFL_FLIT_W-1:0] status_flit;
  input wire fill_init;  // an empty slot is an INIT, not a NULL
  input wire [GFL_FLIT_W-1:0] fill_flit;
  input wire data_write;
  input wire data_select;  // 1 takes the second flit
  input wire [GFL_FLIT_W-1:0] first_flit;
  input wire first_replay;
  input wire [GFL_FLIT_W-1:0] second_flit;
  input wire second_replay;
  output wire [QUEUE_COUNT_W-1:0] queue_count;
  output wire [QUEUE_COUNT_W-1:0] queue_count_next;  // count after this edge
  output wire [GFL_BANKS-1:0] tail_banks;  // tail is DATA of this bank
  output wire [GFL_BANKS-1:0] tail_banks_next;  // tail_banks after this edge
  output wire tail_nak;
  output wire tail_nak_next;
  output wire tail_init;
  output wire tail_init_next;
  input wire enc_slot_req;
  output wire sp_slot_valid;
  output wire [GFL_FLIT_W-1:0] sp_slot_flit;

  // QUEUE WRITE
  wire ctrl_write = write_nak || write_init || write_status;
  wire write = ctrl_write || data_write;
  wire [GFL_FLIT_W-1:0] ctrl_flit = write_nak ? nak_flit : (write_init ? init_flit : status_flit);
  wire [GFL_FLIT_W-1:0] data_flit = data_select ? second_flit : first_flit;
  wire data_replay = data_select ? second_replay : first_replay;

  // QUEUE
  reg [GFL_FLIT_W-1:0] entry_flit_q[0:1];
  reg [1:0] entry_data_q;  // DATA, first transmission or replay
  reg [1:0] entry_replay_q;
  reg wr_ptr_q;
  reg rd_ptr_q;
  reg [QUEUE_COUNT_W-1:0] count_q;

  // A flit written in the cycle of the request is taken at once, which saves
  // a slot of latency on an idle lane.
  wire pop = enc_slot_req && (count_q != {QUEUE_COUNT_W{1'b0}} || write);
  wire clear = lc_flush || !lane_running;
  wire [QUEUE_COUNT_W-1:0] count_step = (write && !pop) ? count_q + COUNT_ONE :
      ((pop && !write) ? count_q - COUNT_ONE : count_q);
  wire [QUEUE_COUNT_W-1:0] count_next = clear ? {QUEUE_COUNT_W{1'b0}} : count_step;

  always @(posedge clk) begin
    if (write) begin
      entry_flit_q[wr_ptr_q] <= ctrl_write ? ctrl_flit : data_flit;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_data_q   <= 2'b00;
      entry_replay_q <= 2'b00;
      wr_ptr_q       <= 1'b0;
      rd_ptr_q       <= 1'b0;
      count_q        <= {QUEUE_COUNT_W{1'b0}};
    end else if (clear) begin
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      count_q  <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (write) begin
        entry_data_q[wr_ptr_q]   <= !ctrl_write;
        entry_replay_q[wr_ptr_q] <= !ctrl_write && data_replay;
        wr_ptr_q                 <= !wr_ptr_q;
      end
      if (pop) begin
        rd_ptr_q <= !rd_ptr_q;
      end
      count_q <= count_step;
    end
  end

  assign queue_count = count_q;
  assign queue_count_next = count_next;

  // TAIL KIND
  // The kind of the flit that the next write will follow on the lane: the
  // last one written, or the last one sent while the queue is empty. A NULL
  // slot, a STATUS, a stop and a flush clear it.
  reg [GFL_BANKS-1:0] tail_banks_q;
  reg tail_nak_q;
  reg tail_init_q;

  wire [GFL_BANK_W-1:0] data_bank = data_flit[GFL_HDR_SEQ_LSB+:GFL_BANK_W];
  wire [GFL_BANKS-1:0] data_bank_hot = {{(GFL_BANKS - 1) {1'b0}}, 1'b1} << data_bank;
  wire null_slot = enc_slot_req && !pop;

  reg [GFL_BANKS-1:0] tail_banks_d;
  reg tail_nak_d;
  reg tail_init_d;

  always @(*) begin
    tail_banks_d = tail_banks_q;
    tail_nak_d   = tail_nak_q;
    tail_init_d  = tail_init_q;
    if (clear || null_slot) begin
      tail_banks_d = {GFL_BANKS{1'b0}};
      tail_nak_d   = 1'b0;
      tail_init_d  = 1'b0;
    end else if (write) begin
      tail_banks_d = ctrl_write ? {GFL_BANKS{1'b0}} : data_bank_hot;
      tail_nak_d   = write_nak;
      tail_init_d  = write_init && !write_nak;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_banks_q <= {GFL_BANKS{1'b0}};
      tail_nak_q   <= 1'b0;
      tail_init_q  <= 1'b0;
    end else begin
      tail_banks_q <= tail_banks_d;
      tail_nak_q   <= tail_nak_d;
      tail_init_q  <= tail_init_d;
    end
  end

  assign tail_banks = tail_banks_q;
  assign tail_banks_next = tail_banks_d;
  assign tail_nak = tail_nak_q;
  assign tail_nak_next = tail_nak_d;
  assign tail_init = tail_init_q;
  assign tail_init_next = tail_init_d;

  // SLOT REQUEST STAGE
  reg slot_req_q;
  reg slot_take_q;
  reg slot_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_req_q  <= 1'b0;
      slot_take_q <= 1'b0;
      slot_ptr_q  <= 1'b0;
    end else begin
      slot_req_q  <= enc_slot_req;
      slot_take_q <= pop && !clear;
      slot_ptr_q  <= rd_ptr_q;
    end
  end

  // STAMPING
  // Stored flits carry ack 0 and replay 0, and control flits were checked
  // with seq and epoch 0, so the CRC is corrected for exactly the fields
  // set here. A NULL starts from the all-zero flit, an INIT in an empty slot
  // from the fill flit.
  wire take = slot_take_q && !lc_flush;
  wire fill = !take && fill_init;
  wire [GFL_FLIT_W-1:0] entry_flit = entry_flit_q[slot_ptr_q];
  wire [GFL_FLIT_W-1:0] empty_flit = fill ? fill_flit :
      {GFL_CRC_ZERO, {(GFL_FLIT_W - GFL_CRC_W) {1'b0}}};
  wire [GFL_FLIT_W-1:0] base_flit = take ? entry_flit : empty_flit;
  wire is_data = take && entry_data_q[slot_ptr_q];
  wire is_replay = take && entry_replay_q[slot_ptr_q];
  wire [GFL_HDR_W-1:0] base_hdr = base_flit[0+:GFL_HDR_W];
  wire [GFL_PAYLOAD_W-1:0] payload = base_flit[GFL_PAYLOAD_LSB+:GFL_PAYLOAD_W];
  wire [GFL_CRC_W-1:0] base_crc = base_flit[GFL_CRC_LSB+:GFL_CRC_W];

  // Marks and ack are forced to 4095 through a flush. The delivered ack is
  // only cleared at the edge after the flush starts, so it would otherwise
  // go out in the first DOWN slot.
  wire [GFL_SEQ_W-1:0] null_mark = lc_flush ? GFL_SEQ_NONE : lane_mark;
  wire [GFL_SEQ_W-1:0] ack = lc_flush ? GFL_SEQ_NONE : rs_delivered_ack;
  wire [GFL_SEQ_W-1:0] mark = take ? base_hdr[GFL_HDR_SEQ_LSB+:GFL_SEQ_W] : null_mark;
  wire [GFL_SEQ_W-1:0] fold_seq = is_data ? {GFL_SEQ_W{1'b0}} : mark;
  wire [GFL_EPOCH_W-1:0] fold_epoch = is_data ? {GFL_EPOCH_W{1'b0}} : lc_epoch;
  wire [GFL_HDR_W-1:0] fold_hdr = {
    2'b00, fold_epoch, is_replay, 3'b000, ack, fold_seq
  };
  wire [GFL_HDR_W-1:0] slot_hdr = base_hdr | fold_hdr;
  wire [GFL_CRC_W-1:0] fold_crc;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < GFL_CRC_W; bit_index = bit_index + 1) begin : g_fold
      assign fold_crc[bit_index] = base_crc[bit_index] ^
          (^(fold_hdr & GFL_CRC_FOLD_MASKS[bit_index*GFL_HDR_W+:GFL_HDR_W]));
    end
  endgenerate

  // SLOT OUTPUT
  reg                  slot_valid_q;
  reg [GFL_FLIT_W-1:0] slot_flit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= slot_req_q && (take || fill);
    end
  end

  always @(posedge clk) begin
    if (slot_req_q) begin
      slot_flit_q <= {fold_crc, payload, slot_hdr};
    end
  end

  assign sp_slot_valid = slot_valid_q;
  assign sp_slot_flit  = slot_flit_q;

endmodule
