// SEEDED RANDOM STREAMS
// Every component owns a stream derived from +seed and its own number, so
// the stimulus of one component does not shift when another draws more.
class gfl_tb_rng;
  bit [63:0] state;

  function new(int seed, int stream);
    state = 64'h9e37_79b9_7f4a_7c15 ^ ({32'd0, seed} << 17) ^ ({32'd0, stream} * 64'hbf58_476d_1ce4_e5b9);
    if (state == 64'd0) state = 64'd1;
    repeat (8) void'(next32());
  endfunction

  function bit [31:0] next32();
    bit [63:0] product;
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    product = state * 64'h2545_f491_4f6c_dd1d;
    return product[63:32];
  endfunction

  // uniform in [low, high]
  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(next32() % 32'(high - low + 1));
  endfunction

  // true with probability num / den
  function bit chance(int num, int den);
    if (num <= 0) return 1'b0;
    return int'(next32() % 32'(den)) < num;
  endfunction
endclass

// SHARED RECORDS
typedef struct {
  longint index;  // running flit number of the source
  bit [959:0] payload;
  longint accept_cycle;
} gfl_tb_sent_t;

// One flit the lane stream carried, as the far RX saw it
typedef struct {
  gfl_ref_flit_t flit;
  int dir;
  int rx_lane;
  bit destroyed;  // its codeword was made uncorrectable or dropped
  bit maybe_lost;  // delivered while the far lane may have been out of lock
  longint tx_cycle;
  longint rx_cycle;
} gfl_tb_lane_flit_t;

// PAYLOAD TAG
// payload[31:0] running index, [39:32] source (1 A, 2 B), [47:40] reset
// generation, [959:928] checksum over the words below it.
function automatic bit [31:0] gfl_tb_checksum(input bit [959:0] payload);
  bit [31:0] sum;
  sum = 32'h5a5a_1234;
  for (int w = 0; w < 29; w++) begin
    sum = {sum[26:0], sum[31:27]} ^ payload[w*32+:32];
    sum = sum + 32'h9e37_79b9;
  end
  return sum;
endfunction

function automatic bit [959:0] gfl_tb_make_payload(gfl_tb_rng rng, longint index, int source,
                                                   int generation);
  bit [959:0] payload;
  for (int w = 1; w < 29; w++) payload[w*32+:32] = rng.next32();
  payload[31:0] = index[31:0];
  payload[39:32] = 8'(source);
  payload[47:40] = 8'(generation);
  payload[959:928] = gfl_tb_checksum(payload);
  return payload;
endfunction

// SEQUENCE ARITHMETIC
// The largest index not above the reference that is congruent to seq mod
// 4096, or -1 when there is none.
function automatic longint gfl_tb_unwrap(input bit [11:0] seq, input longint reference);
  longint candidate;
  if (reference < 0) return -1;
  candidate = reference - ((reference - longint'(seq)) & 64'd4095);
  return candidate;
endfunction

// STROBE PATTERNS
// A PAM4 lane takes 59 beats in 64 cycles and an NRZ lane 59 in 128, spread
// evenly.
localparam integer GFL_TB_PAM4 = 0;
localparam integer GFL_TB_NRZ = 1;

function automatic int gfl_tb_rate_den(int rate);
  return rate == GFL_TB_NRZ ? 128 : 64;
endfunction

// Skew in beats turned into cycles at the lane rate
function automatic int gfl_tb_beats_to_cycles(int beats, int rate);
  return (beats * gfl_tb_rate_den(rate) + 58) / 59;
endfunction
