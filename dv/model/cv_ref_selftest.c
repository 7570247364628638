#include <stdio.h>
#include <string.h>

#include "cv_ref.h"
#include "cv_secded.h"

static int passed;
static int failed;

static void expect(int ok, const char *name) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

/* PURE RULES */

static void test_vote(void) {
  uint8_t payload[CV_LANES][4] = {{1, 2, 3, 4}, {1, 2, 3, 4}, {1, 2, 3, 4}};
  uint8_t present[CV_LANES] = {1, 1, 1};
  cv_vote_t vote = cv_vote(7, present, payload, 4);
  expect(vote.outcome == CV_VOTE_AGREE && vote.release && vote.odd_lane < 0, "vote all agree");

  payload[1][2] = 9;
  vote = cv_vote(7, present, payload, 4);
  expect(vote.outcome == CV_VOTE_MAJORITY && vote.release && vote.odd_lane == 1, "vote lane 1 odd");

  payload[2][0] = 7;
  vote = cv_vote(7, present, payload, 4);
  expect(vote.outcome == CV_VOTE_NO_MAJORITY && !vote.release, "vote three different");

  memset(payload, 0, sizeof(payload));
  present[0] = 0;
  present[1] = 0;
  vote = cv_vote(7, present, payload, 4);
  expect(vote.outcome == CV_VOTE_MAJORITY && !vote.release && vote.odd_lane == 2, "vote no-beat majority");

  present[0] = 1;
  present[1] = 1;
  payload[2][3] = 1;
  vote = cv_vote(5, present, payload, 4);
  expect(vote.outcome == CV_VOTE_DMR_MISMATCH && !vote.release, "DMR mismatch holds");

  vote = cv_vote(3, present, payload, 4);
  expect(vote.outcome == CV_VOTE_AGREE && vote.release, "DMR agree ignores the retired lane");

  present[0] = 0;
  present[1] = 0;
  present[2] = 0;
  vote = cv_vote(7, present, payload, 4);
  expect(vote.outcome == CV_VOTE_EMPTY, "no lane has a beat");
}

static void test_presentation(void) {
  expect(cv_presentation_cycle(10, 2, INT64_MIN) == 15, "idle channel P = t+S+3");
  expect(cv_presentation_cycle(10, 2, 20) == 21, "behind a stalled beat P = A+1");
  expect(cv_presentation_cycle(10, 2, 12) == 15, "old acceptance does not delay");
  expect(cv_presentation_cycle(0, 0, INT64_MIN) == 3, "S = 0 latency 3");
  expect(cv_presentation_cycle(100, 2, 16) == 105, "idle again after a stall");
  expect(cv_skew(0x24, 7) == 2, "reset offsets give S = 2");
  expect(cv_skew(0x24, 3) == 1, "masked lane leaves the skew");
  expect(cv_skew(0x3f, 7) == 3, "all offsets 3");
}

static void test_bursts(void) {
  static const uint64_t wrap16[4] = {0x1030, 0x1000, 0x1010, 0x1020};
  static const uint64_t wrap4[4] = {0x0c, 0x00, 0x04, 0x08};
  int ok = 1;

  for (unsigned i = 0; i < 4; i++) {
    ok &= cv_beat_addr(0x1030, 3, 4, CV_WRAP, i) == wrap16[i];
  }
  expect(ok, "WRAP 4 x 16 bytes from 0x1030");
  ok = 1;
  for (unsigned i = 0; i < 4; i++) {
    ok &= cv_beat_addr(0x0c, 3, 2, CV_WRAP, i) == wrap4[i];
  }
  expect(ok, "narrow WRAP 4 x 4 bytes from 0x0c");
  expect(cv_beat_addr(0x1003, 3, 2, CV_INCR, 1) == 0x1004 && cv_beat_lanes(0x1003, 3, 2, CV_INCR, 0) == 0x0008 &&
             cv_beat_lanes(0x1003, 3, 2, CV_INCR, 1) == 0x00f0,
         "unaligned narrow INCR");
  expect(cv_beat_addr(0x2000, 7, 4, CV_FIXED, 5) == 0x2000, "FIXED repeats the address");
  expect(cv_wrap_len_ok(1) && cv_wrap_len_ok(15) && !cv_wrap_len_ok(2) && !cv_wrap_len_ok(0), "WRAP lengths");
}

static void test_secded(void) {
  uint64_t data[2] = {1, 0};
  uint64_t phys[9] = {0};
  cv_codeword_t word[4];

  /* data bit 0 sits at position 3, so c0, c1 and c8 */
  expect(cv_secded_check(data) == 0x103, "check bits of data bit 0");

  phys[0] = (uint64_t)1 << (4 * 2 + 1);
  cv_row_deinterleave(phys, word);
  expect(word[1].data[0] == 4 && !word[0].data[0] && !word[2].data[0] && !word[3].data[0], "physical bit 4b+k");
}

/* MODEL SCENARIOS */

typedef struct {
  cv_ref_t *ref;
  int64_t cycle;
} bench_t;

static void bench_start(bench_t *bench) {
  cv_ref_config_t config = {1u << 20, 0};
  bench->ref = cv_ref_new(&config);
  bench->cycle = 0;
  for (int i = 0; i < 4; i++) {
    cv_ref_cycle(bench->ref, ++bench->cycle);
    cv_ref_por(bench->ref, bench->cycle, 1);
  }
  cv_ref_cycle(bench->ref, ++bench->cycle);
  cv_ref_por(bench->ref, bench->cycle, 0);
}

/* Restart with the reset offsets 0, 1, 2 at common cycle R */
static void bench_restart(bench_t *bench, int64_t restart) {
  for (int lane = 0; lane < CV_LANES; lane++) {
    cv_ref_halt_fall(bench->ref, lane, restart + lane);
  }
}

static void lane_idle(cv_lane_req_t *req) {
  memset(req, 0, sizeof(*req));
  req->ready[CV_AW] = 1;
  req->ready[CV_AR] = 1;
}

/* Same request in every lane at lane-relative t, then aligned */
static void bench_lanes(bench_t *bench, int64_t t, const cv_lane_req_t req[CV_LANES]) {
  for (int lane = 0; lane < CV_LANES; lane++) {
    cv_ref_lane_req(bench->ref, lane, t, &req[lane]);
  }
  cv_ref_align(bench->ref, t);
}

static void bench_egress_idle(bench_t *bench, int64_t cycle) {
  cv_egress_req_t idle;
  memset(&idle, 0, sizeof(idle));
  for (int ch = 0; ch < CV_CHANNELS; ch++) {
    cv_ref_egress_req(bench->ref, cycle, ch, &idle);
  }
}

static void bench_common(bench_t *bench, int64_t c, const cv_lane_rsp_t *rsp) {
  for (int lane = 0; lane < CV_LANES; lane++) {
    cv_ref_lane_rsp(bench->ref, lane, c, rsp);
  }
  cv_ref_common_end(bench->ref, c);
}

static uint64_t drain_errors(cv_ref_t *ref, int show) {
  const char *text;
  while ((text = cv_ref_next_error(ref)) != NULL) {
    if (show) {
      printf("  model: %s\n", text);
    }
  }
  return cv_ref_errors(ref);
}

/* Device AR at t = 30, S = 2: presented at 35, R accepted at 40, lanes at 42 */
static uint64_t scenario_device_read(int64_t present_at, int64_t lane_r_at, int show) {
  bench_t bench;
  cv_lane_req_t req[CV_LANES];
  cv_egress_req_t egress;
  cv_lane_rsp_t rsp;
  cv_r_t r;
  uint64_t errors;

  bench_start(&bench);
  bench_restart(&bench, 20);
  for (int lane = 0; lane < CV_LANES; lane++) {
    lane_idle(&req[lane]);
    req[lane].beat[CV_AR] = 1;
    req[lane].ar.id = 3;
    req[lane].ar.addr = 0x40001000;
    req[lane].ar.size = 4;
    req[lane].ar.burst = CV_INCR;
  }
  for (int64_t n = 20; n <= 50; n++) {
    cv_ref_cycle(bench.ref, n);
    if (n == 32) {
      bench_lanes(&bench, 30, req);
    }
    memset(&egress, 0, sizeof(egress));
    if (n == present_at) {
      egress.valid = 1;
      egress.ready = 1;
      egress.id = 3;
      egress.ax = req[0].ar;
    }
    cv_ref_egress_req(bench.ref, n, CV_AR, &egress);
    memset(&r, 0, sizeof(r));
    r.data[0] = 0x1122334455667788ull;
    r.last = 1;
    r.id = 3;
    cv_ref_egress_r(bench.ref, n, n == 40, 3, &r);
    memset(&rsp, 0, sizeof(rsp));
    rsp.rready = 1;
    rsp.bready = 1;
    if (n - 3 == lane_r_at) {
      rsp.rvalid = 1;
      rsp.r = r;
    }
    bench_common(&bench, n - 3, &rsp);
  }
  cv_ref_finish(bench.ref, 51);
  errors = drain_errors(bench.ref, show);
  cv_ref_free(bench.ref);
  return errors;
}

/* SRAM write then read of the same word */
static uint64_t scenario_sram(uint64_t read_value, int show) {
  bench_t bench;
  cv_lane_req_t req[CV_LANES];
  cv_lane_rsp_t rsp;
  uint64_t errors;

  bench_start(&bench);
  bench_restart(&bench, 20);
  for (int64_t n = 20; n <= 90; n++) {
    cv_ref_cycle(bench.ref, n);
    for (int lane = 0; lane < CV_LANES; lane++) {
      lane_idle(&req[lane]);
      if (n == 30) {
        req[lane].beat[CV_AW] = 1;
        req[lane].aw.id = 1;
        req[lane].aw.addr = 0x80000040;
        req[lane].aw.size = 4;
        req[lane].aw.burst = CV_INCR;
      }
      if (n == 40) {
        req[lane].ready[CV_W] = 1;
        req[lane].beat[CV_W] = 1;
        req[lane].w.data[0] = 0xa5a5a5a5deadbeefull;
        req[lane].w.strb = 0x00ff;
        req[lane].w.last = 1;
      }
      if (n == 60) {
        req[lane].beat[CV_AR] = 1;
        req[lane].ar.id = 1;
        req[lane].ar.addr = 0x80000040;
        req[lane].ar.size = 4;
        req[lane].ar.burst = CV_INCR;
      }
    }
    bench_lanes(&bench, n, req);
    bench_egress_idle(&bench, n);
    memset(&rsp, 0, sizeof(rsp));
    rsp.rready = 1;
    rsp.bready = 1;
    if (n == 50) {
      rsp.bvalid = 1;
      rsp.b.id = 1;
      rsp.b.resp = CV_OKAY;
    }
    if (n == 70) {
      rsp.rvalid = 1;
      rsp.r.id = 1;
      rsp.r.last = 1;
      rsp.r.data[0] = read_value;
    }
    bench_common(&bench, n, &rsp);
  }
  errors = drain_errors(bench.ref, show);

  /* The current image holds the written bytes, and a changed byte is named */
  uint64_t written[2] = {0xa5a5a5a5deadbeefull, 0};
  uint64_t changed[2] = {0xa5a5a5a5deadbeeeull, 0};
  if (cv_ref_mem_compare(bench.ref, 0x40, written) != 0 || cv_ref_mem_compare(bench.ref, 0x40, changed) != 0x0001u) {
    errors++;
    if (show) {
      printf("  current image at 0x40 not as written\n");
    }
  }
  cv_ref_free(bench.ref);
  return errors;
}

/* sys_irq edge at 100 with lanes running, pulse expected at 104 */
static uint64_t scenario_irq(int64_t edge_at, int64_t pulse_at, int64_t restart, int show) {
  bench_t bench;
  cv_lane_rsp_t rsp;
  uint64_t errors;
  int restarted = 0;

  bench_start(&bench);
  for (int64_t n = 10; n <= 140; n++) {
    cv_ref_cycle(bench.ref, n);
    if (n == restart) {
      bench_restart(&bench, restart);
      restarted = 1;
    }
    cv_ref_sys_irq(bench.ref, n, n == edge_at || n == edge_at + 1 ? 0x4 : 0);
    memset(&rsp, 0, sizeof(rsp));
    rsp.rready = 1;
    rsp.bready = 1;
    rsp.halt = !restarted;
    if (n - 3 == pulse_at) {
      rsp.irq = 0x4;
    }
    if (n - 3 > 40) {
      bench_common(&bench, n - 3, &rsp);
    }
  }
  errors = drain_errors(bench.ref, show);
  cv_ref_free(bench.ref);
  return errors;
}

static uint64_t scenario_registers(unsigned addr, uint32_t rdata, int slverr, int show) {
  bench_t bench;
  uint64_t errors;

  bench_start(&bench);
  cv_ref_cycle(bench.ref, 20);
  cv_ref_apb(bench.ref, 20, 0, addr, 0, 0, rdata, slverr);
  errors = drain_errors(bench.ref, show);
  cv_ref_free(bench.ref);
  return errors;
}

/* Lane 2 hands over a different AR, the majority leaves, CNT_ODD_LANE2 reads 1 */
static uint64_t scenario_odd_lane(uint32_t count_read, int show) {
  bench_t bench;
  cv_lane_req_t req[CV_LANES];
  cv_egress_req_t egress;
  uint64_t errors;

  bench_start(&bench);
  bench_restart(&bench, 20);
  for (int64_t n = 20; n <= 60; n++) {
    cv_ref_cycle(bench.ref, n);
    for (int lane = 0; lane < CV_LANES; lane++) {
      lane_idle(&req[lane]);
      if (n == 30) {
        req[lane].beat[CV_AR] = 1;
        req[lane].ar.id = 2;
        req[lane].ar.addr = lane == 2 ? 0x40000100 : 0x40000000;
        req[lane].ar.size = 4;
        req[lane].ar.burst = CV_INCR;
      }
    }
    bench_lanes(&bench, n, req);
    memset(&egress, 0, sizeof(egress));
    if (n == 35) {
      egress.valid = 1;
      egress.ready = 1;
      egress.id = 2;
      egress.ax = req[0].ar;
      egress.ax.addr = 0x40000000;
      egress.ax.id = 2;
      egress.ax.size = 4;
      egress.ax.burst = CV_INCR;
    }
    cv_ref_egress_req(bench.ref, n, CV_AR, &egress);
  }
  cv_ref_apb(bench.ref, 60, 0, CV_REG_CNT_ODD_LANE0 + 8, 0, 0, count_read, 0);
  errors = drain_errors(bench.ref, show);
  cv_ref_free(bench.ref);
  return errors;
}

/* Three different lanes: nothing may leave */
static uint64_t scenario_no_majority(int leak, int show) {
  bench_t bench;
  cv_lane_req_t req[CV_LANES];
  cv_egress_req_t egress;
  uint64_t errors;

  bench_start(&bench);
  bench_restart(&bench, 20);
  for (int64_t n = 20; n <= 60; n++) {
    cv_ref_cycle(bench.ref, n);
    for (int lane = 0; lane < CV_LANES; lane++) {
      lane_idle(&req[lane]);
      if (n > 34) {
        req[lane].ready[CV_AW] = 0;
        req[lane].ready[CV_AR] = 0;
      }
      if (n == 30) {
        req[lane].beat[CV_AR] = 1;
        req[lane].ar.addr = 0x40000000 + 0x100 * (uint64_t)lane;
        req[lane].ar.size = 4;
      }
    }
    bench_lanes(&bench, n, req);
    memset(&egress, 0, sizeof(egress));
    if (leak && n == 35) {
      egress.valid = 1;
      egress.ready = 1;
      egress.ax = req[0].ar;
    }
    cv_ref_egress_req(bench.ref, n, CV_AR, &egress);
  }
  errors = drain_errors(bench.ref, show);
  cv_ref_free(bench.ref);
  return errors;
}

static void ax_device(cv_ax_t *ax, uint8_t id, uint64_t addr) {
  memset(ax, 0, sizeof(*ax));
  ax->id = id;
  ax->addr = addr;
  ax->size = 4;
  ax->burst = CV_INCR;
}

static void egress_ax(cv_egress_req_t *req, const cv_ax_t *ax, int ready) {
  memset(req, 0, sizeof(*req));
  req->valid = 1;
  req->ready = (uint8_t)ready;
  req->id = ax->id;
  req->ax = *ax;
}

/*
 * S = 2. Device AWs handed over at t = 30, 31 and 32 are voted at 33, 34 and 35. The first is
 * presented at 35 and stalls, the second waits behind it and the third is still at the voter.
 * The first lane sees lane_reset_o at 40. AW1 is accepted at 45 and AW2 at 46, then the two cut
 * bursts get one null W beat each and both B come back and are dropped, so CNT_RSP_DROPPED reads 2.
 */
enum { KEEP_EXACT, KEEP_LOSE_SECOND, KEEP_LEAK_THIRD, KEEP_WITHDRAW, KEEP_COUNT_ONE, KEEP_STRAY, KEEP_READY };

static uint64_t scenario_sup_keep(int variant, int show) {
  bench_t bench;
  cv_lane_req_t req[CV_LANES];
  cv_egress_req_t egress;
  cv_ax_t aw[3];
  uint64_t errors;
  unsigned dropped_read = variant == KEEP_COUNT_ONE ? 1 : variant == KEEP_STRAY ? 3 : 2;

  bench_start(&bench);
  bench_restart(&bench, 20);
  for (int i = 0; i < 3; i++) {
    ax_device(&aw[i], (uint8_t)(i + 1), 0x40000100u + 0x100u * (uint64_t)i);
  }
  for (int64_t n = 20; n <= 80; n++) {
    cv_ref_cycle(bench.ref, n);
    cv_ref_sup_request(bench.ref, n, n >= 33 && n < 45);
    if (n == 40) {
      cv_ref_lane_reset_rise(bench.ref, n);
    }
    for (int lane = 0; lane < CV_LANES; lane++) {
      lane_idle(&req[lane]);
      if (n >= 30 && n <= 32) {
        req[lane].beat[CV_AW] = 1;
        req[lane].aw = aw[n - 30];
      }
      if (n >= 40) {
        req[lane].ready[CV_AW] = variant == KEEP_READY && n == 42;
        req[lane].ready[CV_AR] = 0;
        req[lane].reset = 1;
      }
    }
    bench_lanes(&bench, n, req);

    memset(&egress, 0, sizeof(egress));
    if (n >= 35 && n <= 45 && !(variant == KEEP_WITHDRAW && n == 41)) {
      egress_ax(&egress, &aw[0], n == 45);
    }
    if (n == 46 && variant != KEEP_LOSE_SECOND) {
      egress_ax(&egress, &aw[1], 1);
    }
    if (n == 47 && variant == KEEP_LEAK_THIRD) {
      egress_ax(&egress, &aw[2], 1);
    }
    cv_ref_egress_req(bench.ref, n, CV_AW, &egress);
    memset(&egress, 0, sizeof(egress));
    if (n == 47 || n == 48) {
      egress.valid = 1;
      egress.ready = 1;
      egress.w.last = 1;
    }
    cv_ref_egress_req(bench.ref, n, CV_W, &egress);
    memset(&egress, 0, sizeof(egress));
    cv_ref_egress_req(bench.ref, n, CV_AR, &egress);
    cv_ref_egress_b(bench.ref, n, n == 55 || n == 56, (uint8_t)(n - 54), CV_OKAY);
    cv_ref_egress_b(bench.ref, n, variant == KEEP_STRAY && n == 60, 9, CV_OKAY);
  }
  cv_ref_apb(bench.ref, 80, 0, CV_REG_CNT_RSP_DROPPED, 0, 0, dropped_read, 0);
  cv_ref_finish(bench.ref, 81);
  errors = drain_errors(bench.ref, show);
  cv_ref_free(bench.ref);
  return errors;
}

/*
 * Writes A (ID 1, SRAM), B (ID 1, device) and C (ID 2, device) are voted in that order. The
 * egress returns B's response at 45 and C's at 54. A's B reaches the lanes at 55, so from 56 on
 * both device B may go, and B goes first because its write is older.
 */
static uint64_t scenario_b_order(int younger_first, int show) {
  bench_t bench;
  cv_lane_req_t req[CV_LANES];
  cv_egress_req_t egress;
  cv_lane_rsp_t rsp;
  cv_ax_t aw[3];
  uint64_t errors;

  bench_start(&bench);
  bench_restart(&bench, 20);
  ax_device(&aw[0], 1, 0x80000040u);
  ax_device(&aw[1], 1, 0x40000100u);
  ax_device(&aw[2], 2, 0x40000200u);
  for (int64_t n = 20; n <= 70; n++) {
    cv_ref_cycle(bench.ref, n);
    for (int lane = 0; lane < CV_LANES; lane++) {
      lane_idle(&req[lane]);
      req[lane].ready[CV_W] = n >= 34 && n <= 36;
      if (n >= 30 && n <= 32) {
        req[lane].beat[CV_AW] = 1;
        req[lane].aw = aw[n - 30];
      }
      if (n >= 34 && n <= 36) {
        req[lane].beat[CV_W] = 1;
        req[lane].w.data[0] = 0x1000u + (uint64_t)n;
        req[lane].w.strb = 0xffff;
        req[lane].w.last = 1;
      }
    }
    bench_lanes(&bench, n, req);

    memset(&egress, 0, sizeof(egress));
    if (n == 36 || n == 37) {
      egress_ax(&egress, &aw[n - 35], 1);
    }
    cv_ref_egress_req(bench.ref, n, CV_AW, &egress);
    memset(&egress, 0, sizeof(egress));
    if (n == 40 || n == 41) {
      egress.valid = 1;
      egress.ready = 1;
      egress.w.data[0] = 0x1000u + (uint64_t)(n - 5);
      egress.w.strb = 0xffff;
      egress.w.last = 1;
    }
    cv_ref_egress_req(bench.ref, n, CV_W, &egress);
    memset(&egress, 0, sizeof(egress));
    cv_ref_egress_req(bench.ref, n, CV_AR, &egress);
    cv_ref_egress_b(bench.ref, n, n == 45 || n == 54, n == 45 ? 1 : 2, CV_OKAY);

    memset(&rsp, 0, sizeof(rsp));
    rsp.rready = 1;
    rsp.bready = 1;
    if (n == 55 || n == 56 || n == 57) {
      rsp.bvalid = 1;
      rsp.b.id = n == 55 ? 1 : (uint8_t)((n == 56) == !younger_first ? 1 : 2);
    }
    bench_common(&bench, n, &rsp);
  }
  cv_ref_finish(bench.ref, 71);
  errors = drain_errors(bench.ref, show);
  cv_ref_free(bench.ref);
  return errors;
}

/*
 * Lane 2 is retired at 22, so the two remaining lanes hand over device writes that the hold
 * buffer takes. Write k has its AW at t = 40 + k and its W beat at t = 44 + k, S = 2. The lanes
 * get a posted OKAY, and the device sees the write only after the commit at 80, with ID bit 4.
 */
enum {
  DMR_EXACT,
  DMR_DIRECT,
  DMR_BEFORE_COMMIT,
  DMR_NO_OKAY,
  DMR_OKAY_SLVERR,
  DMR_ROLLBACK,
  DMR_STATUS_TMR,
  DMR_EARLY_FULL,
  DMR_EARLY_ROOM
};

static uint64_t scenario_dmr(int variant, int show) {
  bench_t bench;
  cv_lane_req_t req[CV_LANES];
  cv_egress_req_t egress;
  cv_lane_rsp_t rsp;
  cv_ax_t aw[17];
  uint64_t errors;
  int early = variant == DMR_EARLY_FULL || variant == DMR_EARLY_ROOM;
  int writes = variant == DMR_EARLY_FULL ? 17 : early ? 16 : 1;
  int64_t release = early ? 70 : variant == DMR_BEFORE_COMMIT ? 60 : 85;

  bench_start(&bench);
  bench_restart(&bench, 20);
  for (int k = 0; k < writes; k++) {
    ax_device(&aw[k], (uint8_t)(k & 0xf), 0x40000000u + 0x10u * (uint64_t)k);
  }
  for (int64_t n = 20; n <= 120; n++) {
    cv_ref_cycle(bench.ref, n);
    if (n == 22) {
      cv_ref_apb(bench.ref, n, 1, CV_REG_CTRL, 0x3, 0xf, 0, 0);
    }
    if (n == 60) {
      uint32_t status = variant == DMR_STATUS_TMR ? 0x23u : 0x1023u;
      cv_ref_apb(bench.ref, n, 0, CV_REG_STATUS, 0, 0, status, 0);
    }
    if (n == 80 && !early) {
      if (variant == DMR_ROLLBACK) {
        cv_ref_rollback(bench.ref, n);
      } else {
        cv_ref_commit(bench.ref, n);
      }
    }
    for (int lane = 0; lane < CV_LANES; lane++) {
      lane_idle(&req[lane]);
      if (lane == 2 && n > 22) {
        memset(&req[lane], 0, sizeof(req[lane]));
        req[lane].reset = 1;
        continue;
      }
      if (n >= 40 && n < 40 + writes) {
        req[lane].beat[CV_AW] = 1;
        req[lane].aw = aw[n - 40];
      }
      req[lane].ready[CV_W] = n >= 44 && n < 44 + writes;
      if (n >= 44 && n < 44 + writes) {
        req[lane].beat[CV_W] = 1;
        req[lane].w.data[0] = 0x5000u + (uint64_t)n;
        req[lane].w.strb = 0xffff;
        req[lane].w.last = 1;
      }
    }
    bench_lanes(&bench, n, req);

    /* the oldest write leaves with ID bit 4, the whole beat right after its AW */
    memset(&egress, 0, sizeof(egress));
    if (n == release && variant != DMR_ROLLBACK) {
      egress_ax(&egress, &aw[0], 1);
      egress.id = variant == DMR_DIRECT ? aw[0].id : (uint8_t)(aw[0].id | 0x10u);
    }
    cv_ref_egress_req(bench.ref, n, CV_AW, &egress);
    memset(&egress, 0, sizeof(egress));
    if (n == release + 1 && variant != DMR_ROLLBACK) {
      egress.valid = 1;
      egress.ready = 1;
      egress.w.data[0] = 0x5000u + 44u;
      egress.w.strb = 0xffff;
      egress.w.last = 1;
    }
    cv_ref_egress_req(bench.ref, n, CV_W, &egress);
    memset(&egress, 0, sizeof(egress));
    cv_ref_egress_req(bench.ref, n, CV_AR, &egress);
    cv_ref_egress_b(bench.ref, n, n == release + 10 && variant != DMR_ROLLBACK, (uint8_t)(aw[0].id | 0x10u), CV_OKAY);

    /* posted OKAYs, one a cycle from 52 in write order; a write that does not fit waits */
    memset(&rsp, 0, sizeof(rsp));
    rsp.rready = 1;
    rsp.bready = 1;
    if (variant != DMR_NO_OKAY) {
      int k = (int)(n - 52);
      if (k == 16) {
        k = n >= release + 14 ? 16 : -1;
      } else if (n > 52 + 16 && writes == 17 && n == release + 14) {
        k = 16;
      }
      if (k >= 0 && k < writes && k < 16) {
        rsp.bvalid = 1;
        rsp.b.id = aw[k].id;
        rsp.b.resp = variant == DMR_OKAY_SLVERR ? CV_SLVERR : CV_OKAY;
      } else if (k == 16 && writes == 17) {
        rsp.bvalid = 1;
        rsp.b.id = aw[16].id;
      }
    }
    bench_common(&bench, n, &rsp);
  }
  cv_ref_finish(bench.ref, 121);
  errors = drain_errors(bench.ref, show);
  cv_ref_free(bench.ref);
  return errors;
}

/* LANE_OFFSET 0 is written before the restart at R = 20, so every lane sees halt fall at 20 */
static uint64_t scenario_restart_offsets(int old_offsets, int show) {
  bench_t bench;
  uint64_t errors;

  bench_start(&bench);
  cv_ref_cycle(bench.ref, 10);
  cv_ref_apb(bench.ref, 10, 1, CV_REG_LANE_OFFSET, 0, 0xf, 0, 0);
  for (int lane = 0; lane < CV_LANES; lane++) {
    cv_ref_cycle(bench.ref, 20 + (old_offsets ? lane : 0));
    cv_ref_halt_fall(bench.ref, lane, 20 + (old_offsets ? lane : 0));
  }
  expect(cv_ref_skew(bench.ref) == 0, "skew from the newly loaded offsets");
  errors = drain_errors(bench.ref, show);
  cv_ref_free(bench.ref);
  return errors;
}


/* RECOVERY RULES */

static void test_state_vote(void) {
  uint64_t word[CV_LANES] = {5, 5, 5};
  cv_state_vote_t vote = cv_state_vote(7, word);
  expect(vote.ok && vote.word == 5 && vote.odd_lane < 0, "state vote all agree");

  word[2] = 9;
  vote = cv_state_vote(7, word);
  expect(vote.ok && vote.word == 5 && vote.odd_lane == 2, "state vote lane 2 odd");

  word[0] = 9;
  word[2] = 5;
  vote = cv_state_vote(7, word);
  expect(vote.ok && vote.word == 5 && vote.odd_lane == 0, "state vote lane 0 odd");

  word[1] = 7;
  vote = cv_state_vote(7, word);
  expect(!vote.ok && !vote.too_few, "state vote no majority");

  vote = cv_state_vote(6, word);
  expect(!vote.ok && vote.odd_lane < 0, "state vote DMR mismatch");

  word[1] = 5;
  vote = cv_state_vote(6, word);
  expect(vote.ok && vote.word == 5 && vote.odd_lane < 0, "state vote DMR agree");

  vote = cv_state_vote(4, word);
  expect(vote.too_few && !vote.ok, "state vote with one lane asks for a full reset");
}

static void undo_write(cv_undo_t *undo, uint64_t txn, uint64_t offset, uint8_t value, unsigned beats) {
  uint8_t data[CV_STRB_BYTES];
  memset(data, value, sizeof(data));
  for (unsigned beat = 0; beat < beats; beat++) {
    cv_undo_beat(undo, txn, offset + 16u * beat, data, 0xffff);
  }
}

static void test_undo(void) {
  cv_undo_t *undo = cv_undo_new(4096, 4);

  undo_write(undo, 1, 0, 0x11, 4);
  undo_write(undo, 2, 64, 0x22, 1);
  expect(cv_undo_entries(undo) == 2, "one entry per written row of a write");
  cv_undo_commit(undo);
  expect(cv_undo_entries(undo) == 0 && cv_undo_image(undo, 64) == 0x22, "commit empties the log and takes the image");

  undo_write(undo, 3, 0, 0x33, 1);
  undo_write(undo, 4, 0, 0x44, 1);
  undo_write(undo, 5, 120, 0x55, 1);
  expect(cv_undo_entries(undo) == 3, "a row written again is logged again");
  expect(cv_undo_shadow(undo, 0) == 0x44 && cv_undo_shadow(undo, 112) == 0x55, "shadow follows the writes");
  expect(cv_undo_rollback(undo) == 0, "newest-first replay gives the committed image");
  expect(cv_undo_shadow(undo, 0) == 0x11 && cv_undo_shadow(undo, 16) == 0x11 && cv_undo_shadow(undo, 112) == 0,
         "rolled-back rows hold their committed bytes");

  undo_write(undo, 6, 128, 0x66, 8);
  expect(cv_undo_entries(undo) == 2, "a burst over two rows takes two entries");
  undo_write(undo, 7, 512, 0x77, 1);
  undo_write(undo, 8, 576, 0x78, 1);
  expect(cv_undo_entries(undo) == 4 && !cv_undo_unrecoverable(undo), "a full log is still recoverable");
  undo_write(undo, 9, 640, 0x79, 1);
  expect(cv_undo_unrecoverable(undo) && cv_undo_entries(undo) == 4, "a write past a full log is not logged");
  expect(cv_undo_rollback(undo) < 0, "rollback of an overflowed epoch is refused");

  undo_write(undo, 10, 4096, 0x99, 1);
  expect(cv_undo_entries(undo) == 0, "writes past the lane area are not logged");
  cv_undo_free(undo);
}

static cv_hold_write_t hold_write(uint32_t serial, unsigned beats) {
  cv_hold_write_t write;
  memset(&write, 0, sizeof(write));
  write.addr = 0x10000000u + 64u * serial;
  write.serial = serial;
  write.beats = beats;
  write.id = (uint8_t)(serial & 0xfu);
  return write;
}

static int hold_place(cv_hold_t *hold, uint32_t serial, unsigned beats, unsigned *early) {
  cv_hold_write_t write = hold_write(serial, beats);
  return cv_hold_place(hold, &write, early);
}

static void test_hold(void) {
  cv_hold_t *hold = cv_hold_new(CV_HOLD_WRITES, CV_HOLD_BEATS);
  unsigned early;
  int order_ok = 1;

  for (uint32_t serial = 1; serial <= 3; serial++) {
    expect(hold_place(hold, serial, 1, &early) == 1 && early == 0, "a write with room is placed");
  }
  expect(cv_hold_drain_one(hold, NULL) == 0, "uncommitted writes do not leave");
  cv_hold_commit(hold);
  hold_place(hold, 4, 1, &early);
  hold_place(hold, 5, 1, &early);
  while (cv_hold_drain_one(hold, NULL)) {
  }
  expect(cv_hold_released_count(hold) == 3 && cv_hold_count(hold) == 5, "released writes keep their slot until B");
  expect(cv_hold_rollback(hold) == 2 && cv_hold_count(hold) == 3, "rollback discards the uncommitted writes");
  for (uint8_t id = 1; id <= 3; id++) {
    expect(cv_hold_b(hold, id, CV_OKAY) == 0, "held write B OKAY is absorbed");
  }
  expect(cv_hold_count(hold) == 0 && cv_hold_open(hold) == 0, "a B frees the slot of its write");
  hold_place(hold, 4, 1, &early);
  hold_place(hold, 5, 1, &early);
  cv_hold_commit(hold);
  while (cv_hold_drain_one(hold, NULL)) {
  }
  for (unsigned i = 0; i < cv_hold_released_count(hold); i++) {
    order_ok &= cv_hold_released(hold, i)->serial == i + 1;
  }
  expect(cv_hold_released_count(hold) == 5 && order_ok, "re-issued writes leave once, in order");
  cv_hold_b(hold, 4, CV_OKAY);
  cv_hold_b(hold, 5, CV_OKAY);

  for (uint32_t serial = 16; serial < 16 + CV_HOLD_WRITES; serial++) {
    hold_place(hold, serial, 1, &early);
  }
  expect(!cv_hold_output_committed(hold), "a full buffer alone releases nothing");
  expect(hold_place(hold, 40, 1, &early) == 0 && early == 1, "a write into a full buffer releases the oldest early and waits");
  expect(cv_hold_output_committed(hold) && cv_hold_released(hold, 5)->serial == 16, "early release is the oldest");
  expect(hold_place(hold, 40, 1, &early) == 0 && early == 0, "the new write waits for the early write's B");
  cv_hold_b(hold, 16 & 0xf, CV_OKAY);
  expect(hold_place(hold, 40, 1, &early) == 1 && early == 0, "the B of the early write frees the slot");
  cv_hold_rollback(hold);

  for (uint32_t serial = 50; serial < 54; serial++) {
    hold_place(hold, serial, 16, &early);
  }
  expect(hold_place(hold, 54, 4, &early) == 1 && early == 1, "64 held W beats make the buffer full");
  expect(cv_hold_b(hold, 50 & 0xf, CV_SLVERR) == 1, "held write B SLVERR posts HELD_B_ERROR");

  expect(hold_place(hold, 60, 100, &early) == 0, "a write longer than the buffer waits for the held writes");
  cv_hold_rollback(hold);
  expect(hold_place(hold, 60, 100, &early) == 1 && cv_hold_released(hold, cv_hold_released_count(hold) - 1)->direct,
         "a write longer than the buffer leaves directly");
  cv_hold_free(hold);
}

/* ESCALATION LADDER */

static int ladder_is(cv_ladder_result_t result, cv_strike_outcome_t outcome, unsigned rung, cv_ladder_action_t action) {
  return result.outcome == outcome && result.rung == rung && result.action == action;
}

/* Repeated episodes on lane 1 inside the window climb every rung, and DMR stops at any strike */
static void test_ladder_climb(void) {
  cv_ladder_t *ladder = cv_ladder_new(1000000u);
  cv_ladder_result_t result;

  result = cv_ladder_strike(ladder, 1, CV_CAUSE_ODD_VOTE, 1000);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_RESYNC), "ladder: first strike opens rung 1 and resyncs");
  result = cv_ladder_strike(ladder, 1, CV_CAUSE_HEARTBEAT, 1001);
  expect(ladder_is(result, CV_STRIKE_LOGGED, 1, CV_LADDER_NONE), "ladder: a strike in an open episode is logged only");
  expect(cv_ladder_status(ladder, 1002) == 0x204u, "ladder: WDT_STATUS rung 1 and episode open on lane 1");
  cv_ladder_restart(ladder, 5000);
  expect(cv_ladder_status(ladder, 5001) == 0x004u, "ladder: the restart closes the episode and keeps the rung");

  result = cv_ladder_strike(ladder, 1, CV_CAUSE_ODD_VOTE, 6000);
  expect(ladder_is(result, CV_STRIKE_OPENED, 2, CV_LADDER_LANE_RESET), "ladder: second episode in the window resets the lane");
  cv_ladder_restart(ladder, 9000);
  result = cv_ladder_strike(ladder, 1, CV_CAUSE_ODD_VOTE, 10000);
  expect(ladder_is(result, CV_STRIKE_OPENED, 3, CV_LADDER_RETIRE), "ladder: third episode in the window retires the lane");
  expect(cv_ladder_mask(ladder) == 5u && cv_ladder_full_reset(ladder) && !cv_ladder_halted(ladder) && !cv_ladder_busy(ladder),
         "ladder: retirement raises the full-reset request and two lanes run on without a sequence");
  expect(cv_ladder_status(ladder, 10000) == 0x00cu, "ladder: WDT_STATUS reads rung 3 of the retired lane");
  result = cv_ladder_strike(ladder, 1, CV_CAUSE_HEARTBEAT, 10001);
  expect(result.outcome == CV_STRIKE_IGNORED && result.action == CV_LADDER_NONE, "ladder: a retired lane is never struck");

  result = cv_ladder_strike(ladder, 0, CV_CAUSE_TIMEOUT, 11000);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_FULL_RESET) && cv_ladder_halted(ladder),
         "ladder: any strike in DMR halts the lanes with the full-reset request");
  cv_ladder_free(ladder);
}

/* The count falls back once the window after the restart has run out */
static void test_ladder_window(void) {
  cv_ladder_t *inside = cv_ladder_new(20000u);
  cv_ladder_t *outside = cv_ladder_new(20000u);
  cv_ladder_result_t result;

  cv_ladder_strike(inside, 2, CV_CAUSE_ODD_VOTE, 100);
  cv_ladder_restart(inside, 3000);
  cv_ladder_strike(outside, 2, CV_CAUSE_ODD_VOTE, 100);
  cv_ladder_restart(outside, 3000);
  expect(cv_ladder_status(outside, 23000) == 0x10u, "ladder: WDT_STATUS keeps the rung to the last cycle of the window");
  expect(cv_ladder_status(outside, 23001) == 0u, "ladder: WDT_STATUS reads 0 once the window has run out");
  result = cv_ladder_strike(inside, 2, CV_CAUSE_ODD_VOTE, 23000);
  expect(ladder_is(result, CV_STRIKE_OPENED, 2, CV_LADDER_LANE_RESET), "ladder: an episode in the last cycle of the window climbs");
  result = cv_ladder_strike(outside, 2, CV_CAUSE_ODD_VOTE, 23001);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_RESYNC), "ladder: an episode after the window starts again at rung 1");
  cv_ladder_free(inside);
  cv_ladder_free(outside);
}

/* A PC upset strikes in every cycle until the halt, and still makes one episode */
static void test_ladder_episode(void) {
  cv_ladder_t *ladder = cv_ladder_new(1000000u);
  cv_ladder_result_t result;
  int logged = 1;
  int resyncs = 0;

  for (int64_t cycle = 2000; cycle < 3000; cycle++) {
    result = cv_ladder_strike(ladder, 1, CV_CAUSE_HEARTBEAT, cycle);
    resyncs += result.action == CV_LADDER_RESYNC;
    if (cycle > 2000) {
      logged &= ladder_is(result, CV_STRIKE_LOGGED, 1, CV_LADDER_NONE);
    }
  }
  expect(resyncs == 1 && logged, "ladder: strikes in every cycle make one episode and one resync");
  cv_ladder_restart(ladder, 4000);
  expect(cv_ladder_status(ladder, 4001) == 0x4u, "ladder: one episode climbs no further than rung 1");
  result = cv_ladder_strike(ladder, 1, CV_CAUSE_TIMEOUT, 5000);
  expect(ladder_is(result, CV_STRIKE_OPENED, 2, CV_LADDER_LANE_RESET), "ladder: the next episode is rung 2");

  result = cv_ladder_strike(ladder, 0, CV_CAUSE_TIMEOUT, 5001);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_NONE),
         "ladder: an episode opened during a sequence asks for no resync of its own");
  result = cv_ladder_strike(ladder, 0, CV_CAUSE_STEP, 5100);
  expect(ladder_is(result, CV_STRIKE_LOGGED, 1, CV_LADDER_LANE_RESET), "ladder: a struck lane that misses a step is reset");
  result = cv_ladder_strike(ladder, 0, CV_CAUSE_STEP, 5200);
  expect(ladder_is(result, CV_STRIKE_LOGGED, 1, CV_LADDER_ROLLBACK), "ladder: a second missed step rolls back");
  cv_ladder_free(ladder);
}

/* Faults that name no lane roll back once per window, and refused ones stop the lanes */
static void test_ladder_faults(void) {
  cv_ladder_t *ladder = cv_ladder_new(50000u);
  cv_ladder_result_t result;

  result = cv_ladder_fault(ladder, 1000, 1);
  expect(ladder_is(result, CV_FAULT_TAKEN, 0, CV_LADDER_ROLLBACK), "ladder: every lane stalled rolls back");
  result = cv_ladder_strike(ladder, 2, CV_CAUSE_ODD_VOTE, 1100);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_NONE), "ladder: a strike during a rollback asks for nothing more");
  cv_ladder_restart(ladder, 4000);
  result = cv_ladder_strike(ladder, 2, CV_CAUSE_ODD_VOTE, 4100);
  expect(ladder_is(result, CV_STRIKE_OPENED, 2, CV_LADDER_LANE_RESET), "ladder: the rollback restart starts the lane's window");
  cv_ladder_restart(ladder, 8000);
  result = cv_ladder_fault(ladder, 8100, 1);
  expect(ladder_is(result, CV_FAULT_TAKEN, 0, CV_LADDER_FULL_RESET),
         "ladder: a checkpoint between two rollbacks does not end the rollback window");
  cv_ladder_free(ladder);

  ladder = cv_ladder_new(50000u);
  cv_ladder_strike(ladder, 2, CV_CAUSE_ODD_VOTE, 100);
  cv_ladder_restart(ladder, 3000);
  cv_ladder_strike(ladder, 2, CV_CAUSE_ODD_VOTE, 4000);
  cv_ladder_restart(ladder, 7000);
  result = cv_ladder_fault(ladder, 8000, 1);
  expect(ladder_is(result, CV_FAULT_TAKEN, 0, CV_LADDER_ROLLBACK), "ladder: checkpoint restarts start no rollback window");
  result = cv_ladder_strike(ladder, 2, CV_CAUSE_ODD_VOTE, 8200);
  expect(ladder_is(result, CV_STRIKE_OPENED, 3, CV_LADDER_RETIRE), "ladder: rung 3 retires even during a rollback");
  cv_ladder_free(ladder);

  ladder = cv_ladder_new(50000u);
  cv_ladder_fault(ladder, 1000, 1);
  cv_ladder_restart(ladder, 4000);
  result = cv_ladder_fault(ladder, 54000, 1);
  expect(ladder_is(result, CV_FAULT_TAKEN, 0, CV_LADDER_FULL_RESET) && cv_ladder_halted(ladder),
         "ladder: a second rollback inside the window halts with the full-reset request");
  result = cv_ladder_strike(ladder, 0, CV_CAUSE_ODD_VOTE, 54100);
  expect(result.outcome == CV_STRIKE_IGNORED, "ladder: nothing is struck once the lanes are stopped");
  cv_ladder_reset(ladder, 7u);
  cv_ladder_fault(ladder, 1000, 1);
  cv_ladder_restart(ladder, 4000);
  result = cv_ladder_fault(ladder, 54001, 1);
  expect(ladder_is(result, CV_FAULT_TAKEN, 0, CV_LADDER_ROLLBACK), "ladder: a rollback after the window is taken");
  cv_ladder_restart(ladder, 60000);
  result = cv_ladder_fault(ladder, 200000, 0);
  expect(ladder_is(result, CV_FAULT_TAKEN, 0, CV_LADDER_FULL_RESET), "ladder: a rollback that is not allowed halts the lanes");
  cv_ladder_free(ladder);

  /* DMR mismatch after a ladder retirement */
  ladder = cv_ladder_new(1000000u);
  for (int episode = 0; episode < 3; episode++) {
    result = cv_ladder_strike(ladder, 2, CV_CAUSE_ODD_VOTE, 1000 + 10000 * episode);
    cv_ladder_restart(ladder, 5000 + 10000 * episode);
  }
  expect(result.action == CV_LADDER_RETIRE && cv_ladder_mask(ladder) == 3u, "ladder: lane 2 retired after three episodes");
  result = cv_ladder_fault(ladder, 40000, 1);
  expect(ladder_is(result, CV_FAULT_TAKEN, 0, CV_LADDER_FULL_RESET) && cv_ladder_halted(ladder),
         "ladder: a DMR mismatch after a retirement halts the lanes");
  cv_ladder_free(ladder);
}

/* Either reset in mid-escalation clears every episode, rung and window */
static void test_ladder_reset(void) {
  cv_ladder_t *ladder = cv_ladder_new(1000000u);
  cv_ladder_result_t result;

  cv_ladder_strike(ladder, 0, CV_CAUSE_ODD_VOTE, 100);
  cv_ladder_restart(ladder, 3000);
  cv_ladder_strike(ladder, 0, CV_CAUSE_ODD_VOTE, 4000);
  cv_ladder_reset(ladder, 7u);
  expect(cv_ladder_status(ladder, 4001) == 0u && !cv_ladder_busy(ladder), "ladder: a reset clears WDT_STATUS");
  result = cv_ladder_strike(ladder, 0, CV_CAUSE_ODD_VOTE, 9000);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_RESYNC), "ladder: the first episode after a reset is rung 1");

  cv_ladder_restart(ladder, 12000);
  cv_ladder_disable(ladder, 2);
  result = cv_ladder_strike(ladder, 2, CV_CAUSE_ODD_VOTE, 13000);
  expect(result.outcome == CV_STRIKE_IGNORED, "ladder: a lane retired by software is never struck");
  result = cv_ladder_strike(ladder, 1, CV_CAUSE_ODD_VOTE, 13001);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_FULL_RESET), "ladder: software DMR also stops at any strike");
  cv_ladder_checkpoint(ladder, 14000);
  expect(!cv_ladder_busy(ladder), "ladder: no sequence starts once the lanes are stopped");
  cv_ladder_free(ladder);
}

/* A lane enabled again by software is struck once it is back in the vote mask */
static void test_ladder_rejoin(void) {
  cv_ladder_t *ladder = cv_ladder_new(1000000u);
  cv_ladder_result_t result;

  cv_ladder_disable(ladder, 0);
  result = cv_ladder_strike(ladder, 0, CV_CAUSE_HEARTBEAT, 100);
  expect(result.outcome == CV_STRIKE_IGNORED, "ladder: a retired lane is not struck before it rejoins");
  cv_ladder_enable(ladder, 0);
  expect(cv_ladder_mask(ladder) == 7u, "ladder: the rejoined lane is back in the vote mask");
  result = cv_ladder_strike(ladder, 0, CV_CAUSE_HEARTBEAT, 200);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_RESYNC), "ladder: the rejoined lane opens an episode at rung 1");
  cv_ladder_free(ladder);
}

/* Software retirement in and out of a sequence, and a rung-3 strike for a step missed in a
   rollback */
static void test_ladder_retire(void) {
  cv_ladder_t *ladder = cv_ladder_new(50000u);
  cv_ladder_result_t result;

  cv_ladder_request(ladder, CV_REQUEST_CHECKPOINT, 100, 1);
  expect(cv_ladder_retire(ladder, 1) == 1 && cv_ladder_mask(ladder) == 5u, "ladder: a lane retired in a checkpoint leaves it");
  expect(cv_ladder_retire(ladder, 0) == 0 && cv_ladder_mask(ladder) == 5u, "ladder: a retirement leaving one lane of the vote is refused");
  cv_ladder_restart(ladder, 2000);
  expect(cv_ladder_mask(ladder) == 5u && !cv_ladder_full_reset(ladder), "ladder: the retired lane stays out at the restart");
  cv_ladder_enable(ladder, 1);

  result = cv_ladder_strike(ladder, 2, CV_CAUSE_HEARTBEAT, 3000);
  cv_ladder_restart(ladder, 4000);
  result = cv_ladder_strike(ladder, 2, CV_CAUSE_HEARTBEAT, 5000);
  expect(ladder_is(result, CV_STRIKE_OPENED, 2, CV_LADDER_LANE_RESET), "ladder: rung 2 before the retirement checks");
  expect(cv_ladder_retire(ladder, 0) == 1 && cv_ladder_mask(ladder) == 6u, "ladder: a lane reset within the sequence still counts as a member");
  cv_ladder_restart(ladder, 6000);
  cv_ladder_enable(ladder, 0);
  cv_ladder_request(ladder, CV_REQUEST_CHECKPOINT, 7000, 1);
  cv_ladder_restart(ladder, 8000);

  result = cv_ladder_strike(ladder, 2, CV_CAUSE_HEARTBEAT, 109000);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_RESYNC), "ladder: the rejoined lane starts again at rung 1");
  cv_ladder_restart(ladder, 110000);
  result = cv_ladder_strike(ladder, 2, CV_CAUSE_HEARTBEAT, 111000);
  cv_ladder_restart(ladder, 112000);
  result = cv_ladder_request(ladder, CV_REQUEST_ROLLBACK, 13000, 1);
  expect(result.action == CV_LADDER_ROLLBACK, "ladder: a software rollback before the rung-3 strike");
  result = cv_ladder_strike(ladder, 2, CV_CAUSE_STEP, 114000);
  expect(ladder_is(result, CV_STRIKE_OPENED, 3, CV_LADDER_RETIRE), "ladder: a step missed in a rollback at rung 3 retires the lane");
  expect(cv_ladder_mask(ladder) == 3u && cv_ladder_full_reset(ladder) && !cv_ladder_halted(ladder),
         "ladder: the rollback goes on in DMR with the full-reset request raised");
  cv_ladder_restart(ladder, 115000);
  cv_ladder_request(ladder, CV_REQUEST_CHECKPOINT, 16000, 1);
  cv_ladder_restart(ladder, 117000);
  expect(cv_ladder_mask(ladder) == 3u, "ladder: a lane retired at rung 3 does not come back at a checkpoint");
  cv_ladder_free(ladder);
}

static void test_ladder_requests(void) {
  cv_ladder_t *ladder = cv_ladder_new(50000u);
  cv_ladder_result_t result;

  result = cv_ladder_request(ladder, CV_REQUEST_CHECKPOINT, 100, 1);
  expect(result.outcome == CV_REQUEST_TAKEN && result.action == CV_LADDER_CHECKPOINT && cv_ladder_busy(ladder),
         "requests: a checkpoint request while the lanes run starts a checkpoint");
  result = cv_ladder_request(ladder, CV_REQUEST_CHECKPOINT, 200, 1);
  expect(result.outcome == CV_REQUEST_HELD && result.action == CV_LADDER_NONE,
         "requests: a checkpoint request in a checkpoint is held for its restart");
  result = cv_ladder_request(ladder, CV_REQUEST_ROLLBACK, 300, 1);
  expect(result.outcome == CV_REQUEST_HELD && result.action == CV_LADDER_NONE && !cv_ladder_rollback(ladder),
         "requests: a rollback request in a checkpoint is held for its restart");
  cv_ladder_restart(ladder, 1000);
  expect(cv_ladder_started(ladder) == CV_LADDER_ROLLBACK && cv_ladder_busy(ladder) && cv_ladder_rollback(ladder),
         "requests: the restart starts the held rollback");
  result = cv_ladder_request(ladder, CV_REQUEST_ROLLBACK, 1100, 1);
  expect(result.outcome == CV_REQUEST_DROPPED, "requests: a rollback request in a rollback is dropped");
  result = cv_ladder_strike(ladder, 2, CV_CAUSE_ODD_VOTE, 1150);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_NONE), "requests: an episode opened in a rollback asks for no resync");
  cv_ladder_restart(ladder, 2000);
  expect(cv_ladder_started(ladder) == CV_LADDER_CHECKPOINT && cv_ladder_busy(ladder) && !cv_ladder_rollback(ladder),
         "requests: the checkpoint held through the rollback starts at its restart");
  cv_ladder_restart(ladder, 3000);
  expect(cv_ladder_started(ladder) == CV_LADDER_NONE && !cv_ladder_busy(ladder), "requests: nothing is held after that");
  result = cv_ladder_request(ladder, CV_REQUEST_ROLLBACK, 4000, 1);
  expect(result.outcome == CV_REQUEST_TAKEN && result.action == CV_LADDER_FULL_RESET && cv_ladder_halted(ladder),
         "requests: a rollback request inside the rollback window is refused");
  cv_ladder_free(ladder);

  ladder = cv_ladder_new(50000u);
  cv_ladder_request(ladder, CV_REQUEST_ROLLBACK, 100, 1);
  cv_ladder_left_out(ladder, 1);
  cv_ladder_restart(ladder, 1000);
  expect(cv_ladder_mask(ladder) == 5u, "left out: the lane stays out after the rollback's restart");
  result = cv_ladder_strike(ladder, 1, CV_CAUSE_HEARTBEAT, 1100);
  expect(result.outcome == CV_STRIKE_IGNORED, "left out: the left-out lane is not struck");
  cv_ladder_checkpoint(ladder, 1200);
  cv_ladder_restart(ladder, 2000);
  expect(cv_ladder_mask(ladder) == 7u, "left out: the lane rejoins at the next checkpoint's restart");
  cv_ladder_free(ladder);

  ladder = cv_ladder_new(50000u);
  cv_ladder_request(ladder, CV_REQUEST_ROLLBACK, 100, 1);
  cv_ladder_left_out(ladder, 1);
  cv_ladder_restart(ladder, 1000);
  result = cv_ladder_strike(ladder, 2, CV_CAUSE_ODD_VOTE, 1100);
  expect(ladder_is(result, CV_STRIKE_OPENED, 1, CV_LADDER_FULL_RESET) && cv_ladder_halted(ladder),
         "left out: a strike on a remaining lane stops the DMR pair with the full-reset request");
  cv_ladder_free(ladder);
}

/* SRAM write, commit, second write, rollback: the image holds the first write */
static uint64_t scenario_rollback(int variant, uint64_t compare_value, int show) {
  bench_t bench;
  cv_lane_req_t req[CV_LANES];
  cv_lane_rsp_t rsp;
  uint64_t errors;
  uint64_t data[2];

  bench_start(&bench);
  bench_restart(&bench, 20);
  for (int64_t n = 20; n <= 120; n++) {
    cv_ref_cycle(bench.ref, n);
    for (int lane = 0; lane < CV_LANES; lane++) {
      lane_idle(&req[lane]);
      if (n == 30 || n == 70) {
        req[lane].beat[CV_AW] = 1;
        req[lane].aw.id = 1;
        req[lane].aw.addr = (variant == 2 && n == 70) ? 0x10000040 : 0x80000040;
        req[lane].aw.size = 4;
        req[lane].aw.burst = CV_INCR;
      }
      if (n == 40 || n == 80) {
        req[lane].ready[CV_W] = 1;
        req[lane].beat[CV_W] = 1;
        req[lane].w.data[0] = n == 40 ? 0x1111111111111111ull : 0x2222222222222222ull;
        req[lane].w.strb = 0xffff;
        req[lane].w.last = 1;
      }
    }
    bench_lanes(&bench, n, req);
    bench_egress_idle(&bench, n);
    memset(&rsp, 0, sizeof(rsp));
    rsp.rready = 1;
    rsp.bready = 1;
    if (n == 50 || (n == 90 && variant != 2)) {
      rsp.bvalid = 1;
      rsp.b.id = 1;
      rsp.b.resp = CV_OKAY;
    }
    bench_common(&bench, n, &rsp);
    if (n == 60) {
      cv_ref_commit(bench.ref, n);
    }
    if (n == 100) {
      cv_ref_rollback(bench.ref, n);
    }
  }
  data[0] = compare_value;
  data[1] = 0;
  if (variant == 2) {
    /* only the rollback rule counts here, because the device write is never served */
    const char *text;
    errors = 0;
    while ((text = cv_ref_next_error(bench.ref)) != NULL) {
      if (show) {
        printf("  model: %s\n", text);
      }
      errors += strstr(text, "output-committed") != NULL;
    }
  } else {
    errors = drain_errors(bench.ref, show);
  }
  if (cv_ref_image_compare(bench.ref, 0x40, data) != 0) {
    errors++;
    if (show) {
      printf("  committed image differs at 0x40\n");
    }
  }
  cv_ref_free(bench.ref);
  return errors;
}

/* EVENT LOG */

static cv_record_t record_of(uint64_t stamp, unsigned code, unsigned lane, uint64_t addr, unsigned syndrome) {
  cv_record_t record;
  record.stamp = stamp;
  record.code = code;
  record.lane = lane;
  record.addr = addr;
  record.syndrome = syndrome;
  return record;
}

static int ring_ok(cv_evlog_t *log, unsigned index, cv_record_t record) {
  return cv_evlog_check_record(log, index, &record) == NULL;
}

static void test_evlog_records(void) {
  cv_evlog_t *log = cv_evlog_new();
  cv_evlog_counts_t counts;
  uint64_t bits[2] = {0x1234ull, 20ull | (2ull << 5) | (0x3000ull << 7) | (0x1a5ull << 55)};
  cv_record_t record = cv_record_unpack(bits);
  expect(record.stamp == 0x1234u && record.code == 20u && record.lane == 2u && record.addr == 0x3000u &&
             record.syndrome == 0x1a5u,
         "evlog: record fields unpacked");

  /* Data bit 0 sits at Hamming position 3 */
  unsigned one[1] = {0};
  unsigned two[2] = {0, 1};
  expect(cv_evlog_syndrome(1, one) == 0x103u, "evlog: one flipped data bit gives {1, 3}");
  expect(cv_evlog_syndrome(2, two) == (3u ^ 5u), "evlog: two flipped bits give {0, 3 ^ 5}");

  /* A TMR injection: INJECTION two cycles after the write, TMR_CORRECTED later */
  cv_evlog_power_on(log, 100);
  cv_evlog_port_open(log, 150, 160);
  cv_evlog_tmr_injection(log, 1000, 0x24u, 2u);
  cv_evlog_wdt_timeout(log, 2000, 50);
  counts = cv_evlog_counts(log, 1000000);
  expect(counts.records_min == 3 && counts.records_max == 3 && counts.drops_max == 0, "evlog: three records, none dropped");
  cv_evlog_check_start(log);
  expect(ring_ok(log, 0, record_of(902, CV_EVT_INJECTION, 2, 0x24, 3)), "evlog: injection record at write + 2");
  expect(!ring_ok(log, 1, record_of(903, CV_EVT_TMR_CORRECTED, 0, 13, 0)), "evlog: correction before write + 4 is caught");
  expect(ring_ok(log, 1, record_of(906, CV_EVT_TMR_CORRECTED, 0, 13, 0)), "evlog: correction record for unit 13");
  expect(!ring_ok(log, 2, record_of(1951, CV_EVT_WDT_TIMEOUT, 0, 0, 0)), "evlog: early timeout record is caught");
  expect(ring_ok(log, 2, record_of(1952, CV_EVT_WDT_TIMEOUT, 0, 0, 0)), "evlog: timeout record at h + timeout + 2");
  expect(cv_evlog_check_end(log) == NULL, "evlog: every record found");

  /* Ring order is posting order, and a skipped record is missing */
  cv_evlog_check_start(log);
  expect(!ring_ok(log, 0, record_of(1952, CV_EVT_WDT_TIMEOUT, 0, 0, 0)), "evlog: a record ahead of older ones is caught");
  cv_evlog_check_start(log);
  expect(ring_ok(log, 0, record_of(902, CV_EVT_INJECTION, 2, 0x24, 3)), "evlog: first record again");
  expect(cv_evlog_check_end(log) != NULL, "evlog: missing records are caught");

  /* The port stays closed through a burst: the first 8 are queued and the rest dropped */
  cv_evlog_power_on(log, 0);
  cv_evlog_port_open(log, 5000, 6000);
  for (unsigned i = 0; i < 12; i++) {
    (void)cv_evlog_post(log, 100 + 10 * i, 100 + 10 * i, CV_SLOT_REGFILE, CV_EVT_TMR_CORRECTED, 0, "burst");
  }
  counts = cv_evlog_counts(log, 1000000);
  expect(counts.records_min == 8 && counts.records_max == 8 && counts.drops_min == 4 && counts.drops_max == 4,
         "evlog: a closed port queues 8 and drops the rest");
  counts = cv_evlog_counts(log, 4000);
  expect(counts.records_max == 0 && counts.drops_min == 4, "evlog: RING_HEAD stays while the port is closed");
  cv_evlog_check_start(log);
  expect(!ring_ok(log, 0, record_of(180, CV_EVT_TMR_CORRECTED, 0, 0, 0)), "evlog: a dropped record in the ring is caught");

  /* Three events in one cycle: the lowest rank is dropped */
  cv_evlog_power_on(log, 0);
  cv_evlog_port_open(log, 10, 10);
  (void)cv_evlog_post(log, 500, 500, CV_SLOT_WATCHDOG, CV_EVT_STRIKE, 1, "strike");
  (void)cv_evlog_post(log, 500, 500, CV_SLOT_VOTER + 1, CV_EVT_ODD_LANE, 1, "odd");
  (void)cv_evlog_post(log, 500, 500, CV_SLOT_SEQUENCER, CV_EVT_CHECKPOINT, 0, "checkpoint");
  counts = cv_evlog_counts(log, 1000000);
  expect(counts.records_min == 2 && counts.drops_min == 1 && counts.drops_max == 1, "evlog: two of three taken in one cycle");
  cv_evlog_check_start(log);
  expect(ring_ok(log, 0, record_of(500, CV_EVT_ODD_LANE, 1, 0, 0)), "evlog: voter first in rank order");
  expect(ring_ok(log, 1, record_of(500, CV_EVT_CHECKPOINT, 0, 0, 0)), "evlog: sequencer second");
  expect(cv_evlog_check_end(log) == NULL, "evlog: the watchdog record is the dropped one");

  /* An event that may share its cycle with two better-ranked ones is left open until RING_DROPS
     shows that nothing was dropped */
  cv_evlog_power_on(log, 0);
  cv_evlog_port_open(log, 10, 10);
  (void)cv_evlog_post(log, 500, 520, CV_SLOT_VOTER, CV_EVT_ODD_LANE, 1, "odd");
  (void)cv_evlog_post(log, 510, 530, CV_SLOT_SEQUENCER, CV_EVT_RESYNC, 1, "resync");
  (void)cv_evlog_post(log, 505, 525, CV_SLOT_WATCHDOG + 1, CV_EVT_STRIKE, 1, "strike");
  counts = cv_evlog_counts(log, 1000000);
  expect(counts.uncertain == 1 && counts.drops_min == 0 && counts.drops_max == 1, "evlog: a possible third event is open");
  cv_evlog_check_start(log);
  expect(ring_ok(log, 0, record_of(501, CV_EVT_ODD_LANE, 1, 0, 0)) && ring_ok(log, 1, record_of(512, CV_EVT_RESYNC, 1, 0, 0)) &&
             cv_evlog_check_end(log) == NULL,
         "evlog: the open event may be missing");
  cv_evlog_drops_seen(log, 0);
  cv_evlog_check_start(log);
  expect(ring_ok(log, 0, record_of(501, CV_EVT_ODD_LANE, 1, 0, 0)) && ring_ok(log, 1, record_of(512, CV_EVT_RESYNC, 1, 0, 0)) &&
             cv_evlog_check_end(log) != NULL,
         "evlog: with no drop seen the open event is required");

  /* 520 records wrap the ring; the 8 oldest are overwritten */
  cv_evlog_power_on(log, 0);
  cv_evlog_port_open(log, 10, 10);
  for (unsigned i = 0; i < 520; i++) {
    cv_evlog_injection(log, 100 + 20 * i, 100 + 20 * i, 5u, 1, 0);
  }
  counts = cv_evlog_counts(log, 1000000);
  expect(counts.records_min == 520 && counts.records_max == 520 && counts.drops_max == 0, "evlog: 520 records");
  cv_evlog_check_start(log);
  int all = 1;
  for (unsigned i = 8; i < 520; i++) {
    all &= ring_ok(log, i % CV_RING_RECORDS, record_of(101 + 20 * i, CV_EVT_INJECTION, 1, 0, 5));
  }
  expect(all && cv_evlog_check_end(log) == NULL, "evlog: the last 512 read from RING_HEAD on");
  cv_evlog_check_start(log);
  expect(!ring_ok(log, 0, record_of(101, CV_EVT_INJECTION, 1, 0, 5)), "evlog: an overwritten record is caught");

  /* A supervisor reset may lose a record on its way, which then counts as a drop or is discarded
     and gives its index back */
  cv_evlog_power_on(log, 0);
  cv_evlog_port_open(log, 10, 10);
  (void)cv_evlog_post(log, 100, 100, CV_SLOT_SEQUENCER, CV_EVT_CHECKPOINT, 0, "checkpoint");
  int late = cv_evlog_post(log, 300, 300, CV_SLOT_REGFILE, CV_EVT_TMR_CORRECTED, 0, "corrected");
  cv_evlog_supervisor_reset(log, 305, 320);
  counts = cv_evlog_counts(log, 1000000);
  expect(counts.records_min == 1 && counts.records_max == 2 && counts.drops_min == 0 && counts.drops_max == 1,
         "evlog: one record may be lost and counted");
  cv_evlog_check_start(log);
  expect(ring_ok(log, 0, record_of(100, CV_EVT_CHECKPOINT, 0, 0, 0)), "evlog: the older record is kept");
  expect(!ring_ok(log, 1, record_of(0, CV_EVT_NONE, 0, 0, 0)), "evlog: an empty record below the head is caught");
  expect(cv_evlog_reset_fates(log, late, 303) == CV_EVLOG_DISCARDED, "evlog: a reset before the hand-over discards");
  expect(cv_evlog_reset_fates(log, late, 305) == (CV_EVLOG_DISCARDED | CV_EVLOG_DROPPED | CV_EVLOG_WRITTEN),
         "evlog: a reset after the earliest hand-over allows every fate");
  expect(cv_evlog_reset_fates(log, late, 100000) == CV_EVLOG_WRITTEN, "evlog: a late reset finds the record written");
  cv_evlog_free(log);
}

int main(int argc, char **argv) {
  int show = argc > 1 && strcmp(argv[1], "-v") == 0;

  test_vote();
  test_presentation();
  test_bursts();
  test_secded();

  expect(scenario_device_read(35, 42, show) == 0, "device AR at t+S+3 and R at a+2");
  expect(scenario_device_read(36, 42, show) > 0, "late AR presentation is caught");
  expect(scenario_device_read(35, 41, show) > 0, "R before a+2 is caught");
  expect(scenario_device_read(35, 44, show) > 0, "R held past a+2 is caught");
  expect(scenario_sram(0xa5a5a5a5deadbeefull, show) == 0, "SRAM read returns the written bytes");
  expect(scenario_sram(0xa5a5a5a5deadbeeeull, show) > 0, "wrong SRAM read data is caught");
  expect(scenario_irq(100, 104, 30, show) == 0, "interrupt at c+4");
  expect(scenario_irq(100, 103, 30, show) > 0, "early interrupt is caught");
  expect(scenario_irq(50, 61, 60, show) == 0, "edge while halted at R+1");
  expect(scenario_irq(50, 54, 60, show) > 0, "edge while halted is not delivered at c+4");
  expect(scenario_registers(CV_REG_ID, CV_ID_VALUE, 0, show) == 0, "ID reset value");
  expect(scenario_registers(CV_REG_LANE_OFFSET, CV_LANE_OFFSET_RESET, 0, show) == 0, "LANE_OFFSET reset value");
  expect(scenario_registers(CV_REG_SRAM_BASE, CV_SRAM_BASE_RESET, 0, show) == 0, "SRAM_BASE reset value");
  expect(scenario_registers(CV_REG_CTRL, 0x3, 0, show) > 0, "wrong CTRL reset value is caught");
  expect(scenario_registers(0x01c, 0, 1, show) == 0, "unmapped offset reads zero with PSLVERR");
  expect(scenario_odd_lane(1, show) == 0, "odd lane outvoted and counted");
  expect(scenario_odd_lane(0, show) > 0, "missing odd-lane count is caught");
  expect(scenario_no_majority(0, show) == 0, "three different lanes release nothing");
  expect(scenario_no_majority(1, show) > 0, "a beat without majority is caught");
  expect(scenario_sup_keep(KEEP_EXACT, show) == 0, "presented AW and the AW behind it survive a supervisor reset");
  expect(scenario_sup_keep(KEEP_LOSE_SECOND, show) > 0, "losing the AW voted behind the presented one is caught");
  expect(scenario_sup_keep(KEEP_LEAK_THIRD, show) > 0, "an AW still at the voter leaving after the reset is caught");
  expect(scenario_sup_keep(KEEP_WITHDRAW, show) > 0, "withdrawing the presented AW in the reset is caught");
  expect(scenario_sup_keep(KEEP_COUNT_ONE, show) > 0, "a dropped B not counted is caught");
  expect(scenario_sup_keep(KEEP_STRAY, show) == 0, "a stray B counts once more");
  expect(scenario_sup_keep(KEEP_READY, show) > 0, "lane READY with lane_reset_o high is caught");
  expect(scenario_b_order(0, show) == 0, "oldest write's B goes first");
  expect(scenario_b_order(1, show) > 0, "a younger write's B first is caught");
  expect(scenario_dmr(DMR_EXACT, show) == 0, "DMR: held write gets a posted OKAY and leaves after the commit with ID bit 4");
  expect(scenario_dmr(DMR_DIRECT, show) > 0, "DMR: a held write leaving without ID bit 4 is caught");
  expect(scenario_dmr(DMR_BEFORE_COMMIT, show) > 0, "DMR: a held write leaving before its commit is caught");
  expect(scenario_dmr(DMR_NO_OKAY, show) > 0, "DMR: a missing posted OKAY is caught");
  expect(scenario_dmr(DMR_OKAY_SLVERR, show) > 0, "DMR: a posted B other than OKAY is caught");
  expect(scenario_dmr(DMR_ROLLBACK, show) == 0, "DMR: a rollback discards the uncommitted held write");
  expect(scenario_dmr(DMR_STATUS_TMR, show) > 0, "DMR: STATUS.DMR low after a retire is caught");
  expect(scenario_dmr(DMR_EARLY_FULL, show) == 0, "DMR: the oldest write leaves early when a 17th does not fit");
  expect(scenario_dmr(DMR_EARLY_ROOM, show) > 0, "DMR: an early release with room in the buffer is caught");
  expect(scenario_restart_offsets(0, show) == 0, "halt falls at R + O_i with the new offsets");
  expect(scenario_restart_offsets(1, show) > 0, "halt falling at the old offsets is caught");

  expect(scenario_registers(CV_REG_CKPT_INTERVAL, CV_CKPT_INTERVAL_RESET, 0, show) == 0, "CKPT_INTERVAL reset value");
  expect(scenario_registers(CV_REG_LOG_HIGH_WATER, CV_LOG_HIGH_WATER_RESET, 0, show) == 0, "LOG_HIGH_WATER reset value");
  expect(scenario_registers(CV_REG_LOG_HIGH_WATER, 0, 0, show) > 0, "wrong LOG_HIGH_WATER reset value is caught");
  expect(scenario_registers(CV_REG_SEQ_CMD, 0, 0, show) == 0, "SEQ_CMD reads zero");
  expect(scenario_registers(CV_REG_SEQ_STATUS, 0x1234, 1, show) > 0, "PSLVERR on SEQ_STATUS is caught");
  test_state_vote();
  test_undo();
  test_hold();
  test_ladder_climb();
  test_ladder_window();
  test_ladder_episode();
  test_ladder_faults();
  test_ladder_reset();
  test_ladder_rejoin();
  test_ladder_requests();
  test_ladder_retire();
  test_evlog_records();
  expect(scenario_rollback(0, 0x1111111111111111ull, show) == 0, "rollback restores the committed SRAM word");
  expect(scenario_rollback(0, 0x2222222222222222ull, show) > 0, "an SRAM word left from the rolled-back epoch is caught");
  expect(scenario_rollback(2, 0x1111111111111111ull, show) > 0, "rollback after a device write is caught");

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
