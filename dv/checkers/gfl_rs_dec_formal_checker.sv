// Decoder queue, verdict order and latency, as proven on the formal harness
module gfl_rs_dec_formal_checker (
    input logic clk,
    input logic rst_n,
    input logic cfg_lane_rst,
    input logic syn_done,
    input logic syn_zero,
    input logic [2:0] queue_count,
    input logic fix_start,
    input logic rd_active,
    input logic start_clean,
    input logic dec_valid,
    input logic dec_first,
    input logic dec_last,
    input logic dec_clean
);

  localparam int LAST_BEAT = 33;
  localparam logic [63:0] LATENCY_MAX = 64'd74;  // last beat in to first beat out

  // REFERENCE CODEWORDS
  // Each whole codeword is queued with its clean flag and the cycle of its
  // last beat, and leaves at its first beat out.
  typedef struct packed {
    logic clean;
    logic [63:0] last_cycle;
  } codeword_t;

  codeword_t waiting[$];
  logic [63:0] cycle;
  int out_beat;
  logic out_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting.delete();
      cycle <= 0;
      out_beat <= 0;
      out_active <= 1'b0;
    end else begin
      cycle <= cycle + 64'd1;
      if (cfg_lane_rst) begin
        waiting.delete();
        out_active <= 1'b0;
      end else begin
        if (dec_valid && dec_first && waiting.size() != 0) void'(waiting.pop_front());
        if (syn_done) waiting.push_back('{clean: syn_zero, last_cycle: cycle - 64'd1});
        if (dec_valid) begin
          out_active <= !dec_last;
          out_beat <= dec_first ? 1 : out_beat + 1;
        end
      end
    end
  end

  logic head_valid;
  codeword_t head;
  always_comb begin
    head_valid = waiting.size() != 0;
    head = head_valid ? waiting[0] : '0;
  end

  // QUEUE AND READ
  a_formal_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'd4);

  a_formal_fix_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fix_start |-> !rd_active && !start_clean);

  // FRAMING
  a_formal_first :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      dec_valid |-> dec_first == !out_active);

  a_formal_last :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      dec_valid |-> dec_last == ((dec_first ? 0 : out_beat) == LAST_BEAT));

  a_formal_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst) out_active |-> dec_valid);

  // VERDICTS
  a_formal_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      dec_valid && dec_first |-> head_valid && dec_clean == head.clean);

  a_formal_latency :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_lane_rst)
      head_valid |-> cycle - head.last_cycle <= LATENCY_MAX);

endmodule

bind gfl_rs_dec gfl_rs_dec_formal_checker u_formal_chk (.*);
