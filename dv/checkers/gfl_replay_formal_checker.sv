// Replay buffer retirement, replay data and read slots, as proven on the formal harness
module gfl_replay_formal_checker (
    input logic clk,
    input logic rst_n,
    input logic lc_flush,
    input logic [1:0] sp_rb_wr_valid,
    input logic [23:0] sp_rb_wr_seq,
    input logic [2047:0] sp_rb_wr_flit,
    input logic [11:0] sp_next_seq,
    input logic [11:0] rb_oldest,
    input logic [1:0] ex_peer_ack_valid,
    input logic [23:0] ex_peer_ack,
    input logic [1:0] rb_rp_valid,
    input logic [23:0] rb_rp_seq,
    input logic [2047:0] rb_rp_flit,
    input logic issue,
    input logic [11:0] read_seq
);

  localparam int FLIT_W = 1024;

  wire [11:0] wr_seq[2];
  assign wr_seq[0] = sp_rb_wr_seq[11:0];
  assign wr_seq[1] = sp_rb_wr_seq[23:12];

  // REFERENCE
  // The flit of each number's first write since the flush, whether the number
  // was written again, and the number each slot was last written with.
  logic [FLIT_W-1:0] first_flit_q[4096];
  logic [4095:0] written_q;
  logic [4095:0] again_q;
  logic [1023:0] slot_valid_q;
  logic [11:0] slot_seq_q[1024];

  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      if (sp_rb_wr_valid[port]) begin
        if (!written_q[wr_seq[port]])
          first_flit_q[wr_seq[port]] <= sp_rb_wr_flit[port*FLIT_W+:FLIT_W];
        slot_seq_q[wr_seq[port][9:0]] <= wr_seq[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q    <= '0;
      again_q      <= '0;
      slot_valid_q <= '0;
    end else if (lc_flush) begin
      written_q    <= '0;
      again_q      <= '0;
      slot_valid_q <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (sp_rb_wr_valid[port]) begin
          written_q[wr_seq[port]]         <= 1'b1;
          again_q[wr_seq[port]]           <= written_q[wr_seq[port]];
          slot_valid_q[wr_seq[port][9:0]] <= 1'b1;
        end
      end
    end
  end

  // INPUT LIMITS
  // The harness writes the numbers in order from 0 after every flush, each
  // within the window of O, and moves N forward over written numbers only.
  logic [11:0] stored_q;
  logic [11:0] next_q;
  wire  [11:0] stored_after = stored_q + 12'(sp_rb_wr_valid[0]) + 12'(sp_rb_wr_valid[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
      next_q   <= '0;
    end else if (lc_flush) begin
      stored_q <= '0;
      next_q   <= '0;
    end else begin
      stored_q <= stored_after;
      next_q   <= sp_next_seq;
    end
  end

  a_formal_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rb_wr_valid[0] |-> !lc_flush && wr_seq[0] == stored_q &&
      (!sp_rb_wr_valid[1] || wr_seq[1] == stored_q + 12'd1));

  a_formal_write_pair :
  assert property (@(posedge clk) disable iff (!rst_n) sp_rb_wr_valid[1] |-> sp_rb_wr_valid[0]);

  a_formal_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_rb_wr_valid[0] |-> {1'b0, 12'(stored_q - rb_oldest)} + 13'(sp_rb_wr_valid[0]) +
      13'(sp_rb_wr_valid[1]) <= 13'd1024);

  a_formal_next_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      12'(sp_next_seq - next_q) <= 12'(stored_q - next_q));

  // RETIREMENT
  // O moves only to one past a cumulative ack of the last cycle in [O, N-1]
  logic flush_q;
  logic [11:0] oldest_q;
  logic [11:0] span_q;
  logic [1:0] ack_valid_q;
  logic [23:0] ack_q;

  always_ff @(posedge clk) begin
    flush_q     <= lc_flush;
    oldest_q    <= rb_oldest;
    span_q      <= sp_next_seq - rb_oldest;
    ack_valid_q <= ex_peer_ack_valid;
    ack_q       <= ex_peer_ack;
  end

  wire [11:0] new_last = rb_oldest - 12'd1;
  wire covered = (ack_valid_q[0] && ack_q[11:0] == new_last) ||
      (ack_valid_q[1] && ack_q[23:12] == new_last);

  a_formal_flush_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) lc_flush |=> rb_oldest == 12'd0);

  a_formal_retire :
  assert property (@(posedge clk) disable iff (!rst_n || flush_q)
      rb_oldest != oldest_q |-> covered && 12'(new_last - oldest_q) < span_q);

  // REPLAY DATA
  wire [11:0] rp_seq[2];
  wire [FLIT_W-1:0] rp_flit[2];
  assign rp_seq[0]  = rb_rp_seq[11:0];
  assign rp_seq[1]  = rb_rp_seq[23:12];
  assign rp_flit[0] = rb_rp_flit[0+:FLIT_W];
  assign rp_flit[1] = rb_rp_flit[FLIT_W+:FLIT_W];

  // The properties read the reference through these wires, so a simulator
  // samples the looked-up entries instead of the whole array.
  wire [FLIT_W-1:0] first_flit[2];
  assign first_flit[0] = first_flit_q[rp_seq[0]];
  assign first_flit[1] = first_flit_q[rp_seq[1]];

  a_formal_offer_pair :
  assert property (@(posedge clk) disable iff (!rst_n) rb_rp_valid[1] |-> rb_rp_valid[0]);

  a_formal_offer_seq0 :
  assert property (@(posedge clk) disable iff (!rst_n) rb_rp_valid[0] |-> rp_flit[0][11:0] == rp_seq[0]);

  a_formal_offer_seq1 :
  assert property (@(posedge clk) disable iff (!rst_n) rb_rp_valid[1] |-> rp_flit[1][11:0] == rp_seq[1]);

  a_formal_offer_data0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_rp_valid[0] && written_q[rp_seq[0]] && !again_q[rp_seq[0]] |->
      rp_flit[0] == first_flit[0]);

  a_formal_offer_data1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_rp_valid[1] && written_q[rp_seq[1]] && !again_q[rp_seq[1]] |->
      rp_flit[1] == first_flit[1]);

  // READ SLOTS
  // A read finds its slot holding its own number, with no write in its bank
  wire bank_written = (sp_rb_wr_valid[0] && wr_seq[0][1:0] == read_seq[1:0]) ||
      (sp_rb_wr_valid[1] && wr_seq[1][1:0] == read_seq[1:0]);

  a_formal_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> !lc_flush && slot_valid_q[read_seq[9:0]] && slot_seq_q[read_seq[9:0]] == read_seq &&
      !bank_written);

endmodule

bind gfl_replay gfl_replay_formal_checker u_formal_chk (.*);
