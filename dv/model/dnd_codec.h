/* Reed-Solomon reference codec */

#ifndef DND_CODEC_H
#define DND_CODEC_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define DND_CODEC_MAX_N 255
#define DND_CODEC_MAX_PARITY 32

/* Outcome of one word, fixes in ascending position */
typedef struct {
  int accept;
  int error_count;
  int erasure_count;
  int reg_length;
  int fix_count;
  uint8_t fix_pos[DND_CODEC_MAX_PARITY];
  uint8_t fix_value[DND_CODEC_MAX_PARITY];
} dnd_codec_result_t;

/* Solver state at the end of the key equation, lambda[0] is 1 */
typedef struct {
  int reg_length;
  int degree;
  int root_count;
  uint8_t lambda[DND_CODEC_MAX_PARITY + 1];
  uint8_t omega[DND_CODEC_MAX_PARITY];
} dnd_codec_solver_t;

/* GF(2^8), field 0x11D, alpha = 2 */
uint8_t dnd_codec_gf_mul(uint8_t a, uint8_t b);
uint8_t dnd_codec_gf_inv(uint8_t a);
uint8_t dnd_codec_gf_alpha(int power);
int dnd_codec_gf_log(uint8_t a);

/* Byte p of a word is the coefficient of x^(n-1-p), parity last. Every call returns 0, or -1 for
   arguments outside n <= 255, parity <= 32, parity < n, erasures <= parity, positions < n. */
int dnd_codec_encode(int n, int k, const uint8_t *data, uint8_t *codeword);
int dnd_codec_syndromes(int n, int parity, const uint8_t *word, uint8_t *syndromes);
int dnd_codec_solve(int n, int parity, const uint8_t *syndromes, int erasure_count,
                    const uint8_t *erasure_pos, dnd_codec_solver_t *solver);
int dnd_codec_decode(int n, int parity, const uint8_t *syndromes, int erasure_count,
                     const uint8_t *erasure_pos, dnd_codec_result_t *result);
int dnd_codec_correct(int n, int parity, uint8_t *word, int erasure_count,
                      const uint8_t *erasure_pos, dnd_codec_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
