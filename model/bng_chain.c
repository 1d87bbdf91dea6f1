// ============================================================================
// bng_chain.c : NR polar encoding chain, channel and rate recovery
// ============================================================================

#include <math.h>
#include <string.h>

#include "bng_dpi.h"
#include "bng_model.h"
#include "bng_occ.h"

// ----------------------------------------------------------------------------
// Code parameters
// ----------------------------------------------------------------------------

static int ceil_log2(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

static int min_int(int a, int b) { return a < b ? a : b; }
static int max_int(int a, int b) { return a > b ? a : b; }

int bng_code_setup(bng_code_t *code, int a, int e) {
  memset(code, 0, sizeof(*code));
  if (a < BNG_A_MIN || a > BNG_A_MAX) return 0;
  if (e < 1 || e > BNG_E_MAX) return 0;

  int k = a + BNG_CRC_LEN;
  if (e < k) return 0;

  code->a = a;
  code->k = k;
  code->e = e;

  // Mother code length
  int c = ceil_log2(e);
  int n1 = c;
  if (8 * e <= 9 * (1 << (c - 1)) && 16 * k < 9 * e) n1 = c - 1;
  int n2 = ceil_log2(8 * k);
  int n = max_int(min_int(min_int(n1, n2), 9), 5);
  int size = 1 << n;
  code->n_log2 = n;
  code->n = size;

  if (e >= size) {
    code->mode = BNG_REPETITION;
  } else if (16 * k <= 7 * e) {
    code->mode = BNG_PUNCTURING;
  } else {
    code->mode = BNG_SHORTENING;
  }

  // Sub-block interleaver
  int part = size / 32;
  for (int i = 0; i < size; i++) {
    code->jmap[i] = (uint16_t)(bng_subblock_pattern[(32 * i) / size] * part + i % part);
  }

  // Excluded positions
  uint8_t excluded[BNG_N_MAX] = {0};
  if (code->mode == BNG_PUNCTURING) {
    for (int i = 0; i < size - e; i++) excluded[code->jmap[i]] = 1;
    int t = (4 * e >= 3 * size) ? (3 * size - 2 * e + 3) / 4 : (9 * size - 4 * e + 15) / 16;
    for (int i = 0; i < t && i < size; i++) excluded[i] = 1;
  } else if (code->mode == BNG_SHORTENING) {
    for (int i = e; i < size; i++) excluded[code->jmap[i]] = 1;
  }

  // Information set, most reliable first
  for (int i = 0; i < size; i++) code->frozen[i] = 1;
  int taken = 0;
  for (int r = BNG_N_MAX - 1; r >= 0 && taken < k; r--) {
    int pos = bng_reliability[r];
    if (pos >= size || excluded[pos]) continue;
    code->frozen[pos] = 0;
    taken++;
  }
  if (taken < k) return 0;

  int j = 0;
  for (int i = 0; i < size; i++) {
    if (!code->frozen[i]) code->info_pos[j++] = (uint16_t)i;
  }

  // Input-bit interleaver for K
  j = 0;
  for (int i = 0; i < BNG_K_IL_MAX; i++) {
    if (bng_il_pattern[i] >= BNG_K_IL_MAX - k) {
      code->pi[j++] = (uint8_t)(bng_il_pattern[i] - (BNG_K_IL_MAX - k));
    }
  }
  return 1;
}

// ----------------------------------------------------------------------------
// PRNG: xoshiro256** seeded by splitmix64
// ----------------------------------------------------------------------------

static uint64_t splitmix64(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

void bng_rng_seed(bng_rng_t *rng, uint64_t seed, uint64_t stream) {
  uint64_t state = seed ^ (stream * 0xD1B54A32D192ED03ull);
  for (int i = 0; i < 4; i++) rng->s[i] = splitmix64(&state);
}

uint64_t bng_rng_next(bng_rng_t *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static double rng_unit(bng_rng_t *rng) { return (double)(bng_rng_next(rng) >> 11) * 0x1.0p-53; }

// Natural log from IEEE add, multiply and divide only, so the noise does not
// depend on the C library. Series of 2 atanh(z) on a mantissa near 1.
static double own_log(double x) {
  int exponent;
  double mantissa = frexp(x, &exponent);
  if (mantissa < 0.70710678118654752) {
    mantissa *= 2.0;
    exponent--;
  }
  double z = (mantissa - 1.0) / (mantissa + 1.0);
  double z2 = z * z;
  double sum = 0.0;
  for (int i = 14; i >= 0; i--) sum = sum * z2 + 1.0 / (2 * i + 1);
  return 2.0 * z * sum + exponent * 0.69314718055994531;
}

static double own_exp(double x) {
  int power = (int)floor(x / 0.69314718055994531 + 0.5);
  double r = x - power * 0.69314718055994531;
  double sum = 1.0;
  for (int i = 24; i >= 1; i--) sum = 1.0 + sum * r / i;
  return ldexp(sum, power);
}

// Marsaglia polar method, two normal samples per call
static void rng_gauss_pair(bng_rng_t *rng, double *z0, double *z1) {
  double u, v, s;
  do {
    u = 2.0 * rng_unit(rng) - 1.0;
    v = 2.0 * rng_unit(rng) - 1.0;
    s = u * u + v * v;
  } while (s >= 1.0 || s == 0.0);
  double factor = sqrt(-2.0 * own_log(s) / s);
  *z0 = u * factor;
  *z1 = v * factor;
}

double bng_rng_gauss(bng_rng_t *rng) {
  double z0, z1;
  rng_gauss_pair(rng, &z0, &z1);
  return z0;
}

// ----------------------------------------------------------------------------
// CRC and polar encoding
// ----------------------------------------------------------------------------

#define CRC24C_POLY 0xB2B117u

static uint32_t crc_shift(uint32_t crc, int bit) {
  int feedback = (int)((crc >> 23) & 1u) ^ bit;
  crc = (crc << 1) & 0xFFFFFFu;
  return feedback ? crc ^ CRC24C_POLY : crc;
}

uint32_t bng_crc_remainder(const uint8_t *payload, int a) {
  uint32_t crc = 0;
  for (int i = 0; i < BNG_CRC_LEN; i++) crc = crc_shift(crc, 1);
  for (int i = 0; i < a; i++) crc = crc_shift(crc, payload[i] & 1);
  return crc;
}

void bng_crc_attach(const uint8_t *payload, int a, int rnti, uint8_t *block) {
  uint32_t crc = bng_crc_remainder(payload, a) ^ (uint32_t)(rnti & 0xFFFF);
  for (int i = 0; i < a; i++) block[i] = payload[i] & 1;
  for (int k = 0; k < BNG_CRC_LEN; k++) block[a + k] = (uint8_t)((crc >> (23 - k)) & 1u);
}

void bng_polar_transform(uint8_t *bits, int n) {
  for (int half = 1; half < n; half <<= 1) {
    for (int base = 0; base < n; base += 2 * half) {
      for (int i = base; i < base + half; i++) bits[i] ^= bits[i + half];
    }
  }
}

// CRC bit decided last, as its index in the CRC-attached block
static int last_crc_bit(const bng_code_t *code) {
  int j = code->k - 1;
  while (code->pi[j] < code->a) j--;
  return code->pi[j];
}

static void encode_block(const bng_code_t *code, const uint8_t *block, uint8_t *codeword,
                         uint8_t *ebits) {
  memset(codeword, 0, (size_t)code->n);
  for (int j = 0; j < code->k; j++) codeword[code->info_pos[j]] = block[code->pi[j]];
  bng_polar_transform(codeword, code->n);

  // Sub-block interleaving and bit selection
  int size = code->n;
  for (int k = 0; k < code->e; k++) {
    int n;
    if (code->mode == BNG_REPETITION) {
      n = k % size;
    } else if (code->mode == BNG_PUNCTURING) {
      n = k + size - code->e;
    } else {
      n = k;
    }
    ebits[k] = codeword[code->jmap[n]];
  }
}

void bng_encode(const bng_code_t *code, const uint8_t *payload, int rnti, uint8_t *codeword,
                uint8_t *ebits) {
  uint8_t block[BNG_K_IL_MAX];
  bng_crc_attach(payload, code->a, rnti, block);
  encode_block(code, block, codeword, ebits);
}

// ----------------------------------------------------------------------------
// Channel and quantization
// ----------------------------------------------------------------------------

int bng_saturate(int value, int limit) {
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return value;
}

double bng_scale = BNG_SCALE;

int bng_quantize(double llr) {
  double scaled = bng_scale * llr;
  if (scaled >= BNG_LLR_MAX) return BNG_LLR_MAX;
  if (scaled <= -BNG_LLR_MAX) return -BNG_LLR_MAX;
  return (int)lround(scaled);
}

void bng_make_frame(const bng_code_t *code, int rnti, uint64_t seed, uint64_t frame,
                    double snr_db, int flags, uint8_t *payload, double *llr, int8_t *stream) {
  bng_rng_t rng;
  bng_rng_seed(&rng, seed, frame);

  uint8_t codeword[BNG_N_MAX];
  uint8_t ebits[BNG_E_MAX];
  if (flags & BNG_JOB_NOISE_ONLY) {
    memset(payload, 0, (size_t)code->a);
    memset(ebits, 0, (size_t)code->e);
  } else if (flags & BNG_JOB_LATE_CRC) {
    // Inverting the CRC bit decided last leaves the correct path unflagged
    // until the last leaf. The plain leaf set can still correct that one
    // bit, so the frame is meant for the fast-leaf decoder.
    uint8_t block[BNG_K_IL_MAX];
    for (int i = 0; i < code->a; i++) payload[i] = (uint8_t)(bng_rng_next(&rng) >> 63);
    bng_crc_attach(payload, code->a, rnti, block);
    block[last_crc_bit(code)] ^= 1;
    encode_block(code, block, codeword, ebits);
  } else {
    for (int i = 0; i < code->a; i++) payload[i] = (uint8_t)(bng_rng_next(&rng) >> 63);
    bng_encode(code, payload, rnti, codeword, ebits);
  }

  if (flags & (BNG_JOB_NOISELESS | BNG_JOB_SATURATED)) {
    for (int k = 0; k < code->e; k++) {
      llr[k] = ebits[k] ? -BNG_NOISELESS_LLR : BNG_NOISELESS_LLR;
      stream[k] = (int8_t)bng_quantize(llr[k]);
      if ((flags & BNG_JOB_SATURATED) && ebits[k]) stream[k] = -128;
    }
    return;
  }

  // QPSK: bit 2i on I and bit 2i+1 on Q, Es = 1
  double snr = own_exp(snr_db * 0.23025850929940457);
  double sigma = sqrt(1.0 / (2.0 * snr));
  double amplitude = (flags & BNG_JOB_NOISE_ONLY) ? 0.0 : sqrt(0.5);
  double gain = 2.0 * sqrt(2.0) * snr;
  for (int k = 0; k < code->e; k += 2) {
    double z0, z1;
    rng_gauss_pair(&rng, &z0, &z1);
    for (int b = 0; b < 2 && k + b < code->e; b++) {
      double sign = ebits[k + b] ? -1.0 : 1.0;
      double received = amplitude * sign + sigma * (b ? z1 : z0);
      llr[k + b] = gain * received;
      stream[k + b] = (int8_t)bng_quantize(llr[k + b]);
    }
  }
}

// ----------------------------------------------------------------------------
// Rate recovery
// ----------------------------------------------------------------------------

void bng_recover_fixed(const bng_code_t *code, const int8_t *store, double *chan) {
  int size = code->n;
  int e = code->e;
  int y[BNG_N_MAX];

  if (code->mode == BNG_REPETITION) {
    for (int i = 0; i < size; i++) y[i] = 0;
    for (int k = 0; k < e; k++) y[k % size] = bng_saturate(y[k % size] + store[k], BNG_LLR_MAX);
  } else if (code->mode == BNG_PUNCTURING) {
    for (int i = 0; i < size - e; i++) y[i] = 0;
    for (int k = 0; k < e; k++) y[k + size - e] = store[k];
  } else {
    for (int k = 0; k < e; k++) y[k] = store[k];
    for (int i = e; i < size; i++) y[i] = BNG_LLR_MAX;
  }

  for (int i = 0; i < size; i++) chan[code->jmap[i]] = (double)y[i];
}

void bng_recover_double(const bng_code_t *code, const double *llr, double *chan) {
  int size = code->n;
  int e = code->e;
  double y[BNG_N_MAX];

  if (code->mode == BNG_REPETITION) {
    for (int i = 0; i < size; i++) y[i] = 0.0;
    for (int k = 0; k < e; k++) y[k % size] += llr[k];
  } else if (code->mode == BNG_PUNCTURING) {
    for (int i = 0; i < size - e; i++) y[i] = 0.0;
    for (int k = 0; k < e; k++) y[k + size - e] = llr[k];
  } else {
    for (int k = 0; k < e; k++) y[k] = llr[k];
    for (int i = e; i < size; i++) y[i] = BNG_SHORT_LLR;
  }

  for (int i = 0; i < size; i++) chan[code->jmap[i]] = y[i];
}
