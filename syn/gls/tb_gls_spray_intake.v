// Gate-level reset check of gfl_spray_intake, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_spray_intake;

  `include "gfl_defs.vh"

  localparam integer BUF_DEPTH = GFL_NEWBUF_DEPTH;
  localparam integer BUF_PTR_W = GFL_NEWBUF_PTR_W;
  localparam integer BUF_COUNT_W = 4;
  localparam integer QUEUE_DEPTH = 16;
  localparam [GFL_WINDOW_W-1:0] WINDOW = 24;
  localparam [31:0] ZLIB_POLY = 32'hedb88320;  // CRC-32, reflected
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg lc_reinit_next;
  reg cfg_link_rst_set;
  reg lc_link_up;
  reg [GFL_EPOCH_W-1:0] lc_epoch;
  reg s_axis_tvalid;
  reg [GFL_CLIENT_W-1:0] s_axis_tdata;
  reg [GFL_SLOTS-1:0] s_axis_tuser;
  reg [GFL_WINDOW_W-1:0] cfg_window;
  reg [GFL_SEQ_W-1:0] rb_oldest;
  reg [1:0] new_pop;

  // OUTPUTS
  wire s_axis_tready;
  wire [1:0] sp_rb_wr_valid;
  wire [BUF_COUNT_W-1:0] new_count;
  wire [1:0] sp_ev_tx_flits;
  wire [BUF_DEPTH-1:0] buf_write0_sel;
  wire [BUF_DEPTH-1:0] buf_write1_sel;
  wire [GFL_FLIT_W-1:0] buf_write0_data;
  wire [GFL_FLIT_W-1:0] buf_write1_data;
  wire [BUF_PTR_W-1:0] buf_read_ptr0;
  wire [BUF_PTR_W-1:0] buf_read_ptr1;
  wire [BUF_PTR_W-1:0] buf_store_ptr0;
  wire [BUF_PTR_W-1:0] buf_store_ptr1;

  gfl_spray_intake u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .lc_reinit_next  (lc_reinit_next),
      .cfg_link_rst_set(cfg_link_rst_set),
      .lc_link_up      (lc_link_up),
      .lc_epoch        (lc_epoch),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .cfg_window      (cfg_window),
      .rb_oldest       (rb_oldest),
      .sp_rb_wr_valid  (sp_rb_wr_valid),
      .new_count       (new_count),
      .new_pop         (new_pop),
      .sp_ev_tx_flits  (sp_ev_tx_flits),
      .buf_write0_sel  (buf_write0_sel),
      .buf_write1_sel  (buf_write1_sel),
      .buf_write0_data (buf_write0_data),
      .buf_write1_data (buf_write1_data),
      .buf_read_ptr0   (buf_read_ptr0),
      .buf_read_ptr1   (buf_read_ptr1),
      .buf_store_ptr0  (buf_store_ptr0),
      .buf_store_ptr1  (buf_store_ptr1)
  );

  // buf_write0_data and buf_write1_data are data, checked only while their
  // write select has a bit set
  wire [1+2+BUF_COUNT_W+2+2*BUF_DEPTH+4*BUF_PTR_W-1:0] control_all = {
    s_axis_tready,
    sp_rb_wr_valid,
    new_count,
    sp_ev_tx_flits,
    buf_write0_sel,
    buf_write1_sel,
    buf_read_ptr0,
    buf_read_ptr1,
    buf_store_ptr0,
    buf_store_ptr1
  };

  // ZLIB CRC
  // Bitwise over bytes 0 to 123, least significant bit first, so the expected
  // flits do not rely on the unit's own CRC tables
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

  // A DATA flit as the intake seals it, with a zero ack field
  function [GFL_FLIT_W-1:0] sealed_flit;
    input [GFL_SEQ_W-1:0] number;
    input [GFL_EPOCH_W-1:0] epoch;
    input [GFL_PAYLOAD_W-1:0] payload;
    reg [GFL_CRC_DATA_W-1:0] data;
    begin
      data = {payload, 2'b00, epoch, 1'b0, GFL_TYPE_DATA, {GFL_SEQ_W{1'b0}}, number};
      sealed_flit = {zlib_crc(data), data};
    end
  endfunction

  // EXPECTED FLITS
  // Accepted slots in number order, each written to the buffer a cycle later
  // by port 0 and then port 1. A flush drops them and N starts again from 0.
  reg [GFL_FLIT_W-1:0] expected[0:QUEUE_DEPTH-1];
  integer expected_head;
  integer expected_tail;
  reg [GFL_SEQ_W-1:0] next_number;  // N

  integer write_count;
  integer pop_count;
  integer refused_count;
  integer slot;
  reg [2*GFL_FLIT_W-1:0] writes_defined;

  task check_known;
    input [8*48-1:0] what;
    begin
      writes_defined = {2 * GFL_FLIT_W{1'b0}};
      if (^control_all === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d (%b)", what, cycle, control_all);
        errors = errors + 1;
      end else begin
        if (|buf_write0_sel) begin
          writes_defined[0+:GFL_FLIT_W] = buf_write0_data;
          if (expected_head == expected_tail ||
              buf_write0_data !== expected[expected_head%QUEUE_DEPTH]) begin
            $display("TEST FAILED: buf_write0_data differs from the sealed flit at cycle %0d",
                     cycle);
            errors = errors + 1;
          end
          expected_head = expected_head + 1;
          write_count   = write_count + 1;
        end
        if (|buf_write1_sel) begin
          writes_defined[GFL_FLIT_W+:GFL_FLIT_W] = buf_write1_data;
          if (expected_head == expected_tail ||
              buf_write1_data !== expected[expected_head%QUEUE_DEPTH]) begin
            $display("TEST FAILED: buf_write1_data differs from the sealed flit at cycle %0d",
                     cycle);
            errors = errors + 1;
          end
          expected_head = expected_head + 1;
          write_count   = write_count + 1;
        end
        pop_count = pop_count + new_pop;
      end
      fold_signature({control_all, writes_defined});

      // Slot 0 takes the lower number, and a lone slot 1 moves to port 0
      if (s_axis_tvalid && s_axis_tready === 1'b1) begin
        for (slot = 0; slot < GFL_SLOTS; slot = slot + 1) begin
          if (s_axis_tuser[slot]) begin
            expected[expected_tail%QUEUE_DEPTH] =
                sealed_flit(next_number, lc_epoch, s_axis_tdata[slot*GFL_PAYLOAD_W+:GFL_PAYLOAD_W]);
            expected_tail = expected_tail + 1;
            next_number = next_number + 1;
          end
        end
      end else if (s_axis_tvalid) begin
        refused_count = refused_count + 1;
      end
      if (lc_flush) begin
        expected_head = expected_tail;
        next_number   = {GFL_SEQ_W{1'b0}};
      end
    end
  endtask

  // The client holds a beat until it is taken. Dispatch pops no more than
  // new_count, and the replay buffer's O trails N. A flush lasts two cycles
  // after lc_reinit_next or cfg_link_rst_set.
  integer flush_left;
  integer down_left;
  reg [GFL_SEQ_W-1:0] span;

  task drive_inputs;
    begin
      lc_reinit_next = flush_left == 0 && ({$random(seed)} % 150) == 0;
      cfg_link_rst_set = flush_left == 0 && !lc_reinit_next && ({$random(seed)} % 250) == 0;
      lc_flush = flush_left != 0;
      if (flush_left != 0) begin
        flush_left = flush_left - 1;
      end
      if (lc_reinit_next || cfg_link_rst_set) begin
        flush_left = 2;
        down_left  = 8 + {$random(seed)} % 8;
        lc_epoch   = lc_epoch + 1;
      end
      if (down_left != 0) begin
        down_left = down_left - 1;
      end
      lc_link_up = down_left == 0;

      if (!s_axis_tvalid || s_axis_tready) begin
        s_axis_tvalid = ({$random(seed)} % 4) != 0;
        for (slot = 0; slot < GFL_CLIENT_W / 32; slot = slot + 1) begin
          s_axis_tdata[slot*32+:32] = $random(seed);
        end
        s_axis_tuser = 1 + {$random(seed)} % 3;
      end

      span = next_number - rb_oldest;
      if (lc_flush) begin
        rb_oldest = {GFL_SEQ_W{1'b0}};
      end else if (span != 0 && ({$random(seed)} % 3) == 0) begin
        rb_oldest = rb_oldest + 1 + {$random(seed)} % span;
      end

      new_pop = lc_flush ? 2'd0 : {$random(seed)} % 3;
      if (new_pop > new_count) begin
        new_pop = new_count;
      end
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    write_count = 0;
    pop_count = 0;
    refused_count = 0;
    expected_head = 0;
    expected_tail = 0;
    next_number = {GFL_SEQ_W{1'b0}};
    flush_left = 0;
    down_left = 0;

    // The worked example of the flit format, a DATA flit with seq 5, ack
    // 4095, epoch 1 and a zero payload
    if (zlib_crc({{GFL_PAYLOAD_W{1'b0}}, 32'h11ff_f005}) !== 32'hae75_0621) begin
      $display("TEST FAILED: testbench CRC gives %h for the worked example", zlib_crc(
               {{GFL_PAYLOAD_W{1'b0}}, 32'h11ff_f005}));
      errors = errors + 1;
    end

    lc_flush = 1'b0;
    lc_reinit_next = 1'b0;
    cfg_link_rst_set = 1'b0;
    lc_link_up = 1'b0;
    lc_epoch = 2'd1;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = {GFL_CLIENT_W{1'b0}};
    s_axis_tuser = {GFL_SLOTS{1'b0}};
    cfg_window = WINDOW;
    rb_oldest = {GFL_SEQ_W{1'b0}};
    new_pop = 2'd0;

    reset_unit;

    run_random;

    if (write_count == 0 || pop_count == 0 || refused_count == 0) begin
      $display("TEST FAILED: %0d flits written, %0d popped, %0d beats refused", write_count,
               pop_count, refused_count);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_spray_intake, %0d cycles, %0d flits written, %0d popped, %0d beats refused, signature %h",
          cycle, write_count, pop_count, refused_count, signature);
    end
    $finish;
  end

endmodule
