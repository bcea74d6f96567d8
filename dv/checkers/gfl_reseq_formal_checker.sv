// Resequencer release properties, as proven on the formal harness
module gfl_reseq_formal_checker (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic lc_reinit_next,
    input logic cfg_link_rst_set,
    input logic lc_link_up,
    input logic [1:0] ex_rs_wr_valid,
    input logic [23:0] ex_rs_wr_seq,
    input logic [1919:0] ex_rs_wr_payload,
    input logic [11:0] rs_expected,
    input logic [11:0] rs_delivered_ack,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [1919:0] m_axis_tdata,
    input logic [1:0] m_axis_tuser,
    input logic [1:0] rs_ev_dup,
    input logic [1:0] rs_ev_seq_err
);

  localparam int SPACE = 4096;
  localparam int PAYLOAD_W = 960;
  localparam logic [11:0] WINDOW = 12'd1024;
  localparam logic [11:0] HALF = 12'd2048;
  localparam logic [11:0] WAITING_MAX = 12'd6;
  localparam logic [3:0] IDLE_LIMIT = 4'd6;

  wire [11:0] seq[2];
  assign seq[0] = ex_rs_wr_seq[11:0];
  assign seq[1] = ex_rs_wr_seq[23:12];

  // REFERENCE WINDOW
  logic [SPACE-1:0] held_q;
  logic [PAYLOAD_W-1:0] data_q[SPACE];
  logic [11:0] next_q;
  logic stale_q;
  logic [1:0] dup_q;
  logic [1:0] error_q;
  logic [3:0] idle_q;

  wire transfer = m_axis_tvalid && m_axis_tready;
  wire two = m_axis_tuser[1];
  wire [11:0] next1 = next_q + 12'd1;
  wire checked = transfer && !stale_q;

  logic [1:0] take;
  logic [1:0] dup;
  logic [1:0] error;
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      take[port]  = 1'b0;
      dup[port]   = 1'b0;
      error[port] = 1'b0;
      if (ex_rs_wr_valid[port] && !lc_flush) begin
        if (seq[port] - rs_expected < WINDOW) begin
          take[port] = !held_q[seq[port]];
          dup[port]  = held_q[seq[port]];
        end else if (seq[port] - rs_expected >= HALF) begin
          dup[port] = 1'b1;
        end else begin
          error[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      if (take[port]) data_q[seq[port]] <= ex_rs_wr_payload[port*PAYLOAD_W+:PAYLOAD_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= '0;
      next_q  <= '0;
      stale_q <= 1'b0;
      dup_q   <= 2'd0;
      error_q <= 2'd0;
    end else begin
      if (checked) begin
        held_q[next_q] <= 1'b0;
        if (two) held_q[next1] <= 1'b0;
        next_q <= next_q + (two ? 12'd2 : 12'd1);
      end
      for (int port = 0; port < 2; port++) begin
        if (take[port]) held_q[seq[port]] <= 1'b1;
      end
      dup_q   <= 2'(dup[0]) + 2'(dup[1]);
      error_q <= 2'(error[0]) + 2'(error[1]);
      if (lc_flush) begin
        held_q  <= '0;
        next_q  <= '0;
        stale_q <= m_axis_tvalid && !m_axis_tready;
      end else if (transfer) begin
        stale_q <= 1'b0;
      end
    end
  end

  // cycles in which the resequencer owes the client progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (lc_flush || lc_reinit_next || cfg_link_rst_set || !lc_link_up ||
                 ex_rs_wr_valid != 2'd0 || !m_axis_tready || transfer) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 4'd1;
    end
  end

  // RELEASE ORDER
  // The properties read the reference payloads through these wires, so a
  // simulator samples two words per cycle instead of the whole array.
  wire [PAYLOAD_W-1:0] next_data[2];
  assign next_data[0] = data_q[next_q];
  assign next_data[1] = data_q[next1];

  a_formal_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked |-> held_q[next_q] && (!two || held_q[next1]));

  a_formal_release_data0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked |-> m_axis_tdata[0+:PAYLOAD_W] == next_data[0]);

  a_formal_release_data1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      checked && two |-> m_axis_tdata[PAYLOAD_W+:PAYLOAD_W] == next_data[1]);

  a_formal_user :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axis_tvalid || m_axis_tuser == 2'b01 || m_axis_tuser == 2'b11);

  a_formal_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(m_axis_tdata) && $stable(m_axis_tuser));

  a_formal_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(m_axis_tvalid) |-> !lc_flush);

  // LINK CONTROL WARNINGS
  // The harness takes lc_reinit_next to come exactly one cycle ahead of every
  // rise of lc_flush and fall of lc_link_up, and to follow cfg_link_rst_set.
  a_formal_flush_warned :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(lc_flush) |-> $past(lc_reinit_next));

  a_formal_warning_kept :
  assert property (@(posedge clk) disable iff (!rst_n) lc_reinit_next |=> lc_flush);

  a_formal_down_warned :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(lc_link_up) |-> $past(lc_reinit_next));

  a_formal_set_warned :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_link_rst_set |=> lc_reinit_next || lc_flush);

  // NOTHING TAKEN IS LOST
  a_formal_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(held_q[next_q] && idle_q >= IDLE_LIMIT && !stale_q));

  a_formal_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) rs_expected - next_q <= WAITING_MAX);

  // DUPLICATES AND WINDOW ERRORS
  a_formal_dup_count :
  assert property (@(posedge clk) disable iff (!rst_n) rs_ev_dup == dup_q);

  a_formal_error_count :
  assert property (@(posedge clk) disable iff (!rst_n) rs_ev_seq_err == error_q);

  a_formal_delivered_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rs_delivered_ack == next_q - 12'd1);

endmodule

bind gfl_reseq gfl_reseq_formal_checker u_formal_chk (.*);
