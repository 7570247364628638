#include <string.h>

#include "cv_secded.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* SV bit vectors arrive as little-endian 32-bit chunks */
static void to_data(const svBitVecVal *vector, uint64_t data[2]) {
  data[0] = (uint64_t)vector[0] | (uint64_t)vector[1] << 32;
  data[1] = (uint64_t)vector[2] | (uint64_t)vector[3] << 32;
}

static void from_data(const uint64_t data[2], svBitVecVal *vector) {
  vector[0] = (svBitVecVal)data[0];
  vector[1] = (svBitVecVal)(data[0] >> 32);
  vector[2] = (svBitVecVal)data[1];
  vector[3] = (svBitVecVal)(data[1] >> 32);
}

/* ecc_word_t is {check, data}, so check starts at bit 128 */
static void to_word(const svBitVecVal *vector, cv_codeword_t *word) {
  to_data(vector, word->data);
  word->check = (uint16_t)(vector[4] & 0x1ffu);
}

static void from_word(const cv_codeword_t *word, svBitVecVal *vector) {
  from_data(word->data, vector);
  vector[4] = word->check & 0x1ffu;
}

int cv_dpi_check(const svBitVecVal *data) {
  uint64_t value[2];
  to_data(data, value);
  return cv_secded_check(value);
}

int cv_dpi_decode(const svBitVecVal *word, svBitVecVal *fixed, int *syndrome) {
  cv_codeword_t code;
  uint16_t result_syndrome = 0;
  to_word(word, &code);
  int result = cv_secded_decode(&code, &result_syndrome);
  from_word(&code, fixed);
  *syndrome = result_syndrome;
  return result;
}

/* codeword k sits at bits 137k + 136 : 137k of the packed input */
void cv_dpi_interleave(const svBitVecVal *words, svBitVecVal *row) {
  cv_codeword_t code[4];
  uint64_t phys[9];
  memset(code, 0, sizeof code);
  for (unsigned k = 0; k < 4; k++) {
    for (unsigned bit = 0; bit < 137; bit++) {
      unsigned index = 137 * k + bit;
      if ((words[index >> 5] >> (index & 31)) & 1u) {
        if (bit < 128) {
          code[k].data[bit >> 6] |= (uint64_t)1 << (bit & 63);
        } else {
          code[k].check |= (uint16_t)(1u << (bit - 128));
        }
      }
    }
  }
  cv_row_interleave(code, phys);
  for (unsigned i = 0; i < 18; i++) {
    unsigned chunk = (unsigned)(phys[i >> 1] >> (32 * (i & 1)));
    if (i == 17) {
      chunk &= 0xfu;
    }
    row[i] = chunk;
  }
}

void cv_dpi_deinterleave(const svBitVecVal *row, svBitVecVal *words) {
  cv_codeword_t code[4];
  uint64_t phys[9];
  for (unsigned i = 0; i < 9; i++) {
    phys[i] = (uint64_t)row[2 * i] | (i < 8 ? (uint64_t)row[2 * i + 1] << 32 : (uint64_t)(row[17] & 0xfu) << 32);
  }
  cv_row_deinterleave(phys, code);
  memset(words, 0, 18 * sizeof(svBitVecVal));
  for (unsigned k = 0; k < 4; k++) {
    for (unsigned bit = 0; bit < 137; bit++) {
      int set = bit < 128 ? (int)((code[k].data[bit >> 6] >> (bit & 63)) & 1u) : (code[k].check >> (bit - 128)) & 1;
      if (set) {
        unsigned index = 137 * k + bit;
        words[index >> 5] |= 1u << (index & 31);
      }
    }
  }
}

#ifdef __cplusplus
}
#endif
