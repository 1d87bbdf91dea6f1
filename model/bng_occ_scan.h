// ============================================================================
// bng_occ_scan.h : occasion-level model of the scan build
// ============================================================================

#ifndef BNG_OCC_SCAN_H
#define BNG_OCC_SCAN_H

#ifdef __cplusplus
extern "C" {
#endif

// Reasons a position is invalid, returned by bng_occ_scan_job_invalid
#define BNG_OCC_SCAN_SHORT_CODE 0x2
#define BNG_OCC_SCAN_SHORT_FILL 0x4

// ----------------------------------------------------------------------------
// Set-up
// ----------------------------------------------------------------------------

void *bng_occ_scan_new(void);
void  bng_occ_scan_free(void *occ);

// The shadowed register set as copied at GO, by APB byte offset. RNTI and
// CAND writes are taken and ignored, because the scan decode uses neither.
void bng_occ_scan_set_reg(void *occ, int offset, int value);

void bng_occ_scan_set_llr(void *occ, int i, int stream_llr);
void bng_occ_scan_set_fill_len(void *occ, int llrs);
void bng_occ_scan_set_number(void *occ, int occasion);

// CANCELLED and REUSED only. The model adds SHORT_FILL and SCAN_LIMIT.
void bng_occ_scan_set_flags(void *occ, int flags);

// Enumerate from SCAN_START, validate and decode up to the 96th decode.
// Returns the number of positions searched, valid or invalid.
int bng_occ_scan_run(void *occ);

// ----------------------------------------------------------------------------
// Positions
// ----------------------------------------------------------------------------

// Every position from SCAN_START to the end of the order, as scan_pos_t.
// The first bng_occ_scan_jobs of them are searched.
int bng_occ_scan_positions(void *occ);
int bng_occ_scan_position(void *occ, int i);

// Position key in search order (AL 16 first, then CCE, then size index)
int bng_occ_scan_order(int position);

// ----------------------------------------------------------------------------
// Positions searched, in search order
// ----------------------------------------------------------------------------

int bng_occ_scan_jobs(void *occ);

// Decodes issued before this one (the record's job index), -1 when invalid
int bng_occ_scan_job_decode(void *occ, int j);
int bng_occ_scan_job_invalid(void *occ, int j);
int bng_occ_scan_job_early(void *occ, int j);

// An unflagged path was left, so a margin and a residue RNTI exist
int bng_occ_scan_job_unflagged(void *occ, int j);
int bng_occ_scan_job_margin(void *occ, int j);
int bng_occ_scan_job_rnti(void *occ, int j);

// Reported: unflagged and margin at or above SCAN_THRESHOLD
int bng_occ_scan_job_detected(void *occ, int j);

// Predicted detection record word w of job j, with the core bit 0
int bng_occ_scan_job_word(void *occ, int j, int w);

// ----------------------------------------------------------------------------
// End record
// ----------------------------------------------------------------------------

int bng_occ_scan_end_word(void *occ, int w);

#ifdef __cplusplus
}
#endif

#endif
