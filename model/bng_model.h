// ============================================================================
// bng_model.h : NR polar chain and CA-SCL decoders
// ============================================================================

#ifndef BNG_MODEL_H
#define BNG_MODEL_H

#include <stdint.h>

#include "bng_tables.h"

#define BNG_LIST        8
#define BNG_LEAF_MAX    32
#define BNG_RNTIS       4
#define BNG_STORE_MAX   31
#define BNG_LLR_MAX     127
#define BNG_METRIC_MAX  65024
#define BNG_ROUNDS_MAX  BNG_K_IL_MAX
#define BNG_SHORT_LLR   1e30

// Stream LLR = clamp(round(bng_scale * llr), -127, +127)
#define BNG_SCALE       6.0
extern double bng_scale;

// Noiseless jobs carry this unquantized LLR magnitude
#define BNG_NOISELESS_LLR 64.0

enum bng_mode { BNG_REPETITION = 0, BNG_PUNCTURING = 1, BNG_SHORTENING = 2 };

enum bng_label { BNG_RATE0, BNG_RATE1, BNG_REP, BNG_SPC, BNG_GENERIC };

enum bng_leaf_kind {
  BNG_LEAF_RATE0,
  BNG_LEAF_SINGLE,
  BNG_LEAF_REP,
  BNG_LEAF_RATE1,
  BNG_LEAF_SPC,
  BNG_LEAF_KINDS
};

// ----------------------------------------------------------------------------
// Code parameters
// ----------------------------------------------------------------------------

typedef struct {
  int a;
  int k;
  int e;
  int n_log2;
  int n;
  int mode;
  uint8_t frozen[BNG_N_MAX];
  uint16_t info_pos[BNG_K_IL_MAX];
  uint8_t pi[BNG_K_IL_MAX];
  uint16_t jmap[BNG_N_MAX];
} bng_code_t;

int bng_code_setup(bng_code_t *code, int a, int e);

// ----------------------------------------------------------------------------
// Encoding chain and channel
// ----------------------------------------------------------------------------

typedef struct {
  uint64_t s[4];
} bng_rng_t;

void bng_rng_seed(bng_rng_t *rng, uint64_t seed, uint64_t stream);
uint64_t bng_rng_next(bng_rng_t *rng);
double bng_rng_gauss(bng_rng_t *rng);

uint32_t bng_crc_remainder(const uint8_t *payload, int a);
void bng_crc_attach(const uint8_t *payload, int a, int rnti, uint8_t *block);
void bng_polar_transform(uint8_t *bits, int n);
void bng_encode(const bng_code_t *code, const uint8_t *payload, int rnti, uint8_t *codeword,
                uint8_t *ebits);

int bng_quantize(double llr);
int bng_saturate(int value, int limit);

// One frame from (seed, frame); flags as in bng_dpi.h
void bng_make_frame(const bng_code_t *code, int rnti, uint64_t seed, uint64_t frame,
                    double snr_db, int flags, uint8_t *payload, double *llr, int8_t *stream);

// Rate recovery
void bng_recover_fixed(const bng_code_t *code, const int8_t *store, double *chan);
void bng_recover_double(const bng_code_t *code, const double *llr, double *chan);

// ----------------------------------------------------------------------------
// Decoder
// ----------------------------------------------------------------------------

typedef struct {
  int active;
  double metric[BNG_LIST];
  uint8_t parent[BNG_LIST];
  uint8_t choice[BNG_LIST];
} bng_round_t;

// The fixed-point decoder walks the fast-leaf set and the double-precision
// decoder the plain one (RATE0 and single bits).
typedef struct {
  int fixed;
  int scan;
  // Walk on after every path is flagged, to trace what a lagging check allows
  int no_early;
  int rnti_valid;
  int rnti[BNG_RNTIS];
  int trace;
} bng_dec_cfg_t;

typedef struct {
  int detected;
  int early;
  int chosen;
  int rnti_slot;
  int rnti;
  double margin;
  uint8_t payload[BNG_A_MAX];

  int active;
  double metric[BNG_LIST];
  int flag[BNG_LIST];
  int mask[BNG_LIST];
  int decided;
  uint8_t ubits[BNG_LIST][BNG_K_IL_MAX];

  int rounds;
  bng_round_t *trace;

  int node_steps;
  int step_cycles;
  int leaves[BNG_LEAF_KINDS];
  int leaf_size_max[BNG_LEAF_KINDS];
  // CRC bits where u and x differ on the best path at the end of its leaf
  int crc_bits_ux;
} bng_dec_result_t;

void bng_decode(const bng_code_t *code, const double *chan, const bng_dec_cfg_t *cfg,
                bng_dec_result_t *result);

// ----------------------------------------------------------------------------
// Frame counts of the statistics runs
// ----------------------------------------------------------------------------

typedef struct {
  int frames;
  int block_errors;
  int false_detections;
  int detections;
  int early_ends;
} bng_counts_t;

// Adds one decode of a frame sent with payload and rnti, and returns 1 when
// the frame was decoded correctly. A noise-only frame is never correct.
int bng_count_frame(bng_counts_t *counts, int a, const bng_dec_result_t *result, const uint8_t *payload,
                    int rnti, int noise_only);

#endif
