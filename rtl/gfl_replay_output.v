// Replay read landing and the output queue that offers each replay twice
module gfl_replay_output (
    clk,
    rst_n,
    lc_flush,
    issue,
    read_seq,
    bank_rdata,
    out_room,
    rb_rp_valid,
    sp_rb_rp_ready,
    rb_rp_seq,
    rb_rp_flit
);

  `include "gfl_defs.vh"

  localparam integer PORTS = 2;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_PTR_W = 2;
  localparam [OUT_PTR_W:0] OUT_FULL = 3'd4;
  localparam [OUT_PTR_W:0] OUT_NONE = 3'd0;
  localparam [OUT_PTR_W:0] OUT_ONE = 3'd1;
  localparam [OUT_PTR_W-1:0] PTR_ONE = 2'd1;

  input wire clk;
  input wire rst_n;
  input wire lc_flush;
  input wire issue;
  input wire [GFL_SEQ_W-1:0] read_seq;
  input wire [GFL_BANKS*GFL_FLIT_W-1:0] bank_rdata;
  output wire out_room;
  output wire [PORTS-1:0] rb_rp_valid;
  input wire [PORTS-1:0] sp_rb_rp_ready;
  output wire [PORTS*GFL_SEQ_W-1:0] rb_rp_seq;
  output wire [PORTS*GFL_FLIT_W-1:0] rb_rp_flit;

  // ENTRY SELECT
  function automatic [GFL_FLIT_W-1:0] bank_flit;
    input [GFL_BANKS*GFL_FLIT_W-1:0] rdata;
    input [GFL_BANK_W-1:0] index;
    integer b;
    begin
      bank_flit = rdata[0+:GFL_FLIT_W];
      for (b = 1; b < GFL_BANKS; b = b + 1) begin
        if (index == b[GFL_BANK_W-1:0]) begin
          bank_flit = rdata[b*GFL_FLIT_W+:GFL_FLIT_W];
        end
      end
    end
  endfunction

  function automatic [GFL_FLIT_W-1:0] out_flit;
    input [OUT_DEPTH*GFL_FLIT_W-1:0] entries;
    input [OUT_PTR_W-1:0] index;
    integer e;
    begin
      out_flit = entries[0+:GFL_FLIT_W];
      for (e = 1; e < OUT_DEPTH; e = e + 1) begin
        if (index == e[OUT_PTR_W-1:0]) begin
          out_flit = entries[e*GFL_FLIT_W+:GFL_FLIT_W];
        end
      end
    end
  endfunction

  function automatic [GFL_SEQ_W-1:0] out_seq;
    input [OUT_DEPTH*GFL_SEQ_W-1:0] entries;
    input [OUT_PTR_W-1:0] index;
    integer e;
    begin
      out_seq = entries[0+:GFL_SEQ_W];
      for (e = 1; e < OUT_DEPTH; e = e + 1) begin
        if (index == e[OUT_PTR_W-1:0]) begin
          out_seq = entries[e*GFL_SEQ_W+:GFL_SEQ_W];
        end
      end
    end
  endfunction

  // READS IN FLIGHT
  reg read_valid_q;
  reg [GFL_SEQ_W-1:0] read_seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (lc_flush) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      read_seq_q <= read_seq;
    end
  end

  wire [GFL_FLIT_W-1:0] land_flit = bank_flit(bank_rdata, read_seq_q[GFL_BANK_W-1:0]);

  // OUTPUT QUEUE
  // Every landed read is offered twice. Port 0 offers the head entry, and port
  // 1 offers it again, or the entry behind it once the head's first copy has
  // been taken alone.
  reg [OUT_DEPTH*GFL_FLIT_W-1:0] out_flit_q;
  reg [OUT_DEPTH*GFL_SEQ_W-1:0] out_seq_q;
  reg [OUT_PTR_W-1:0] out_head_q;
  reg [OUT_PTR_W-1:0] out_second_q;  // entry offered on port 1
  reg [OUT_PTR_W-1:0] out_tail_q;
  reg [OUT_PTR_W:0] out_full_q;  // entries holding data
  reg [OUT_PTR_W:0] out_count_q;  // entries holding data or awaiting a read
  reg copy_q;  // first copy of the head taken
  reg [PORTS-1:0] offer_q;

  wire pop0 = offer_q[0] && sp_rb_rp_ready[0];
  wire pop1 = pop0 && offer_q[1] && sp_rb_rp_ready[1];
  wire head_done = copy_q ? pop0 : pop1;
  wire copy_d = copy_q ^ (pop0 && !pop1);
  wire [OUT_PTR_W-1:0] out_head_d = head_done ? out_head_q + PTR_ONE : out_head_q;
  wire [OUT_PTR_W-1:0] out_second_d = copy_d ? out_head_d + PTR_ONE : out_head_d;
  wire [OUT_PTR_W:0] done_count = head_done ? OUT_ONE : OUT_NONE;
  wire [OUT_PTR_W:0] land_count = read_valid_q ? OUT_ONE : OUT_NONE;
  wire [OUT_PTR_W:0] issue_count = issue ? OUT_ONE : OUT_NONE;
  wire [OUT_PTR_W:0] out_full_d = out_full_q + land_count - done_count;
  wire offer_second = (out_full_d > OUT_ONE) || ((out_full_d == OUT_ONE) && !copy_d);

  assign out_room = out_count_q != OUT_FULL;

  genvar entry;
  generate
    for (entry = 0; entry < OUT_DEPTH; entry = entry + 1) begin : g_out
      localparam [OUT_PTR_W-1:0] INDEX = entry;

      always @(posedge clk) begin
        if (read_valid_q && (out_tail_q == INDEX)) begin
          out_flit_q[entry*GFL_FLIT_W+:GFL_FLIT_W] <= land_flit;
          out_seq_q[entry*GFL_SEQ_W+:GFL_SEQ_W]    <= read_seq_q;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_head_q   <= {OUT_PTR_W{1'b0}};
      out_second_q <= {OUT_PTR_W{1'b0}};
      out_tail_q   <= {OUT_PTR_W{1'b0}};
      out_full_q   <= OUT_NONE;
      out_count_q  <= OUT_NONE;
      copy_q       <= 1'b0;
      offer_q      <= 2'b00;
    end else if (lc_flush) begin
      out_head_q   <= {OUT_PTR_W{1'b0}};
      out_second_q <= {OUT_PTR_W{1'b0}};
      out_tail_q   <= {OUT_PTR_W{1'b0}};
      out_full_q   <= OUT_NONE;
      out_count_q  <= OUT_NONE;
      copy_q       <= 1'b0;
      offer_q      <= 2'b00;
    end else begin
      out_head_q   <= out_head_d;
      out_second_q <= out_second_d;
      out_tail_q   <= read_valid_q ? out_tail_q + PTR_ONE : out_tail_q;
      out_full_q   <= out_full_d;
      out_count_q  <= out_count_q + issue_count - done_count;
      copy_q       <= copy_d;
      offer_q      <= {offer_second, out_full_d != OUT_NONE};
    end
  end

  assign rb_rp_valid = offer_q;
  assign rb_rp_seq   = {out_seq(out_seq_q, out_second_q), out_seq(out_seq_q, out_head_q)};
  assign rb_rp_flit  = {out_flit(out_flit_q, out_second_q), out_flit(out_flit_q, out_head_q)};

endmodule
