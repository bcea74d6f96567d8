// Gate-level reset check of gfl_reseq_release, run on the RTL and on the routed netlist
`timescale 1ns / 10ps

module tb_gls_reseq_release;

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam integer BUFFER_PTR_W = 2;
  localparam integer COUNT_W = 3;
  localparam integer RUN_CYCLES = 600;

  `include "syn/gls/gls_random_run.vh"
  `include "syn/gls/gls_signature.vh"

  // INPUTS
  reg lc_flush;
  reg lc_reinit_next;
  reg cfg_link_rst_set;
  reg lc_link_up;
  reg [PORTS-1:0] rd_take;
  reg [GFL_BANK_W-1:0] rd_bank;
  reg m_axis_tready;

  // OUTPUTS
  wire [PORTS-1:0] rd_room;
  wire [GFL_BANK_W-1:0] rd_bank_s1;
  wire [BUFFER_PTR_W-1:0] buffer_head;
  wire [COUNT_W-1:0] buffer_count;
  wire [COUNT_W-1:0] from_read;
  wire [COUNT_W-1:0] push_count;
  wire load;
  wire m_axis_tvalid;
  wire [GFL_SLOTS-1:0] m_axis_tuser;
  wire [GFL_SEQ_W-1:0] delivered_ack;
  wire [GFL_EVENT_COUNT_W-1:0] ev_rx_flits;

  gfl_reseq_release u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .lc_flush        (lc_flush),
      .lc_reinit_next  (lc_reinit_next),
      .cfg_link_rst_set(cfg_link_rst_set),
      .lc_link_up      (lc_link_up),
      .rd_take         (rd_take),
      .rd_bank         (rd_bank),
      .rd_room         (rd_room),
      .rd_bank_s1      (rd_bank_s1),
      .buffer_head     (buffer_head),
      .buffer_count    (buffer_count),
      .from_read       (from_read),
      .push_count      (push_count),
      .load            (load),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tuser    (m_axis_tuser),
      .delivered_ack   (delivered_ack),
      .ev_rx_flits     (ev_rx_flits)
  );

  // Every output is control and comes from reset flops or the inputs
  wire [PORTS+GFL_BANK_W+BUFFER_PTR_W+3*COUNT_W+2+GFL_SLOTS+GFL_SEQ_W+GFL_EVENT_COUNT_W-1:0]
      control_all = {
    rd_room,
    rd_bank_s1,
    buffer_head,
    buffer_count,
    from_read,
    push_count,
    load,
    m_axis_tvalid,
    m_axis_tuser,
    delivered_ack,
    ev_rx_flits
  };

  integer beat_count;
  integer pair_count;

  task check_known;
    input [8*48-1:0] what;
    begin
      if (^control_all === 1'bx) begin
        $display("TEST FAILED: output unknown %0s at cycle %0d (%b)", what, cycle, control_all);
        errors = errors + 1;
      end
      fold_signature(control_all);
      if (m_axis_tvalid === 1'b1 && m_axis_tready) begin
        beat_count = beat_count + 1;
        pair_count = pair_count + (m_axis_tuser[1] === 1'b1 ? 1 : 0);
      end
    end
  endtask

  // Reads are taken only with room, port 1 only with port 0, and never in a
  // flush, as gfl_reseq_window does. A flush lasts two cycles after
  // lc_reinit_next.
  integer flush_left;
  integer down_left;

  task drive_inputs;
    begin
      lc_reinit_next = flush_left == 0 && ({$random(seed)} % 120) == 0;
      cfg_link_rst_set = flush_left == 0 && !lc_reinit_next && ({$random(seed)} % 200) == 0;
      lc_flush = flush_left != 0;
      if (flush_left != 0) begin
        flush_left = flush_left - 1;
      end
      if (lc_reinit_next || cfg_link_rst_set) begin
        flush_left = 2;
        down_left  = 8 + {$random(seed)} % 8;
      end
      if (down_left != 0) begin
        down_left = down_left - 1;
      end
      lc_link_up = down_left == 0;

      rd_take[0] = !lc_flush && lc_link_up && rd_room[0] && ({$random(seed)} % 3) != 0;
      rd_take[1] = rd_take[0] && rd_room[1] && ({$random(seed)} % 2) == 0;
      rd_bank = $random(seed);
      m_axis_tready = ({$random(seed)} % 4) != 0;
    end
  endtask

  // STIMULUS
  initial begin
    start_bench;
    signature = 32'd0;
    beat_count = 0;
    pair_count = 0;
    flush_left = 0;
    down_left = 0;

    lc_flush = 1'b0;
    lc_reinit_next = 1'b0;
    cfg_link_rst_set = 1'b0;
    lc_link_up = 1'b0;
    rd_take = {PORTS{1'b0}};
    rd_bank = {GFL_BANK_W{1'b0}};
    m_axis_tready = 1'b0;

    reset_unit;

    run_random;

    if (beat_count == 0 || pair_count == 0) begin
      $display("TEST FAILED: %0d client beats, %0d with two flits", beat_count, pair_count);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display(
          "TEST PASSED: gfl_reseq_release, %0d cycles, %0d beats, %0d with two flits, signature %h",
          cycle, beat_count, pair_count, signature);
    end
    $finish;
  end

endmodule
