// ============================================================================
// bng_dpi.c : DPI entry points of the reference model
// ============================================================================

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "bng_dpi.h"
#include "bng_model.h"

typedef struct {
  bng_code_t code;
  int has_payload;
  int recovered;
  uint8_t payload[BNG_A_MAX];
  double llr[BNG_E_MAX];
  int8_t stream[BNG_E_MAX];
  int8_t store[BNG_E_MAX];
  double chan[BNG_N_MAX];
} job_t;

// An early-terminated decode is run a second time to the end of its walk,
// and that trace continues the first past its last round.
typedef struct {
  int k;
  bng_dec_result_t result;
  bng_round_t trace[BNG_ROUNDS_MAX];
  int walk_rounds;
  bng_round_t walk_trace[BNG_ROUNDS_MAX];
} dec_t;

static void dpi_fail(const char *where, const char *what, int value) {
  fprintf(stderr, "bng_dpi: %s: %s (%d)\n", where, what, value);
  abort();
}

static job_t *as_job(void *handle, const char *where) {
  if (!handle) dpi_fail(where, "null job handle", 0);
  return (job_t *)handle;
}

static dec_t *as_dec(void *handle, const char *where) {
  if (!handle) dpi_fail(where, "null decode handle", 0);
  return (dec_t *)handle;
}

static void check_index(const char *where, int value, int limit) {
  if (value < 0 || value >= limit) dpi_fail(where, "index out of range", value);
}

// ----------------------------------------------------------------------------
// Job
// ----------------------------------------------------------------------------

static void recover(job_t *job) {
  bng_recover_fixed(&job->code, job->store, job->chan);
  job->recovered = 1;
}

void *bng_dpi_job_new(int a, int e, int rnti, int seed, double snr_db, int flags) {
  job_t *job = calloc(1, sizeof(job_t));
  if (!job) dpi_fail("bng_dpi_job_new", "out of memory", 0);
  if (!bng_code_setup(&job->code, a, e)) {
    free(job);
    return NULL;
  }

  bng_make_frame(&job->code, rnti, (uint64_t)(uint32_t)seed, 0, snr_db, flags, job->payload, job->llr,
                 job->stream);
  for (int k = 0; k < e; k++) job->store[k] = (int8_t)bng_saturate(job->stream[k], BNG_STORE_MAX);
  job->has_payload = 1;
  recover(job);
  return job;
}

void bng_dpi_job_free(void *job) { free(job); }

int bng_dpi_job_n_log2(void *job) { return as_job(job, "bng_dpi_job_n_log2")->code.n_log2; }
int bng_dpi_job_k(void *job) { return as_job(job, "bng_dpi_job_k")->code.k; }
int bng_dpi_job_mode(void *job) { return as_job(job, "bng_dpi_job_mode")->code.mode; }
int bng_dpi_job_a(void *job) { return as_job(job, "bng_dpi_job_a")->code.a; }
int bng_dpi_job_e(void *job) { return as_job(job, "bng_dpi_job_e")->code.e; }

int bng_dpi_job_stream_llr(void *handle, int i) {
  job_t *job = as_job(handle, "bng_dpi_job_stream_llr");
  check_index("bng_dpi_job_stream_llr", i, job->code.e);
  if (!job->has_payload) dpi_fail("bng_dpi_job_stream_llr", "job has no stream LLRs", i);
  return job->stream[i];
}

int bng_dpi_job_store_llr(void *handle, int i) {
  job_t *job = as_job(handle, "bng_dpi_job_store_llr");
  check_index("bng_dpi_job_store_llr", i, job->code.e);
  return job->store[i];
}

int bng_dpi_job_chan_llr(void *handle, int i) {
  job_t *job = as_job(handle, "bng_dpi_job_chan_llr");
  check_index("bng_dpi_job_chan_llr", i, job->code.n);
  if (!job->recovered) dpi_fail("bng_dpi_job_chan_llr", "rate recovery has not run", i);
  return (int)job->chan[i];
}

int bng_dpi_job_frozen(void *handle, int i) {
  job_t *job = as_job(handle, "bng_dpi_job_frozen");
  check_index("bng_dpi_job_frozen", i, job->code.n);
  return job->code.frozen[i];
}

int bng_dpi_job_payload_bit(void *handle, int i) {
  job_t *job = as_job(handle, "bng_dpi_job_payload_bit");
  check_index("bng_dpi_job_payload_bit", i, job->code.a);
  if (!job->has_payload) dpi_fail("bng_dpi_job_payload_bit", "job has no payload", i);
  return job->payload[i];
}

void *bng_dpi_job_empty(int a, int e) {
  job_t *job = calloc(1, sizeof(job_t));
  if (!job) dpi_fail("bng_dpi_job_empty", "out of memory", 0);
  if (!bng_code_setup(&job->code, a, e)) {
    free(job);
    return NULL;
  }
  return job;
}

void bng_dpi_job_set_store_llr(void *handle, int i, int v) {
  job_t *job = as_job(handle, "bng_dpi_job_set_store_llr");
  check_index("bng_dpi_job_set_store_llr", i, job->code.e);
  if (v < -BNG_STORE_MAX || v > BNG_STORE_MAX) dpi_fail("bng_dpi_job_set_store_llr", "LLR out of [-31, 31]", v);
  job->store[i] = (int8_t)v;
  job->recovered = 0;
}

void bng_dpi_job_recover(void *handle) { recover(as_job(handle, "bng_dpi_job_recover")); }

// ----------------------------------------------------------------------------
// Fixed-point decode
// ----------------------------------------------------------------------------

void *bng_dpi_decode(void *handle, int rnti_valid_mask, int rnti0, int rnti1, int rnti2, int rnti3,
                     int build_scan) {
  job_t *job = as_job(handle, "bng_dpi_decode");
  if (!job->recovered) dpi_fail("bng_dpi_decode", "rate recovery has not run", 0);

  dec_t *dec = calloc(1, sizeof(dec_t));
  if (!dec) dpi_fail("bng_dpi_decode", "out of memory", 0);

  bng_dec_cfg_t cfg = {0};
  cfg.fixed = 1;
  cfg.scan = build_scan != 0;
  cfg.rnti_valid = rnti_valid_mask & 0xF;
  cfg.rnti[0] = rnti0 & 0xFFFF;
  cfg.rnti[1] = rnti1 & 0xFFFF;
  cfg.rnti[2] = rnti2 & 0xFFFF;
  cfg.rnti[3] = rnti3 & 0xFFFF;
  cfg.trace = 1;

  dec->k = job->code.k;
  dec->result.trace = dec->trace;
  bng_decode(&job->code, job->chan, &cfg, &dec->result);

  dec->walk_rounds = dec->result.rounds;
  if (dec->result.early) {
    bng_dec_result_t *walk = malloc(sizeof(bng_dec_result_t));
    if (!walk) dpi_fail("bng_dpi_decode", "out of memory", 0);
    walk->trace = dec->walk_trace;
    cfg.no_early = 1;
    bng_decode(&job->code, job->chan, &cfg, walk);
    dec->walk_rounds = walk->rounds;
    free(walk);
  }
  return dec;
}

void bng_dpi_dec_free(void *dec) { free(dec); }

int bng_dpi_dec_detected(void *dec) { return as_dec(dec, "bng_dpi_dec_detected")->result.detected; }
int bng_dpi_dec_early(void *dec) { return as_dec(dec, "bng_dpi_dec_early")->result.early; }
int bng_dpi_dec_rnti_slot(void *dec) { return as_dec(dec, "bng_dpi_dec_rnti_slot")->result.rnti_slot; }
int bng_dpi_dec_rnti(void *dec) { return as_dec(dec, "bng_dpi_dec_rnti")->result.rnti; }
int bng_dpi_dec_margin(void *dec) { return (int)as_dec(dec, "bng_dpi_dec_margin")->result.margin; }
int bng_dpi_dec_chosen_slot(void *dec) { return as_dec(dec, "bng_dpi_dec_chosen_slot")->result.chosen; }

int bng_dpi_dec_payload_bit(void *handle, int i) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_payload_bit");
  check_index("bng_dpi_dec_payload_bit", i, dec->k - BNG_CRC_LEN);
  if (!dec->result.detected) dpi_fail("bng_dpi_dec_payload_bit", "decode has no detection", i);
  return dec->result.payload[i];
}

// ----------------------------------------------------------------------------
// Trace and final state
// ----------------------------------------------------------------------------

// Rounds past the decode's own come from the walk carried on to its end
static const bng_round_t *round_at(dec_t *dec, int r, const char *where) {
  check_index(where, r, dec->walk_rounds);
  return r < dec->result.rounds ? &dec->trace[r] : &dec->walk_trace[r];
}

int bng_dpi_dec_rounds(void *dec) { return as_dec(dec, "bng_dpi_dec_rounds")->result.rounds; }
int bng_dpi_dec_walk_rounds(void *dec) { return as_dec(dec, "bng_dpi_dec_walk_rounds")->walk_rounds; }

int bng_dpi_dec_round_active(void *handle, int r) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_round_active");
  return round_at(dec, r, "bng_dpi_dec_round_active")->active;
}

int bng_dpi_dec_round_metric(void *handle, int r, int slot) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_round_metric");
  const bng_round_t *round = round_at(dec, r, "bng_dpi_dec_round_metric");
  check_index("bng_dpi_dec_round_metric", slot, round->active);
  return (int)round->metric[slot];
}

int bng_dpi_dec_round_parent(void *handle, int r, int slot) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_round_parent");
  const bng_round_t *round = round_at(dec, r, "bng_dpi_dec_round_parent");
  check_index("bng_dpi_dec_round_parent", slot, round->active);
  return round->parent[slot];
}

int bng_dpi_dec_round_choice(void *handle, int r, int slot) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_round_choice");
  const bng_round_t *round = round_at(dec, r, "bng_dpi_dec_round_choice");
  check_index("bng_dpi_dec_round_choice", slot, round->active);
  return round->choice[slot];
}

int bng_dpi_dec_final_active(void *dec) { return as_dec(dec, "bng_dpi_dec_final_active")->result.active; }

int bng_dpi_dec_final_metric(void *handle, int slot) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_final_metric");
  check_index("bng_dpi_dec_final_metric", slot, dec->result.active);
  return (int)dec->result.metric[slot];
}

int bng_dpi_dec_final_flag(void *handle, int slot) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_final_flag");
  check_index("bng_dpi_dec_final_flag", slot, dec->result.active);
  return dec->result.flag[slot];
}

int bng_dpi_dec_final_mask(void *handle, int slot) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_final_mask");
  check_index("bng_dpi_dec_final_mask", slot, dec->result.active);
  return dec->result.mask[slot];
}

int bng_dpi_dec_final_ubit(void *handle, int slot, int j) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_final_ubit");
  check_index("bng_dpi_dec_final_ubit", slot, dec->result.active);
  check_index("bng_dpi_dec_final_ubit", j, dec->result.decided);
  return dec->result.ubits[slot][j];
}

int bng_dpi_dec_decided(void *dec) { return as_dec(dec, "bng_dpi_dec_decided")->result.decided; }

// ----------------------------------------------------------------------------
// Cost counts
// ----------------------------------------------------------------------------

int bng_dpi_dec_node_steps(void *dec) { return as_dec(dec, "bng_dpi_dec_node_steps")->result.node_steps; }
int bng_dpi_dec_step_cycles(void *dec) { return as_dec(dec, "bng_dpi_dec_step_cycles")->result.step_cycles; }

int bng_dpi_dec_leaves(void *handle) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_leaves");
  int total = 0;
  for (int kind = 0; kind < BNG_LEAF_KINDS; kind++) total += dec->result.leaves[kind];
  return total;
}

int bng_dpi_dec_leaves_kind(void *handle, int kind) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_leaves_kind");
  check_index("bng_dpi_dec_leaves_kind", kind, BNG_LEAF_KINDS);
  return dec->result.leaves[kind];
}

int bng_dpi_dec_leaf_size_max(void *handle, int kind) {
  dec_t *dec = as_dec(handle, "bng_dpi_dec_leaf_size_max");
  check_index("bng_dpi_dec_leaf_size_max", kind, BNG_LEAF_KINDS);
  return dec->result.leaf_size_max[kind];
}

int bng_dpi_dec_crc_bits_ux(void *dec) { return as_dec(dec, "bng_dpi_dec_crc_bits_ux")->result.crc_bits_ux; }

// ----------------------------------------------------------------------------
// Frame counts
// ----------------------------------------------------------------------------

static bng_counts_t *as_counts(void *handle, const char *where) {
  if (!handle) dpi_fail(where, "null counts handle", 0);
  return (bng_counts_t *)handle;
}

void *bng_dpi_counts_new(void) {
  bng_counts_t *counts = calloc(1, sizeof(bng_counts_t));
  if (!counts) dpi_fail("bng_dpi_counts_new", "out of memory", 0);
  return counts;
}

void bng_dpi_counts_free(void *counts) { free(counts); }

void bng_dpi_counts_add(void *handle, int a, int noise_only, int rnti_tx, const uint32_t *sent, int detected,
                        int early, int rnti, const uint32_t *seen) {
  bng_counts_t *counts = as_counts(handle, "bng_dpi_counts_add");
  if (a < 1 || a > BNG_A_MAX) dpi_fail("bng_dpi_counts_add", "A out of range", a);

  bng_dec_result_t result;
  uint8_t payload[BNG_A_MAX];
  memset(&result, 0, sizeof(result));
  result.detected = detected != 0;
  result.early = early != 0;
  result.rnti = rnti & 0xFFFF;
  for (int i = 0; i < a; i++) {
    payload[i] = (uint8_t)(sent[i / 32] >> (i % 32) & 1u);
    result.payload[i] = (uint8_t)(seen[i / 32] >> (i % 32) & 1u);
  }
  bng_count_frame(counts, a, &result, payload, rnti_tx, noise_only != 0);
}

int bng_dpi_counts_frames(void *counts) { return as_counts(counts, "bng_dpi_counts_frames")->frames; }
int bng_dpi_counts_block_errors(void *counts) {
  return as_counts(counts, "bng_dpi_counts_block_errors")->block_errors;
}
int bng_dpi_counts_false_detections(void *counts) {
  return as_counts(counts, "bng_dpi_counts_false_detections")->false_detections;
}
int bng_dpi_counts_detections(void *counts) { return as_counts(counts, "bng_dpi_counts_detections")->detections; }
int bng_dpi_counts_early_ends(void *counts) { return as_counts(counts, "bng_dpi_counts_early_ends")->early_ends; }
