/* Olivenite logic BIST transaction-level reference model */

#include "ol_lbist_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ol_lbist_model_table.h"

#define MAX_CHAINS 128
#define MAX_CHANNELS 8
#define MAX_LENGTH 4096
#define MAX_PULSES 4
#define MAX_SETTLE 7
#define MAX_COUNT 65535
#define INTERVALS 16
#define SLICE 64
#define NO_FAULT (-1)

/* Capture gates */
enum gate_type {
  GATE_AND,
  GATE_OR,
  GATE_XOR,
  GATE_NAND,
  GATE_NOR,
  GATE_XNOR,
  GATE_AND3,
  GATE_XOR3
};

struct fault {
  int kind;
  int cell;
};

/* A set of cells, one bit per pattern: value is 1 where the cell is a definite 1, unknown
   where it is X. Value is kept 0 under unknown. */
struct slice {
  uint64_t *value;
  uint64_t *unknown;
};

struct cube_care {
  int chain;
  int cell;
  int value;
};

static struct {
  int configured;
  int chains;
  int channels;
  int length;
  int pulses;
  int settle;
  int divide;
  int cells;
  int group_bits;
  uint32_t mask[4];
  uint32_t cut_seed;
  int at_speed_off;

  uint8_t *gate_type;
  int32_t *gate_input;
  int8_t *fault_kind;
  struct fault *faults;
  int fault_count;

  struct slice work;
  struct slice next;
  uint32_t *lanes;

  /* CUT state, pattern bit 0, cell (c, x) at c * L + (x + cut_offset) % L */
  struct slice cut;
  int cut_offset;

  uint32_t seed[INTERVALS];
  int count[INTERVALS];
  uint32_t expected[INTERVALS];
  uint32_t actual[INTERVALS];
  int actual_unknown[INTERVALS];
  int verdict;
  int fail_interval;

  /* External datapath */
  int ext_position;
  uint32_t ext_ring;
  uint64_t ext_chain_in[2];
  uint64_t ext_chain_out[2];
  uint64_t ext_chain_out_unknown[2];
  uint32_t ext_lane;
  uint32_t ext_lane_unknown;
  uint32_t ext_channel;
  uint32_t ext_channel_unknown;
  uint32_t ext_shadow[MAX_CHANNELS];
  uint32_t ext_active[MAX_CHANNELS];

  /* Chains that tap each ring stage, and the chains of each channel group */
  uint64_t stage_chains[32][2];
  uint64_t group_chains[MAX_CHANNELS][2];

  /* Cube encoder */
  struct cube_care *care;
  int care_count;
  int care_capacity;
  uint32_t cube_code[MAX_CHANNELS];
  uint32_t cube_fill;
  int cube_valid;
  int variables;
  int words;
  uint64_t *pivot_rows;
  int32_t *pivot_of;
  uint8_t *pivot_rhs;
  uint64_t *forms;
  uint64_t *solution;
  uint8_t *fill_bits;
  int32_t *care_order;
  int32_t *care_start;
} lbm;

static void complain(const char *message)
{
  fprintf(stderr, "lbm: %s\n", message);
}

static int ready(void)
{
  if (!lbm.configured) {
    complain("the model is not configured");
    return 0;
  }
  return 1;
}

/* Table constants */

static int log2_of(int value)
{
  int bits = 0;

  while ((1 << bits) < value)
    bits++;
  return bits;
}

static uint32_t ring_step(uint32_t ring)
{
  uint32_t feedback = ring >> 31;
  uint32_t next = (ring << 1) | feedback;

  if (feedback)
    next ^= LBM_TABLE_RING_POLY & ~1u;
  return next;
}

static uint32_t misr_step(uint32_t misr, uint32_t lane)
{
  uint32_t feedback = misr >> 31;
  uint32_t next = (misr << 1) | feedback;

  if (feedback)
    next ^= LBM_TABLE_MISR_POLY & ~1u;
  return next ^ lane;
}

static int phase_shift(uint32_t ring, int chain)
{
  const unsigned char *tap = lbm_table_ps_tap[chain];

  return (int)(((ring >> tap[0]) ^ (ring >> tap[1]) ^ (ring >> tap[2])) & 1u);
}

static int lowest_bit(uint64_t word)
{
  static const unsigned char position[64] = {
      0,  1,  48, 2,  57, 49, 28, 3,  61, 58, 50, 42, 38, 29, 17, 4,  62, 55, 59, 36, 53, 51,
      43, 22, 45, 39, 33, 30, 24, 18, 12, 5,  63, 47, 56, 27, 60, 41, 37, 16, 54, 35, 52, 21,
      44, 32, 23, 11, 46, 26, 40, 15, 34, 20, 31, 10, 25, 14, 19, 9,  13, 8,  7,  6};

  return position[((word & (~word + 1)) * 0x03F79D71B4CB0A89ull) >> 58];
}

/* Phase shifter outputs of every chain, chain c at bit c % 64 of word c / 64 */
static void phase_shift_all(uint32_t ring, uint64_t *out)
{
  out[0] = 0;
  out[1] = 0;
  while (ring) {
    int stage = lowest_bit(ring);

    out[0] ^= lbm.stage_chains[stage][0];
    out[1] ^= lbm.stage_chains[stage][1];
    ring &= ring - 1;
  }
}

static int inject_stage(int channel)
{
  return lbm_table_inj_stage[log2_of(lbm.channels)][channel];
}

unsigned int lbm_ring_step(unsigned int ring)
{
  return ring_step(ring);
}

int lbm_phase_shift(unsigned int ring, int chain)
{
  if (chain < 0 || chain >= MAX_CHAINS) {
    complain("phase shifter row out of range");
    return LBM_ERR_RANGE;
  }
  return phase_shift(ring, chain);
}

unsigned int lbm_misr_step(unsigned int misr, unsigned int lane)
{
  return misr_step(misr, lane);
}

/* Configuration */

static void release(void)
{
  free(lbm.gate_type);
  free(lbm.gate_input);
  free(lbm.fault_kind);
  free(lbm.faults);
  free(lbm.work.value);
  free(lbm.work.unknown);
  free(lbm.next.value);
  free(lbm.next.unknown);
  free(lbm.lanes);
  free(lbm.cut.value);
  free(lbm.cut.unknown);
  free(lbm.pivot_rows);
  free(lbm.pivot_of);
  free(lbm.pivot_rhs);
  free(lbm.forms);
  free(lbm.solution);
  free(lbm.fill_bits);
  free(lbm.care_order);
  free(lbm.care_start);
  free(lbm.care);
  lbm.gate_type = NULL;
  lbm.gate_input = NULL;
  lbm.fault_kind = NULL;
  lbm.faults = NULL;
  lbm.work.value = NULL;
  lbm.work.unknown = NULL;
  lbm.next.value = NULL;
  lbm.next.unknown = NULL;
  lbm.lanes = NULL;
  lbm.cut.value = NULL;
  lbm.cut.unknown = NULL;
  lbm.pivot_rows = NULL;
  lbm.pivot_of = NULL;
  lbm.pivot_rhs = NULL;
  lbm.forms = NULL;
  lbm.solution = NULL;
  lbm.fill_bits = NULL;
  lbm.care_order = NULL;
  lbm.care_start = NULL;
  lbm.care = NULL;
  lbm.care_count = 0;
  lbm.care_capacity = 0;
  lbm.fault_count = 0;
  lbm.configured = 0;
}

static uint32_t xorshift32(uint32_t *state)
{
  uint32_t s = *state;

  s ^= s << 13;
  s ^= s >> 17;
  s ^= s << 5;
  *state = s;
  return s;
}

static void build_cut(void)
{
  uint32_t state = lbm.cut_seed;
  uint32_t cells = (uint32_t)lbm.cells;
  int g;

  for (g = 0; g < lbm.cells; g++) {
    lbm.gate_type[g] = (uint8_t)(xorshift32(&state) % 8);
    lbm.gate_input[3 * g] = (int32_t)(xorshift32(&state) % cells);
    lbm.gate_input[3 * g + 1] = (int32_t)(xorshift32(&state) % cells);
    lbm.gate_input[3 * g + 2] = (int32_t)(xorshift32(&state) % cells);
  }
}

static int allocate(void)
{
  size_t cells = (size_t)lbm.cells;

  lbm.variables = (32 / lbm.channels + lbm.length) * lbm.channels;
  lbm.words = (lbm.variables + 63) / 64;
  lbm.gate_type = (uint8_t *)malloc(cells);
  lbm.gate_input = (int32_t *)malloc(3 * cells * sizeof *lbm.gate_input);
  lbm.fault_kind = (int8_t *)malloc(cells);
  lbm.faults = (struct fault *)malloc(cells * sizeof *lbm.faults);
  lbm.work.value = (uint64_t *)malloc(cells * sizeof(uint64_t));
  lbm.work.unknown = (uint64_t *)malloc(cells * sizeof(uint64_t));
  lbm.next.value = (uint64_t *)malloc(cells * sizeof(uint64_t));
  lbm.next.unknown = (uint64_t *)malloc(cells * sizeof(uint64_t));
  lbm.lanes = (uint32_t *)malloc((size_t)SLICE * (size_t)lbm.length * sizeof *lbm.lanes);
  lbm.cut.value = (uint64_t *)calloc(cells, sizeof(uint64_t));
  lbm.cut.unknown = (uint64_t *)calloc(cells, sizeof(uint64_t));
  lbm.pivot_rows = (uint64_t *)malloc((size_t)lbm.variables * (size_t)lbm.words * sizeof(uint64_t));
  lbm.pivot_of = (int32_t *)malloc((size_t)lbm.variables * sizeof *lbm.pivot_of);
  lbm.pivot_rhs = (uint8_t *)malloc((size_t)lbm.variables);
  lbm.forms = (uint64_t *)malloc(32 * (size_t)lbm.words * sizeof(uint64_t));
  lbm.solution = (uint64_t *)malloc((size_t)lbm.words * sizeof(uint64_t));
  lbm.fill_bits = (uint8_t *)malloc((size_t)lbm.variables);
  lbm.care_start = (int32_t *)malloc(((size_t)lbm.length + 1) * sizeof *lbm.care_start);
  return lbm.gate_type && lbm.gate_input && lbm.fault_kind && lbm.faults && lbm.work.value &&
         lbm.work.unknown && lbm.next.value && lbm.next.unknown && lbm.lanes && lbm.cut.value &&
         lbm.cut.unknown && lbm.pivot_rows && lbm.pivot_of && lbm.pivot_rhs && lbm.forms &&
         lbm.solution && lbm.fill_bits && lbm.care_start;
}

int lbm_configure(int chains, int channels, int length, int pulses, int settle, int divide,
                  unsigned int mask0, unsigned int mask1, unsigned int mask2, unsigned int mask3,
                  unsigned int cut_seed)
{
  int word;
  int chain;

  release();

  if (chains != 32 && chains != 64 && chains != 128) {
    complain("N must be 32, 64 or 128");
    return LBM_ERR_CHAINS;
  }
  if ((channels != 1 && channels != 2 && channels != 4 && channels != 8) || chains % channels) {
    complain("K must be 1, 2, 4 or 8 and divide N");
    return LBM_ERR_CHANNELS;
  }
  if (length < 1 || length > MAX_LENGTH) {
    complain("L must be 1 to 4096");
    return LBM_REFUSE_LENGTH;
  }
  if (pulses < 1 || pulses > MAX_PULSES) {
    complain("P must be 1 to 4");
    return LBM_REFUSE_PULSES;
  }
  if (settle < 1 || settle > MAX_SETTLE) {
    complain("S must be 1 to 7");
    return LBM_REFUSE_SETTLE;
  }
  if (divide != 1 && divide != 2 && divide != 4 && divide != 8) {
    complain("D must be 1, 2, 4 or 8");
    return LBM_REFUSE_DIVIDE;
  }
  if (cut_seed == 0) {
    complain("the CUT seed must be nonzero");
    return LBM_ERR_CUT_SEED;
  }

  lbm.chains = chains;
  lbm.channels = channels;
  lbm.length = length;
  lbm.pulses = pulses;
  lbm.settle = settle;
  lbm.divide = divide;
  lbm.cells = chains * length;
  lbm.group_bits = log2_of(chains / channels);
  lbm.cut_seed = cut_seed;
  memset(lbm.stage_chains, 0, sizeof lbm.stage_chains);
  memset(lbm.group_chains, 0, sizeof lbm.group_chains);
  for (chain = 0; chain < chains; chain++) {
    uint64_t bit = (uint64_t)1 << (chain & 63);
    int tap;

    for (tap = 0; tap < 3; tap++)
      lbm.stage_chains[lbm_table_ps_tap[chain][tap]][chain >> 6] ^= bit;
    lbm.group_chains[chain % channels][chain >> 6] |= bit;
  }
  if (!allocate()) {
    complain("out of memory");
    release();
    return LBM_ERR_MEMORY;
  }

  lbm.configured = 1;
  lbm_set_mask(0, mask0);
  lbm_set_mask(1, mask1);
  lbm_set_mask(2, mask2);
  lbm_set_mask(3, mask3);
  build_cut();
  memset(lbm.fault_kind, NO_FAULT, (size_t)lbm.cells);
  lbm_cut_reset();
  for (word = 0; word < INTERVALS; word++) {
    lbm.seed[word] = 0;
    lbm.count[word] = 0;
    lbm.expected[word] = 0;
    lbm.actual[word] = 0;
    lbm.actual_unknown[word] = 0;
  }
  lbm.verdict = LBM_VERDICT_NONE;
  lbm.fail_interval = -1;
  lbm.cube_valid = 0;
  lbm_cube_clear();
  lbm_cube_fill(0);
  lbm_ext_begin();
  lbm_cut_reset();
  return LBM_OK;
}

int lbm_set_mask(int word, unsigned int value)
{
  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (word < 0 || word > 3) {
    complain("MASK word out of range");
    return LBM_ERR_RANGE;
  }
  lbm.mask[word] = 32 * word < lbm.chains ? value : 0;
  return LBM_OK;
}

void lbm_set_at_speed(int on)
{
  lbm.at_speed_off = !on;
}

static int cell_in_range(int chain, int cell)
{
  if (chain < 0 || chain >= lbm.chains || cell < 0 || cell >= lbm.length) {
    complain("cell out of range");
    return 0;
  }
  return 1;
}

void lbm_fault_clear(void)
{
  int i;

  for (i = 0; i < lbm.fault_count; i++)
    lbm.fault_kind[lbm.faults[i].cell] = NO_FAULT;
  lbm.fault_count = 0;
}

int lbm_fault_add(int kind, int chain, int cell)
{
  int g;

  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (!cell_in_range(chain, cell))
    return LBM_ERR_RANGE;
  if (kind < LBM_STUCK_AT_0 || kind > LBM_X_SOURCE) {
    complain("unknown fault kind");
    return LBM_ERR_FAULT;
  }
  g = chain * lbm.length + cell;
  if (lbm.fault_kind[g] != NO_FAULT) {
    complain("the cell has a fault already");
    return LBM_ERR_FAULT;
  }
  lbm.fault_kind[g] = (int8_t)kind;
  lbm.faults[lbm.fault_count].kind = kind;
  lbm.faults[lbm.fault_count].cell = g;
  lbm.fault_count++;
  return LBM_OK;
}

int lbm_cut_gate(int chain, int cell, int *type, int *a, int *b, int *d)
{
  int g;

  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (!cell_in_range(chain, cell))
    return LBM_ERR_RANGE;
  g = chain * lbm.length + cell;
  *type = lbm.gate_type[g];
  *a = lbm.gate_input[3 * g];
  *b = lbm.gate_input[3 * g + 1];
  *d = lbm.gate_input[3 * g + 2];
  return LBM_OK;
}

/* Capture */

/* One burst of P pulses on every cell of the slice, each pattern bit on its own */
static void capture(struct slice *state)
{
  int pulse;
  int g;
  int i;

  for (pulse = 1; pulse <= lbm.pulses; pulse++) {
    int at_speed = !lbm.at_speed_off && pulse > 1;
    const uint64_t *value = state->value;
    const uint64_t *unknown = state->unknown;

    for (g = 0; g < lbm.cells; g++) {
      const int32_t *input = &lbm.gate_input[3 * g];
      uint64_t one_a = value[input[0]];
      uint64_t one_b = value[input[1]];
      uint64_t x_a = unknown[input[0]];
      uint64_t x_b = unknown[input[1]];
      uint64_t zero_a = ~(one_a | x_a);
      uint64_t zero_b = ~(one_b | x_b);
      uint64_t one;
      uint64_t zero;
      uint64_t x;

      switch (lbm.gate_type[g]) {
      case GATE_AND:
      case GATE_NAND:
        one = one_a & one_b;
        zero = zero_a | zero_b;
        break;
      case GATE_OR:
      case GATE_NOR:
        one = one_a | one_b;
        zero = zero_a & zero_b;
        break;
      case GATE_AND3:
        one = one_a & one_b & value[input[2]];
        zero = zero_a | zero_b | ~(value[input[2]] | unknown[input[2]]);
        break;
      case GATE_XOR3:
        x = x_a | x_b | unknown[input[2]];
        one = (one_a ^ one_b ^ value[input[2]]) & ~x;
        zero = ~(one | x);
        break;
      default:
        x = x_a | x_b;
        one = (one_a ^ one_b) & ~x;
        zero = ~(one | x);
        break;
      }
      if (lbm.gate_type[g] == GATE_NAND || lbm.gate_type[g] == GATE_NOR ||
          lbm.gate_type[g] == GATE_XNOR) {
        uint64_t swap = one;

        one = zero;
        zero = swap;
      }
      lbm.next.value[g] = one;
      lbm.next.unknown[g] = ~(one | zero);
    }

    for (i = 0; i < lbm.fault_count; i++) {
      int cell = lbm.faults[i].cell;
      uint64_t held_one = value[cell];
      uint64_t held_zero = ~(value[cell] | unknown[cell]);
      uint64_t gate_one = lbm.next.value[cell];
      uint64_t gate_zero = ~(lbm.next.value[cell] | lbm.next.unknown[cell]);

      switch (lbm.faults[i].kind) {
      case LBM_STUCK_AT_0:
        lbm.next.value[cell] = 0;
        lbm.next.unknown[cell] = 0;
        break;
      case LBM_STUCK_AT_1:
        lbm.next.value[cell] = ~(uint64_t)0;
        lbm.next.unknown[cell] = 0;
        break;
      case LBM_SLOW_TO_RISE:
        if (at_speed)
          lbm.next.value[cell] &= ~(held_zero & gate_one);
        break;
      case LBM_SLOW_TO_FALL:
        if (at_speed)
          lbm.next.value[cell] |= held_one & gate_zero;
        break;
      default:
        lbm.next.value[cell] = 0;
        lbm.next.unknown[cell] = ~(uint64_t)0;
        break;
      }
    }

    memcpy(state->value, lbm.next.value, (size_t)lbm.cells * sizeof(uint64_t));
    memcpy(state->unknown, lbm.next.unknown, (size_t)lbm.cells * sizeof(uint64_t));
  }
}

/* Self-test */

static int observed_static(int chain)
{
  return !((lbm.mask[chain >> 5] >> (chain & 31)) & 1u);
}

/* Load up to 64 patterns, one per pattern bit. Each shift takes PS of the ring before the
   ring steps, because the chain-input register lags the ring by one edge. The first shift of
   an interval thus takes PS(seed), and cell x gets shift L - 1 - x. */
static uint32_t load_slice(uint32_t ring, int patterns)
{
  int pattern;
  int shift;
  int chain;
  int length = lbm.length;
  uint64_t chain_in[2];

  memset(lbm.work.value, 0, (size_t)lbm.cells * sizeof(uint64_t));
  memset(lbm.work.unknown, 0, (size_t)lbm.cells * sizeof(uint64_t));
  for (pattern = 0; pattern < patterns; pattern++) {
    for (shift = 0; shift < length; shift++) {
      uint64_t *cell = &lbm.work.value[length - 1 - shift];

      phase_shift_all(ring, chain_in);
      for (chain = 0; chain < lbm.chains; chain++)
        cell[chain * length] |= ((chain_in[chain >> 6] >> (chain & 63)) & 1u) << pattern;
      ring = ring_step(ring);
    }
  }
  return ring;
}

/* Lane words of the unloads of the slice's patterns, pattern p's shift j at p * L + j. A lane
   with an observed X is taken as 0. Returns nonzero when an X reaches an observed response
   bit. */
static int unload_slice(int patterns)
{
  int length = lbm.length;
  uint64_t valid = patterns == SLICE ? ~(uint64_t)0 : (((uint64_t)1 << patterns) - 1);
  uint64_t lane_value[32];
  uint64_t lane_unknown[32];
  uint64_t any_unknown = 0;
  int shift;
  int chain;
  int pattern;
  int lane;

  for (shift = 0; shift < length; shift++) {
    int cell = length - 1 - shift;

    memset(lane_value, 0, sizeof lane_value);
    memset(lane_unknown, 0, sizeof lane_unknown);
    for (chain = 0; chain < lbm.chains; chain++) {
      if (!observed_static(chain))
        continue;
      lane_value[chain & 31] ^= lbm.work.value[chain * length + cell];
      lane_unknown[chain & 31] |= lbm.work.unknown[chain * length + cell];
    }
    for (lane = 0; lane < 32; lane++) {
      lane_value[lane] &= ~lane_unknown[lane];
      any_unknown |= lane_unknown[lane];
    }
    for (pattern = 0; pattern < patterns; pattern++) {
      uint32_t word = 0;

      for (lane = 0; lane < 32; lane++)
        word |= (uint32_t)((lane_value[lane] >> pattern) & 1u) << lane;
      lbm.lanes[pattern * length + shift] = word;
    }
  }
  return (any_unknown & valid) != 0;
}

static int signature(uint32_t seed, int count, uint32_t *result)
{
  uint32_t ring = seed;
  uint32_t misr = 0;
  int unknown = 0;
  int done;
  int i;

  for (done = 0; done < count; done += SLICE) {
    int patterns = count - done < SLICE ? count - done : SLICE;

    ring = load_slice(ring, patterns);
    capture(&lbm.work);
    unknown |= unload_slice(patterns);
    for (i = 0; i < patterns * lbm.length; i++)
      misr = misr_step(misr, lbm.lanes[i]);
  }
  *result = misr;
  return unknown;
}

int lbm_signature(unsigned int seed, int count, unsigned int *result)
{
  uint32_t misr;
  int unknown;

  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (seed == 0 || count < 1 || count > MAX_COUNT) {
    complain("an interval needs a nonzero seed and 1 to 65535 patterns");
    return LBM_ERR_RANGE;
  }
  unknown = signature(seed, count, &misr);
  *result = misr;
  return unknown;
}

int lbm_chain_in(unsigned int seed, int shift, int chain)
{
  uint32_t ring = seed;
  int i;

  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (shift < 1 || chain < 0 || chain >= lbm.chains) {
    complain("shift or chain out of range");
    return LBM_ERR_RANGE;
  }
  for (i = 1; i < shift; i++)
    ring = ring_step(ring);
  return phase_shift(ring, chain);
}

int lbm_set_interval(int interval, unsigned int seed, int count, unsigned int expected)
{
  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (interval < 0 || interval >= INTERVALS || count < 0 || count > MAX_COUNT) {
    complain("interval or pattern count out of range");
    return LBM_ERR_RANGE;
  }
  lbm.seed[interval] = seed;
  lbm.count[interval] = count;
  lbm.expected[interval] = expected;
  return LBM_OK;
}

int lbm_run(int first, int last)
{
  int i;

  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (first < 0 || first >= INTERVALS || last < 0 || last >= INTERVALS) {
    complain("interval out of range");
    return LBM_ERR_RANGE;
  }
  if (first > last)
    return LBM_REFUSE_RANGE;
  for (i = first; i <= last; i++)
    if (lbm.count[i] == 0)
      return LBM_REFUSE_COUNT;
  for (i = first; i <= last; i++)
    if (lbm.seed[i] == 0)
      return LBM_REFUSE_SEED;

  lbm.fail_interval = -1;
  for (i = first; i <= last; i++) {
    lbm.actual_unknown[i] = signature(lbm.seed[i], lbm.count[i], &lbm.actual[i]);
    if (lbm.actual[i] != lbm.expected[i] && lbm.fail_interval < 0)
      lbm.fail_interval = i;
  }
  lbm.verdict = lbm.fail_interval < 0 ? LBM_VERDICT_PASS : LBM_VERDICT_FAIL;
  lbm_cut_reset();
  return LBM_OK;
}

int lbm_verdict(void)
{
  return lbm.verdict;
}

int lbm_fail_interval(void)
{
  return lbm.fail_interval;
}

unsigned int lbm_actual(int interval)
{
  return interval >= 0 && interval < INTERVALS ? lbm.actual[interval] : 0;
}

int lbm_actual_unknown(int interval)
{
  return interval >= 0 && interval < INTERVALS ? lbm.actual_unknown[interval] : 0;
}

/* CUT state */

static int cut_slot(int chain, int cell)
{
  return chain * lbm.length + (cell + lbm.cut_offset) % lbm.length;
}

int lbm_cut_cell(int chain, int cell)
{
  int slot;

  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (!cell_in_range(chain, cell))
    return LBM_ERR_RANGE;
  slot = cut_slot(chain, cell);
  if (lbm.cut.unknown[slot] & 1u)
    return LBM_X;
  return (int)(lbm.cut.value[slot] & 1u);
}

int lbm_cut_set_cell(int chain, int cell, int value)
{
  int slot;

  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (!cell_in_range(chain, cell))
    return LBM_ERR_RANGE;
  if (value < 0 || value > LBM_X) {
    complain("a cell value is 0, 1 or X");
    return LBM_ERR_RANGE;
  }
  slot = cut_slot(chain, cell);
  lbm.cut.value[slot] = value == 1;
  lbm.cut.unknown[slot] = value == LBM_X;
  return LBM_OK;
}

void lbm_cut_reset(void)
{
  if (!lbm.configured)
    return;
  memset(lbm.cut.value, 0, (size_t)lbm.cells * sizeof(uint64_t));
  memset(lbm.cut.unknown, 0, (size_t)lbm.cells * sizeof(uint64_t));
  lbm.cut_offset = 0;
}

/* Bring the stored chains back to cell x at c * L + x */
static void cut_align(void)
{
  int chain;
  int cell;
  int length = lbm.length;

  if (lbm.cut_offset == 0)
    return;
  for (chain = 0; chain < lbm.chains; chain++) {
    for (cell = 0; cell < length; cell++) {
      int slot = chain * length + (cell + lbm.cut_offset) % length;

      lbm.next.value[chain * length + cell] = lbm.cut.value[slot];
      lbm.next.unknown[chain * length + cell] = lbm.cut.unknown[slot];
    }
  }
  memcpy(lbm.cut.value, lbm.next.value, (size_t)lbm.cells * sizeof(uint64_t));
  memcpy(lbm.cut.unknown, lbm.next.unknown, (size_t)lbm.cells * sizeof(uint64_t));
  lbm.cut_offset = 0;
}

/* External mode */

int lbm_ext_header_edges(void)
{
  return lbm.configured ? 1 + lbm.group_bits : LBM_ERR_NOT_CONFIGURED;
}

int lbm_ext_init_edges(void)
{
  return lbm.configured ? 32 / lbm.channels : LBM_ERR_NOT_CONFIGURED;
}

int lbm_ext_load_edges(void)
{
  return lbm.configured ? lbm_ext_header_edges() + lbm_ext_init_edges() + lbm.length
                        : LBM_ERR_NOT_CONFIGURED;
}

int lbm_ext_begin(void)
{
  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  lbm.ext_position = 0;
  lbm.ext_ring = 0;
  memset(lbm.ext_chain_in, 0, sizeof lbm.ext_chain_in);
  memset(lbm.ext_chain_out, 0, sizeof lbm.ext_chain_out);
  memset(lbm.ext_chain_out_unknown, 0, sizeof lbm.ext_chain_out_unknown);
  lbm.ext_lane = 0;
  lbm.ext_lane_unknown = 0;
  lbm.ext_channel = 0;
  lbm.ext_channel_unknown = 0;
  memset(lbm.ext_shadow, 0, sizeof lbm.ext_shadow);
  memset(lbm.ext_active, 0, sizeof lbm.ext_active);
  memset(lbm.cut.value, 0, (size_t)lbm.cells * sizeof(uint64_t));
  memset(lbm.cut.unknown, 0xFF, (size_t)lbm.cells * sizeof(uint64_t));
  lbm.cut_offset = 0;
  return LBM_OK;
}

/* Lane register from the chain-output register and the codes before the edge. A lane with an
   observed X is unknown and holds 0. */
static void fold_lanes(uint32_t *lane, uint32_t *lane_unknown)
{
  uint64_t observed[2] = {0, 0};
  uint64_t value;
  uint64_t unknown;
  int group;

  for (group = 0; group < lbm.channels; group++) {
    uint32_t code = lbm.ext_active[group];

    if ((code >> lbm.group_bits) & 1u) {
      int chain = (int)(code & ((1u << lbm.group_bits) - 1)) * lbm.channels + group;

      observed[chain >> 6] |= (uint64_t)1 << (chain & 63);
    } else {
      observed[0] |= lbm.group_chains[group][0];
      observed[1] |= lbm.group_chains[group][1];
    }
  }
  observed[0] &= ~(lbm.mask[0] | (uint64_t)lbm.mask[1] << 32);
  observed[1] &= ~(lbm.mask[2] | (uint64_t)lbm.mask[3] << 32);

  value = (lbm.ext_chain_out[0] & observed[0]) ^ (lbm.ext_chain_out[1] & observed[1]);
  unknown = (lbm.ext_chain_out_unknown[0] & observed[0]) |
            (lbm.ext_chain_out_unknown[1] & observed[1]);
  *lane_unknown = (uint32_t)(unknown | unknown >> 32);
  *lane = (uint32_t)(value ^ value >> 32) & ~*lane_unknown;
}

int lbm_ext_edge(unsigned int channel_in, unsigned int *channel_out, unsigned int *dont_care)
{
  int header = lbm_ext_header_edges();
  int init = lbm_ext_init_edges();
  int position;
  int phase;
  int chain;
  int channel;
  int width;
  uint64_t chain_out[2] = {0, 0};
  uint64_t chain_out_unknown[2] = {0, 0};
  uint32_t lane;
  uint32_t lane_unknown;

  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  position = lbm.ext_position;
  phase = position < header ? 0 : position < header + init ? 1 : 2;

  /* CUT shift from the chain-input register before the edge */
  if (phase == 2) {
    int length = lbm.length;
    int slot;

    /* The last cell leaves and its slot becomes cell 0 */
    lbm.cut_offset = (lbm.cut_offset + length - 1) % length;
    for (chain = 0; chain < lbm.chains; chain++) {
      slot = chain * length + lbm.cut_offset;
      chain_out[chain >> 6] |= (lbm.cut.value[slot] & 1u) << (chain & 63);
      chain_out_unknown[chain >> 6] |= (lbm.cut.unknown[slot] & 1u) << (chain & 63);
      lbm.cut.value[slot] = (lbm.ext_chain_in[chain >> 6] >> (chain & 63)) & 1u;
      lbm.cut.unknown[slot] = 0;
    }
  }
  phase_shift_all(lbm.ext_ring, lbm.ext_chain_in);

  /* Lane and channel registers, from the registers and codes before the edge */
  fold_lanes(&lane, &lane_unknown);
  lbm.ext_channel = lbm.ext_lane;
  lbm.ext_channel_unknown = lbm.ext_lane_unknown;
  for (width = 16; width >= lbm.channels; width >>= 1) {
    lbm.ext_channel ^= lbm.ext_channel >> width;
    lbm.ext_channel_unknown |= lbm.ext_channel_unknown >> width;
  }
  lbm.ext_channel_unknown &= (1u << lbm.channels) - 1;
  lbm.ext_channel &= ((1u << lbm.channels) - 1) & ~lbm.ext_channel_unknown;
  lbm.ext_lane = lane;
  lbm.ext_lane_unknown = lane_unknown;
  lbm.ext_chain_out[0] = chain_out[0];
  lbm.ext_chain_out[1] = chain_out[1];
  lbm.ext_chain_out_unknown[0] = chain_out_unknown[0];
  lbm.ext_chain_out_unknown[1] = chain_out_unknown[1];

  /* Ring, mask codes */
  if (phase == 0) {
    uint32_t code_mask = (2u << lbm.group_bits) - 1;

    lbm.ext_ring = 0;
    for (channel = 0; channel < lbm.channels; channel++)
      lbm.ext_shadow[channel] =
          ((lbm.ext_shadow[channel] << 1) | ((channel_in >> channel) & 1u)) & code_mask;
  } else {
    lbm.ext_ring = ring_step(lbm.ext_ring);
    for (channel = 0; channel < lbm.channels; channel++)
      lbm.ext_ring ^= ((channel_in >> channel) & 1u) << inject_stage(channel);
  }
  if (position == header + init)
    memcpy(lbm.ext_active, lbm.ext_shadow, sizeof lbm.ext_active);

  lbm.ext_position = position + 1 == lbm_ext_load_edges() ? 0 : position + 1;
  *channel_out = lbm.ext_channel;
  *dont_care = lbm.ext_channel_unknown;
  return phase;
}

int lbm_ext_capture(void)
{
  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  cut_align();
  capture(&lbm.cut);
  lbm.ext_position = 0;
  return LBM_OK;
}

/* Cube encoder */

void lbm_cube_clear(void)
{
  lbm.care_count = 0;
  memset(lbm.cube_code, 0, sizeof lbm.cube_code);
  lbm.cube_valid = 0;
}

int lbm_cube_care(int chain, int cell, int value)
{
  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (!cell_in_range(chain, cell))
    return LBM_ERR_RANGE;
  if (value != 0 && value != 1) {
    complain("a care bit is 0 or 1");
    return LBM_ERR_RANGE;
  }
  if (lbm.care_count == lbm.care_capacity) {
    int capacity = lbm.care_capacity ? 2 * lbm.care_capacity : 256;
    struct cube_care *care = (struct cube_care *)realloc(lbm.care, (size_t)capacity * sizeof *care);
    int32_t *order = (int32_t *)realloc(lbm.care_order, (size_t)capacity * sizeof *order);

    if (care)
      lbm.care = care;
    if (order)
      lbm.care_order = order;
    if (!care || !order) {
      complain("out of memory");
      return LBM_ERR_MEMORY;
    }
    lbm.care_capacity = capacity;
  }
  lbm.care[lbm.care_count].chain = chain;
  lbm.care[lbm.care_count].cell = cell;
  lbm.care[lbm.care_count].value = value;
  lbm.care_count++;
  lbm.cube_valid = 0;
  return LBM_OK;
}

int lbm_cube_mask(int group, unsigned int code)
{
  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (group < 0 || group >= lbm.channels || code >= (2u << lbm.group_bits)) {
    complain("mask code or group out of range");
    return LBM_ERR_RANGE;
  }
  lbm.cube_code[group] = code;
  lbm.cube_valid = 0;
  return LBM_OK;
}

void lbm_cube_fill(unsigned int seed)
{
  lbm.cube_fill = seed;
  lbm.cube_valid = 0;
}

static int parity64(uint64_t word)
{
  word ^= word >> 32;
  word ^= word >> 16;
  word ^= word >> 8;
  word ^= word >> 4;
  word ^= word >> 2;
  word ^= word >> 1;
  return (int)(word & 1u);
}

static int highest_bit(uint64_t word)
{
  word |= word >> 1;
  word |= word >> 2;
  word |= word >> 4;
  word |= word >> 8;
  word |= word >> 16;
  word |= word >> 32;
  return lowest_bit(word ^ (word >> 1));
}

/* Reduce a row by the pivots and keep it as a new pivot at its highest bit. Every pivot row
   has its pivot as highest bit, so each reduction moves the highest bit down. A row of a late
   ring step mostly ends in a variable of that step, which has no pivot yet, so most rows are
   kept with no reduction. The row is zero from word used on. Returns 0 when the row reduces
   to 0 = 1. */
static int insert_row(uint64_t *row, int used, int rhs, int *rank)
{
  int words = lbm.words;
  int word;

  for (word = used - 1; word >= 0; word--) {
    while (row[word]) {
      int column = word * 64 + highest_bit(row[word]);
      int pivot = lbm.pivot_of[column];
      const uint64_t *pivot_row;
      int i;

      if (pivot < 0) {
        memcpy(&lbm.pivot_rows[(size_t)*rank * (size_t)words], row,
               (size_t)words * sizeof(uint64_t));
        lbm.pivot_rhs[*rank] = (uint8_t)rhs;
        lbm.pivot_of[column] = *rank;
        (*rank)++;
        return 1;
      }
      pivot_row = &lbm.pivot_rows[(size_t)pivot * (size_t)words];
      for (i = 0; i <= word; i++)
        row[i] ^= pivot_row[i];
      rhs ^= lbm.pivot_rhs[pivot];
    }
  }
  return rhs == 0;
}

/* The load's ring is cleared in the header, and step t (1 to I + L) at load edge H + t - 1
   injects variables (t - 1) K to t K - 1. Cell x after the load holds the bit of shift
   L - 1 - x, which is its chain's phase shifter output of R_t with t = I + L - 2 - x, so the
   last two steps reach no cell. The ring stages are kept in 32 rotating slots of the forms
   array, stage i at slot (base + i) % 32, and only their first used words can be nonzero. */
int lbm_cube_encode(void)
{
  int words = lbm.words;
  int init = lbm_ext_init_edges();
  int length = lbm.length;
  int base = 0;
  int rank = 0;
  int consistent = 1;
  int t;
  int i;
  int column;
  uint32_t state;
  uint64_t row[(MAX_LENGTH + 32) * MAX_CHANNELS / 64 + 1];

  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  lbm.cube_valid = 0;

  /* Care bits by cell */
  memset(lbm.care_start, 0, ((size_t)length + 1) * sizeof *lbm.care_start);
  for (i = 0; i < lbm.care_count; i++)
    lbm.care_start[lbm.care[i].cell + 1]++;
  for (i = 0; i < length; i++)
    lbm.care_start[i + 1] += lbm.care_start[i];
  for (i = 0; i < lbm.care_count; i++)
    lbm.care_order[lbm.care_start[lbm.care[i].cell]++] = i;
  for (i = length; i > 0; i--)
    lbm.care_start[i] = lbm.care_start[i - 1];
  lbm.care_start[0] = 0;

  /* Equations, solved as they come */
  memset(lbm.forms, 0, 32 * (size_t)words * sizeof(uint64_t));
  for (i = 0; i < lbm.variables; i++)
    lbm.pivot_of[i] = -1;
  memset(row, 0, sizeof row);
  for (t = 1; t <= init + length - 2 && consistent; t++) {
    int used = (t * lbm.channels + 63) / 64;
    uint64_t *feedback;
    int channel;

    base = (base + 31) & 31;
    feedback = &lbm.forms[(size_t)base * (size_t)words];
    for (i = 1; i < 32; i++) {
      if ((LBM_TABLE_RING_POLY >> i) & 1u) {
        uint64_t *stage = &lbm.forms[(size_t)((base + i) & 31) * (size_t)words];
        int word;

        for (word = 0; word < used; word++)
          stage[word] ^= feedback[word];
      }
    }
    for (channel = 0; channel < lbm.channels; channel++) {
      int variable = (t - 1) * lbm.channels + channel;
      uint64_t *stage = &lbm.forms[(size_t)((base + inject_stage(channel)) & 31) * (size_t)words];

      stage[variable >> 6] ^= (uint64_t)1 << (variable & 63);
    }

    if (t >= init - 1) {
      int cell = init + length - 2 - t;
      int n;

      for (n = lbm.care_start[cell]; n < lbm.care_start[cell + 1] && consistent; n++) {
        const struct cube_care *care = &lbm.care[lbm.care_order[n]];
        const unsigned char *tap = lbm_table_ps_tap[care->chain];
        const uint64_t *a = &lbm.forms[(size_t)((base + tap[0]) & 31) * (size_t)words];
        const uint64_t *b = &lbm.forms[(size_t)((base + tap[1]) & 31) * (size_t)words];
        const uint64_t *d = &lbm.forms[(size_t)((base + tap[2]) & 31) * (size_t)words];
        int word;

        for (word = 0; word < used; word++)
          row[word] = a[word] ^ b[word] ^ d[word];
        consistent = insert_row(row, used, care->value, &rank);
      }
    }
  }
  if (!consistent)
    return 0;

  /* Free variables from the fill, then the pivots from the lowest column up */
  state = lbm.cube_fill;
  for (i = 0; i < lbm.variables; i++)
    lbm.fill_bits[i] = state ? (uint8_t)(xorshift32(&state) >> 31) : 0;
  memset(lbm.solution, 0, (size_t)words * sizeof(uint64_t));
  for (column = 0; column < lbm.variables; column++) {
    int pivot = lbm.pivot_of[column];
    int bit;

    if (pivot < 0) {
      bit = lbm.fill_bits[column];
    } else {
      const uint64_t *pivot_row = &lbm.pivot_rows[(size_t)pivot * (size_t)words];
      uint64_t sum = 0;
      int word;

      for (word = 0; word <= column >> 6; word++)
        sum ^= pivot_row[word] & lbm.solution[word];
      bit = lbm.pivot_rhs[pivot] ^ parity64(sum);
    }
    lbm.solution[column >> 6] |= (uint64_t)bit << (column & 63);
  }
  lbm.cube_valid = 1;
  return 1;
}

int lbm_cube_channel(int edge, unsigned int *channel_in)
{
  int header = lbm_ext_header_edges();
  int channel;
  unsigned int bits = 0;

  if (!ready())
    return LBM_ERR_NOT_CONFIGURED;
  if (!lbm.cube_valid) {
    complain("no encodable cube");
    return LBM_ERR_NOT_ENCODED;
  }
  if (edge < 0 || edge >= lbm_ext_load_edges()) {
    complain("load edge out of range");
    return LBM_ERR_RANGE;
  }
  for (channel = 0; channel < lbm.channels; channel++) {
    if (edge < header) {
      bits |= ((lbm.cube_code[channel] >> (lbm.group_bits - edge)) & 1u) << channel;
    } else {
      int variable = (edge - header) * lbm.channels + channel;

      bits |= (unsigned int)((lbm.solution[variable >> 6] >> (variable & 63)) & 1u) << channel;
    }
  }
  *channel_in = bits;
  return LBM_OK;
}
