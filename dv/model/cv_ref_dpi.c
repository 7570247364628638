#include <stdint.h>
#include <string.h>

#include "cv_ref.h"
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

void cv_ref_dpi_fault(void *handle, int64_t cycle, unsigned rails) { cv_ref_fault(model(handle), cycle, rails); }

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

void cv_ref_dpi_lane_upset(void *handle, int64_t cycle, int lane) { cv_ref_lane_upset(model(handle), cycle, lane); }

unsigned cv_ref_dpi_active_offset(void *handle, int lane) { return cv_ref_active_offset(model(handle), lane); }
unsigned cv_ref_dpi_skew(void *handle) { return cv_ref_skew(model(handle)); }
unsigned cv_ref_dpi_vote_mask(void *handle) { return cv_ref_vote_mask(model(handle)); }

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

#ifdef __cplusplus
}
#endif
