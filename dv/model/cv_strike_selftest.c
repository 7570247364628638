#include <stdio.h>
#include <string.h>

#include "cv_strike.h"

static int passed;
static int failed;

static void expect(int condition, const char *name) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

/* Heartbeats of cycles from..to, with lane odd counting at its own pace */
static void run_heartbeats(cv_strike_t *strike, int64_t from, int64_t to, unsigned mask, int odd, int frozen) {
  for (int64_t c = from; c <= to; c++) {
    uint32_t heartbeat[3] = {(uint32_t)c, (uint32_t)c, (uint32_t)c};
    if (odd >= 0) {
      heartbeat[odd] = frozen ? (uint32_t)from : (uint32_t)(c + 7);
    }
    cv_strike_heartbeat(strike, c, mask, heartbeat);
    cv_strike_settle(strike, c);
  }
}

static void drain_errors(cv_strike_t *strike) {
  while (cv_strike_next_error(strike)) {
  }
}

static cv_strike_t *running_model(void) {
  cv_strike_t *strike = cv_strike_new();
  cv_strike_reset(strike, 0);
  cv_strike_restart(strike, 100);
  return strike;
}

int main(void) {
  cv_strike_t *strike;
  uint64_t errors;

  /* HEARTBEATS */
  /* a lane that differs from two that agree is struck two cycles later, every cycle */
  strike = running_model();
  run_heartbeats(strike, 90, 199, 7u, -1, 0);
  for (int64_t c = 200; c <= 220; c++) {
    uint32_t heartbeat[3] = {(uint32_t)c, 5u, (uint32_t)c};
    cv_strike_heartbeat(strike, c, 7u, heartbeat);
    cv_strike_record(strike, 1, 2u, c + 2);
    cv_strike_settle(strike, c);
  }
  run_heartbeats(strike, 221, 400, 7u, -1, 0);
  expect(cv_strike_errors(strike) == 0, "differing heartbeat struck in every cycle passes");
  cv_strike_free(strike);

  /* a missing strike of the design fails */
  strike = running_model();
  run_heartbeats(strike, 90, 199, 7u, -1, 0);
  for (int64_t c = 200; c <= 210; c++) {
    uint32_t heartbeat[3] = {(uint32_t)c, 5u, (uint32_t)c};
    cv_strike_heartbeat(strike, c, 7u, heartbeat);
    if (c != 205) {
      cv_strike_record(strike, 1, 2u, c + 2);
    }
    cv_strike_settle(strike, c);
  }
  run_heartbeats(strike, 211, 400, 7u, -1, 0);
  expect(cv_strike_errors(strike) == 1, "a strike the design misses fails once");
  drain_errors(strike);
  cv_strike_free(strike);

  /* an invented strike fails, and so does one a cycle late */
  strike = running_model();
  run_heartbeats(strike, 90, 199, 7u, -1, 0);
  cv_strike_record(strike, 2, 2u, 150);
  run_heartbeats(strike, 200, 400, 7u, -1, 0);
  expect(cv_strike_errors(strike) == 1, "a strike with no cause fails");
  drain_errors(strike);
  cv_strike_free(strike);

  strike = running_model();
  run_heartbeats(strike, 90, 199, 7u, -1, 0);
  {
    uint32_t heartbeat[3] = {200u, 5u, 200u};
    cv_strike_heartbeat(strike, 200, 7u, heartbeat);
    cv_strike_record(strike, 1, 2u, 203);
  }
  run_heartbeats(strike, 201, 400, 7u, -1, 0);
  expect(cv_strike_errors(strike) == 2, "a heartbeat strike one cycle late fails both ways");
  drain_errors(strike);
  cv_strike_free(strike);

  /* no strike while the lanes do not run, and three different heartbeats name no lane */
  strike = running_model();
  run_heartbeats(strike, 90, 199, 7u, -1, 0);
  cv_strike_halt(strike, 200);
  run_heartbeats(strike, 200, 300, 7u, 1, 0);
  cv_strike_restart(strike, 400);
  for (int64_t c = 301; c <= 500; c++) {
    uint32_t heartbeat[3] = {(uint32_t)c, (uint32_t)c + 1, (uint32_t)c + 2};
    cv_strike_heartbeat(strike, c, 7u, heartbeat);
    cv_strike_settle(strike, c);
  }
  expect(cv_strike_errors(strike) == 0, "halted lanes and three different heartbeats strike none");
  cv_strike_finish(strike, 500);
  expect(cv_strike_errors(strike) == 0, "nothing left at the end");
  cv_strike_free(strike);

  /* with two lanes a difference strikes both */
  strike = running_model();
  run_heartbeats(strike, 90, 199, 5u, -1, 0);
  {
    uint32_t heartbeat[3] = {200u, 0u, 9u};
    cv_strike_heartbeat(strike, 200, 5u, heartbeat);
  }
  run_heartbeats(strike, 201, 400, 5u, -1, 0);
  expect(cv_strike_errors(strike) == 2, "two lanes that differ expect two strikes");
  drain_errors(strike);
  cv_strike_free(strike);

  /* TIMEOUT */
  /* two lanes that stop together time out at h + T + 2, once per count, while the third is
     struck for its heartbeat */
  strike = running_model();
  cv_strike_apb_write(strike, 10, 0x0c8u, 50u, 0);
  run_heartbeats(strike, 90, 199, 7u, -1, 0);
  for (int64_t c = 200; c <= 400; c++) {
    uint32_t heartbeat[3] = {199u, 199u, (uint32_t)c};
    cv_strike_heartbeat(strike, c, 7u, heartbeat);
    cv_strike_record(strike, 2, 2u, c + 2);
    if (c == 249) {
      cv_strike_record(strike, 0, 3u, 251);
    }
    cv_strike_settle(strike, c);
  }
  expect(cv_strike_errors(strike) == 1, "two lanes that stop together must both time out");
  drain_errors(strike);
  cv_strike_free(strike);

  strike = running_model();
  cv_strike_apb_write(strike, 10, 0x0c8u, 50u, 0);
  run_heartbeats(strike, 90, 199, 3u, -1, 0);
  for (int64_t c = 200; c <= 400; c++) {
    uint32_t heartbeat[3] = {(uint32_t)c, (uint32_t)c, 199u};
    cv_strike_heartbeat(strike, c, 7u, heartbeat);
    if (c == 200) {
      for (int64_t d = 202; d <= 400; d++) {
        cv_strike_record(strike, 2, 2u, d);
      }
    }
    cv_strike_settle(strike, c);
  }
  expect(cv_strike_errors(strike) == 0, "a stalled lane struck for its heartbeat covers its timeout");
  cv_strike_free(strike);

  /* every lane stalled in one cycle strikes none */
  strike = running_model();
  cv_strike_apb_write(strike, 10, 0x0c8u, 50u, 0);
  run_heartbeats(strike, 90, 199, 7u, -1, 0);
  for (int64_t c = 200; c <= 400; c++) {
    uint32_t heartbeat[3] = {199u, 199u, 199u};
    cv_strike_heartbeat(strike, c, 7u, heartbeat);
    cv_strike_settle(strike, c);
  }
  expect(cv_strike_errors(strike) == 0, "every lane timing out together strikes no lane");
  cv_strike_free(strike);

  /* HELD HEARTBEAT */
  strike = running_model();
  run_heartbeats(strike, 90, 199, 7u, -1, 0);
  cv_strike_apb_write(strike, 199, 0x150u, 10u, 0);
  cv_strike_apb_write(strike, 199, 0x144u, 0x5u | (1u << 4), 0);
  run_heartbeats(strike, 200, 400, 7u, -1, 0);
  errors = cv_strike_errors(strike);
  expect(errors >= 5 && errors <= 10, "a held heartbeat expects strikes while it is held");
  drain_errors(strike);
  cv_strike_free(strike);

  /* EVENT CAUSES */
  /* an odd vote within its window, a lower code in the same cycle, and an excused lane */
  strike = running_model();
  cv_strike_expect(strike, 0, 1u, 150, 166, 0, "odd vote");
  cv_strike_expect(strike, 0, 5u, 150, 166, 0, "response refused");
  cv_strike_record(strike, 0, 1u, 155);
  cv_strike_record(strike, 0, 5u, 160);
  cv_strike_excuse(strike, 2, 170);
  cv_strike_record(strike, 2, 1u, 180);
  run_heartbeats(strike, 90, 400, 7u, -1, 0);
  expect(cv_strike_errors(strike) == 0, "odd vote and refused response in their windows pass");
  cv_strike_free(strike);

  strike = running_model();
  cv_strike_expect(strike, 0, 6u, 150, 214, 0, "state word outvoted");
  cv_strike_record(strike, 0, 6u, 230);
  run_heartbeats(strike, 90, 400, 7u, -1, 0);
  expect(cv_strike_errors(strike) == 2, "a STATE_ODD strike after its window fails both ways");
  drain_errors(strike);
  cv_strike_free(strike);

  /* a missed step is required in a checkpoint and free in a rollback */
  strike = running_model();
  cv_strike_expect_pending(strike, 1, 4u, 150, 230, "halt step missed");
  run_heartbeats(strike, 90, 300, 7u, -1, 0);
  cv_strike_sequence_end(strike, 0);
  run_heartbeats(strike, 301, 400, 7u, -1, 0);
  expect(cv_strike_errors(strike) == 1, "a missed step of a checkpoint must strike");
  drain_errors(strike);
  cv_strike_expect_pending(strike, 1, 4u, 450, 530, "halt step missed");
  run_heartbeats(strike, 401, 600, 7u, -1, 0);
  cv_strike_sequence_end(strike, 1);
  run_heartbeats(strike, 601, 700, 7u, -1, 0);
  expect(cv_strike_errors(strike) == 1, "a missed step of a rollback may strike");
  cv_strike_free(strike);

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
