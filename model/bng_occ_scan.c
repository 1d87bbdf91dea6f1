// ============================================================================
// bng_occ_scan.c : occasion-level model of the scan build
// ============================================================================

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../sw/bng_regs.h"
#include "bng_dpi.h"
#include "bng_occ_scan.h"

#define SCAN_SIZES     4
#define SCAN_AL_LEVELS 5
#define SCAN_STORE     16384
#define SCAN_STORE_MAX 31
#define SCAN_WORDS     16

// Every CCE start at every AL and size of a CORESET of N_CCE_MAX CCEs
#define SCAN_POSITIONS_MAX 1100

// First position of the order (AL 16, CCE 0, size 0), the reset value of
// SCAN_START
#define SCAN_FIRST_POSITION ((uint32_t)BNG_AL_LOG2_MAX << BNG_SCAN_POS_AL_SHIFT)

typedef struct {
  int position;
  int decode;
  int al_log2;
  int first_cce;
  int size;
  int a;
  int e;
  int invalid;
  int early;
  int unflagged;
  int margin;
  int rnti;
  int detected;
  uint32_t word[SCAN_WORDS];
} scan_job_t;

typedef struct {

  // Shadowed registers
  int cce_llrs;
  int n_cce;
  int sizes[SCAN_SIZES];
  int al_mask;
  int size_mask;
  int threshold;
  int start;

  int8_t store[SCAN_STORE];
  int fill_len;
  int number;
  int flags;

  int ran;
  int positions;
  int position[SCAN_POSITIONS_MAX];
  int jobs;
  scan_job_t job[SCAN_POSITIONS_MAX];
  uint32_t end[SCAN_WORDS];
} scan_occ_t;

static void scan_fail(const char *where, const char *what, int value) {
  fprintf(stderr, "bng_occ_scan: %s: %s (%d)\n", where, what, value);
  abort();
}

static scan_occ_t *as_occ(void *handle, const char *where) {
  if (!handle) scan_fail(where, "null occasion handle", 0);
  return (scan_occ_t *)handle;
}

static void check_index(const char *where, int value, int limit) {
  if (value < 0 || value >= limit) scan_fail(where, "index out of range", value);
}

static scan_occ_t *ran_occ(void *handle, const char *where) {
  scan_occ_t *occ = as_occ(handle, where);
  if (!occ->ran) scan_fail(where, "bng_occ_scan_run has not been called", 0);
  return occ;
}

static scan_job_t *job_at(void *handle, int j, const char *where) {
  scan_occ_t *occ = ran_occ(handle, where);
  check_index(where, j, occ->jobs);
  return &occ->job[j];
}

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------

void *bng_occ_scan_new(void) {
  scan_occ_t *occ = (scan_occ_t *)calloc(1, sizeof(scan_occ_t));
  if (!occ) scan_fail("bng_occ_scan_new", "out of memory", 0);
  occ->cce_llrs = (int)BNG_RESET_CCE_LLRS;
  for (int s = 0; s < SCAN_SIZES; s++) occ->sizes[s] = (int)BNG_RESET_SIZE;
  occ->al_mask = (int)BNG_RESET_SCAN_AL_MASK;
  occ->size_mask = (int)BNG_RESET_SCAN_SIZE_MASK;
  occ->start = (int)SCAN_FIRST_POSITION;
  return occ;
}

void bng_occ_scan_free(void *occ) { free(occ); }

void bng_occ_scan_set_reg(void *handle, int offset, int value) {
  scan_occ_t *occ = as_occ(handle, "bng_occ_scan_set_reg");
  uint32_t reg = (uint32_t)offset;
  uint32_t data = (uint32_t)value;
  occ->ran = 0;

  if (reg == BNG_REG_CCE_LLRS) {
    occ->cce_llrs = (int)(data & BNG_CCE_LLRS_MASK);
  } else if (reg == BNG_REG_N_CCE) {
    occ->n_cce = (int)(data & BNG_N_CCE_MASK);
  } else if (reg >= BNG_REG_SIZE(0) && reg < BNG_REG_SIZE(SCAN_SIZES) && reg % 4 == 0) {
    occ->sizes[(reg - BNG_REG_SIZE(0)) / 4] = (int)(data & BNG_SIZE_MASK);
  } else if (reg == BNG_REG_SCAN_AL_MASK) {
    occ->al_mask = (int)(data & BNG_SCAN_AL_MASK_MASK);
  } else if (reg == BNG_REG_SCAN_SIZE_MASK) {
    occ->size_mask = (int)(data & BNG_SCAN_SIZE_MASK_MASK);
  } else if (reg == BNG_REG_SCAN_THRESHOLD) {
    occ->threshold = (int)(data & BNG_SCAN_THRESHOLD_MASK);
  } else if (reg == BNG_REG_SCAN_START) {
    occ->start = (int)(data & BNG_SCAN_POS_MASK);
  } else if (reg >= BNG_REG_RNTI(0) && reg < BNG_REG_RNTI(BNG_NUM_RNTI) && reg % 4 == 0) {
    return;
  } else if (reg >= BNG_REG_CAND(0) && reg < BNG_REG_CAND(BNG_NUM_CAND) && reg % 4 == 0) {
    return;
  } else {
    scan_fail("bng_occ_scan_set_reg", "not a register of the occasion set", offset);
  }
}

void bng_occ_scan_set_llr(void *handle, int i, int stream_llr) {
  scan_occ_t *occ = as_occ(handle, "bng_occ_scan_set_llr");
  check_index("bng_occ_scan_set_llr", i, SCAN_STORE);
  if (stream_llr < -128 || stream_llr > 127) scan_fail("bng_occ_scan_set_llr", "not an 8-bit LLR", stream_llr);
  if (stream_llr > SCAN_STORE_MAX) stream_llr = SCAN_STORE_MAX;
  if (stream_llr < -SCAN_STORE_MAX) stream_llr = -SCAN_STORE_MAX;
  occ->store[i] = (int8_t)stream_llr;
  occ->ran = 0;
}

void bng_occ_scan_set_fill_len(void *handle, int llrs) {
  scan_occ_t *occ = as_occ(handle, "bng_occ_scan_set_fill_len");
  check_index("bng_occ_scan_set_fill_len", llrs, SCAN_STORE + 1);
  occ->fill_len = llrs;
  occ->ran = 0;
}

void bng_occ_scan_set_number(void *handle, int occasion) {
  scan_occ_t *occ = as_occ(handle, "bng_occ_scan_set_number");
  occ->number = occasion & 0xFFFF;
  occ->ran = 0;
}

void bng_occ_scan_set_flags(void *handle, int flags) {
  scan_occ_t *occ = as_occ(handle, "bng_occ_scan_set_flags");
  if (flags & ~(int)(BNG_END_CANCELLED | BNG_END_REUSED))
    scan_fail("bng_occ_scan_set_flags", "flag not set by the caller", flags);
  occ->flags = flags;
  occ->ran = 0;
}

// ----------------------------------------------------------------------------
// Enumeration
// ----------------------------------------------------------------------------

static int pos_pack(int al_log2, int first_cce, int size) {
  return (int)(bng_put((uint32_t)size, BNG_SCAN_POS_SIZE_MASK, BNG_SCAN_POS_SIZE_SHIFT) |
               bng_put((uint32_t)first_cce, BNG_SCAN_POS_CCE_MASK, BNG_SCAN_POS_CCE_SHIFT) |
               bng_put((uint32_t)al_log2, BNG_SCAN_POS_AL_MASK, BNG_SCAN_POS_AL_SHIFT));
}

static int pos_al(int pos) { return (int)bng_get((uint32_t)pos, BNG_SCAN_POS_AL_MASK, BNG_SCAN_POS_AL_SHIFT); }
static int pos_cce(int pos) { return (int)bng_get((uint32_t)pos, BNG_SCAN_POS_CCE_MASK, BNG_SCAN_POS_CCE_SHIFT); }
static int pos_size(int pos) { return (int)bng_get((uint32_t)pos, BNG_SCAN_POS_SIZE_MASK, BNG_SCAN_POS_SIZE_SHIFT); }

// AL log2 values above 4 name no AL and sort before AL 16, so a start there
// begins at the first position.
int bng_occ_scan_order(int pos) {
  return ((int)BNG_AL_LOG2_MAX - pos_al(pos)) * 1024 + pos_cce(pos) * 4 + pos_size(pos);
}

static void enumerate(scan_occ_t *occ) {
  int start_key = bng_occ_scan_order(occ->start);
  occ->positions = 0;
  for (int al_log2 = (int)BNG_AL_LOG2_MAX; al_log2 >= 0; al_log2--) {
    int al = 1 << al_log2;
    if (!(occ->al_mask >> al_log2 & 1)) continue;
    for (int cce = 0; cce + al <= occ->n_cce; cce += al) {
      for (int s = 0; s < SCAN_SIZES; s++) {
        if (!(occ->size_mask >> s & 1)) continue;
        int pos = pos_pack(al_log2, cce, s);
        if (bng_occ_scan_order(pos) < start_key) continue;
        if (occ->positions >= SCAN_POSITIONS_MAX) scan_fail("bng_occ_scan_run", "too many positions", occ->positions);
        occ->position[occ->positions++] = pos;
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Decode
// ----------------------------------------------------------------------------

static void decode_job(scan_occ_t *occ, scan_job_t *job) {
  void *code = bng_dpi_job_empty(job->a, job->e);
  if (!code) scan_fail("bng_occ_scan_run", "the job-level model refused a valid job", job->position);

  int start = job->first_cce * occ->cce_llrs;
  for (int k = 0; k < job->e; k++) bng_dpi_job_set_store_llr(code, k, occ->store[start + k]);
  bng_dpi_job_recover(code);

  void *dec = bng_dpi_decode(code, 0, 0, 0, 0, 0, 1);
  job->early = bng_dpi_dec_early(dec) != 0;
  job->unflagged = bng_dpi_dec_detected(dec) != 0;
  if (job->unflagged) {
    job->margin = bng_dpi_dec_margin(dec);
    job->rnti = bng_dpi_dec_rnti(dec) & 0xFFFF;
    job->detected = job->margin >= occ->threshold;
  }

  if (job->detected) {
    uint32_t *word = job->word;
    word[BNG_REC_W_HEADER] = bng_put(BNG_REC_TYPE_SCAN_DET, BNG_REC_TYPE_MASK, BNG_REC_TYPE_SHIFT) |
                             bng_put((uint32_t)occ->number, BNG_REC_OCCASION_MASK, BNG_REC_OCCASION_SHIFT);
    word[BNG_DET_W_JOB] = bng_put((uint32_t)job->decode, BNG_DET_SCAN_JOB_MASK, BNG_DET_SCAN_JOB_SHIFT) |
                          bng_put((uint32_t)job->al_log2, BNG_DET_AL_MASK, BNG_DET_AL_SHIFT) |
                          bng_put((uint32_t)job->first_cce, BNG_DET_CCE_MASK, BNG_DET_CCE_SHIFT) |
                          bng_put((uint32_t)job->size, BNG_DET_SIZE_IDX_MASK, BNG_DET_SIZE_IDX_SHIFT);
    word[BNG_DET_W_SIZE] = bng_put((uint32_t)job->a, BNG_DET_A_MASK, BNG_DET_A_SHIFT);
    word[BNG_DET_W_RNTI] = bng_put((uint32_t)job->rnti, BNG_DET_RNTI_MASK, BNG_DET_RNTI_SHIFT) |
                           bng_put((uint32_t)job->margin, BNG_DET_MARGIN_MASK, BNG_DET_MARGIN_SHIFT);
    for (int i = 0; i < job->a; i++) {
      if (bng_dpi_dec_payload_bit(dec, i)) word[BNG_DET_W_PAYLOAD + i / 32] |= 1u << (i % 32);
    }
  }

  bng_dpi_dec_free(dec);
  bng_dpi_job_free(code);
}

int bng_occ_scan_run(void *handle) {
  scan_occ_t *occ = as_occ(handle, "bng_occ_scan_run");
  int cancelled = (occ->flags & (int)BNG_END_CANCELLED) != 0;
  int decodes = 0;
  int early = 0;
  int invalid = 0;
  int short_fill = 0;

  occ->jobs = 0;
  memset(occ->job, 0, sizeof(occ->job));
  memset(occ->end, 0, sizeof(occ->end));
  enumerate(occ);

  // Positions in order until the 96th decode. Invalid positions are passed
  // over and do not count towards the limit.
  while (!cancelled && occ->jobs < occ->positions && decodes < (int)BNG_SCAN_JOBS) {
    scan_job_t *job = &occ->job[occ->jobs++];
    int pos = occ->position[occ->jobs - 1];
    job->position = pos;
    job->al_log2 = pos_al(pos);
    job->first_cce = pos_cce(pos);
    job->size = pos_size(pos);
    job->a = occ->sizes[job->size];
    job->e = (1 << job->al_log2) * occ->cce_llrs;
    job->decode = -1;

    if (job->e < job->a + (int)BNG_CRC_LEN) job->invalid |= BNG_OCC_SCAN_SHORT_CODE;
    if ((job->first_cce + (1 << job->al_log2)) * occ->cce_llrs > occ->fill_len)
      job->invalid |= BNG_OCC_SCAN_SHORT_FILL;
    if (job->invalid) {
      invalid++;
      if (job->invalid == BNG_OCC_SCAN_SHORT_FILL) short_fill = 1;
      continue;
    }
    job->decode = decodes++;
    decode_job(occ, job);
    early += job->early;
  }

  // End record. The first position not searched is the first of the order
  // when none remains.
  int skipped = occ->positions - occ->jobs;
  int flags = occ->flags;
  if (short_fill) flags |= (int)BNG_END_SHORT_FILL;
  if (!cancelled && skipped > 0) flags |= (int)BNG_END_SCAN_LIMIT;
  uint32_t next = skipped > 0 ? (uint32_t)occ->position[occ->jobs] : SCAN_FIRST_POSITION;

  occ->end[BNG_REC_W_HEADER] = bng_put(BNG_REC_TYPE_END, BNG_REC_TYPE_MASK, BNG_REC_TYPE_SHIFT) |
                               bng_put((uint32_t)occ->number, BNG_REC_OCCASION_MASK, BNG_REC_OCCASION_SHIFT);
  occ->end[BNG_END_W_COUNTS] = bng_put((uint32_t)decodes, BNG_END_DECODES_MASK, BNG_END_DECODES_SHIFT) |
                               bng_put((uint32_t)early, BNG_END_EARLY_MASK, BNG_END_EARLY_SHIFT) |
                               bng_put((uint32_t)flags, BNG_END_FLAGS_MASK, BNG_END_FLAGS_SHIFT);
  occ->end[BNG_END_W_SCAN_SKIPPED] = (uint32_t)skipped;
  occ->end[BNG_END_W_SCAN_NEXT] = next;
  occ->end[BNG_END_W_SCAN_INVALID] = (uint32_t)invalid;

  occ->ran = 1;
  return occ->jobs;
}

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------

int bng_occ_scan_positions(void *occ) { return ran_occ(occ, "bng_occ_scan_positions")->positions; }

int bng_occ_scan_position(void *handle, int i) {
  scan_occ_t *occ = ran_occ(handle, "bng_occ_scan_position");
  check_index("bng_occ_scan_position", i, occ->positions);
  return occ->position[i];
}

int bng_occ_scan_jobs(void *occ) { return ran_occ(occ, "bng_occ_scan_jobs")->jobs; }
int bng_occ_scan_job_invalid(void *occ, int j) { return job_at(occ, j, "bng_occ_scan_job_invalid")->invalid; }
int bng_occ_scan_job_early(void *occ, int j) { return job_at(occ, j, "bng_occ_scan_job_early")->early; }
int bng_occ_scan_job_unflagged(void *occ, int j) { return job_at(occ, j, "bng_occ_scan_job_unflagged")->unflagged; }
int bng_occ_scan_job_margin(void *occ, int j) { return job_at(occ, j, "bng_occ_scan_job_margin")->margin; }
int bng_occ_scan_job_rnti(void *occ, int j) { return job_at(occ, j, "bng_occ_scan_job_rnti")->rnti; }
int bng_occ_scan_job_detected(void *occ, int j) { return job_at(occ, j, "bng_occ_scan_job_detected")->detected; }
int bng_occ_scan_job_decode(void *occ, int j) { return job_at(occ, j, "bng_occ_scan_job_decode")->decode; }

int bng_occ_scan_job_word(void *occ, int j, int w) {
  scan_job_t *job = job_at(occ, j, "bng_occ_scan_job_word");
  check_index("bng_occ_scan_job_word", w, SCAN_WORDS);
  if (!job->detected) scan_fail("bng_occ_scan_job_word", "job has no detection", j);
  return (int)job->word[w];
}

int bng_occ_scan_end_word(void *handle, int w) {
  scan_occ_t *occ = ran_occ(handle, "bng_occ_scan_end_word");
  check_index("bng_occ_scan_end_word", w, SCAN_WORDS);
  return (int)occ->end[w];
}
