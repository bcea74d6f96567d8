#include <stdint.h>
#include <string.h>
#include <zlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// GF(2^10) AND RS(544,514)
#define GF_SIZE 1024
#define GF_ORDER 1023
#define GF_POLY 0x409  // x^10 + x^3 + 1
#define SYM_W 10
#define SYM_MASK 0x3ff
#define CW_SYMS 544
#define MSG_SYMS 514
#define PAR_SYMS 30
#define T_MAX 15
#define CRC_DATA_BYTES 124

static uint16_t gf_exp[2 * GF_ORDER];
static int gf_log[GF_SIZE];
static uint16_t gen_poly[PAR_SYMS + 1];  // coefficient of x^i at index i
static int tables_ready;

static unsigned gf_mul(unsigned a, unsigned b) {
  if (a == 0 || b == 0) return 0;
  return gf_exp[gf_log[a] + gf_log[b]];
}

static unsigned gf_div(unsigned a, unsigned b) {
  if (a == 0) return 0;
  return gf_exp[(gf_log[a] + GF_ORDER - gf_log[b]) % GF_ORDER];
}

static unsigned gf_pow_alpha(long power) {
  long reduced = power % GF_ORDER;
  if (reduced < 0) reduced += GF_ORDER;
  return gf_exp[reduced];
}

static void init_tables(void) {
  unsigned value = 1;
  int i;
  int j;

  if (tables_ready) return;

  for (i = 0; i < GF_ORDER; i++) {
    gf_exp[i] = (uint16_t)value;
    gf_exp[i + GF_ORDER] = (uint16_t)value;
    gf_log[value] = i;
    value <<= 1;
    if (value & GF_SIZE) value ^= GF_POLY;
  }
  gf_log[0] = -1;

  // generator roots alpha^0 to alpha^29
  memset(gen_poly, 0, sizeof(gen_poly));
  gen_poly[0] = 1;
  for (i = 0; i < PAR_SYMS; i++) {
    for (j = i + 1; j > 0; j--) {
      gen_poly[j] = (uint16_t)(gen_poly[j - 1] ^ gf_mul(gen_poly[j], gf_exp[i]));
    }
    gen_poly[0] = (uint16_t)gf_mul(gen_poly[0], gf_exp[i]);
  }
  tables_ready = 1;
}

// BIT PACKING
// Symbol s is vector bits 10s to 10s+9, least significant bit first.
static unsigned get_symbol(const svBitVecVal* vector, int symbol) {
  int bit = symbol * SYM_W;
  int word = bit >> 5;
  int offset = bit & 31;
  uint64_t value = vector[word];
  if (offset + SYM_W > 32) value |= (uint64_t)vector[word + 1] << 32;
  return (unsigned)(value >> offset) & SYM_MASK;
}

static void put_symbols(svBitVecVal* vector, const uint16_t* symbols, int count) {
  int words = (count * SYM_W + 31) / 32;
  int s;
  memset(vector, 0, (size_t)words * sizeof(svBitVecVal));
  for (s = 0; s < count; s++) {
    int bit = s * SYM_W;
    int word = bit >> 5;
    int offset = bit & 31;
    uint64_t value = (uint64_t)symbols[s] << offset;
    vector[word] |= (svBitVecVal)(value & 0xffffffffu);
    if (offset + SYM_W > 32) vector[word + 1] |= (svBitVecVal)(value >> 32);
  }
}

// ENCODER
static void rs_encode_symbols(const uint16_t* message, uint16_t* codeword) {
  uint16_t remainder[PAR_SYMS];
  int s;
  int j;

  init_tables();
  memset(remainder, 0, sizeof(remainder));
  for (s = 0; s < MSG_SYMS; s++) {
    unsigned feedback = message[s] ^ remainder[PAR_SYMS - 1];
    for (j = PAR_SYMS - 1; j > 0; j--) {
      remainder[j] = (uint16_t)(remainder[j - 1] ^ gf_mul(feedback, gen_poly[j]));
    }
    remainder[0] = (uint16_t)gf_mul(feedback, gen_poly[0]);
  }

  memcpy(codeword, message, MSG_SYMS * sizeof(uint16_t));
  for (j = 0; j < PAR_SYMS; j++) codeword[MSG_SYMS + j] = remainder[PAR_SYMS - 1 - j];
}

// DECODER
// Symbol s is the coefficient of x^(543-s), so its locator is alpha^(543-s).
static int syndromes(const uint16_t* word, uint16_t* syndrome) {
  int nonzero = 0;
  int j;
  int s;
  for (j = 0; j < PAR_SYMS; j++) {
    unsigned root = gf_exp[j];
    unsigned accumulator = 0;
    for (s = 0; s < CW_SYMS; s++) accumulator = gf_mul(accumulator, root) ^ word[s];
    syndrome[j] = (uint16_t)accumulator;
    nonzero |= accumulator != 0;
  }
  return nonzero;
}

static int rs_decode_symbols(uint16_t* word) {
  uint16_t syndrome[PAR_SYMS];
  uint16_t locator[PAR_SYMS + 1];
  uint16_t previous[PAR_SYMS + 1];
  uint16_t scratch[PAR_SYMS + 1];
  uint16_t evaluator[PAR_SYMS];
  int positions[T_MAX];
  uint16_t values[T_MAX];
  unsigned last_discrepancy = 1;
  int length = 0;
  int shift = 1;
  int degree;
  int found = 0;
  int n;
  int i;
  int p;

  init_tables();
  if (!syndromes(word, syndrome)) return 0;

  // Berlekamp-Massey
  memset(locator, 0, sizeof(locator));
  memset(previous, 0, sizeof(previous));
  locator[0] = 1;
  previous[0] = 1;
  for (n = 0; n < PAR_SYMS; n++) {
    unsigned discrepancy = syndrome[n];
    for (i = 1; i <= length; i++) discrepancy ^= gf_mul(locator[i], syndrome[n - i]);
    if (discrepancy == 0) {
      shift++;
      continue;
    }
    unsigned scale = gf_div(discrepancy, last_discrepancy);
    memcpy(scratch, locator, sizeof(locator));
    for (i = 0; i + shift <= PAR_SYMS; i++) locator[i + shift] ^= (uint16_t)gf_mul(scale, previous[i]);
    if (2 * length <= n) {
      length = n + 1 - length;
      memcpy(previous, scratch, sizeof(previous));
      last_discrepancy = discrepancy;
      shift = 1;
    } else {
      shift++;
    }
  }

  degree = PAR_SYMS;
  while (degree > 0 && locator[degree] == 0) degree--;
  if (length > T_MAX || degree != length) return -1;

  // Chien search over the 544 positions of the shortened code
  for (p = 0; p < CW_SYMS; p++) {
    unsigned inverse = gf_pow_alpha(-p);
    unsigned sum = 0;
    unsigned power = 1;
    for (i = 0; i <= degree; i++) {
      sum ^= gf_mul(locator[i], power);
      power = gf_mul(power, inverse);
    }
    if (sum == 0) {
      if (found == T_MAX) return -1;
      positions[found++] = p;
    }
  }
  if (found != degree) return -1;

  // Forney with first root alpha^0: e = X * omega(1/X) / lambda'(1/X)
  for (i = 0; i < PAR_SYMS; i++) {
    unsigned term = 0;
    int k;
    for (k = 0; k <= i && k <= degree; k++) term ^= gf_mul(locator[k], syndrome[i - k]);
    evaluator[i] = (uint16_t)term;
  }
  for (n = 0; n < found; n++) {
    unsigned x = gf_pow_alpha(positions[n]);
    unsigned inverse = gf_pow_alpha(-positions[n]);
    unsigned omega = 0;
    unsigned derivative = 0;
    unsigned power = 1;
    for (i = 0; i < PAR_SYMS; i++) {
      omega ^= gf_mul(evaluator[i], power);
      power = gf_mul(power, inverse);
    }
    power = 1;
    for (i = 1; i <= degree; i += 2) {
      derivative ^= gf_mul(locator[i], power);
      power = gf_mul(power, gf_mul(inverse, inverse));
    }
    if (derivative == 0) return -1;
    values[n] = (uint16_t)gf_mul(x, gf_div(omega, derivative));
    if (values[n] == 0) return -1;
  }

  for (n = 0; n < found; n++) word[CW_SYMS - 1 - positions[n]] ^= values[n];

  // The corrected word must be a codeword before it is returned.
  if (syndromes(word, syndrome)) return -1;
  return found;
}

// DPI ENTRY POINTS
unsigned int gfl_ref_dpi_crc32(const svBitVecVal* data) {
  unsigned char bytes[CRC_DATA_BYTES];
  int i;
  for (i = 0; i < CRC_DATA_BYTES; i++) bytes[i] = (unsigned char)(data[i >> 2] >> (8 * (i & 3)));
  return (unsigned int)crc32(0L, bytes, CRC_DATA_BYTES);
}

void gfl_ref_dpi_rs_encode(const svBitVecVal* message, svBitVecVal* codeword) {
  uint16_t symbols[CW_SYMS];
  uint16_t out[CW_SYMS];
  int s;
  for (s = 0; s < MSG_SYMS; s++) symbols[s] = (uint16_t)get_symbol(message, s);
  rs_encode_symbols(symbols, out);
  put_symbols(codeword, out, CW_SYMS);
}

int gfl_ref_dpi_rs_decode(const svBitVecVal* received, svBitVecVal* corrected) {
  uint16_t word[CW_SYMS];
  uint16_t original[CW_SYMS];
  int result;
  int s;
  for (s = 0; s < CW_SYMS; s++) word[s] = (uint16_t)get_symbol(received, s);
  memcpy(original, word, sizeof(word));
  result = rs_decode_symbols(word);
  put_symbols(corrected, result < 0 ? original : word, CW_SYMS);
  return result;
}

int gfl_ref_dpi_rs_syndrome_zero(const svBitVecVal* received) {
  uint16_t word[CW_SYMS];
  uint16_t syndrome[PAR_SYMS];
  int s;
  init_tables();
  for (s = 0; s < CW_SYMS; s++) word[s] = (uint16_t)get_symbol(received, s);
  return !syndromes(word, syndrome);
}

#ifdef __cplusplus
}
#endif
