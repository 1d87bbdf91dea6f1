// ============================================================================
// bng_decoder.c : CA-SCL decoder, fixed point and double
// ============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bng_model.h"

// ----------------------------------------------------------------------------
// Path state and decoder context
// ----------------------------------------------------------------------------

typedef struct {
  double alpha[BNG_N_MAX];
  uint8_t x[BNG_N_MAX];
  uint8_t ubits[BNG_K_IL_MAX];
  uint8_t order[BNG_LEAF_MAX];
  double metric;
  uint32_t syndrome;
  int mask;
  int flag;
  int gamma;
} path_t;

typedef struct {
  const bng_code_t *code;
  const bng_dec_cfg_t *cfg;
  bng_dec_result_t *result;
  const double *chan;

  uint8_t label[2 * BNG_N_MAX - 1];
  int active;
  int buf[BNG_LIST];
  path_t paths[BNG_LIST];
  int decided;
  int stop;

  // Copy limits of the leaf in progress
  int copy_alpha;
  int copy_x;
} decoder_t;

static void fail(const char *message) {
  fprintf(stderr, "bng_model: %s\n", message);
  abort();
}

static path_t *slot_path(decoder_t *dec, int slot) { return &dec->paths[dec->buf[slot]]; }

static int stage_offset(int n, int depth) { return n - (n >> (depth - 1)); }

static const double *stage_alpha(decoder_t *dec, int slot, int depth) {
  if (depth == 0) return dec->chan;
  return &slot_path(dec, slot)->alpha[stage_offset(dec->code->n, depth)];
}

// ----------------------------------------------------------------------------
// Labels and leaf set
// ----------------------------------------------------------------------------

// Labels from the frozen count of each node, which gives the same labels as
// the bottom-up rule with a size-2 (frozen, information) node labelled REP
static void label_tree(decoder_t *dec) {
  int n = dec->code->n;
  const uint8_t *frozen = dec->code->frozen;
  int prefix[BNG_N_MAX + 1];
  prefix[0] = 0;
  for (int i = 0; i < n; i++) prefix[i + 1] = prefix[i] + frozen[i];

  for (int d = 0; d <= dec->code->n_log2; d++) {
    int size = n >> d;
    for (int j = 0; j < (1 << d); j++) {
      int base = j * size;
      int count = prefix[base + size] - prefix[base];
      int label = BNG_GENERIC;
      if (count == size) {
        label = BNG_RATE0;
      } else if (count == 0) {
        label = BNG_RATE1;
      } else if (count == size - 1 && !frozen[base + size - 1]) {
        label = BNG_REP;
      } else if (count == 1 && frozen[base]) {
        label = BNG_SPC;
      }
      dec->label[(1 << d) - 1 + j] = (uint8_t)label;
    }
  }
}

// Fast leaves in fixed point, plain SC list decoding in double precision
static int is_leaf(const decoder_t *dec, int h, int size) {
  int label = dec->label[h];
  if (label == BNG_RATE0) return 1;
  if (size == 1) return 1;
  if (!dec->cfg->fixed) return 0;
  if (label == BNG_REP) return 1;
  if ((label == BNG_RATE1 || label == BNG_SPC) && size <= BNG_LEAF_MAX) return 1;
  return 0;
}

// ----------------------------------------------------------------------------
// f and g
// ----------------------------------------------------------------------------

static double clip(const decoder_t *dec, double value) {
  if (!dec->cfg->fixed) return value;
  if (value > BNG_LLR_MAX) return BNG_LLR_MAX;
  if (value < -BNG_LLR_MAX) return -BNG_LLR_MAX;
  return value;
}

static double f_op(double a, double b) {
  double magnitude = fabs(a) < fabs(b) ? fabs(a) : fabs(b);
  int negative = (a < 0) != (b < 0);
  return negative ? -magnitude : magnitude;
}

static void node_step(decoder_t *dec, int depth, int j, int right) {
  int size = dec->code->n >> depth;
  int half = size / 2;
  int base = j * size;
  for (int slot = 0; slot < dec->active; slot++) {
    path_t *path = slot_path(dec, slot);
    const double *alpha = stage_alpha(dec, slot, depth);
    double *child = &path->alpha[stage_offset(dec->code->n, depth + 1)];
    if (!right) {
      for (int i = 0; i < half; i++) child[i] = f_op(alpha[i], alpha[i + half]);
    } else {
      const uint8_t *beta = &path->x[base];
      for (int i = 0; i < half; i++) {
        double value = beta[i] ? alpha[i + half] - alpha[i] : alpha[i + half] + alpha[i];
        child[i] = clip(dec, value);
      }
    }
  }
  dec->result->node_steps++;
  dec->result->step_cycles += (size + 127) / 128;
}

// ----------------------------------------------------------------------------
// List selection
// ----------------------------------------------------------------------------

typedef struct {
  double metric;
  int parent;
  int choice;
} candidate_t;

static int candidate_before(const candidate_t *a, const candidate_t *b) {
  if (a->metric != b->metric) return a->metric < b->metric;
  if (a->parent != b->parent) return a->parent < b->parent;
  return a->choice < b->choice;
}

static void copy_path(decoder_t *dec, path_t *to, const path_t *from) {
  memcpy(to->alpha, from->alpha, sizeof(double) * (size_t)dec->copy_alpha);
  memcpy(to->x, from->x, (size_t)dec->copy_x);
  memcpy(to->ubits, from->ubits, (size_t)dec->decided);
  memcpy(to->order, from->order, sizeof(to->order));
  to->metric = from->metric;
  to->syndrome = from->syndrome;
  to->mask = from->mask;
  to->flag = from->flag;
  to->gamma = from->gamma;
}

// Survivor i takes slot i, with out_choice[i] the choice it made
static void select_round(decoder_t *dec, double metric[][2], int *out_choice) {
  candidate_t list[2 * BNG_LIST];
  int count = 0;
  for (int p = 0; p < dec->active; p++) {
    for (int c = 0; c < 2; c++) {
      candidate_t cand = {metric[p][c], p, c};
      int i = count++;
      while (i > 0 && candidate_before(&cand, &list[i - 1])) {
        list[i] = list[i - 1];
        i--;
      }
      list[i] = cand;
    }
  }
  int survivors = count < BNG_LIST ? count : BNG_LIST;

  // Buffers: the first child of a parent keeps its buffer, others copy
  int claimed[BNG_LIST] = {0};
  int new_buf[BNG_LIST];
  int used[BNG_LIST] = {0};
  for (int i = 0; i < survivors; i++) {
    int p = list[i].parent;
    if (!claimed[p]) {
      claimed[p] = 1;
      new_buf[i] = dec->buf[p];
      used[dec->buf[p]] = 1;
    } else {
      new_buf[i] = -1;
    }
  }
  int next_free = 0;
  for (int i = 0; i < survivors; i++) {
    if (new_buf[i] >= 0) continue;
    while (used[next_free]) next_free++;
    used[next_free] = 1;
    new_buf[i] = next_free;
    copy_path(dec, &dec->paths[next_free], &dec->paths[dec->buf[list[i].parent]]);
  }

  for (int i = 0; i < survivors; i++) {
    dec->buf[i] = new_buf[i];
    dec->paths[new_buf[i]].metric = list[i].metric;
    out_choice[i] = list[i].choice;
  }
  dec->active = survivors;

  // Renormalize
  if (dec->cfg->fixed) {
    double best = dec->paths[dec->buf[0]].metric;
    for (int i = 0; i < survivors; i++) {
      path_t *path = slot_path(dec, i);
      path->metric -= best;
      if (path->metric > BNG_METRIC_MAX) fail("path metric above 65024");
    }
  }

  bng_dec_result_t *result = dec->result;
  if (result->trace) {
    if (result->rounds >= BNG_ROUNDS_MAX) fail("selection trace overflow");
    bng_round_t *round = &result->trace[result->rounds];
    round->active = survivors;
    for (int i = 0; i < survivors; i++) {
      round->metric[i] = slot_path(dec, i)->metric;
      round->parent[i] = (uint8_t)list[i].parent;
      round->choice[i] = (uint8_t)list[i].choice;
    }
  }
  result->rounds++;
}

// ----------------------------------------------------------------------------
// Leaf rules
// ----------------------------------------------------------------------------

static double penalty(int bit, double a) {
  int hard = a < 0;
  return bit != hard ? fabs(a) : 0.0;
}

// Least reliable first, ties by position
static void order_positions(const double *alpha, int size, int *order) {
  for (int i = 0; i < size; i++) {
    int j = i;
    while (j > 0 && fabs(alpha[order[j - 1]]) > fabs(alpha[i])) {
      order[j] = order[j - 1];
      j--;
    }
    order[j] = i;
  }
}

static void leaf_rate0(decoder_t *dec, int depth, int base, int size) {
  for (int slot = 0; slot < dec->active; slot++) {
    path_t *path = slot_path(dec, slot);
    const double *alpha = stage_alpha(dec, slot, depth);
    for (int i = 0; i < size; i++) {
      if (alpha[i] < 0) path->metric += fabs(alpha[i]);
      path->x[base + i] = 0;
    }
  }
}

static void leaf_single(decoder_t *dec, int depth, int base) {
  double metric[BNG_LIST][2];
  for (int slot = 0; slot < dec->active; slot++) {
    double a = stage_alpha(dec, slot, depth)[0];
    double m = slot_path(dec, slot)->metric;
    metric[slot][0] = m + penalty(0, a);
    metric[slot][1] = m + penalty(1, a);
  }
  int choice[BNG_LIST];
  select_round(dec, metric, choice);
  for (int slot = 0; slot < dec->active; slot++) slot_path(dec, slot)->x[base] = (uint8_t)choice[slot];
}

static void leaf_rep(decoder_t *dec, int depth, int base, int size) {
  double metric[BNG_LIST][2];
  for (int slot = 0; slot < dec->active; slot++) {
    const double *alpha = stage_alpha(dec, slot, depth);
    double zeros = 0.0, ones = 0.0;
    for (int i = 0; i < size; i++) {
      if (alpha[i] < 0) zeros += fabs(alpha[i]);
      if (alpha[i] > 0) ones += fabs(alpha[i]);
    }
    double m = slot_path(dec, slot)->metric;
    metric[slot][0] = m + zeros;
    metric[slot][1] = m + ones;
  }
  int choice[BNG_LIST];
  select_round(dec, metric, choice);
  for (int slot = 0; slot < dec->active; slot++) {
    memset(&slot_path(dec, slot)->x[base], choice[slot], (size_t)size);
  }
}

// RATE1 (spc = 0) and SPC (spc = 1)
static void leaf_flip(decoder_t *dec, int depth, int base, int size, int spc) {
  for (int slot = 0; slot < dec->active; slot++) {
    path_t *path = slot_path(dec, slot);
    const double *alpha = stage_alpha(dec, slot, depth);
    int order[BNG_LEAF_MAX];
    order_positions(alpha, size, order);
    int parity = 0;
    for (int i = 0; i < size; i++) {
      path->order[i] = (uint8_t)order[i];
      path->x[base + i] = alpha[i] < 0;
      parity ^= alpha[i] < 0;
    }
    path->gamma = parity;
    if (spc && parity) path->metric += fabs(alpha[order[0]]);
  }

  int rounds = spc ? (size < BNG_LIST ? size : BNG_LIST) : (size < BNG_LIST - 1 ? size : BNG_LIST - 1);
  for (int t = spc ? 1 : 0; t < rounds; t++) {
    double metric[BNG_LIST][2];
    for (int slot = 0; slot < dec->active; slot++) {
      path_t *path = slot_path(dec, slot);
      const double *alpha = stage_alpha(dec, slot, depth);
      double step = fabs(alpha[path->order[t]]);
      if (spc) step += (1 - 2 * path->gamma) * fabs(alpha[path->order[0]]);
      metric[slot][0] = path->metric;
      metric[slot][1] = path->metric + step;
    }

    int choice[BNG_LIST];
    select_round(dec, metric, choice);
    for (int slot = 0; slot < dec->active; slot++) {
      if (!choice[slot]) continue;
      path_t *path = slot_path(dec, slot);
      path->x[base + path->order[t]] ^= 1;
      path->gamma ^= 1;
    }
  }

  if (spc) {
    for (int slot = 0; slot < dec->active; slot++) {
      path_t *path = slot_path(dec, slot);
      path->x[base + path->order[0]] ^= (uint8_t)path->gamma;
    }
  }
}

// ----------------------------------------------------------------------------
// Distributed CRC
// ----------------------------------------------------------------------------

static void check_crc(decoder_t *dec, path_t *path, int first, int count) {
  const bng_code_t *code = dec->code;
  int a = code->a;

  for (int j = first; j < first + count; j++) {
    int idx = code->pi[j];
    if (idx < a && path->ubits[j]) path->syndrome ^= bng_crc_xm[a + 23 - idx];
  }

  for (int k = 0; k < BNG_CRC_LEN; k++) {
    for (int j = first; j < first + count; j++) {
      if (code->pi[j] != a + k) continue;
      int c = path->ubits[j];
      int s = (int)((path->syndrome >> (23 - k)) & 1u);
      if (k < 8) {
        if (c != s) path->flag = 1;
      } else if (!dec->cfg->scan) {
        int r = c ^ s;
        int bit = 15 - (k - 8);
        for (int i = 0; i < BNG_RNTIS; i++) {
          if (((dec->cfg->rnti[i] >> bit) & 1) != r) path->mask &= ~(1 << i);
        }
        if (!path->mask) path->flag = 1;
      }
    }
  }
}

static void finish_leaf(decoder_t *dec, int base, int size) {
  const bng_code_t *code = dec->code;
  int first = dec->decided;
  int count = 0;
  int ux = 0;

  for (int slot = 0; slot < dec->active; slot++) {
    path_t *path = slot_path(dec, slot);
    uint8_t u[BNG_N_MAX];
    memcpy(u, &path->x[base], (size_t)size);
    bng_polar_transform(u, size);
    count = 0;
    for (int i = 0; i < size; i++) {
      if (code->frozen[base + i]) continue;
      path->ubits[first + count] = u[i];
      if (slot == 0 && code->pi[first + count] >= code->a && u[i] != path->x[base + i]) ux++;
      count++;
    }
    check_crc(dec, path, first, count);
  }
  dec->decided = first + count;
  dec->result->crc_bits_ux += ux;

  int all_flagged = 1;
  for (int slot = 0; slot < dec->active; slot++) {
    path_t *path = slot_path(dec, slot);
    if (dec->cfg->fixed && path->metric > BNG_METRIC_MAX) fail("path metric above 65024");
    all_flagged &= path->flag;
  }
  if (all_flagged) dec->result->early = 1;
  if (all_flagged && !dec->cfg->no_early) dec->stop = 1;
}

// ----------------------------------------------------------------------------
// Tree walk
// ----------------------------------------------------------------------------

static void leaf(decoder_t *dec, int depth, int j) {
  int size = dec->code->n >> depth;
  int base = j * size;
  int h = (1 << depth) - 1 + j;
  int label = dec->label[h];
  bng_dec_result_t *result = dec->result;

  dec->copy_alpha = dec->code->n - (dec->code->n >> depth);
  dec->copy_x = base + size;

  int kind;
  if (label == BNG_RATE0) {
    leaf_rate0(dec, depth, base, size);
    kind = BNG_LEAF_RATE0;
  } else if (size == 1) {
    leaf_single(dec, depth, base);
    kind = BNG_LEAF_SINGLE;
  } else if (label == BNG_REP) {
    leaf_rep(dec, depth, base, size);
    kind = BNG_LEAF_REP;
  } else if (label == BNG_RATE1) {
    leaf_flip(dec, depth, base, size, 0);
    kind = BNG_LEAF_RATE1;
  } else {
    leaf_flip(dec, depth, base, size, 1);
    kind = BNG_LEAF_SPC;
  }

  if (size > result->leaf_size_max[kind]) result->leaf_size_max[kind] = size;
  result->leaves[kind]++;
  finish_leaf(dec, base, size);
}

static void walk(decoder_t *dec, int depth, int j) {
  int size = dec->code->n >> depth;
  int h = (1 << depth) - 1 + j;
  if (is_leaf(dec, h, size)) {
    leaf(dec, depth, j);
    return;
  }

  node_step(dec, depth, j, 0);
  walk(dec, depth + 1, 2 * j);
  if (dec->stop) return;

  node_step(dec, depth, j, 1);
  walk(dec, depth + 1, 2 * j + 1);
  if (dec->stop) return;

  int half = size / 2;
  int base = j * size;
  for (int slot = 0; slot < dec->active; slot++) {
    uint8_t *x = slot_path(dec, slot)->x;
    for (int i = 0; i < half; i++) x[base + i] ^= x[base + half + i];
  }
}

// ----------------------------------------------------------------------------
// Decode and final choice
// ----------------------------------------------------------------------------

static decoder_t *decoder_alloc(void) {
  static __thread decoder_t *cached;
  if (!cached) {
    cached = malloc(sizeof(decoder_t));
    if (!cached) fail("out of memory");
  }
  return cached;
}

void bng_decode(const bng_code_t *code, const double *chan, const bng_dec_cfg_t *cfg,
                bng_dec_result_t *result) {
  decoder_t *dec = decoder_alloc();
  bng_round_t *trace = result->trace;
  memset(result, 0, sizeof(*result));
  result->trace = trace;

  dec->code = code;
  dec->cfg = cfg;
  dec->result = result;
  dec->chan = chan;
  dec->decided = 0;
  dec->stop = 0;
  label_tree(dec);

  // Slot 0 alone at start
  dec->active = 1;
  for (int i = 0; i < BNG_LIST; i++) dec->buf[i] = i;
  path_t *root = slot_path(dec, 0);
  root->metric = 0.0;
  root->syndrome = bng_crc_seed[code->a];
  root->mask = cfg->rnti_valid & 0xF;
  root->flag = 0;
  root->gamma = 0;

  walk(dec, 0, 0);

  // List state at the end
  result->active = dec->active;
  result->decided = dec->decided;
  for (int slot = 0; slot < dec->active; slot++) {
    path_t *path = slot_path(dec, slot);
    result->metric[slot] = path->metric;
    result->flag[slot] = path->flag;
    result->mask[slot] = path->mask;
    memcpy(result->ubits[slot], path->ubits, (size_t)dec->decided);
  }

  result->chosen = -1;
  result->rnti_slot = -1;
  if (result->early) return;

  int chosen = -1;
  for (int slot = 0; slot < dec->active; slot++) {
    if (result->flag[slot]) continue;
    if (chosen < 0 || result->metric[slot] < result->metric[chosen]) chosen = slot;
  }
  if (chosen < 0) return;

  // Margin to the best other slot, flagged or not
  int found = 0;
  double other = 0.0;
  for (int slot = 0; slot < dec->active; slot++) {
    if (slot == chosen) continue;
    if (!found || result->metric[slot] < other) other = result->metric[slot];
    found = 1;
  }
  double margin = found ? other - result->metric[chosen] : 32767.0;
  if (cfg->fixed) {
    if (margin > 32767.0) margin = 32767.0;
    if (margin < -32768.0) margin = -32768.0;
  }

  result->detected = 1;
  result->chosen = chosen;
  result->margin = margin;
  for (int j = 0; j < code->k; j++) {
    if (code->pi[j] < code->a) result->payload[code->pi[j]] = result->ubits[chosen][j];
  }

  if (cfg->scan) {
    path_t *path = slot_path(dec, chosen);
    int rnti = 0;
    for (int t = 0; t < 16; t++) {
      for (int j = 0; j < code->k; j++) {
        if (code->pi[j] != code->a + 8 + t) continue;
        int bit = result->ubits[chosen][j] ^ (int)((path->syndrome >> (15 - t)) & 1u);
        rnti |= bit << (15 - t);
      }
    }
    result->rnti = rnti;
    return;
  }

  int mask = result->mask[chosen];
  for (int i = 0; i < BNG_RNTIS; i++) {
    if (mask >> i & 1) {
      result->rnti_slot = i;
      result->rnti = cfg->rnti[i] & 0xFFFF;
      break;
    }
  }
}

// ----------------------------------------------------------------------------
// Frame counts
// ----------------------------------------------------------------------------

// An early-terminated decode reports no detection, so it is a missed one
int bng_count_frame(bng_counts_t *counts, int a, const bng_dec_result_t *result, const uint8_t *payload,
                    int rnti, int noise_only) {
  int correct = !noise_only && result->detected && result->rnti == (rnti & 0xFFFF) &&
                memcmp(result->payload, payload, (size_t)a) == 0;

  counts->frames++;
  counts->block_errors += !correct;
  counts->detections += result->detected;
  counts->false_detections += result->detected && !correct;
  counts->early_ends += result->early;
  return correct;
}
