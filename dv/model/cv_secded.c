#include "cv_secded.h"

#define DATA_BITS 128
#define CHECK_BITS 9
#define HAMMING_BITS 8
#define CODE_BITS (DATA_BITS + CHECK_BITS)
#define ROW_WORDS 4
#define ROW_BITS (ROW_WORDS * CODE_BITS)
#define LAST_POSITION 136

/* DATA POSITIONS */

static int is_power_of_two(unsigned value) { return value != 0 && (value & (value - 1)) == 0; }

/* Data bit j sits at the j-th position that is not a power of two. */
static unsigned data_position(unsigned bit) {
  static unsigned table[DATA_BITS];
  static int ready;

  if (!ready) {
    unsigned next = 0;
    for (unsigned position = 1; position <= LAST_POSITION; position++) {
      if (!is_power_of_two(position)) {
        table[next++] = position;
      }
    }
    ready = 1;
  }
  return table[bit];
}

static int data_bit(const uint64_t data[2], unsigned bit) { return (int)((data[bit >> 6] >> (bit & 63)) & 1u); }

static void flip_data_bit(uint64_t data[2], unsigned bit) { data[bit >> 6] ^= (uint64_t)1 << (bit & 63); }

static int parity16(unsigned value) {
  int parity = 0;
  while (value) {
    parity ^= (int)(value & 1u);
    value >>= 1;
  }
  return parity;
}

/* ENCODE */

uint16_t cv_secded_check(const uint64_t data[2]) {
  unsigned hamming = 0;
  int overall = 0;

  for (unsigned bit = 0; bit < DATA_BITS; bit++) {
    if (data_bit(data, bit)) {
      hamming ^= data_position(bit);
      overall ^= 1;
    }
  }
  overall ^= parity16(hamming);
  return (uint16_t)(hamming | ((unsigned)overall << HAMMING_BITS));
}

/* DECODE */

int cv_secded_decode(cv_codeword_t *word, uint16_t *syndrome) {
  uint16_t expected = cv_secded_check(word->data);
  unsigned position = (unsigned)(expected ^ word->check) & 0xffu;
  int overall = 0;

  /* p covers every stored bit, c8 included */
  for (unsigned bit = 0; bit < DATA_BITS; bit++) {
    overall ^= data_bit(word->data, bit);
  }
  overall ^= parity16(word->check & 0x1ffu);

  if (syndrome) {
    *syndrome = (uint16_t)(((unsigned)overall << HAMMING_BITS) | position);
  }

  if (!overall) {
    return position == 0 ? CV_SECDED_CLEAN : CV_SECDED_UNCORRECTABLE;
  }
  if (position == 0) {
    word->check ^= (uint16_t)(1u << HAMMING_BITS);
    return CV_SECDED_CORRECTED;
  }
  if (position > LAST_POSITION) {
    return CV_SECDED_UNCORRECTABLE;
  }
  if (is_power_of_two(position)) {
    unsigned k = 0;
    while ((1u << k) != position) {
      k++;
    }
    word->check ^= (uint16_t)(1u << k);
    return CV_SECDED_CORRECTED;
  }
  for (unsigned bit = 0; bit < DATA_BITS; bit++) {
    if (data_position(bit) == position) {
      flip_data_bit(word->data, bit);
      break;
    }
  }
  return CV_SECDED_CORRECTED;
}

/* ROW INTERLEAVE */

static int code_bit(const cv_codeword_t *word, unsigned bit) {
  if (bit < DATA_BITS) {
    return data_bit(word->data, bit);
  }
  return (word->check >> (bit - DATA_BITS)) & 1;
}

void cv_row_interleave(const cv_codeword_t words[4], uint64_t phys[9]) {
  for (unsigned i = 0; i < 9; i++) {
    phys[i] = 0;
  }
  for (unsigned bit = 0; bit < CODE_BITS; bit++) {
    for (unsigned k = 0; k < ROW_WORDS; k++) {
      unsigned physical = ROW_WORDS * bit + k;
      if (code_bit(&words[k], bit)) {
        phys[physical >> 6] |= (uint64_t)1 << (physical & 63);
      }
    }
  }
}

void cv_row_deinterleave(const uint64_t phys[9], cv_codeword_t words[4]) {
  for (unsigned k = 0; k < ROW_WORDS; k++) {
    words[k].data[0] = 0;
    words[k].data[1] = 0;
    words[k].check = 0;
  }
  for (unsigned physical = 0; physical < ROW_BITS; physical++) {
    unsigned bit = physical / ROW_WORDS;
    unsigned k = physical % ROW_WORDS;
    if ((phys[physical >> 6] >> (physical & 63)) & 1u) {
      if (bit < DATA_BITS) {
        words[k].data[bit >> 6] |= (uint64_t)1 << (bit & 63);
      } else {
        words[k].check |= (uint16_t)(1u << (bit - DATA_BITS));
      }
    }
  }
}
