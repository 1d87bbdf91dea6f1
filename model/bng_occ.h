// ============================================================================
// bng_occ.h : occasion-level model of the blind search
// ============================================================================

#ifndef BNG_OCC_H
#define BNG_OCC_H

#ifdef __cplusplus
extern "C" {
#endif

// Job flag of bng_dpi_job_new: the CRC bit decided last is inverted, so a
// noiseless frame fails only at the last leaf of the fast-leaf decoder
#define BNG_JOB_LATE_CRC 0x8

// Reasons a job is invalid, returned by bng_occ_job_invalid
#define BNG_OCC_OUTSIDE    0x1
#define BNG_OCC_SHORT_CODE 0x2
#define BNG_OCC_SHORT_FILL 0x4

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------

// Only the ue build is modelled, and build_scan = 1 aborts.
void *bng_occ_new(int build_scan);
void  bng_occ_free(void *occ);

// The shadowed register set as copied at GO, one register per call, by APB
// byte offset. Writes to registers outside the occasion set abort.
void bng_occ_set_reg(void *occ, int offset, int value);

// Buffer contents: 8-bit stream LLR i (saturated here as ingress does) and
// the accepted length of the fill
void bng_occ_set_llr(void *occ, int i, int stream_llr);
void bng_occ_set_fill_len(void *occ, int llrs);

// Occasion number and the end-record flags the caller knows (CANCELLED,
// ABANDONED, ABORTED, REUSED). The model adds SHORT_FILL itself.
void bng_occ_set_number(void *occ, int occasion);
void bng_occ_set_flags(void *occ, int flags);

// Enumerate, merge, validate and decode. Returns the number of jobs.
int bng_occ_run(void *occ);

// ----------------------------------------------------------------------------
// Jobs, in issue order (AL down, candidate, size index)
// ----------------------------------------------------------------------------

int bng_occ_jobs(void *occ);
int bng_occ_job_cand(void *occ, int j);
int bng_occ_job_size(void *occ, int j);
int bng_occ_job_merged(void *occ, int j, int half);  // half 0: cands 0-31, 1: 32-47
int bng_occ_job_invalid(void *occ, int j);
int bng_occ_job_detected(void *occ, int j);
int bng_occ_job_early(void *occ, int j);
int bng_occ_job_rounds(void *occ, int j);  // selection rounds of the decode

// Place of job j in the order of (candidate, size) pairs before merging, as
// the pair of its lowest and of its highest candidate. Core 0 reaches a job
// at its first pair and core 1 at its last.
int bng_occ_pairs(void *occ);
int bng_occ_job_first_pair(void *occ, int j);
int bng_occ_job_last_pair(void *occ, int j);

// Predicted detection record word w of job j, with the core bit 0
int bng_occ_job_word(void *occ, int j, int w);

// Candidates with a nonzero size mask, half as for bng_occ_job_merged
int bng_occ_used(void *occ, int half);

// ----------------------------------------------------------------------------
// End record
// ----------------------------------------------------------------------------

// Word w of the end record of the occasion run to completion, or of a
// cancelled occasion when the caller's flags hold CANCELLED
int bng_occ_end_word(void *occ, int w);

#ifdef __cplusplus
}
#endif

#endif
