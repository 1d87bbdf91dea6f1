// ============================================================================
// bng_dpi.h : DPI entry points of the reference model
// ============================================================================

#ifndef BNG_DPI_H
#define BNG_DPI_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Job flags
#define BNG_JOB_NOISELESS  0x1
#define BNG_JOB_NOISE_ONLY 0x2
#define BNG_JOB_SATURATED  0x4

// Rate-matching modes
#define BNG_MODE_REPETITION 0
#define BNG_MODE_PUNCTURING 1
#define BNG_MODE_SHORTENING 2

// ----------------------------------------------------------------------------
// Job
// ----------------------------------------------------------------------------

// The job is frame 0 of the vector stream of seed. Returns NULL when A, E or
// K does not give a valid job.
void *bng_dpi_job_new(int a, int e, int rnti, int seed, double snr_db, int flags);
void  bng_dpi_job_free(void *job);

int bng_dpi_job_n_log2(void *job);
int bng_dpi_job_k(void *job);
int bng_dpi_job_mode(void *job);

int bng_dpi_job_stream_llr(void *job, int i);
int bng_dpi_job_store_llr(void *job, int i);
int bng_dpi_job_chan_llr(void *job, int i);
int bng_dpi_job_frozen(void *job, int i);
int bng_dpi_job_payload_bit(void *job, int i);

// Jobs whose stored LLRs come from the testbench
void *bng_dpi_job_empty(int a, int e);
void  bng_dpi_job_set_store_llr(void *job, int i, int v);
void  bng_dpi_job_recover(void *job);

// Added to the contract
int bng_dpi_job_a(void *job);
int bng_dpi_job_e(void *job);

// ----------------------------------------------------------------------------
// Fixed-point decode
// ----------------------------------------------------------------------------

// rnti_valid_mask bit r enables rnti<r>. build_scan selects the scan build.
void *bng_dpi_decode(void *job, int rnti_valid_mask, int rnti0, int rnti1, int rnti2,
                     int rnti3, int build_scan);
void  bng_dpi_dec_free(void *dec);

// Without a detection the chosen slot and RNTI slot read -1, and reading a
// payload bit aborts. The scan build reports the recovered RNTI, an RNTI slot
// of -1, and a detection whenever an unflagged path is left, so the margin
// threshold is applied by the caller.
int bng_dpi_dec_detected(void *dec);
int bng_dpi_dec_early(void *dec);
int bng_dpi_dec_rnti_slot(void *dec);
int bng_dpi_dec_rnti(void *dec);
int bng_dpi_dec_margin(void *dec);
int bng_dpi_dec_payload_bit(void *dec, int i);
int bng_dpi_dec_chosen_slot(void *dec);

// Selection trace, after renormalization. An early-terminated decode also
// traces the rounds its walk would have made after the end, up to
// bng_dpi_dec_walk_rounds, which equals bng_dpi_dec_rounds otherwise.
int bng_dpi_dec_rounds(void *dec);
int bng_dpi_dec_walk_rounds(void *dec);
int bng_dpi_dec_round_metric(void *dec, int r, int slot);
int bng_dpi_dec_round_parent(void *dec, int r, int slot);
int bng_dpi_dec_round_choice(void *dec, int r, int slot);
int bng_dpi_dec_round_active(void *dec, int r);

// Final list state, slot < bng_dpi_dec_final_active and j < bng_dpi_dec_decided
int bng_dpi_dec_final_active(void *dec);
int bng_dpi_dec_decided(void *dec);
int bng_dpi_dec_final_metric(void *dec, int slot);
int bng_dpi_dec_final_flag(void *dec, int slot);
int bng_dpi_dec_final_mask(void *dec, int slot);
int bng_dpi_dec_final_ubit(void *dec, int slot, int j);

// Cost counts
int bng_dpi_dec_node_steps(void *dec);
int bng_dpi_dec_step_cycles(void *dec);
int bng_dpi_dec_leaves(void *dec);

// Leaves of one kind: 0 RATE0, 1 single bit, 2 REP, 3 RATE1, 4 SPC
int bng_dpi_dec_leaves_kind(void *dec, int kind);
int bng_dpi_dec_leaf_size_max(void *dec, int kind);

// CRC bits where u and x differ on slot 0, the best path, at the end of
// their leaf
int bng_dpi_dec_crc_bits_ux(void *dec);

// ----------------------------------------------------------------------------
// Frame counts
// ----------------------------------------------------------------------------

// Counts of decode outcomes given by the caller, added by the model's own
// counting of the statistics runs. Payload bit i is bit i % 32 of word
// i / 32 of sent and seen, and bits at and above A are ignored.
void *bng_dpi_counts_new(void);
void  bng_dpi_counts_free(void *counts);
void  bng_dpi_counts_add(void *counts, int a, int noise_only, int rnti_tx, const uint32_t *sent, int detected,
                         int early, int rnti, const uint32_t *seen);

int bng_dpi_counts_frames(void *counts);
int bng_dpi_counts_block_errors(void *counts);
int bng_dpi_counts_false_detections(void *counts);
int bng_dpi_counts_detections(void *counts);
int bng_dpi_counts_early_ends(void *counts);

#ifdef __cplusplus
}
#endif

#endif
