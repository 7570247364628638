#ifndef CV_SECDED_H
#define CV_SECDED_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  uint64_t data[2]; /* data[0] holds bits 63:0 */
  uint16_t check;
} cv_codeword_t;

/* Decode results */
#define CV_SECDED_CLEAN 0
#define CV_SECDED_CORRECTED 1
#define CV_SECDED_UNCORRECTABLE 2

uint16_t cv_secded_check(const uint64_t data[2]);

/* Fixes a single error in place. The syndrome is {p, position}. */
int cv_secded_decode(cv_codeword_t *word, uint16_t *syndrome);

/* phys[0] bit 0 is physical bit 0, and bits above 547 of phys[8] are zero */
void cv_row_interleave(const cv_codeword_t words[4], uint64_t phys[9]);
void cv_row_deinterleave(const uint64_t phys[9], cv_codeword_t words[4]);

#ifdef __cplusplus
}
#endif

#endif
