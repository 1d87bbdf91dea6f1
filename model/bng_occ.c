// ============================================================================
// bng_occ.c : occasion-level model of the blind search
// ============================================================================

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../sw/bng_regs.h"
#include "bng_dpi.h"
#include "bng_occ.h"

#define OCC_CANDS    48
#define OCC_SIZES    4
#define OCC_RNTIS    4
#define OCC_JOBS     (OCC_CANDS * OCC_SIZES)
#define OCC_STORE    16384
#define OCC_STORE_MAX 31
#define OCC_WORDS    16

typedef struct {
  int cand;
  int size;
  int al_log2;
  int first_cce;
  int a;
  int e;
  int first_pair;
  int last_pair;
  uint64_t merged;
  int invalid;
  int detected;
  int early;
  int rounds;
  uint32_t word[OCC_WORDS];
} occ_job_t;

typedef struct {

  // Shadowed registers
  int cce_llrs;
  int n_cce;
  int sizes[OCC_SIZES];
  uint32_t rntis[OCC_RNTIS];
  uint32_t cands[OCC_CANDS];

  int8_t store[OCC_STORE];
  int fill_len;
  int number;
  int flags;

  int ran;
  int pairs;
  int jobs;
  occ_job_t job[OCC_JOBS];
  uint64_t used;
  uint32_t end[OCC_WORDS];
} occ_t;

static void occ_fail(const char *where, const char *what, int value) {
  fprintf(stderr, "bng_occ: %s: %s (%d)\n", where, what, value);
  abort();
}

static occ_t *as_occ(void *handle, const char *where) {
  if (!handle) occ_fail(where, "null occasion handle", 0);
  return (occ_t *)handle;
}

static void check_index(const char *where, int value, int limit) {
  if (value < 0 || value >= limit) occ_fail(where, "index out of range", value);
}

static occ_job_t *job_at(void *handle, int j, const char *where) {
  occ_t *occ = as_occ(handle, where);
  if (!occ->ran) occ_fail(where, "bng_occ_run has not been called", 0);
  check_index(where, j, occ->jobs);
  return &occ->job[j];
}

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------

void *bng_occ_new(int build_scan) {
  if (build_scan) occ_fail("bng_occ_new", "the scan build is not modelled", build_scan);
  occ_t *occ = (occ_t *)calloc(1, sizeof(occ_t));
  if (!occ) occ_fail("bng_occ_new", "out of memory", 0);
  occ->cce_llrs = (int)BNG_RESET_CCE_LLRS;
  for (int s = 0; s < OCC_SIZES; s++) occ->sizes[s] = (int)BNG_RESET_SIZE;
  return occ;
}

void bng_occ_free(void *occ) { free(occ); }

void bng_occ_set_reg(void *handle, int offset, int value) {
  occ_t *occ = as_occ(handle, "bng_occ_set_reg");
  uint32_t reg = (uint32_t)offset;
  uint32_t data = (uint32_t)value;
  occ->ran = 0;

  if (reg == BNG_REG_CCE_LLRS) {
    occ->cce_llrs = (int)(data & BNG_CCE_LLRS_MASK);
  } else if (reg == BNG_REG_N_CCE) {
    occ->n_cce = (int)(data & BNG_N_CCE_MASK);
  } else if (reg >= BNG_REG_SIZE(0) && reg < BNG_REG_SIZE(OCC_SIZES) && reg % 4 == 0) {
    occ->sizes[(reg - BNG_REG_SIZE(0)) / 4] = (int)(data & BNG_SIZE_MASK);
  } else if (reg >= BNG_REG_RNTI(0) && reg < BNG_REG_RNTI(OCC_RNTIS) && reg % 4 == 0) {
    occ->rntis[(reg - BNG_REG_RNTI(0)) / 4] = data & (BNG_RNTI_VALUE_MASK | BNG_RNTI_VALID);
  } else if (reg >= BNG_REG_CAND(0) && reg < BNG_REG_CAND(OCC_CANDS) && reg % 4 == 0) {
    occ->cands[(reg - BNG_REG_CAND(0)) / 4] =
        data & (BNG_CAND_CCE_MASK | BNG_CAND_AL_MASK | BNG_CAND_SIZES_MASK);
  } else {
    occ_fail("bng_occ_set_reg", "not a register of the occasion set", offset);
  }
}

void bng_occ_set_llr(void *handle, int i, int stream_llr) {
  occ_t *occ = as_occ(handle, "bng_occ_set_llr");
  check_index("bng_occ_set_llr", i, OCC_STORE);
  if (stream_llr < -128 || stream_llr > 127) occ_fail("bng_occ_set_llr", "not an 8-bit LLR", stream_llr);
  if (stream_llr > OCC_STORE_MAX) stream_llr = OCC_STORE_MAX;
  if (stream_llr < -OCC_STORE_MAX) stream_llr = -OCC_STORE_MAX;
  occ->store[i] = (int8_t)stream_llr;
  occ->ran = 0;
}

void bng_occ_set_fill_len(void *handle, int llrs) {
  occ_t *occ = as_occ(handle, "bng_occ_set_fill_len");
  check_index("bng_occ_set_fill_len", llrs, OCC_STORE + 1);
  occ->fill_len = llrs;
  occ->ran = 0;
}

void bng_occ_set_number(void *handle, int occasion) {
  occ_t *occ = as_occ(handle, "bng_occ_set_number");
  occ->number = occasion & 0xFFFF;
  occ->ran = 0;
}

void bng_occ_set_flags(void *handle, int flags) {
  occ_t *occ = as_occ(handle, "bng_occ_set_flags");
  if (flags & ~(int)(BNG_END_CANCELLED | BNG_END_ABANDONED | BNG_END_ABORTED | BNG_END_REUSED))
    occ_fail("bng_occ_set_flags", "flag not set by the caller", flags);
  occ->flags = flags;
  occ->ran = 0;
}

// ----------------------------------------------------------------------------
// Enumeration and decode
// ----------------------------------------------------------------------------

static int cand_cce(uint32_t cand) { return (int)bng_get(cand, BNG_CAND_CCE_MASK, BNG_CAND_CCE_SHIFT); }
static int cand_al(uint32_t cand) { return (int)bng_get(cand, BNG_CAND_AL_MASK, BNG_CAND_AL_SHIFT); }
static int cand_sizes(uint32_t cand) { return (int)bng_get(cand, BNG_CAND_SIZES_MASK, BNG_CAND_SIZES_SHIFT); }

static void decode_job(occ_t *occ, occ_job_t *job) {
  void *code = bng_dpi_job_empty(job->a, job->e);
  if (!code) occ_fail("bng_occ_run", "the job-level model refused a valid job", job->cand);

  int start = job->first_cce * occ->cce_llrs;
  for (int k = 0; k < job->e; k++) bng_dpi_job_set_store_llr(code, k, occ->store[start + k]);
  bng_dpi_job_recover(code);

  int valid_mask = 0;
  int value[OCC_RNTIS];
  for (int r = 0; r < OCC_RNTIS; r++) {
    if (occ->rntis[r] & BNG_RNTI_VALID) valid_mask |= 1 << r;
    value[r] = (int)(occ->rntis[r] & BNG_RNTI_VALUE_MASK);
  }
  void *dec = bng_dpi_decode(code, valid_mask, value[0], value[1], value[2], value[3], 0);

  job->early = bng_dpi_dec_early(dec) != 0;
  job->rounds = bng_dpi_dec_rounds(dec);
  job->detected = bng_dpi_dec_detected(dec) != 0;
  if (job->detected) {
    uint32_t *word = job->word;
    word[BNG_REC_W_HEADER] = bng_put(BNG_REC_TYPE_UE_DET, BNG_REC_TYPE_MASK, BNG_REC_TYPE_SHIFT) |
                             bng_put((uint32_t)occ->number, BNG_REC_OCCASION_MASK, BNG_REC_OCCASION_SHIFT);
    word[BNG_DET_W_JOB] = bng_put((uint32_t)job->cand, BNG_DET_CAND_MASK, BNG_DET_CAND_SHIFT) |
                          bng_put((uint32_t)job->al_log2, BNG_DET_AL_MASK, BNG_DET_AL_SHIFT) |
                          bng_put((uint32_t)job->first_cce, BNG_DET_CCE_MASK, BNG_DET_CCE_SHIFT) |
                          bng_put((uint32_t)job->size, BNG_DET_SIZE_IDX_MASK, BNG_DET_SIZE_IDX_SHIFT);
    word[BNG_DET_W_SIZE] = bng_put((uint32_t)job->a, BNG_DET_A_MASK, BNG_DET_A_SHIFT) |
                           bng_put((uint32_t)bng_dpi_dec_rnti_slot(dec), BNG_DET_RNTI_SLOT_MASK,
                                   BNG_DET_RNTI_SLOT_SHIFT);
    word[BNG_DET_W_RNTI] = bng_put((uint32_t)bng_dpi_dec_rnti(dec), BNG_DET_RNTI_MASK, BNG_DET_RNTI_SHIFT) |
                           bng_put((uint32_t)bng_dpi_dec_margin(dec), BNG_DET_MARGIN_MASK, BNG_DET_MARGIN_SHIFT);
    word[BNG_DET_W_MERGED_LO] = (uint32_t)job->merged;
    word[BNG_DET_W_MERGED_HI] = (uint32_t)(job->merged >> 32) & BNG_DET_MERGED_HI_MASK;
    for (int i = 0; i < job->a; i++) {
      if (bng_dpi_dec_payload_bit(dec, i)) word[BNG_DET_W_PAYLOAD + i / 32] |= 1u << (i % 32);
    }
  }

  bng_dpi_dec_free(dec);
  bng_dpi_job_free(code);
}

int bng_occ_run(void *handle) {
  occ_t *occ = as_occ(handle, "bng_occ_run");
  occ->jobs = 0;
  memset(occ->job, 0, sizeof(occ->job));
  memset(occ->end, 0, sizeof(occ->end));

  uint64_t used = 0;
  uint64_t invalid = 0;
  int short_fill = 0;
  int decodes = 0;
  int early = 0;
  int cancelled = (occ->flags & (int)BNG_END_CANCELLED) != 0;

  for (int c = 0; c < OCC_CANDS; c++) {
    if (cand_sizes(occ->cands[c])) used |= 1ull << c;
  }

  // Places of the pairs before merging
  int pair[OCC_CANDS][OCC_SIZES];
  occ->pairs = 0;
  for (int al_log2 = (int)BNG_AL_LOG2_MAX; al_log2 >= 0; al_log2--) {
    for (int c = 0; c < OCC_CANDS; c++) {
      if (cand_al(occ->cands[c]) != al_log2) continue;
      for (int s = 0; s < OCC_SIZES; s++) {
        pair[c][s] = (cand_sizes(occ->cands[c]) >> s & 1) ? occ->pairs++ : -1;
      }
    }
  }

  // Jobs by AL down, then candidate, then size index. Equal pairs merge
  // into the first of them.
  if (!cancelled) {
    uint8_t covered[OCC_CANDS][OCC_SIZES] = {{0}};
    for (int al_log2 = (int)BNG_AL_LOG2_MAX; al_log2 >= 0; al_log2--) {
      for (int c = 0; c < OCC_CANDS; c++) {
        uint32_t cand = occ->cands[c];
        if (cand_al(cand) != al_log2) continue;
        for (int s = 0; s < OCC_SIZES; s++) {
          if (!(cand_sizes(cand) >> s & 1) || covered[c][s]) continue;

          occ_job_t *job = &occ->job[occ->jobs++];
          job->cand = c;
          job->size = s;
          job->al_log2 = al_log2;
          job->first_cce = cand_cce(cand);
          job->a = occ->sizes[s];
          job->e = (1 << al_log2) * occ->cce_llrs;
          for (int other = c; other < OCC_CANDS; other++) {
            uint32_t peer = occ->cands[other];
            if (cand_al(peer) == al_log2 && cand_cce(peer) == job->first_cce && (cand_sizes(peer) >> s & 1)) {
              covered[other][s] = 1;
              job->merged |= 1ull << other;
              job->last_pair = pair[other][s];
            }
          }
          job->first_pair = pair[c][s];

          int last_cce = job->first_cce + (1 << al_log2);
          if (last_cce > occ->n_cce) job->invalid |= BNG_OCC_OUTSIDE;
          if (job->e < job->a + (int)BNG_CRC_LEN) job->invalid |= BNG_OCC_SHORT_CODE;
          if (last_cce * occ->cce_llrs > occ->fill_len) job->invalid |= BNG_OCC_SHORT_FILL;

          // A job outside the CORESET is a programming error whatever the
          // fill, so only jobs inside it raise SHORT_FILL.
          if (job->invalid) {
            invalid |= job->merged;
            if ((job->invalid & BNG_OCC_SHORT_FILL) && !(job->invalid & BNG_OCC_OUTSIDE)) short_fill = 1;
            continue;
          }
          decode_job(occ, job);
          decodes++;
          early += job->early;
        }
      }
    }
  }

  // End record
  uint64_t skipped = cancelled ? used : 0;
  int flags = occ->flags | (short_fill ? (int)BNG_END_SHORT_FILL : 0);
  occ->end[BNG_REC_W_HEADER] = bng_put(BNG_REC_TYPE_END, BNG_REC_TYPE_MASK, BNG_REC_TYPE_SHIFT) |
                               bng_put((uint32_t)occ->number, BNG_REC_OCCASION_MASK, BNG_REC_OCCASION_SHIFT);
  occ->end[BNG_END_W_COUNTS] = bng_put((uint32_t)decodes, BNG_END_DECODES_MASK, BNG_END_DECODES_SHIFT) |
                               bng_put((uint32_t)early, BNG_END_EARLY_MASK, BNG_END_EARLY_SHIFT) |
                               bng_put((uint32_t)flags, BNG_END_FLAGS_MASK, BNG_END_FLAGS_SHIFT);
  occ->end[BNG_END_W_SKIPPED_LO] = (uint32_t)skipped;
  occ->end[BNG_END_W_SKIPPED_HI] = (uint32_t)(skipped >> 32) & BNG_END_MASK_HI_MASK;
  occ->end[BNG_END_W_INVALID_LO] = (uint32_t)invalid;
  occ->end[BNG_END_W_INVALID_HI] = (uint32_t)(invalid >> 32) & BNG_END_MASK_HI_MASK;
  occ->used = used;

  occ->ran = 1;
  return occ->jobs;
}

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------

int bng_occ_jobs(void *handle) {
  occ_t *occ = as_occ(handle, "bng_occ_jobs");
  if (!occ->ran) occ_fail("bng_occ_jobs", "bng_occ_run has not been called", 0);
  return occ->jobs;
}

int bng_occ_job_cand(void *occ, int j) { return job_at(occ, j, "bng_occ_job_cand")->cand; }
int bng_occ_job_size(void *occ, int j) { return job_at(occ, j, "bng_occ_job_size")->size; }
int bng_occ_job_invalid(void *occ, int j) { return job_at(occ, j, "bng_occ_job_invalid")->invalid; }
int bng_occ_job_detected(void *occ, int j) { return job_at(occ, j, "bng_occ_job_detected")->detected; }
int bng_occ_job_early(void *occ, int j) { return job_at(occ, j, "bng_occ_job_early")->early; }

int bng_occ_job_rounds(void *occ, int j) { return job_at(occ, j, "bng_occ_job_rounds")->rounds; }
int bng_occ_job_first_pair(void *occ, int j) { return job_at(occ, j, "bng_occ_job_first_pair")->first_pair; }
int bng_occ_job_last_pair(void *occ, int j) { return job_at(occ, j, "bng_occ_job_last_pair")->last_pair; }

int bng_occ_pairs(void *handle) {
  occ_t *occ = as_occ(handle, "bng_occ_pairs");
  if (!occ->ran) occ_fail("bng_occ_pairs", "bng_occ_run has not been called", 0);
  return occ->pairs;
}

int bng_occ_job_merged(void *occ, int j, int half) {
  occ_job_t *job = job_at(occ, j, "bng_occ_job_merged");
  check_index("bng_occ_job_merged", half, 2);
  return (int)(uint32_t)(job->merged >> (32 * half));
}

int bng_occ_job_word(void *occ, int j, int w) {
  occ_job_t *job = job_at(occ, j, "bng_occ_job_word");
  check_index("bng_occ_job_word", w, OCC_WORDS);
  if (!job->detected) occ_fail("bng_occ_job_word", "job has no detection", j);
  return (int)job->word[w];
}

int bng_occ_used(void *handle, int half) {
  occ_t *occ = as_occ(handle, "bng_occ_used");
  if (!occ->ran) occ_fail("bng_occ_used", "bng_occ_run has not been called", 0);
  check_index("bng_occ_used", half, 2);
  return (int)(uint32_t)(occ->used >> (32 * half));
}

int bng_occ_end_word(void *handle, int w) {
  occ_t *occ = as_occ(handle, "bng_occ_end_word");
  if (!occ->ran) occ_fail("bng_occ_end_word", "bng_occ_run has not been called", 0);
  check_index("bng_occ_end_word", w, OCC_WORDS);
  return (int)occ->end[w];
}
