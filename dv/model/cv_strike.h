#ifndef CV_STRIKE_H
#define CV_STRIKE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* WATCHDOG STRIKE PREDICTION
   Cycles are the scoreboard's absolute cycles, which are common cycles inside the block. */
#define CV_STRIKE_EXACT_SLACK 0
#define CV_STRIKE_EVENT_WINDOW 16      /* ODD_VOTE from the vote cycle, RSP_LOW from the refused beat */
#define CV_STRIKE_QUEUED_WINDOW 65536  /* an odd vote behind an older beat of its channel */
#define CV_STRIKE_STATE_WINDOW 64      /* STATE_ODD from the last answer of the voted word */
#define CV_STRIKE_STEP_BEFORE 16       /* STEP around the step limit as the testbench counts it */
#define CV_STRIKE_STEP_AFTER 64
#define CV_STRIKE_RECORD_DELAY 96      /* a record waits this long for a late prediction */

typedef struct cv_strike cv_strike_t;

cv_strike_t *cv_strike_new(void);
void cv_strike_free(cv_strike_t *strike);

/* Either reset: the lanes stop, WDT_TIMEOUT is back at its reset value, holds end, and every
   prediction still open is dropped. */
void cv_strike_reset(cv_strike_t *strike, int64_t cycle);
/* APB write completed in cycle, as the register file took it */
void cv_strike_apb_write(cv_strike_t *strike, int64_t cycle, unsigned addr, uint32_t wdata, int slverr);

/* Running time: the restart R of the lanes and the common cycle in which halt rises */
void cv_strike_restart(cv_strike_t *strike, int64_t restart);
void cv_strike_halt(cv_strike_t *strike, int64_t c);
/* The ladder retires a lane, which is out of the vote mask from cycle on */
void cv_strike_retire(cv_strike_t *strike, int lane, int64_t cycle);
/* The full-reset request halts the lanes: strikes from cycle on may or may not be posted */
void cv_strike_stopped(cv_strike_t *strike, int64_t cycle);

/* Re-aligned heartbeats of common cycle c, called once per cycle in order */
void cv_strike_heartbeat(cv_strike_t *strike, int64_t c, unsigned mask, const uint32_t heartbeat[3]);

/* A strike the model expects in a cycle of [lo, hi]. A pending prediction waits for
   cv_strike_sequence_end, which makes it required in a checkpoint and optional in a rollback. */
void cv_strike_expect(cv_strike_t *strike, int lane, unsigned cause, int64_t lo, int64_t hi, int optional,
                      const char *label);
void cv_strike_expect_pending(cv_strike_t *strike, int lane, unsigned cause, int64_t lo, int64_t hi,
                              const char *label);
void cv_strike_sequence_end(cv_strike_t *strike, int rollback);

/* A lane under an upset the model cannot follow: its ODD_VOTE and RSP_LOW strikes from cycle to
   the end of the first recovery after it are neither required nor refused. */
void cv_strike_excuse(cv_strike_t *strike, int lane, int64_t cycle);
void cv_strike_excuse_monitor(cv_strike_t *strike, int lane, int64_t cycle);

/* STRIKE record of the design in cycle */
void cv_strike_record(cv_strike_t *strike, int lane, unsigned cause, int64_t cycle);

/* Judges what can be judged at cycle now, and everything at the end */
void cv_strike_settle(cv_strike_t *strike, int64_t now);
void cv_strike_finish(cv_strike_t *strike, int64_t now);

const char *cv_strike_next_error(cv_strike_t *strike);
uint64_t cv_strike_errors(const cv_strike_t *strike);
uint64_t cv_strike_checks(const cv_strike_t *strike);
/* records, predictions matched, predictions optional or excused, predictions left unjudged */
void cv_strike_counts(const cv_strike_t *strike, uint64_t counts[6]);

/* The reference model predicts odd votes and refused responses into strike */
struct cv_ref;
void cv_ref_strike_attach(struct cv_ref *ref, cv_strike_t *strike);

#ifdef __cplusplus
}
#endif

#endif
