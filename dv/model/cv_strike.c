#include "cv_strike.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define LANES 3
#define NEVER INT64_MAX
#define EVENTS 16
#define EXCUSES 8
#define ERROR_RING 256
#define ERROR_TEXT 256
#define LABEL_TEXT 48
#define KEEP_RECORDS (CV_STRIKE_QUEUED_WINDOW + 4096)
#define WDT_TIMEOUT_RESET 0x10000u
#define REG_WDT_TIMEOUT 0x0c8u
#define REG_INJECT_CTRL 0x144u
#define REG_INJECT_BITS 0x150u
#define INJECT_KIND_HEARTBEAT 5u
#define CAUSE_ODD_VOTE 1u
#define CAUSE_HEARTBEAT 2u
#define CAUSE_TIMEOUT 3u
#define CAUSE_RSP_LOW 5u
#define CAUSE_STATE_ODD 6u
#define BOUNDARY 1   /* cycles either side of a restart, halt or mask change */
#define HOLD_EDGE 2  /* cycles either side of the start and end of a heartbeat hold */

/* STRUCTURES */

typedef struct {
  int lane;
  unsigned cause;
  int64_t lo;
  int64_t hi;
  int optional;
  int pending;
  int judged;
  char label[LABEL_TEXT];
} expect_t;

typedef struct {
  int lane;
  unsigned cause;
  int64_t cycle;
  int judged;
} record_t;

typedef struct {
  int64_t cycle;
  int run; /* 1 restart, 0 halt or reset */
} run_event_t;

typedef struct {
  int lane;
  int monitor;  /* the upset sat in the lane's inbound monitor delay */
  int64_t from;
  int64_t until;
} excuse_t;

struct cv_strike {
  expect_t *expect;
  size_t expect_count;
  size_t expect_cap;
  record_t *record;
  size_t record_first;
  size_t record_count;
  size_t record_cap;

  run_event_t event[EVENTS];
  int event_count;
  excuse_t excuse[EXCUSES];
  int excuse_count;

  uint32_t timeout_reg;
  uint32_t inject_bits;

  /* heartbeat state of the last processed common cycle */
  int64_t processed;
  int prev_valid;
  uint32_t prev[LANES];
  uint64_t count[LANES];
  uint32_t limit[LANES];
  int fired[LANES];
  int from_stop[LANES];
  unsigned last_mask;
  unsigned old_mask;          /* vote mask before its last change */
  int64_t mask_changed;

  int hold_lane;
  int64_t hold_fire;
  int64_t hold_end;
  uint32_t hold_value;

  int64_t retired_at[LANES];
  int64_t stopped_at;

  char errors[ERROR_RING][ERROR_TEXT];
  unsigned error_head;
  unsigned error_tail;
  uint64_t error_count;
  uint64_t check_count;
  uint64_t records_seen;
  uint64_t matched;
  uint64_t waived;
  uint64_t unjudged;
  uint64_t explained;
  uint64_t excused;
};

static const char *cause_name(unsigned cause) {
  static const char *names[] = {"none", "ODD_VOTE", "HEARTBEAT", "TIMEOUT", "STEP", "RSP_LOW", "STATE_ODD"};
  return cause < 7 ? names[cause] : "unknown";
}

static void fail(cv_strike_t *strike, const char *format, ...) {
  va_list args;
  strike->error_count++;
  if (strike->error_head - strike->error_tail >= ERROR_RING) {
    return;
  }
  va_start(args, format);
  vsnprintf(strike->errors[strike->error_head % ERROR_RING], ERROR_TEXT, format, args);
  va_end(args);
  strike->error_head++;
}

/* LIFECYCLE */

cv_strike_t *cv_strike_new(void) {
  cv_strike_t *strike = (cv_strike_t *)calloc(1, sizeof(*strike));
  strike->hold_lane = -1;
  cv_strike_reset(strike, 0);
  return strike;
}

void cv_strike_free(cv_strike_t *strike) {
  if (!strike) {
    return;
  }
  free(strike->expect);
  free(strike->record);
  free(strike);
}

static void add_event(cv_strike_t *strike, int64_t cycle, int run) {
  int at = strike->event_count;
  if (at == EVENTS) {
    memmove(strike->event, strike->event + 1, (EVENTS - 1) * sizeof(run_event_t));
    at = EVENTS - 1;
  }
  /* events come at most a few cycles late, so they are kept in cycle order */
  while (at > 0 && strike->event[at - 1].cycle > cycle) {
    strike->event[at] = strike->event[at - 1];
    at--;
  }
  strike->event[at].cycle = cycle;
  strike->event[at].run = run;
  if (strike->event_count < EVENTS) {
    strike->event_count++;
  }
}

void cv_strike_reset(cv_strike_t *strike, int64_t cycle) {
  for (size_t i = 0; i < strike->expect_count; i++) {
    if (!strike->expect[i].judged && strike->expect[i].hi >= cycle) {
      strike->expect[i].optional = 1;
      strike->expect[i].pending = 0;
    }
  }
  strike->event_count = 0;
  add_event(strike, cycle, 0);
  strike->excuse_count = 0;
  strike->timeout_reg = WDT_TIMEOUT_RESET;
  strike->hold_lane = -1;
  strike->prev_valid = 0;
  for (int lane = 0; lane < LANES; lane++) {
    strike->count[lane] = 0;
    strike->fired[lane] = 0;
    strike->limit[lane] = WDT_TIMEOUT_RESET;
    strike->retired_at[lane] = NEVER;
  }
  strike->stopped_at = NEVER;
  strike->mask_changed = cycle;
}

void cv_strike_apb_write(cv_strike_t *strike, int64_t cycle, unsigned addr, uint32_t wdata, int slverr) {
  if (slverr) {
    return;
  }
  switch (addr & 0xffcu) {
    case REG_WDT_TIMEOUT:
      strike->timeout_reg = wdata;
      break;
    case REG_INJECT_BITS:
      strike->inject_bits = wdata;
      break;
    case REG_INJECT_CTRL:
      /* a heartbeat hold fires in the cycle after the arming write and holds the value of that cycle */
      if ((wdata & 0x7u) == INJECT_KIND_HEARTBEAT && (strike->inject_bits & 0xffffu) != 0) {
        strike->hold_lane = (int)((wdata >> 4) & 0x3u);
        strike->hold_fire = cycle + 1;
        strike->hold_end = cycle + 1 + (int64_t)(strike->inject_bits & 0xffffu);
      }
      break;
    default:
      break;
  }
}

/* RUNNING TIME */

void cv_strike_restart(cv_strike_t *strike, int64_t restart) {
  add_event(strike, restart, 1);
  for (int i = 0; i < strike->excuse_count; i++) {
    if (strike->excuse[i].until == NEVER && strike->excuse[i].from < restart) {
      strike->excuse[i].until = restart + CV_STRIKE_EVENT_WINDOW;
    }
  }
  for (int lane = 0; lane < LANES; lane++) {
    strike->retired_at[lane] = NEVER;
  }
  strike->stopped_at = NEVER;
}

static int running(const cv_strike_t *strike, int64_t c) {
  int run = 0;
  for (int i = 0; i < strike->event_count && strike->event[i].cycle <= c; i++) {
    run = strike->event[i].run;
  }
  return run;
}

void cv_strike_halt(cv_strike_t *strike, int64_t c) {
  if (running(strike, c)) {
    add_event(strike, c, 0);
  }
}

static int near_edge(const cv_strike_t *strike, int64_t c) {
  for (int i = 0; i < strike->event_count; i++) {
    if (c >= strike->event[i].cycle - BOUNDARY && c <= strike->event[i].cycle + BOUNDARY) {
      return 1;
    }
  }
  return c <= strike->mask_changed + BOUNDARY + 2;
}

void cv_strike_retire(cv_strike_t *strike, int lane, int64_t cycle) {
  if (lane >= 0 && lane < LANES && strike->retired_at[lane] == NEVER) {
    strike->retired_at[lane] = cycle;
  }
}

void cv_strike_stopped(cv_strike_t *strike, int64_t cycle) {
  if (strike->stopped_at == NEVER) {
    strike->stopped_at = cycle;
  }
}

static void add_excuse(cv_strike_t *strike, int lane, int64_t cycle, int monitor) {
  for (int i = 0; i < strike->excuse_count; i++) {
    if (strike->excuse[i].lane == lane && strike->excuse[i].until == NEVER) {
      strike->excuse[i].monitor |= monitor;
      return;
    }
  }
  if (strike->excuse_count == EXCUSES) {
    memmove(strike->excuse, strike->excuse + 1, (EXCUSES - 1) * sizeof(excuse_t));
    strike->excuse_count--;
  }
  strike->excuse[strike->excuse_count].lane = lane;
  strike->excuse[strike->excuse_count].monitor = monitor;
  strike->excuse[strike->excuse_count].from = cycle;
  strike->excuse[strike->excuse_count].until = NEVER;
  strike->excuse_count++;
}

void cv_strike_excuse(cv_strike_t *strike, int lane, int64_t cycle) { add_excuse(strike, lane, cycle, 0); }

/* An upset in the lane's inbound monitor delay can change the heartbeat or a state answer that
   the watchdog sees, where the lane's port shows none of it. */
void cv_strike_excuse_monitor(cv_strike_t *strike, int lane, int64_t cycle) { add_excuse(strike, lane, cycle, 1); }

static int excused(const cv_strike_t *strike, int lane, unsigned cause, int64_t lo, int64_t hi) {
  int monitor_cause = cause == CAUSE_HEARTBEAT || cause == CAUSE_STATE_ODD;
  if (cause != CAUSE_ODD_VOTE && cause != CAUSE_RSP_LOW && !monitor_cause) {
    return 0;
  }
  for (int i = 0; i < strike->excuse_count; i++) {
    const excuse_t *excuse = &strike->excuse[i];
    if (excuse->lane == lane && hi >= excuse->from && lo <= excuse->until && (!monitor_cause || excuse->monitor)) {
      return 1;
    }
  }
  return 0;
}

/* PREDICTIONS */

static void push_expect(cv_strike_t *strike, int lane, unsigned cause, int64_t lo, int64_t hi, int optional,
                        int pending, const char *label) {
  if (lane < 0 || lane >= LANES) {
    return;
  }
  if (strike->expect_count == strike->expect_cap) {
    strike->expect_cap = strike->expect_cap ? 2 * strike->expect_cap : 256;
    strike->expect = (expect_t *)realloc(strike->expect, strike->expect_cap * sizeof(expect_t));
  }
  expect_t *expect = &strike->expect[strike->expect_count++];
  memset(expect, 0, sizeof(*expect));
  expect->lane = lane;
  expect->cause = cause;
  expect->lo = lo;
  expect->hi = hi;
  expect->optional = optional;
  expect->pending = pending;
  snprintf(expect->label, LABEL_TEXT, "%s", label ? label : cause_name(cause));
}

void cv_strike_expect(cv_strike_t *strike, int lane, unsigned cause, int64_t lo, int64_t hi, int optional,
                      const char *label) {
  push_expect(strike, lane, cause, lo, hi, optional, 0, label);
}

void cv_strike_expect_pending(cv_strike_t *strike, int lane, unsigned cause, int64_t lo, int64_t hi,
                              const char *label) {
  push_expect(strike, lane, cause, lo, hi, 0, 1, label);
}

void cv_strike_sequence_end(cv_strike_t *strike, int rollback) {
  for (size_t i = 0; i < strike->expect_count; i++) {
    if (strike->expect[i].pending) {
      strike->expect[i].pending = 0;
      strike->expect[i].optional |= rollback;
    }
  }
}

/* HEARTBEATS */

static uint32_t seen_heartbeat(cv_strike_t *strike, int lane, int64_t c, uint32_t heartbeat) {
  if (lane != strike->hold_lane) {
    return heartbeat;
  }
  if (c == strike->hold_fire) {
    strike->hold_value = heartbeat;
  }
  return c > strike->hold_fire && c <= strike->hold_end ? strike->hold_value : heartbeat;
}

static int near_hold(const cv_strike_t *strike, int64_t c) {
  if (strike->hold_lane < 0) {
    return 0;
  }
  return (c >= strike->hold_fire - HOLD_EDGE && c <= strike->hold_fire + HOLD_EDGE) ||
         (c >= strike->hold_end - HOLD_EDGE && c <= strike->hold_end + HOLD_EDGE);
}

/* Lanes a heartbeat comparison strikes under a vote mask */
static unsigned heartbeat_differ(unsigned mask, const uint32_t seen[LANES]) {
  int lanes = 0;
  for (int lane = 0; lane < LANES; lane++) {
    lanes += (mask >> lane) & 1u;
  }
  if (lanes == 3) {
    if (seen[0] == seen[1] && seen[2] != seen[0]) {
      return 4u;
    }
    if (seen[0] == seen[2] && seen[1] != seen[0]) {
      return 2u;
    }
    if (seen[1] == seen[2] && seen[0] != seen[1]) {
      return 1u;
    }
  } else if (lanes == 2) {
    int a = (mask & 1u) ? 0 : 1;
    int b = (mask & 4u) ? 2 : 1;
    if (seen[a] != seen[b]) {
      return mask;
    }
  }
  return 0u;
}

static int near_mask_change(const cv_strike_t *strike, int64_t c) {
  return c <= strike->mask_changed + BOUNDARY + 2;
}

void cv_strike_heartbeat(cv_strike_t *strike, int64_t c, unsigned mask, const uint32_t heartbeat[3]) {
  uint32_t seen[LANES];
  unsigned timed_out = 0;
  int run;
  int near;
  int edge;

  if (c <= strike->processed && strike->prev_valid) {
    return;
  }
  strike->processed = c;
  for (int lane = 0; lane < LANES; lane++) {
    if (strike->retired_at[lane] <= c) {
      mask &= ~(1u << lane);
    }
  }
  mask &= 7u;
  if (mask != strike->last_mask) {
    strike->old_mask = strike->last_mask;
    strike->mask_changed = c;
    strike->last_mask = mask;
  }
  run = running(strike, c);
  near = near_edge(strike, c) || near_hold(strike, c);
  edge = near || c >= strike->stopped_at;
  for (int lane = 0; lane < LANES; lane++) {
    seen[lane] = seen_heartbeat(strike, lane, c, heartbeat[lane]);
  }

  /* comparison: one lane against two that agree, or both of two lanes; within a cycle of a
     restart or halt either outcome is taken, and so is the comparison under the mask before a
     change while the watchdog may still see it */
  if (run || near) {
    unsigned differ = heartbeat_differ(mask, seen);
    unsigned old_differ = near_mask_change(strike, c) ? heartbeat_differ(strike->old_mask, seen) & ~differ : 0u;
    for (int lane = 0; lane < LANES; lane++) {
      if (differ & (1u << lane)) {
        push_expect(strike, lane, CAUSE_HEARTBEAT, c + 2, c + 2, edge, 0, "heartbeat differs");
      }
      if (old_differ & (1u << lane)) {
        push_expect(strike, lane, CAUSE_HEARTBEAT, c + 2, c + 2, 1, 0, "heartbeat differs under the old mask");
      }
    }
  }

  /* timeout counts, started again by a change and by every cycle the lanes do not run */
  for (int lane = 0; lane < LANES; lane++) {
    int changed = strike->prev_valid && seen[lane] != strike->prev[lane];
    if (!run || changed || !strike->prev_valid) {
      strike->count[lane] = 0;
      strike->limit[lane] = strike->timeout_reg;
      strike->fired[lane] = 0;
      strike->from_stop[lane] = !run || !strike->prev_valid;
    } else {
      strike->count[lane]++;
      if (strike->limit[lane] != 0 && strike->count[lane] == strike->limit[lane] && !strike->fired[lane]) {
        strike->fired[lane] = 1;
        timed_out |= 1u << lane;
      }
    }
    strike->prev[lane] = seen[lane];
  }
  strike->prev_valid = 1;
  timed_out &= mask;
  if (run && timed_out != 0 && timed_out != mask) {
    for (int lane = 0; lane < LANES; lane++) {
      if (timed_out & (1u << lane)) {
        int64_t slack = strike->from_stop[lane] ? 1 : 0;
        push_expect(strike, lane, CAUSE_TIMEOUT, c + 2 - slack, c + 2 + slack, edge, 0, "heartbeat timed out");
      }
    }
  }
}

/* RECORDS */

void cv_strike_record(cv_strike_t *strike, int lane, unsigned cause, int64_t cycle) {
  if (strike->record_first + strike->record_count == strike->record_cap) {
    if (strike->record_first > strike->record_cap / 2) {
      memmove(strike->record, strike->record + strike->record_first, strike->record_count * sizeof(record_t));
      strike->record_first = 0;
    } else {
      strike->record_cap = strike->record_cap ? 2 * strike->record_cap : 1024;
      strike->record = (record_t *)realloc(strike->record, strike->record_cap * sizeof(record_t));
    }
  }
  record_t *record = &strike->record[strike->record_first + strike->record_count++];
  record->lane = lane;
  record->cause = cause;
  record->cycle = cycle;
  record->judged = 0;
  strike->records_seen++;
}

/* First record at or after cycle */
static size_t record_from(const cv_strike_t *strike, int64_t cycle) {
  size_t lo = strike->record_first;
  size_t hi = strike->record_first + strike->record_count;
  while (lo < hi) {
    size_t mid = lo + (hi - lo) / 2;
    if (strike->record[mid].cycle < cycle) {
      lo = mid + 1;
    } else {
      hi = mid;
    }
  }
  return lo;
}

/* A record with a lower cause code in the same cycle also covers the prediction, because several
   causes in one cycle give one record with the lowest code. */
static int covered(const cv_strike_t *strike, const expect_t *expect) {
  size_t end = strike->record_first + strike->record_count;
  for (size_t i = record_from(strike, expect->lo); i < end && strike->record[i].cycle <= expect->hi; i++) {
    if (strike->record[i].lane == expect->lane && strike->record[i].cause <= expect->cause) {
      return 1;
    }
  }
  return 0;
}

static int explained(const cv_strike_t *strike, const record_t *record) {
  for (size_t i = 0; i < strike->expect_count; i++) {
    const expect_t *expect = &strike->expect[i];
    if (expect->lane == record->lane && expect->cause == record->cause && record->cycle >= expect->lo &&
        record->cycle <= expect->hi) {
      return 1;
    }
  }
  return 0;
}

static void judge_expect(cv_strike_t *strike, expect_t *expect) {
  expect->judged = 1;
  strike->check_count++;
  if (covered(strike, expect)) {
    strike->matched++;
    return;
  }
  if (expect->optional || excused(strike, expect->lane, expect->cause, expect->lo, expect->hi) ||
      strike->retired_at[expect->lane] <= expect->hi || strike->stopped_at <= expect->hi) {
    strike->waived++;
    return;
  }
  fail(strike, "predicted strike with no design strike: lane %d %s (%s) expected in cycles %lld to %lld",
       expect->lane, cause_name(expect->cause), expect->label, (long long)expect->lo, (long long)expect->hi);
}

static void judge_record(cv_strike_t *strike, record_t *record) {
  record->judged = 1;
  strike->check_count++;
  if (explained(strike, record)) {
    strike->explained++;
    return;
  }
  if (excused(strike, record->lane, record->cause, record->cycle, record->cycle)) {
    strike->excused++;
    return;
  }
  fail(strike, "design strike with no predicted strike: lane %d %s in cycle %lld", record->lane,
       cause_name(record->cause), (long long)record->cycle);
}

void cv_strike_settle(cv_strike_t *strike, int64_t now) {
  size_t end = strike->record_first + strike->record_count;
  size_t kept = 0;

  for (size_t i = strike->record_first; i < end; i++) {
    record_t *record = &strike->record[i];
    if (!record->judged && record->cycle + CV_STRIKE_RECORD_DELAY < now) {
      judge_record(strike, record);
    }
  }
  for (size_t i = 0; i < strike->expect_count; i++) {
    expect_t *expect = &strike->expect[i];
    if (!expect->judged && !expect->pending && expect->hi + 2 < now) {
      judge_expect(strike, expect);
    }
  }

  /* a prediction is kept while a record it may explain still waits */
  for (size_t i = 0; i < strike->expect_count; i++) {
    expect_t *expect = &strike->expect[i];
    if (!expect->judged || expect->hi + CV_STRIKE_RECORD_DELAY + 2 >= now) {
      strike->expect[kept++] = *expect;
    }
  }
  strike->expect_count = kept;
  while (strike->record_count && strike->record[strike->record_first].judged &&
         strike->record[strike->record_first].cycle + KEEP_RECORDS < now) {
    strike->record_first++;
    strike->record_count--;
  }
}

void cv_strike_finish(cv_strike_t *strike, int64_t now) {
  size_t end = strike->record_first + strike->record_count;
  for (size_t i = strike->record_first; i < end; i++) {
    if (!strike->record[i].judged) {
      judge_record(strike, &strike->record[i]);
    }
  }
  for (size_t i = 0; i < strike->expect_count; i++) {
    expect_t *expect = &strike->expect[i];
    if (expect->judged) {
      continue;
    }
    /* a window still open at the end is judged only when its strike has already come */
    if (expect->hi + 2 >= now || expect->pending) {
      expect->judged = 1;
      if (covered(strike, expect)) {
        strike->matched++;
      } else {
        strike->unjudged++;
      }
      continue;
    }
    judge_expect(strike, expect);
  }
}

/* RESULTS */

const char *cv_strike_next_error(cv_strike_t *strike) {
  if (strike->error_tail == strike->error_head) {
    return NULL;
  }
  return strike->errors[strike->error_tail++ % ERROR_RING];
}

uint64_t cv_strike_errors(const cv_strike_t *strike) { return strike->error_count; }
uint64_t cv_strike_checks(const cv_strike_t *strike) { return strike->check_count; }

void cv_strike_counts(const cv_strike_t *strike, uint64_t counts[6]) {
  counts[0] = strike->records_seen;
  counts[1] = strike->explained;
  counts[2] = strike->excused;
  counts[3] = strike->matched;
  counts[4] = strike->waived;
  counts[5] = strike->unjudged;
}

/* DPI */

#ifdef __cplusplus
extern "C" {
#endif

void *cv_ref_dpi_strike_new(void) { return cv_strike_new(); }

void cv_ref_dpi_strike_reset(void *strike, int64_t cycle) { cv_strike_reset((cv_strike_t *)strike, cycle); }

void cv_ref_dpi_strike_apb_write(void *strike, int64_t cycle, unsigned addr, unsigned wdata, int slverr) {
  cv_strike_apb_write((cv_strike_t *)strike, cycle, addr, wdata, slverr);
}

void cv_ref_dpi_strike_restart(void *strike, int64_t restart) { cv_strike_restart((cv_strike_t *)strike, restart); }

void cv_ref_dpi_strike_halt(void *strike, int64_t c) { cv_strike_halt((cv_strike_t *)strike, c); }

void cv_ref_dpi_strike_retire(void *strike, int lane, int64_t cycle) {
  cv_strike_retire((cv_strike_t *)strike, lane, cycle);
}

void cv_ref_dpi_strike_stopped(void *strike, int64_t cycle) { cv_strike_stopped((cv_strike_t *)strike, cycle); }

void cv_ref_dpi_strike_heartbeat(void *strike, int64_t c, unsigned mask, unsigned heartbeat0, unsigned heartbeat1,
                                 unsigned heartbeat2) {
  uint32_t heartbeat[LANES] = {heartbeat0, heartbeat1, heartbeat2};
  cv_strike_heartbeat((cv_strike_t *)strike, c, mask, heartbeat);
}

void cv_ref_dpi_strike_expect(void *strike, int lane, unsigned cause, int64_t lo, int64_t hi, int pending,
                              const char *label) {
  if (pending) {
    cv_strike_expect_pending((cv_strike_t *)strike, lane, cause, lo, hi, label);
  } else {
    cv_strike_expect((cv_strike_t *)strike, lane, cause, lo, hi, 0, label);
  }
}

void cv_ref_dpi_strike_sequence_end(void *strike, int rollback) {
  cv_strike_sequence_end((cv_strike_t *)strike, rollback);
}

void cv_ref_dpi_strike_excuse(void *strike, int lane, int64_t cycle) {
  cv_strike_excuse((cv_strike_t *)strike, lane, cycle);
}

void cv_ref_dpi_strike_excuse_monitor(void *strike, int lane, int64_t cycle) {
  cv_strike_excuse_monitor((cv_strike_t *)strike, lane, cycle);
}

void cv_ref_dpi_strike_record(void *strike, int lane, unsigned cause, int64_t cycle) {
  cv_strike_record((cv_strike_t *)strike, lane, cause, cycle);
}

void cv_ref_dpi_strike_settle(void *strike, int64_t now) { cv_strike_settle((cv_strike_t *)strike, now); }

void cv_ref_dpi_strike_finish(void *strike, int64_t now) { cv_strike_finish((cv_strike_t *)strike, now); }

const char *cv_ref_dpi_strike_next_error(void *strike) {
  const char *text = cv_strike_next_error((cv_strike_t *)strike);
  return text ? text : "";
}

uint64_t cv_ref_dpi_strike_errors(void *strike) { return cv_strike_errors((cv_strike_t *)strike); }

uint64_t cv_ref_dpi_strike_checks(void *strike) { return cv_strike_checks((cv_strike_t *)strike); }

void cv_ref_dpi_strike_counts(void *strike, uint64_t *records, uint64_t *explained, uint64_t *excused,
                              uint64_t *matched, uint64_t *waived, uint64_t *unjudged) {
  uint64_t counts[6];
  cv_strike_counts((cv_strike_t *)strike, counts);
  *records = counts[0];
  *explained = counts[1];
  *excused = counts[2];
  *matched = counts[3];
  *waived = counts[4];
  *unjudged = counts[5];
}

void cv_ref_dpi_strike_attach(void *model, void *strike) {
  cv_ref_strike_attach((struct cv_ref *)model, (cv_strike_t *)strike);
}

#ifdef __cplusplus
}
#endif
