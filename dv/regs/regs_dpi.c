/* Register header lookups for the testbench */

#include <string.h>

#include "dnd_regs.h"

#ifdef __cplusplus
#define DPI_EXPORT extern "C"
#else
#define DPI_EXPORT
#endif

#define NOT_FOUND 0xffffffffu

#define SCALAR(name) \
  if (strcmp(register_name, #name) == 0) return DND_##name##_OFFSET;
#define PER_STREAM(name) \
  if (strcmp(register_name, #name) == 0) return DND_##name##_OFFSET(first);
#define PER_COUNT(name) \
  if (strcmp(register_name, #name) == 0) return DND_##name##_OFFSET(first);
#define PER_STREAM_COUNT(name) \
  if (strcmp(register_name, #name) == 0) return DND_##name##_OFFSET(first, second);

/* Offset of a register copy, or all ones when the header lacks it */
DPI_EXPORT unsigned dnd_offset(const char *register_name, int first, int second) {
  (void)second;
  SCALAR(CTRL)
  SCALAR(POLICY)
  SCALAR(COMMIT)
  SCALAR(COMMIT_STATUS)
  SCALAR(ACTIVE_CTRL)
  SCALAR(ACTIVE_POLICY)
  SCALAR(LATENCY)
  SCALAR(CONFIDENCE)
  SCALAR(ACTIVE_CONFIDENCE)
  SCALAR(INT_STATUS)
  SCALAR(INT_ENABLE)
  SCALAR(INJECT)
  SCALAR(TIME_LO)
  SCALAR(TIME_HI)
  SCALAR(TIME_LOAD_LO)
  SCALAR(TIME_LOAD_HI)
  PER_COUNT(THRESHOLD)
  SCALAR(BUILD_GEOMETRY)
  SCALAR(BUILD_CODE)
  SCALAR(BUILD_PORTS)
  SCALAR(RECORD_OFFSET)
  SCALAR(MIN_SLOT_STRIDE)
  SCALAR(COUNT_DISCARDED_DISABLED)
  SCALAR(COUNT_DROPPED_NO_HEADER)
  SCALAR(COUNT_DROPPED_BAD_STREAM)
  SCALAR(COUNT_DROPPED_NO_BUFFER)
  SCALAR(COUNT_DROPPED_NO_BANK)
  SCALAR(COUNT_DROPPED_ENGINE_BUSY)
  SCALAR(COUNT_STALE_HEADER)
  SCALAR(COUNT_OVER_LENGTH)
  SCALAR(COUNT_DROPPED_QUEUE_FULL)
  SCALAR(COUNT_DISCARDED_RING_FULL)
  SCALAR(COUNT_WRITE_ERROR)
  SCALAR(COUNT_MEMORY_CORRECTED)
  SCALAR(COUNT_MEMORY_UNCORRECTABLE)
  PER_STREAM(RING_BASE_LO)
  PER_STREAM(RING_BASE_HI)
  PER_STREAM(RING_SLOTS)
  PER_STREAM(RING_STRIDE)
  PER_STREAM(CONSUMER)
  PER_STREAM(PRODUCER)
  PER_STREAM(OLD_PRODUCER)
  PER_STREAM(RING_STATUS)
  PER_STREAM_COUNT(STAT_TOTAL)
  PER_STREAM_COUNT(STAT_WINDOW)
  PER_STREAM(STAT_FILL)
  PER_STREAM(STAT_CROSSED)
  return NOT_FOUND;
}

#define FIELD(name)                                          \
  if (strcmp(field_name, #name) == 0) {                      \
    *shift = DND_##name##_SHIFT;                             \
    *mask = DND_##name##_MASK;                               \
    return 1;                                                \
  }

/* Shift and in-place mask of a field named REGISTER_FIELD */
DPI_EXPORT int dnd_field(const char *field_name, unsigned *shift, unsigned *mask) {
  FIELD(CTRL_ENABLE)
  FIELD(CTRL_RAW_MODE)
  FIELD(CTRL_PASSES)
  FIELD(POLICY_PASS1)
  FIELD(POLICY_PASS2)
  FIELD(POLICY_PASS3)
  FIELD(POLICY_PASS4)
  FIELD(POLICY_PASS5)
  FIELD(POLICY_PASS6)
  FIELD(POLICY_PASS7)
  FIELD(POLICY_PASS8)
  FIELD(POLICY_PASS9)
  FIELD(POLICY_PASS10)
  FIELD(POLICY_PASS11)
  FIELD(POLICY_PASS12)
  FIELD(COMMIT_REQUEST)
  FIELD(COMMIT_STATUS_PASSES)
  FIELD(COMMIT_STATUS_POLICY)
  FIELD(COMMIT_STATUS_CONFIDENCE)
  FIELD(COMMIT_STATUS_RING_LAYOUT)
  FIELD(COMMIT_STATUS_RING_SWITCH)
  FIELD(CONFIDENCE_CUTOFF)
  FIELD(CONFIDENCE_ROW_LIMIT)
  FIELD(CONFIDENCE_COL_LIMIT)
  FIELD(ACTIVE_CONFIDENCE_CUTOFF)
  FIELD(ACTIVE_CONFIDENCE_ROW_LIMIT)
  FIELD(ACTIVE_CONFIDENCE_COL_LIMIT)
  FIELD(INT_STATUS_COMMIT_DONE)
  FIELD(INT_STATUS_COMMIT_ERROR)
  FIELD(INT_STATUS_PRODUCER)
  FIELD(INT_STATUS_RING_SWITCH)
  FIELD(INT_STATUS_THRESHOLD)
  FIELD(INT_STATUS_WRITE_ERROR)
  FIELD(INT_STATUS_DROP)
  FIELD(INT_STATUS_MEMORY_CORRECTED)
  FIELD(INT_STATUS_MEMORY_UNCORRECTABLE)
  FIELD(INJECT_ENABLE)
  FIELD(INJECT_WORD)
  FIELD(INJECT_BIT_A)
  FIELD(INJECT_BIT_B)
  FIELD(THRESHOLD_VALUE)
  FIELD(BUILD_GEOMETRY_ROWS)
  FIELD(BUILD_GEOMETRY_COLS)
  FIELD(BUILD_CODE_ROW_PARITY)
  FIELD(BUILD_CODE_COL_PARITY)
  FIELD(BUILD_CODE_CHIEN_LANES)
  FIELD(BUILD_PORTS_STREAMS)
  FIELD(BUILD_PORTS_ENGINES)
  FIELD(BUILD_PORTS_AXI_DATA_WIDTH)
  FIELD(RING_SLOTS_COUNT)
  FIELD(CONSUMER_INDEX)
  FIELD(PRODUCER_INDEX)
  FIELD(OLD_PRODUCER_INDEX)
  FIELD(RING_STATUS_SWITCH)
  FIELD(RING_STATUS_PENDING)
  FIELD(STAT_WINDOW_VALUE)
  FIELD(STAT_FILL_BLOCKS)
  FIELD(STAT_CROSSED_COUNTS)
  *shift = 0;
  *mask = 0;
  return 0;
}

/* Pass counts that a commit accepts: 1 to 12 with two engines, 1 to 6 with one */
DPI_EXPORT int dnd_passes_legal(int passes, int engines) {
  int limit = engines > 1 ? 12 : 6;
  return passes >= 1 && passes <= limit;
}

/* Policy codes that a commit accepts in a pass, counted from 0: NONE and WEIGHTED in every pass,
   FLAGS in row passes only and FAILED in every pass but the first */
DPI_EXPORT int dnd_policy_legal(int pass, int policy) {
  const int column = pass % 2 == 1;
  switch ((unsigned)policy) {
    case DND_POLICY_NONE:
    case DND_POLICY_WEIGHTED:
      return 1;
    case DND_POLICY_FLAGS:
      return !column;
    case DND_POLICY_FAILED:
      return pass != 0;
    default:
      return 0;
  }
}

/* Highest candidate rank: a flagged byte ranks 0 and a byte of reliability 7 ranks 8 */
#define MAX_RANK 8u

static unsigned field_of(unsigned word, unsigned mask, unsigned shift) {
  return (word & mask) >> shift;
}

/* CONFIDENCE after reset: cutoff 0 and each limit at the build's parity count */
DPI_EXPORT unsigned dnd_confidence_reset(int row_parity, int col_parity) {
  unsigned row_limit = (unsigned)row_parity << DND_CONFIDENCE_ROW_LIMIT_SHIFT;
  unsigned col_limit = (unsigned)col_parity << DND_CONFIDENCE_COL_LIMIT_SHIFT;
  return (row_limit & DND_CONFIDENCE_ROW_LIMIT_MASK) | (col_limit & DND_CONFIDENCE_COL_LIMIT_MASK);
}

/* A commit refuses a cutoff above 8 or a limit above the build's parity count */
DPI_EXPORT int dnd_confidence_legal(unsigned word, int row_parity, int col_parity) {
  unsigned cutoff = field_of(word, DND_CONFIDENCE_CUTOFF_MASK, DND_CONFIDENCE_CUTOFF_SHIFT);
  unsigned row_limit =
      field_of(word, DND_CONFIDENCE_ROW_LIMIT_MASK, DND_CONFIDENCE_ROW_LIMIT_SHIFT);
  unsigned col_limit =
      field_of(word, DND_CONFIDENCE_COL_LIMIT_MASK, DND_CONFIDENCE_COL_LIMIT_SHIFT);
  return cutoff <= MAX_RANK && row_limit <= (unsigned)row_parity &&
         col_limit <= (unsigned)col_parity;
}

/* The WEIGHTED policy code of the header */
DPI_EXPORT unsigned dnd_policy_weighted(void) { return DND_POLICY_WEIGHTED; }

static unsigned ceil_div(unsigned a, unsigned b) { return (a + b - 1) / b; }

/* Solve W = start + (floor(W / cols) + 2) * cost from W = start on */
static unsigned stage_bound(unsigned start, unsigned cols, unsigned cost) {
  unsigned bound = start;
  for (;;) {
    unsigned next = start + (bound / cols + 2) * cost;
    if (next == bound) return bound;
    bound = next;
  }
}

/* Decode latency L of the interface specification, section Latency */
DPI_EXPORT unsigned dnd_latency(int rows, int cols, int row_parity, int col_parity, int lanes,
                                int passes) {
  const unsigned r = (unsigned)rows, c = (unsigned)cols, pr = (unsigned)row_parity;
  const unsigned pc = (unsigned)col_parity, p = (unsigned)lanes;
  unsigned first = pc + ceil_div(r, p) + 1 + pr + ceil_div(c, p) + 1 + 10;
  unsigned handoff = r + 8 > first + c + 32 ? r + 8 : first + c + 32;
  unsigned latency = handoff + 4;
  const unsigned next_solver = pr, next_chien = ceil_div(c, p);

  for (int pass = 2; pass <= passes; pass++) {
    int column = pass % 2 == 0;
    unsigned words = column ? c : r;
    unsigned length = column ? r : c;
    unsigned parity = column ? pc : pr;
    unsigned solver = parity, chien = ceil_div(length, p), corrector = 2 * parity;
    unsigned single = solver + chien + corrector + 17;
    unsigned time = single + (words - 1) * corrector + 2 * (next_solver + next_chien);
    unsigned solver_bound = stage_bound(single + (words - 1) * solver, c, next_solver);
    unsigned chien_bound = stage_bound(single + (words - 1) * chien, c, next_chien);
    if (solver_bound > time) time = solver_bound;
    if (chien_bound > time) time = chien_bound;
    latency += time;
  }
  return latency;
}

/* Ring changes, one in flight per stream from the commit to the output */
#define RING_STREAMS 8

typedef struct {
  int pending;  /* a change waits for the output */
  int captured; /* a block carries it */
  int change;   /* number of the change pending, counted from reset */
  int ended;    /* changes ended at the output, whose parity is the epoch */
} ring_state_t;

static ring_state_t ring_state[RING_STREAMS];

DPI_EXPORT void dnd_ring_reset(void) { memset(ring_state, 0, sizeof ring_state); }

/* A commit that changes the ring of the stream is refused */
DPI_EXPORT int dnd_ring_refuses(int stream, int switch_set) {
  return switch_set || (ring_state[stream].pending && ring_state[stream].captured);
}

/* An accepted commit changed the ring of the stream */
DPI_EXPORT void dnd_ring_commit(int stream, int slots) {
  ring_state_t *state = &ring_state[stream];
  state->captured = 0;
  if (slots != 0) {
    state->pending = 1;
    state->change++;
  } else {
    state->pending = 0;
  }
}

/* First beat of a block of the stream: the change it carries, or -1. Only a block that gets a
   record carries and captures the change, so a block whose drop record is refused leaves it as
   it was. */
DPI_EXPORT int dnd_ring_admit(int stream, int record) {
  ring_state_t *state = &ring_state[stream];
  if (!record || !state->pending) return -1;
  state->captured = 1;
  return state->change;
}

/* Epoch that a block admitted now carries with its change */
DPI_EXPORT int dnd_ring_epoch(int stream) { return ring_state[stream].ended & 1; }

/* The output reaches a block that carries a change */
DPI_EXPORT void dnd_ring_reach(int stream, int change) {
  ring_state_t *state = &ring_state[stream];
  if (state->pending && change == state->change) {
    state->pending = 0;
    state->captured = 0;
    state->ended++;
  }
}

DPI_EXPORT int dnd_ring_pending(int stream) { return ring_state[stream].pending; }

/* Memory counters, each adding a block's count and stopping at all ones */
static unsigned long long memory_count[2];

DPI_EXPORT void dnd_memory_reset(void) { memset(memory_count, 0, sizeof memory_count); }

/* A memory event of the output: the INT_STATUS causes it raises */
DPI_EXPORT unsigned dnd_memory_add(unsigned corrected, unsigned uncorrectable) {
  const unsigned amount[2] = {corrected & 0xffffu, uncorrectable & 0xffffu};
  unsigned causes = 0;
  for (int which = 0; which < 2; which++) {
    memory_count[which] += amount[which];
    if (memory_count[which] > 0xffffffffull) memory_count[which] = 0xffffffffull;
  }
  if (amount[0] != 0) causes |= DND_INT_STATUS_MEMORY_CORRECTED_MASK;
  if (amount[1] != 0) causes |= DND_INT_STATUS_MEMORY_UNCORRECTABLE_MASK;
  return causes;
}

/* COUNT_MEMORY_CORRECTED for 0, COUNT_MEMORY_UNCORRECTABLE for 1 */
DPI_EXPORT unsigned dnd_memory_count(int which) { return (unsigned)memory_count[which]; }
