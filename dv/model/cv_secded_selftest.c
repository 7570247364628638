#include <stdio.h>
#include <string.h>

#include "cv_secded.h"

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

static uint64_t state = 0x9e3779b97f4a7c15ull;

static uint64_t next_random(void) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

static void flip_code_bit(cv_codeword_t *word, unsigned bit) {
  if (bit < 128) {
    word->data[bit >> 6] ^= (uint64_t)1 << (bit & 63);
  } else {
    word->check ^= (uint16_t)(1u << (bit - 128));
  }
}

static void check_one(unsigned bit, uint16_t want, const char *name) {
  uint64_t data[2] = {0, 0};
  data[bit >> 6] = (uint64_t)1 << (bit & 63);
  expect(cv_secded_check(data) == want, name);
}

int main(void) {
  /* ENCODER, WORKED BY HAND */
  uint64_t zero[2] = {0, 0};
  uint64_t ones[2] = {~0ull, ~0ull};
  expect(cv_secded_check(zero) == 0x000, "zero data has zero check bits");

  /* position 3 sets c0 and c1, and c8 = d0 ^ c0 ^ c1 = 1 */
  check_one(0, 0x103, "data bit 0 at position 3");
  check_one(1, 0x105, "data bit 1 at position 5");
  check_one(2, 0x106, "data bit 2 at position 6");
  check_one(3, 0x007, "data bit 3 at position 7, even weight leaves c8 clear");
  check_one(4, 0x109, "data bit 4 at position 9");
  check_one(56, 0x13f, "data bit 56 at position 63");
  check_one(57, 0x141, "data bit 57 at position 65");
  check_one(64, 0x148, "data bit 64 at position 72");
  check_one(119, 0x07f, "data bit 119 at position 127");
  check_one(120, 0x181, "data bit 120 at position 129");
  check_one(127, 0x188, "data bit 127 at position 136");

  /* XOR of the data positions is 136 ^ 255 = 0x77, and c8 sees an even count */
  expect(cv_secded_check(ones) == 0x077, "all-ones data");

  uint64_t pair[2] = {3, 0};
  expect(cv_secded_check(pair) == 0x006, "data bits 0 and 1");

  /* DECODER, WORKED BY HAND */
  cv_codeword_t word;
  uint16_t syndrome;
  int result;

  memset(&word, 0, sizeof word);
  word.data[0] = 1;
  result = cv_secded_decode(&word, &syndrome);
  expect(result == CV_SECDED_CORRECTED && syndrome == 0x103 && word.data[0] == 0 && word.check == 0,
         "single error on data bit 0 reports {1, 3}");

  memset(&word, 0, sizeof word);
  word.check = 0x100;
  result = cv_secded_decode(&word, &syndrome);
  expect(result == CV_SECDED_CORRECTED && syndrome == 0x100 && word.check == 0, "single error on c8 reports {1, 0}");

  memset(&word, 0, sizeof word);
  word.check = 0x008;
  result = cv_secded_decode(&word, &syndrome);
  expect(result == CV_SECDED_CORRECTED && syndrome == 0x108 && word.check == 0, "single error on c3 reports {1, 8}");

  memset(&word, 0, sizeof word);
  word.data[0] = 3;
  result = cv_secded_decode(&word, &syndrome);
  expect(result == CV_SECDED_UNCORRECTABLE && syndrome == 0x006, "data bits 0 and 1 give a double error {0, 6}");

  /* positions 127, 129 and 1 add up to 255, beyond 136 */
  memset(&word, 0, sizeof word);
  word.data[1] = (uint64_t)1 << (119 - 64) | (uint64_t)1 << (120 - 64);
  word.check = 0x001;
  result = cv_secded_decode(&word, &syndrome);
  expect(result == CV_SECDED_UNCORRECTABLE && syndrome == 0x1ff, "single-error syndrome beyond position 136");

  word.data[0] = ~0ull;
  word.data[1] = ~0ull;
  word.check = 0x077;
  result = cv_secded_decode(&word, &syndrome);
  expect(result == CV_SECDED_CLEAN && syndrome == 0, "all-ones codeword is clean");

  /* INTERLEAVE, WORKED BY HAND */
  cv_codeword_t words[4];
  cv_codeword_t back[4];
  uint64_t phys[9];

  memset(words, 0, sizeof words);
  words[2].data[0] = 1;
  words[3].check = 0x100;
  words[1].data[1] = (uint64_t)1 << 63;
  words[0].check = 0x001;
  cv_row_interleave(words, phys);
  expect(phys[0] == 0x4, "codeword 2 bit 0 is physical bit 2");
  expect(phys[7] == (uint64_t)1 << 61, "codeword 1 bit 127 is physical bit 509");
  expect(phys[8] == ((uint64_t)1 << 35 | 1), "codeword 0 bit 128 and codeword 3 bit 136 are physical bits 512 and 547");

  /* RANDOM PROPERTIES */
  int roundtrip_errors = 0;
  int single_errors = 0;
  int double_errors = 0;
  int burst_errors = 0;

  for (int trial = 0; trial < 2000; trial++) {
    for (int k = 0; k < 4; k++) {
      words[k].data[0] = next_random();
      words[k].data[1] = next_random();
      words[k].check = cv_secded_check(words[k].data);
    }
    cv_row_interleave(words, phys);
    if (phys[8] >> 36) {
      roundtrip_errors++;
    }
    cv_row_deinterleave(phys, back);
    if (memcmp(words, back, sizeof words) != 0) {
      roundtrip_errors++;
    }

    unsigned bit = (unsigned)(next_random() % 137);
    unsigned other = (unsigned)((bit + 1 + next_random() % 136) % 137);
    cv_codeword_t damaged = words[0];
    flip_code_bit(&damaged, bit);
    result = cv_secded_decode(&damaged, &syndrome);
    if (result != CV_SECDED_CORRECTED || memcmp(&damaged, &words[0], sizeof damaged) != 0 || !(syndrome & 0x100)) {
      single_errors++;
    }

    damaged = words[1];
    flip_code_bit(&damaged, bit);
    flip_code_bit(&damaged, other);
    result = cv_secded_decode(&damaged, &syndrome);
    if (result != CV_SECDED_UNCORRECTABLE || (syndrome & 0x100)) {
      double_errors++;
    }

    /* four adjacent physical bits land in four codewords */
    unsigned start = (unsigned)(next_random() % (548 - 3));
    uint64_t hit[9];
    memcpy(hit, phys, sizeof hit);
    for (unsigned i = start; i < start + 4; i++) {
      hit[i >> 6] ^= (uint64_t)1 << (i & 63);
    }
    cv_row_deinterleave(hit, back);
    for (int k = 0; k < 4; k++) {
      if (cv_secded_decode(&back[k], &syndrome) != CV_SECDED_CORRECTED) {
        burst_errors++;
      }
    }
    if (memcmp(words, back, sizeof words) != 0) {
      burst_errors++;
    }
  }
  expect(roundtrip_errors == 0, "interleave round trip");
  expect(single_errors == 0, "every single error corrected");
  expect(double_errors == 0, "every double error detected");
  expect(burst_errors == 0, "four adjacent physical bits corrected");

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
