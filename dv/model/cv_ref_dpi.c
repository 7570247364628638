#include <stdint.h>
#include <string.h>

#include "cv_ref.h"
#include "cv_secded.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* AX fields travel packed as {qos, prot, cache, lock, burst, size, len} */
static void unpack_ax(cv_ax_t *ax, unsigned id, uint64_t addr, unsigned fields) {
  ax->id = (uint8_t)(id & 0xfu);
  ax->addr = addr & 0xffffffffffffull;
  ax->len = (uint8_t)(fields & 0xffu);
  ax->size = (uint8_t)((fields >> 8) & 0x7u);
  ax->burst = (uint8_t)((fields >> 11) & 0x3u);
  ax->lock = (uint8_t)((fields >> 13) & 0x1u);
  ax->cache = (uint8_t)((fields >> 14) & 0xfu);
  ax->prot = (uint8_t)((fields >> 18) & 0x7u);
  ax->qos = (uint8_t)((fields >> 21) & 0xfu);
}

static cv_ref_t *model(void *handle) { return (cv_ref_t *)handle; }

void *cv_ref_dpi_new(uint64_t sram_bytes, int verbose) {
  cv_ref_config_t config;
  config.sram_bytes = sram_bytes;
  config.verbose = verbose;
  return cv_ref_new(&config);
}

void cv_ref_dpi_free(void *handle) { cv_ref_free(model(handle)); }

void cv_ref_dpi_cycle(void *handle, int64_t cycle) { cv_ref_cycle(model(handle), cycle); }

void cv_ref_dpi_por(void *handle, int64_t cycle, int active) { cv_ref_por(model(handle), cycle, active); }

void cv_ref_dpi_sup_request(void *handle, int64_t cycle, int level) { cv_ref_sup_request(model(handle), cycle, level); }

void cv_ref_dpi_lane_reset_rise(void *handle, int64_t cycle) { cv_ref_lane_reset_rise(model(handle), cycle); }

void cv_ref_dpi_apb(void *handle, int64_t cycle, int write, unsigned addr, unsigned wdata, unsigned strb, unsigned rdata,
                    int slverr) {
  cv_ref_apb(model(handle), cycle, write, addr, wdata, strb, rdata, slverr);
}

void cv_ref_dpi_sys_irq(void *handle, int64_t cycle, unsigned lines) {
  cv_ref_sys_irq(model(handle), cycle, (uint16_t)lines);
}

void cv_ref_dpi_irq_error(void *handle, int64_t cycle, int level) { cv_ref_irq_error(model(handle), cycle, level); }

void cv_ref_dpi_fault(void *handle, int64_t cycle, unsigned rails, int in_sequence) {
  cv_ref_fault(model(handle), cycle, rails, in_sequence);
}

int64_t cv_ref_dpi_halt_fall(void *handle, int lane, int64_t cycle) { return cv_ref_halt_fall(model(handle), lane, cycle); }

void cv_ref_dpi_lane_req(void *handle, int lane, int64_t t, unsigned beats, unsigned ready, int halt, int reset,
                         unsigned aw_id,
                         uint64_t aw_addr, unsigned aw_fields, uint64_t w_lo, uint64_t w_hi, unsigned w_strb, int w_last,
                         unsigned ar_id, uint64_t ar_addr, unsigned ar_fields) {
  cv_lane_req_t req;
  memset(&req, 0, sizeof(req));
  for (int ch = 0; ch < CV_CHANNELS; ch++) {
    req.beat[ch] = (uint8_t)((beats >> ch) & 1u);
    req.ready[ch] = (uint8_t)((ready >> ch) & 1u);
  }
  req.halt = (uint8_t)halt;
  req.reset = (uint8_t)reset;
  unpack_ax(&req.aw, aw_id, aw_addr, aw_fields);
  unpack_ax(&req.ar, ar_id, ar_addr, ar_fields);
  req.w.data[0] = w_lo;
  req.w.data[1] = w_hi;
  req.w.strb = (uint16_t)w_strb;
  req.w.last = (uint8_t)w_last;
  cv_ref_lane_req(model(handle), lane, t, &req);
}

void cv_ref_dpi_align(void *handle, int64_t t) { cv_ref_align(model(handle), t); }

void cv_ref_dpi_egress_req(void *handle, int64_t cycle, int channel, int valid, int ready, unsigned id, uint64_t addr,
                           unsigned fields, uint64_t w_lo, uint64_t w_hi, unsigned w_strb, int w_last) {
  cv_egress_req_t req;
  memset(&req, 0, sizeof(req));
  req.valid = (uint8_t)valid;
  req.ready = (uint8_t)ready;
  req.id = (uint8_t)(id & 0x1fu);
  if (channel != CV_W) {
    unpack_ax(&req.ax, id, addr, fields);
  } else {
    req.w.data[0] = w_lo;
    req.w.data[1] = w_hi;
    req.w.strb = (uint16_t)w_strb;
    req.w.last = (uint8_t)w_last;
  }
  cv_ref_egress_req(model(handle), cycle, channel, &req);
}

void cv_ref_dpi_egress_r(void *handle, int64_t cycle, int handshake, unsigned id, uint64_t lo, uint64_t hi, unsigned resp,
                         int last) {
  cv_r_t r;
  r.id = (uint8_t)(id & 0xfu);
  r.data[0] = lo;
  r.data[1] = hi;
  r.resp = (uint8_t)resp;
  r.last = (uint8_t)last;
  cv_ref_egress_r(model(handle), cycle, handshake, (uint8_t)id, &r);
}

void cv_ref_dpi_egress_b(void *handle, int64_t cycle, int handshake, unsigned id, unsigned resp) {
  cv_ref_egress_b(model(handle), cycle, handshake, (uint8_t)id, (uint8_t)resp);
}

void cv_ref_dpi_egress_ready(void *handle, int64_t cycle, int rready, int bready) {
  cv_ref_egress_ready(model(handle), cycle, rready, bready);
}

void cv_ref_dpi_lane_rsp(void *handle, int lane, int64_t c, int rvalid, int rready, unsigned rid, uint64_t r_lo,
                         uint64_t r_hi, unsigned rresp, int rlast, int bvalid, int bready, unsigned bid, unsigned bresp,
                         unsigned irq, int halt, int reset) {
  cv_lane_rsp_t rsp;
  memset(&rsp, 0, sizeof(rsp));
  rsp.rvalid = (uint8_t)rvalid;
  rsp.rready = (uint8_t)rready;
  rsp.r.id = (uint8_t)rid;
  rsp.r.data[0] = r_lo;
  rsp.r.data[1] = r_hi;
  rsp.r.resp = (uint8_t)rresp;
  rsp.r.last = (uint8_t)rlast;
  rsp.bvalid = (uint8_t)bvalid;
  rsp.bready = (uint8_t)bready;
  rsp.b.id = (uint8_t)bid;
  rsp.b.resp = (uint8_t)bresp;
  rsp.irq = (uint16_t)irq;
  rsp.halt = (uint8_t)halt;
  rsp.reset = (uint8_t)reset;
  cv_ref_lane_rsp(model(handle), lane, c, &rsp);
}

void cv_ref_dpi_common_end(void *handle, int64_t c) { cv_ref_common_end(model(handle), c); }

void cv_ref_dpi_sram_flip(void *handle, int64_t cycle, uint64_t offset, unsigned phys_bit) {
  cv_ref_sram_flip(model(handle), cycle, offset, phys_bit);
}

void cv_ref_dpi_sram_queue_upset(void *handle, int64_t cycle, unsigned queue, uint64_t w_lo, uint64_t w_hi) {
  uint64_t data[2] = {w_lo, w_hi};
  cv_ref_sram_queue_upset(model(handle), cycle, queue, data);
}

void cv_ref_dpi_lane_upset(void *handle, int64_t cycle, int lane) { cv_ref_lane_upset(model(handle), cycle, lane); }

void cv_ref_dpi_lane_port_upset(void *handle, int lane, int64_t from, int64_t until) {
  cv_ref_lane_port_upset(model(handle), lane, from, until);
}

unsigned cv_ref_dpi_active_offset(void *handle, int lane) { return cv_ref_active_offset(model(handle), lane); }
unsigned cv_ref_dpi_skew(void *handle) { return cv_ref_skew(model(handle)); }
unsigned cv_ref_dpi_vote_mask(void *handle) { return cv_ref_vote_mask(model(handle)); }
unsigned cv_ref_dpi_run_mask(void *handle) { return cv_ref_run_mask(model(handle)); }

void cv_ref_dpi_finish(void *handle, int64_t cycle) { cv_ref_finish(model(handle), cycle); }

const char *cv_ref_dpi_next_error(void *handle) {
  const char *text = cv_ref_next_error(model(handle));
  return text ? text : "";
}

uint64_t cv_ref_dpi_errors(void *handle) { return cv_ref_errors(model(handle)); }
uint64_t cv_ref_dpi_checks(void *handle) { return cv_ref_checks(model(handle)); }

void cv_ref_dpi_latency(void *handle, int64_t *beats, int64_t *dev_max, int64_t *dev_min, int64_t *excused,
                        int64_t *idle_beats, int64_t *idle_max, int64_t *idle_min) {
  cv_latency_t latency = cv_ref_latency(model(handle));
  *beats = (int64_t)latency.beats;
  *dev_max = latency.dev_max;
  *dev_min = latency.dev_min;
  *excused = (int64_t)latency.excused;
  *idle_beats = (int64_t)latency.idle_beats;
  *idle_max = latency.idle_max;
  *idle_min = latency.idle_min;
}

uint64_t cv_ref_dpi_device_writes(void *handle, uint64_t addr) { return cv_ref_device_writes(model(handle), addr); }

/* RECOVERY */

void cv_ref_dpi_halt_rise(void *handle, int64_t c) { cv_ref_halt_rise(model(handle), c); }

void cv_ref_dpi_recovery_reset(void *handle, int lane, int64_t cycle) { cv_ref_recovery_reset(model(handle), lane, cycle); }

void cv_ref_dpi_lane_missed(void *handle, int lane, int64_t cycle) { cv_ref_lane_missed(model(handle), lane, cycle); }

void cv_ref_dpi_lane_left_out(void *handle, int lane, int64_t cycle) { cv_ref_lane_left_out(model(handle), lane, cycle); }

void cv_ref_dpi_commit(void *handle, int64_t cycle) { cv_ref_commit(model(handle), cycle); }

void cv_ref_dpi_rollback(void *handle, int64_t cycle) { cv_ref_rollback(model(handle), cycle); }

int cv_ref_dpi_sup_suspect(void *handle) { return cv_ref_sup_suspect(model(handle)); }

int cv_ref_dpi_sup_honored(void *handle) { return cv_ref_sup_honored(model(handle)); }

unsigned cv_ref_dpi_undo_entries(void *handle) { return cv_ref_undo_entries(model(handle)); }

int cv_ref_dpi_undo_unrecoverable(void *handle) { return cv_ref_undo_unrecoverable(model(handle)); }

uint64_t cv_ref_dpi_lane_area(void *handle) { return cv_ref_lane_area(model(handle)); }

/* One physical SRAM row at a 64-byte offset against the committed image. Returns the number of
   differing bytes after correction; uncorrectable codewords are counted apart and not compared. */
int cv_ref_dpi_image_row(void *handle, uint64_t offset, const uint64_t *phys, int *uncorrectable) {
  cv_codeword_t word[4];
  uint64_t row[9];
  int differ = 0;

  memcpy(row, phys, sizeof(row));
  row[8] &= (1ull << 36) - 1;
  cv_row_deinterleave(row, word);
  *uncorrectable = 0;
  for (int k = 0; k < 4; k++) {
    uint16_t syndrome;
    if (cv_secded_decode(&word[k], &syndrome) == CV_SECDED_UNCORRECTABLE) {
      (*uncorrectable)++;
      continue;
    }
    uint16_t mask = cv_ref_image_compare(model(handle), offset + 16u * (unsigned)k, word[k].data);
    for (int byte = 0; byte < 16; byte++) {
      differ += (mask >> byte) & 1;
    }
  }
  return differ;
}

/* One physical SRAM row at a 64-byte offset against the model's current image. Returns the number
   of bytes that differ after correction. Bits 16k + 8 to 16k of *decoded hold the syndrome
   {p, position} of codeword k and bits 16k + 10 and 16k + 9 its decode result (0 clean,
   1 corrected, 2 uncorrectable). An uncorrectable codeword is not compared. */
int cv_ref_dpi_row_now(void *handle, uint64_t offset, const uint64_t *phys, uint64_t *decoded) {
  cv_codeword_t word[4];
  uint64_t row[9];
  int differ = 0;

  memcpy(row, phys, sizeof(row));
  row[8] &= (1ull << 36) - 1;
  cv_row_deinterleave(row, word);
  *decoded = 0;
  for (int k = 0; k < 4; k++) {
    uint16_t syndrome;
    int result = cv_secded_decode(&word[k], &syndrome);
    *decoded |= ((uint64_t)(syndrome & 0x1ffu) | ((uint64_t)result << 9)) << (16 * k);
    if (result == CV_SECDED_UNCORRECTABLE) {
      continue;
    }
    uint16_t mask = cv_ref_mem_compare(model(handle), offset + 16u * (unsigned)k, word[k].data);
    for (int byte = 0; byte < 16; byte++) {
      differ += (mask >> byte) & 1;
    }
  }
  return differ;
}

/* One physical SRAM row decoded into its four codewords' data, as eight 64-bit words */
void cv_ref_dpi_decode_row(const uint64_t *phys, uint64_t *data, int *uncorrectable) {
  cv_codeword_t word[4];
  uint64_t row[9];

  memcpy(row, phys, sizeof(row));
  row[8] &= (1ull << 36) - 1;
  cv_row_deinterleave(row, word);
  *uncorrectable = 0;
  for (int k = 0; k < 4; k++) {
    uint16_t syndrome;
    if (cv_secded_decode(&word[k], &syndrome) == CV_SECDED_UNCORRECTABLE) {
      (*uncorrectable)++;
    }
    data[2 * k] = word[k].data[0];
    data[2 * k + 1] = word[k].data[1];
  }
}

void cv_ref_dpi_state_vote(unsigned mask, uint64_t w0, uint64_t w1, uint64_t w2, uint64_t *word, int *ok, int *odd_lane,
                           int *too_few) {
  uint64_t words[CV_LANES] = {w0, w1, w2};
  cv_state_vote_t vote = cv_state_vote(mask, words);
  *word = vote.word;
  *ok = vote.ok;
  *odd_lane = vote.odd_lane;
  *too_few = vote.too_few;
}

void *cv_ref_dpi_hold_new(void) { return cv_hold_new(CV_HOLD_WRITES, CV_HOLD_BEATS); }

void cv_ref_dpi_hold_free(void *hold) { cv_hold_free((cv_hold_t *)hold); }

int cv_ref_dpi_hold_place(void *hold, uint64_t addr, unsigned serial, unsigned beats, unsigned id, unsigned *early) {
  cv_hold_write_t write;
  memset(&write, 0, sizeof(write));
  write.addr = addr;
  write.serial = serial;
  write.beats = beats;
  write.id = (uint8_t)(id & 0xfu);
  return cv_hold_place((cv_hold_t *)hold, &write, early);
}

unsigned cv_ref_dpi_hold_count(void *hold) { return cv_hold_count((cv_hold_t *)hold); }

void cv_ref_dpi_hold_commit(void *hold) { cv_hold_commit((cv_hold_t *)hold); }

unsigned cv_ref_dpi_hold_rollback(void *hold) { return cv_hold_rollback((cv_hold_t *)hold); }

int cv_ref_dpi_hold_drain_one(void *hold) { return cv_hold_drain_one((cv_hold_t *)hold, NULL); }

unsigned cv_ref_dpi_hold_released_count(void *hold) { return cv_hold_released_count((cv_hold_t *)hold); }

unsigned cv_ref_dpi_hold_released_serial(void *hold, unsigned index) {
  const cv_hold_write_t *write = cv_hold_released((cv_hold_t *)hold, index);
  return write ? write->serial : 0;
}

int cv_ref_dpi_hold_b(void *hold, unsigned id, unsigned resp) {
  return cv_hold_b((cv_hold_t *)hold, (uint8_t)id, (uint8_t)resp);
}

void cv_ref_dpi_lane_retired(void *handle, int lane, int64_t cycle) { cv_ref_lane_retired(model(handle), lane, cycle); }

/* ESCALATION LADDER */

void *cv_ref_dpi_ladder_new(unsigned window) { return cv_ladder_new(window); }

void cv_ref_dpi_ladder_free(void *ladder) { cv_ladder_free((cv_ladder_t *)ladder); }

void cv_ref_dpi_ladder_set_window(void *ladder, unsigned window) { cv_ladder_set_window((cv_ladder_t *)ladder, window); }

void cv_ref_dpi_ladder_reset(void *ladder, unsigned enabled) { cv_ladder_reset((cv_ladder_t *)ladder, enabled); }

/* Returns the action; outcome and rung come back through the pointers */
int cv_ref_dpi_ladder_strike(void *ladder, int lane, unsigned cause, int64_t cycle, int *outcome, unsigned *rung) {
  cv_ladder_result_t result = cv_ladder_strike((cv_ladder_t *)ladder, lane, cause, cycle);
  *outcome = (int)result.outcome;
  *rung = result.rung;
  return (int)result.action;
}

int cv_ref_dpi_ladder_fault(void *ladder, int64_t cycle, int allowed) {
  return (int)cv_ladder_fault((cv_ladder_t *)ladder, cycle, allowed).action;
}

void cv_ref_dpi_ladder_checkpoint(void *ladder, int64_t cycle) { cv_ladder_checkpoint((cv_ladder_t *)ladder, cycle); }

void cv_ref_dpi_ladder_disable(void *ladder, int lane) { cv_ladder_disable((cv_ladder_t *)ladder, lane); }

int cv_ref_dpi_ladder_retire(void *ladder, int lane) { return cv_ladder_retire((cv_ladder_t *)ladder, lane); }

void cv_ref_dpi_ladder_enable(void *ladder, int lane) { cv_ladder_enable((cv_ladder_t *)ladder, lane); }

void cv_ref_dpi_ladder_restart(void *ladder, int64_t cycle) { cv_ladder_restart((cv_ladder_t *)ladder, cycle); }

/* Returns the action taken now; the outcome says whether the request was taken, held or dropped */
int cv_ref_dpi_ladder_request(void *ladder, unsigned request, int64_t cycle, int allowed, int *outcome) {
  cv_ladder_result_t result = cv_ladder_request((cv_ladder_t *)ladder, request, cycle, allowed);
  *outcome = (int)result.outcome;
  return (int)result.action;
}

void cv_ref_dpi_ladder_left_out(void *ladder, int lane) { cv_ladder_left_out((cv_ladder_t *)ladder, lane); }

int cv_ref_dpi_ladder_started(void *ladder) { return (int)cv_ladder_started((cv_ladder_t *)ladder); }

int cv_ref_dpi_ladder_rollback(void *ladder) { return cv_ladder_rollback((cv_ladder_t *)ladder); }

unsigned cv_ref_dpi_ladder_status(void *ladder, int64_t cycle) { return cv_ladder_status((cv_ladder_t *)ladder, cycle); }

unsigned cv_ref_dpi_ladder_mask(void *ladder) { return cv_ladder_mask((cv_ladder_t *)ladder); }

int cv_ref_dpi_ladder_full_reset(void *ladder) { return cv_ladder_full_reset((cv_ladder_t *)ladder); }

int cv_ref_dpi_ladder_halted(void *ladder) { return cv_ladder_halted((cv_ladder_t *)ladder); }

int cv_ref_dpi_ladder_busy(void *ladder) { return cv_ladder_busy((cv_ladder_t *)ladder); }

/* EVENT LOG */
static cv_evlog_t *evlog(void *handle) { return (cv_evlog_t *)handle; }

static const char *text_or_empty(const char *text) { return text ? text : ""; }

void *cv_ref_dpi_evlog_new(void) { return cv_evlog_new(); }

void cv_ref_dpi_evlog_free(void *log) { cv_evlog_free(evlog(log)); }

void cv_ref_dpi_evlog_power_on(void *log, int64_t first_cycle) { cv_evlog_power_on(evlog(log), first_cycle); }

void cv_ref_dpi_evlog_origin(void *log, int64_t first_cycle) { cv_evlog_origin(evlog(log), first_cycle); }

void cv_ref_dpi_evlog_port_open(void *log, int64_t lo, int64_t hi) { cv_evlog_port_open(evlog(log), lo, hi); }

void cv_ref_dpi_evlog_supervisor_reset(void *log, int64_t from, int64_t to) {
  cv_evlog_supervisor_reset(evlog(log), from, to);
}

int cv_ref_dpi_evlog_post(void *log, int64_t lo, int64_t hi, unsigned slot, unsigned code, int lane, const char *label) {
  return cv_evlog_post(evlog(log), lo, hi, slot, code, lane, label);
}

void cv_ref_dpi_evlog_addr(void *log, int handle, uint64_t addr) { cv_evlog_addr(evlog(log), handle, addr); }

void cv_ref_dpi_evlog_syndrome_is(void *log, int handle, unsigned value, unsigned mask) {
  cv_evlog_syndrome_is(evlog(log), handle, value, mask);
}

void cv_ref_dpi_evlog_optional(void *log, int handle) { cv_evlog_optional(evlog(log), handle); }

void cv_ref_dpi_evlog_injection(void *log, int64_t fired_lo, int64_t fired_hi, unsigned kind, int lane, uint64_t addr) {
  cv_evlog_injection(evlog(log), fired_lo, fired_hi, kind, lane, addr);
}

void cv_ref_dpi_evlog_tmr_injection(void *log, int64_t write_cycle, unsigned offset, unsigned copy) {
  cv_evlog_tmr_injection(evlog(log), write_cycle, offset, copy);
}

void cv_ref_dpi_evlog_strike(void *log, int64_t cause_lo, int64_t cause_hi, int lane, unsigned cause, int opened,
                             unsigned rung) {
  cv_evlog_strike(evlog(log), cause_lo, cause_hi, lane, cause, opened, rung);
}

void cv_ref_dpi_evlog_wdt_timeout(void *log, int64_t changed, unsigned timeout) {
  cv_evlog_wdt_timeout(evlog(log), changed, timeout);
}

void cv_ref_dpi_evlog_sram_read_error(void *log, int64_t lo, int64_t hi, uint64_t offset, uint64_t window,
                                      unsigned count, unsigned bit0, unsigned bit1, int second_word) {
  unsigned bits[2] = {bit0, bit1};
  cv_evlog_sram_read_error(evlog(log), lo, hi, offset, window, count, bits, second_word);
}

unsigned cv_ref_dpi_evlog_syndrome(unsigned count, unsigned bit0, unsigned bit1) {
  unsigned bits[2] = {bit0, bit1};
  return cv_evlog_syndrome(count, bits);
}

void cv_ref_dpi_evlog_counts(void *log, int64_t at, unsigned *records_min, unsigned *records_max, unsigned *drops_min,
                             unsigned *drops_max, unsigned *uncertain) {
  cv_evlog_counts_t counts = cv_evlog_counts(evlog(log), at);
  *records_min = counts.records_min;
  *records_max = counts.records_max;
  *drops_min = counts.drops_min;
  *drops_max = counts.drops_max;
  *uncertain = counts.uncertain;
}

void cv_ref_dpi_evlog_drops_seen(void *log, unsigned drops) { cv_evlog_drops_seen(evlog(log), drops); }

unsigned cv_ref_dpi_evlog_reset_fates(void *log, int handle, int64_t reset_first) {
  return cv_evlog_reset_fates(evlog(log), handle, reset_first);
}

void cv_ref_dpi_evlog_check_start(void *log) { cv_evlog_check_start(evlog(log)); }

const char *cv_ref_dpi_evlog_check_record(void *log, unsigned index, uint64_t lo, uint64_t hi) {
  uint64_t bits[2] = {lo, hi};
  cv_record_t record = cv_record_unpack(bits);
  return text_or_empty(cv_evlog_check_record(evlog(log), index, &record));
}

const char *cv_ref_dpi_evlog_check_end(void *log) { return text_or_empty(cv_evlog_check_end(evlog(log))); }

const char *cv_ref_dpi_evlog_last_label(void *log) { return cv_evlog_last_label(evlog(log)); }

int cv_ref_dpi_evlog_last_match(void *log) { return cv_evlog_last_match(evlog(log)); }

#ifdef __cplusplus
}
#endif
