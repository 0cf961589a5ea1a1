/* Reed-Solomon reference codec */

#include "dnd_codec.h"

#include <string.h>

#define FIELD_POLY 0x11d
#define FIELD_ORDER 255
#define POLY_SIZE (2 * DND_CODEC_MAX_PARITY + 2)

static uint8_t exp_table[2 * FIELD_ORDER];
static int log_table[256];
static int tables_ready;

static void build_tables(void) {
  int power;
  unsigned value = 1;

  if (tables_ready) return;
  for (power = 0; power < FIELD_ORDER; power++) {
    exp_table[power] = (uint8_t)value;
    exp_table[power + FIELD_ORDER] = (uint8_t)value;
    log_table[value] = power;
    value <<= 1;
    if (value & 0x100) value ^= FIELD_POLY;
  }
  log_table[0] = -1;
  tables_ready = 1;
}

uint8_t dnd_codec_gf_mul(uint8_t a, uint8_t b) {
  build_tables();
  if (a == 0 || b == 0) return 0;
  return exp_table[log_table[a] + log_table[b]];
}

uint8_t dnd_codec_gf_inv(uint8_t a) {
  build_tables();
  if (a == 0) return 0;
  return exp_table[(FIELD_ORDER - log_table[a]) % FIELD_ORDER];
}

uint8_t dnd_codec_gf_alpha(int power) {
  int reduced = power % FIELD_ORDER;

  build_tables();
  if (reduced < 0) reduced += FIELD_ORDER;
  return exp_table[reduced];
}

int dnd_codec_gf_log(uint8_t a) {
  build_tables();
  return log_table[a];
}

static int check_shape(int n, int parity) {
  return n >= 2 && n <= DND_CODEC_MAX_N && parity >= 1 && parity <= DND_CODEC_MAX_PARITY &&
         parity < n;
}

/* Multiply from tables already built, for the inner loops */
static uint8_t table_mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  return exp_table[log_table[a] + log_table[b]];
}

static uint8_t poly_eval(const uint8_t *poly, int size, uint8_t x) {
  uint8_t sum = 0;
  int i;

  build_tables();
  for (i = size - 1; i >= 0; i--) sum = (uint8_t)(table_mul(sum, x) ^ poly[i]);
  return sum;
}

int dnd_codec_encode(int n, int k, const uint8_t *data, uint8_t *codeword) {
  int parity = n - k;
  uint8_t generator[DND_CODEC_MAX_PARITY + 1];
  uint8_t remainder[DND_CODEC_MAX_PARITY];
  int i;
  int j;

  if (!check_shape(n, parity)) return -1;

  /* Build g(x) = (x - 1)(x - alpha)...(x - alpha^(parity-1)), generator[i] is the x^i term */
  memset(generator, 0, sizeof generator);
  generator[0] = 1;
  for (j = 0; j < parity; j++) {
    uint8_t root = dnd_codec_gf_alpha(j);
    for (i = j + 1; i > 0; i--)
      generator[i] = (uint8_t)(generator[i - 1] ^ dnd_codec_gf_mul(generator[i], root));
    generator[0] = dnd_codec_gf_mul(generator[0], root);
  }

  /* Divide data(x) x^parity by g(x), remainder[i] is the x^i term */
  memset(remainder, 0, sizeof remainder);
  for (j = 0; j < k; j++) {
    uint8_t feedback = (uint8_t)(data[j] ^ remainder[parity - 1]);
    for (i = parity - 1; i > 0; i--)
      remainder[i] = (uint8_t)(remainder[i - 1] ^ dnd_codec_gf_mul(feedback, generator[i]));
    remainder[0] = dnd_codec_gf_mul(feedback, generator[0]);
  }

  memmove(codeword, data, (size_t)k);
  for (i = 0; i < parity; i++) codeword[k + i] = remainder[parity - 1 - i];
  return 0;
}

int dnd_codec_syndromes(int n, int parity, const uint8_t *word, uint8_t *syndromes) {
  int j;
  int p;

  if (!check_shape(n, parity)) return -1;
  build_tables();
  for (j = 0; j < parity; j++) {
    uint8_t point = dnd_codec_gf_alpha(j);
    uint8_t sum = 0;
    for (p = 0; p < n; p++) sum = (uint8_t)(table_mul(sum, point) ^ word[p]);
    syndromes[j] = sum;
  }
  return 0;
}

/* Solver state of one word */
typedef struct {
  int reg_length;
  int degree;
  int root_count;
  uint8_t lambda[POLY_SIZE];
  uint8_t omega[POLY_SIZE];
  uint8_t root_pos[DND_CODEC_MAX_N];
  uint8_t root_value[DND_CODEC_MAX_N];
} solution_t;

static int solve_word(int n, int parity, const uint8_t *syndromes, int erasure_count,
                      const uint8_t *erasure_pos, solution_t *solution) {
  uint8_t *lambda = solution->lambda;
  uint8_t previous[POLY_SIZE];
  uint8_t next[POLY_SIZE];
  uint8_t derivative[POLY_SIZE];
  int length;
  int step;
  int i;
  int j;
  int p;

  if (!check_shape(n, parity) || erasure_count < 0 || erasure_count > parity) return -1;
  for (i = 0; i < erasure_count; i++)
    if (erasure_pos[i] >= n) return -1;
  memset(solution, 0, sizeof *solution);

  /* Start from the erasure locator */
  lambda[0] = 1;
  for (i = 0; i < erasure_count; i++) {
    uint8_t locator = dnd_codec_gf_alpha(n - 1 - erasure_pos[i]);
    for (j = POLY_SIZE - 1; j > 0; j--)
      lambda[j] = (uint8_t)(lambda[j] ^ dnd_codec_gf_mul(locator, lambda[j - 1]));
  }
  memcpy(previous, lambda, sizeof previous);
  length = erasure_count;

  /* Run Berlekamp-Massey over the remaining syndromes */
  for (step = erasure_count; step < parity; step++) {
    uint8_t delta = 0;
    for (i = 0; i <= step && i < POLY_SIZE; i++)
      delta ^= dnd_codec_gf_mul(lambda[i], syndromes[step - i]);

    if (delta == 0) {
      memmove(previous + 1, previous, POLY_SIZE - 1);
      previous[0] = 0;
      continue;
    }

    next[0] = lambda[0];
    for (i = 1; i < POLY_SIZE; i++)
      next[i] = (uint8_t)(lambda[i] ^ dnd_codec_gf_mul(delta, previous[i - 1]));

    if (2 * length <= step + erasure_count) {
      uint8_t scale = dnd_codec_gf_inv(delta);
      length = step + 1 + erasure_count - length;
      for (i = 0; i < POLY_SIZE; i++) previous[i] = dnd_codec_gf_mul(lambda[i], scale);
    } else {
      memmove(previous + 1, previous, POLY_SIZE - 1);
      previous[0] = 0;
    }
    memcpy(lambda, next, sizeof next);
  }
  solution->reg_length = length;

  /* Form the evaluator omega = S lambda mod x^parity */
  for (i = 0; i < parity; i++) {
    uint8_t sum = 0;
    for (j = 0; j <= i; j++) sum ^= dnd_codec_gf_mul(syndromes[i - j], lambda[j]);
    solution->omega[i] = sum;
  }

  solution->degree = 0;
  for (i = POLY_SIZE - 1; i > 0; i--) {
    if (lambda[i] != 0) {
      solution->degree = i;
      break;
    }
  }

  /* Keep the odd terms for the derivative */
  memset(derivative, 0, sizeof derivative);
  for (i = 1; i < POLY_SIZE; i += 2) derivative[i - 1] = lambda[i];

  /* Search the n valid positions, the locator of position p is alpha^(n-1-p) */
  for (p = 0; p < n; p++) {
    uint8_t locator = dnd_codec_gf_alpha(n - 1 - p);
    uint8_t inverse = dnd_codec_gf_inv(locator);
    uint8_t slope;
    uint8_t top;

    if (poly_eval(lambda, POLY_SIZE, inverse) != 0) continue;

    /* Apply Forney with fcr 0, Y = X omega(1/X) / lambda'(1/X) */
    slope = poly_eval(derivative, POLY_SIZE, inverse);
    top = dnd_codec_gf_mul(locator, poly_eval(solution->omega, parity, inverse));
    solution->root_pos[solution->root_count] = (uint8_t)p;
    solution->root_value[solution->root_count] = dnd_codec_gf_mul(top, dnd_codec_gf_inv(slope));
    solution->root_count++;
  }
  return 0;
}

int dnd_codec_solve(int n, int parity, const uint8_t *syndromes, int erasure_count,
                    const uint8_t *erasure_pos, dnd_codec_solver_t *solver) {
  solution_t solution;
  int i;

  if (solve_word(n, parity, syndromes, erasure_count, erasure_pos, &solution) != 0) return -1;
  memset(solver, 0, sizeof *solver);
  solver->reg_length = solution.reg_length;
  solver->degree = solution.degree;
  solver->root_count = solution.root_count;
  for (i = 0; i <= DND_CODEC_MAX_PARITY; i++) solver->lambda[i] = solution.lambda[i];
  for (i = 0; i < parity; i++) solver->omega[i] = solution.omega[i];
  return 0;
}

int dnd_codec_decode(int n, int parity, const uint8_t *syndromes, int erasure_count,
                     const uint8_t *erasure_pos, dnd_codec_result_t *result) {
  solution_t solution;
  int length;
  int i;

  if (solve_word(n, parity, syndromes, erasure_count, erasure_pos, &solution) != 0) return -1;
  memset(result, 0, sizeof *result);
  length = solution.reg_length;
  result->erasure_count = erasure_count;
  result->reg_length = length;

  /* Accept on the register length, never on the locator degree alone */
  if (solution.degree != length || solution.root_count != length ||
      2 * length - erasure_count > parity)
    return 0;

  result->accept = 1;
  result->error_count = length - erasure_count;
  result->fix_count = length;
  for (i = 0; i < length; i++) {
    result->fix_pos[i] = solution.root_pos[i];
    result->fix_value[i] = solution.root_value[i];
  }
  return 0;
}

int dnd_codec_correct(int n, int parity, uint8_t *word, int erasure_count,
                      const uint8_t *erasure_pos, dnd_codec_result_t *result) {
  uint8_t syndromes[DND_CODEC_MAX_PARITY];
  int i;

  if (dnd_codec_syndromes(n, parity, word, syndromes) != 0) return -1;
  if (dnd_codec_decode(n, parity, syndromes, erasure_count, erasure_pos, result) != 0) return -1;
  if (result->accept)
    for (i = 0; i < result->fix_count; i++) word[result->fix_pos[i]] ^= result->fix_value[i];
  return 0;
}
