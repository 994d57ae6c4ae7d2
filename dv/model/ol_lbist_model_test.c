/* Logic BIST reference model self-test, against hand-worked results and a scalar simulation */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ol_lbist_model.h"
#include "ol_lbist_model_table.h"

#define REF_MAX_CELLS (128 * 128)
#define REF_X 2

static int passed;
static int failed;

static void expect(const char *what, long long got, long long want)
{
  if (got == want) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: got 0x%llx, expected 0x%llx\n", what, got, want);
  }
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

/* Scalar datapath and CUT, written from the rules bit by bit */

static struct {
  int chains;
  int length;
  int pulses;
  int at_speed;
  uint32_t mask[4];
  int cells;
  int type[REF_MAX_CELLS];
  int input[REF_MAX_CELLS][3];
  int fault[REF_MAX_CELLS];
  int value[REF_MAX_CELLS];
  int held_x_rise;
  int gate_x_rise;
  int held_x_fall;
  int gate_x_fall;
} ref;

static uint32_t ref_ring_step(uint32_t ring)
{
  uint32_t feedback = ring >> 31;
  uint32_t next = feedback;
  int i;

  for (i = 1; i < 32; i++)
    next |= (((ring >> (i - 1)) ^ ((LBM_TABLE_RING_POLY >> i) & feedback)) & 1u) << i;
  return next;
}

static uint32_t ref_misr_step(uint32_t misr, uint32_t lane)
{
  uint32_t feedback = misr >> 31;
  uint32_t next = (feedback ^ lane) & 1u;
  int i;

  for (i = 1; i < 32; i++)
    next |= (((misr >> (i - 1)) ^ ((LBM_TABLE_MISR_POLY >> i) & feedback) ^ (lane >> i)) & 1u)
            << i;
  return next;
}

static int ref_phase_shift(uint32_t ring, int chain)
{
  int bit = 0;
  int tap;

  for (tap = 0; tap < 3; tap++)
    bit ^= (ring >> lbm_table_ps_tap[chain][tap]) & 1;
  return bit;
}

static void ref_configure(int chains, int length, int pulses, const uint32_t *mask, uint32_t seed)
{
  uint32_t state = seed;
  int g;

  ref.chains = chains;
  ref.length = length;
  ref.pulses = pulses;
  ref.at_speed = 1;
  ref.cells = chains * length;
  memcpy(ref.mask, mask, sizeof ref.mask);
  for (g = 0; g < ref.cells; g++) {
    ref.type[g] = (int)(xorshift32(&state) % 8);
    ref.input[g][0] = (int)(xorshift32(&state) % (uint32_t)ref.cells);
    ref.input[g][1] = (int)(xorshift32(&state) % (uint32_t)ref.cells);
    ref.input[g][2] = (int)(xorshift32(&state) % (uint32_t)ref.cells);
    ref.fault[g] = -1;
    ref.value[g] = 0;
  }
}

static int ref_not(int a)
{
  return a == REF_X ? REF_X : !a;
}

static int ref_and(int a, int b)
{
  if (a == 0 || b == 0)
    return 0;
  return a == REF_X || b == REF_X ? REF_X : 1;
}

static int ref_or(int a, int b)
{
  return ref_not(ref_and(ref_not(a), ref_not(b)));
}

static int ref_xor(int a, int b)
{
  return a == REF_X || b == REF_X ? REF_X : a ^ b;
}

static int ref_gate(int g)
{
  int a = ref.value[ref.input[g][0]];
  int b = ref.value[ref.input[g][1]];
  int d = ref.value[ref.input[g][2]];

  switch (ref.type[g]) {
  case 0:
    return ref_and(a, b);
  case 1:
    return ref_or(a, b);
  case 2:
    return ref_xor(a, b);
  case 3:
    return ref_not(ref_and(a, b));
  case 4:
    return ref_not(ref_or(a, b));
  case 5:
    return ref_not(ref_xor(a, b));
  case 6:
    return ref_and(ref_and(a, b), d);
  default:
    return ref_xor(ref_xor(a, b), d);
  }
}

static void ref_capture(void)
{
  static int next[REF_MAX_CELLS];
  int pulse;
  int g;

  for (pulse = 1; pulse <= ref.pulses; pulse++) {
    int at_speed = ref.at_speed && pulse >= 2;

    for (g = 0; g < ref.cells; g++) {
      int gate = ref_gate(g);
      int held = ref.value[g];

      switch (ref.fault[g]) {
      case LBM_STUCK_AT_0:
        next[g] = 0;
        break;
      case LBM_STUCK_AT_1:
        next[g] = 1;
        break;
      case LBM_SLOW_TO_RISE:
        next[g] = at_speed && held == 0 && gate == 1 ? 0 : gate;
        ref.held_x_rise += at_speed && held == REF_X && gate == 1;
        ref.gate_x_rise += at_speed && held == 0 && gate == REF_X;
        break;
      case LBM_SLOW_TO_FALL:
        next[g] = at_speed && held == 1 && gate == 0 ? 1 : gate;
        ref.held_x_fall += at_speed && held == REF_X && gate == 0;
        ref.gate_x_fall += at_speed && held == 1 && gate == REF_X;
        break;
      case LBM_X_SOURCE:
        next[g] = REF_X;
        break;
      default:
        next[g] = gate;
        break;
      }
    }
    memcpy(ref.value, next, (size_t)ref.cells * sizeof next[0]);
  }
}

/* Self-test interval edge by edge: the seed edge, T loads with captures, the final unload and
   two more edges to empty the lane register into the MISR. The MISR steps at an edge when the
   lane register holds a response of one of the interval's own unloads. */
static uint32_t ref_signature(uint32_t seed, int count, int *unknown)
{
  int chain_in[128];
  int chain_out[128];
  int chain_out_valid = 0;
  uint32_t lane = 0;
  uint32_t lane_unknown = 0;
  int lane_valid = 0;
  uint32_t misr = 0;
  uint32_t ring = seed;
  int load;
  int shift;
  int c;
  int x;

  *unknown = 0;
  memset(chain_in, 0, sizeof chain_in);
  memset(chain_out, 0, sizeof chain_out);
  for (load = 0; load <= count + 1; load++) {
    int edges = load == 0 ? 1 : load <= count ? ref.length : ref.length + 2;

    for (shift = 0; shift < edges; shift++) {
      int is_shift = load > 0 && shift < ref.length;
      uint32_t next_lane = 0;
      uint32_t next_unknown = 0;

      if (lane_valid) {
        misr = ref_misr_step(misr, lane);
        *unknown |= lane_unknown != 0;
      }
      for (c = 0; c < ref.chains; c++) {
        if ((ref.mask[c / 32] >> (c % 32)) & 1u)
          continue;
        if (chain_out[c] == REF_X)
          next_unknown |= 1u << (c % 32);
        else
          next_lane ^= (uint32_t)chain_out[c] << (c % 32);
      }
      lane = next_lane & ~next_unknown;
      lane_unknown = next_unknown;
      lane_valid = chain_out_valid;
      chain_out_valid = is_shift && load >= 2;
      for (c = 0; c < ref.chains; c++) {
        int *cells = &ref.value[c * ref.length];

        chain_out[c] = is_shift ? cells[ref.length - 1] : 0;
        if (is_shift) {
          for (x = ref.length - 1; x > 0; x--)
            cells[x] = cells[x - 1];
          cells[0] = chain_in[c];
        }
        chain_in[c] = ref_phase_shift(ring, c);
      }

      /* The seed edge steps the ring from the seed, the flush edges leave it */
      if (is_shift || load == 0)
        ring = ref_ring_step(ring);
    }
    if (load >= 1 && load <= count)
      ref_capture();
  }
  return misr;
}

/* Configure the model and the scalar copy alike */
static int both_configure(int chains, int channels, int length, int pulses, const uint32_t *mask,
                          uint32_t seed)
{
  ref_configure(chains, length, pulses, mask, seed);
  return lbm_configure(chains, channels, length, pulses, 2, 1, mask[0], mask[1], mask[2], mask[3],
                       seed);
}

static void both_fault(int kind, int chain, int cell)
{
  ref.fault[chain * ref.length + cell] = kind;
  expect("fault accepted", lbm_fault_add(kind, chain, cell), LBM_OK);
}

static void compare_signature(const char *what, uint32_t seed, int count)
{
  unsigned int model;
  int model_unknown;
  int ref_unknown;
  uint32_t want = ref_signature(seed, count, &ref_unknown);
  char label[160];

  model_unknown = lbm_signature(seed, count, &model);
  snprintf(label, sizeof label, "%s: signature of seed 0x%08x, %d patterns", what, seed, count);
  expect(label, model, want);
  snprintf(label, sizeof label, "%s: X flag of seed 0x%08x", what, seed);
  expect(label, model_unknown, ref_unknown);
}

/* Polynomials over GF(2) modulo x^32 + poly, for the ring as multiplication by x */
static uint32_t mulmod(uint32_t a, uint32_t b, uint32_t poly)
{
  uint32_t product = 0;

  while (b) {
    if (b & 1u)
      product ^= a;
    b >>= 1;
    a = (a << 1) ^ ((a >> 31) ? poly : 0);
  }
  return product;
}

static void test_primitives(void)
{
  uint32_t seed = 0x1234ABCDu;
  uint32_t ring = seed;
  uint32_t x_power = 1;
  uint32_t poly = LBM_TABLE_RING_POLY | 1u;
  int chain;
  int step;

  expect("ring step of 1", lbm_ring_step(1), 2);
  expect("ring step of bit 30", lbm_ring_step(0x40000000u), 0x80000000u);
  expect("ring step of bit 31", lbm_ring_step(0x80000000u), LBM_TABLE_RING_POLY | 1u);
  expect("ring step of 0", lbm_ring_step(0), 0);
  for (step = 1; step <= 40; step++) {
    ring = lbm_ring_step(ring);
    x_power = mulmod(x_power, 2, poly);
    if (step <= 3 || step == 40) {
      char label[64];

      snprintf(label, sizeof label, "ring after %d steps as x^%d times the seed", step, step);
      expect(label, ring, mulmod(seed, x_power, poly));
    }
  }

  for (chain = 0; chain < 128; chain += 37) {
    const unsigned char *tap = lbm_table_ps_tap[chain];
    char label[64];

    snprintf(label, sizeof label, "phase shifter chain %d, one tap set", chain);
    expect(label, lbm_phase_shift(1u << tap[0], chain), 1);
    snprintf(label, sizeof label, "phase shifter chain %d, two taps set", chain);
    expect(label, lbm_phase_shift((1u << tap[0]) | (1u << tap[1]), chain), 0);
    snprintf(label, sizeof label, "phase shifter chain %d, taps clear", chain);
    expect(label,
           lbm_phase_shift(~((1u << tap[0]) | (1u << tap[1]) | (1u << tap[2])), chain), 0);
  }

  expect("MISR step from 0", lbm_misr_step(0, 0xCAFE0001u), 0xCAFE0001u);
  expect("MISR step of bit 31", lbm_misr_step(0x80000000u, 0), LBM_TABLE_MISR_POLY | 1u);
  expect("MISR step cancelled by its lane", lbm_misr_step(0x80000000u, LBM_TABLE_MISR_POLY | 1u),
         0);
  expect("MISR step against the bitwise rule", lbm_misr_step(0x9F3C0A55u, 0x0F0F1234u),
         ref_misr_step(0x9F3C0A55u, 0x0F0F1234u));
  expect("ring step against the bitwise rule", lbm_ring_step(0xF00DBEEFu),
         ref_ring_step(0xF00DBEEFu));
}

static void test_configuration(void)
{
  unsigned int signature;

  printf("The next errors are provoked on purpose.\n");
  expect("48 chains refused", lbm_configure(48, 4, 16, 2, 2, 1, 0, 0, 0, 0, 1), LBM_ERR_CHAINS);
  expect("3 channels refused", lbm_configure(64, 3, 16, 2, 2, 1, 0, 0, 0, 0, 1),
         LBM_ERR_CHANNELS);
  expect("16 channels refused", lbm_configure(64, 16, 16, 2, 2, 1, 0, 0, 0, 0, 1),
         LBM_ERR_CHANNELS);
  expect("L = 0 refused", lbm_configure(64, 4, 0, 2, 2, 1, 0, 0, 0, 0, 1), LBM_REFUSE_LENGTH);
  expect("L = 4097 refused", lbm_configure(64, 4, 4097, 2, 2, 1, 0, 0, 0, 0, 1),
         LBM_REFUSE_LENGTH);
  expect("P = 0 refused", lbm_configure(64, 4, 16, 0, 2, 1, 0, 0, 0, 0, 1), LBM_REFUSE_PULSES);
  expect("P = 5 refused", lbm_configure(64, 4, 16, 5, 2, 1, 0, 0, 0, 0, 1), LBM_REFUSE_PULSES);
  expect("S = 0 refused", lbm_configure(64, 4, 16, 2, 0, 1, 0, 0, 0, 0, 1), LBM_REFUSE_SETTLE);
  expect("D = 3 refused", lbm_configure(64, 4, 16, 2, 2, 3, 0, 0, 0, 0, 1), LBM_REFUSE_DIVIDE);
  expect("L and P both bad give the code of L", lbm_configure(64, 4, 0, 0, 2, 1, 0, 0, 0, 0, 1),
         LBM_REFUSE_LENGTH);
  expect("CUT seed 0 refused", lbm_configure(64, 4, 16, 2, 2, 1, 0, 0, 0, 0, 0),
         LBM_ERR_CUT_SEED);
  expect("no signature after a refused configuration", lbm_signature(1, 1, &signature),
         LBM_ERR_NOT_CONFIGURED);

  expect("L = 4096 of 128 chains accepted", lbm_configure(128, 8, 4096, 4, 7, 8, 0, 0, 0, 0, 1),
         LBM_OK);
  expect("edges of a load at 128 chains, 8 channels", lbm_ext_load_edges(), 5 + 4 + 4096);
  expect("32 chains, 1 channel accepted", lbm_configure(32, 1, 1, 1, 1, 1, 0, 0, 0, 0, 7),
         LBM_OK);
  expect("edges of a load at 32 chains, 1 channel", lbm_ext_load_edges(), 6 + 32 + 1);
  expect("seed 0 refused for a signature", lbm_signature(0, 1, &signature), LBM_ERR_RANGE);
  expect("0 patterns refused for a signature", lbm_signature(1, 0, &signature), LBM_ERR_RANGE);
  expect("fault kind 5 refused", lbm_fault_add(5, 0, 0), LBM_ERR_FAULT);
  expect("fault off the chain refused", lbm_fault_add(LBM_STUCK_AT_0, 0, 1), LBM_ERR_RANGE);
  expect("first fault on a cell", lbm_fault_add(LBM_STUCK_AT_0, 3, 0), LBM_OK);
  expect("second fault on the same cell refused", lbm_fault_add(LBM_STUCK_AT_1, 3, 0),
         LBM_ERR_FAULT);
  expect("unencoded cube has no channel data", lbm_cube_channel(0, &signature),
         LBM_ERR_NOT_ENCODED);
  printf("End of the provoked errors.\n");
}

/* Stuck cells make the response known by hand: every observed lane is 1 */
static void test_hand_signatures(void)
{
  unsigned int signature;
  int chain;

  expect("configure 32 chains of 1 cell", lbm_configure(32, 4, 1, 1, 2, 1, 0, 0, 0, 0, 5), LBM_OK);
  for (chain = 0; chain < 32; chain++)
    lbm_fault_add(LBM_STUCK_AT_1, chain, 0);
  expect("all ones, 1 pattern", lbm_signature(9, 1, &signature), LBM_OK);
  expect("all ones, 1 pattern, signature", signature, 0xFFFFFFFFu);
  lbm_signature(9, 2, &signature);
  expect("all ones, 2 patterns", signature, (LBM_TABLE_MISR_POLY & ~1u));
  lbm_set_mask(0, 0x0000FFFFu);
  lbm_signature(9, 1, &signature);
  expect("all ones under a half mask", signature, 0xFFFF0000u);

  expect("configure 32 chains of 2 cells", lbm_configure(32, 4, 2, 1, 2, 1, 0, 0, 0, 0, 5), LBM_OK);
  for (chain = 0; chain < 32; chain++) {
    lbm_fault_add(LBM_STUCK_AT_1, chain, 1);
    lbm_fault_add(LBM_STUCK_AT_0, chain, 0);
  }
  /* Bit 0 of the unload is cell 1 (ones), bit 1 is cell 0 (zeros) */
  lbm_signature(3, 1, &signature);
  expect("ones then zeros, 1 pattern", signature, 0xFFFFFFFFu ^ (LBM_TABLE_MISR_POLY & ~1u));
  lbm_fault_clear();
  lbm_fault_add(LBM_X_SOURCE, 17, 0);
  expect("X source flagged", lbm_signature(3, 1, &signature), 1);
  lbm_set_mask(0, 1u << 17);
  expect("X source masked", lbm_signature(3, 1, &signature), LBM_OK);
}

static void test_against_scalar(void)
{
  static const uint32_t no_mask[4] = {0, 0, 0, 0};
  static const uint32_t some_mask[4] = {0x00010081u, 0x80000000u, 0, 0};
  static const struct {
    int chains;
    int length;
    int pulses;
    int count;
  } cases[] = {{32, 1, 1, 3}, {32, 1, 2, 70}, {32, 2, 1, 5}, {32, 2, 2, 65},
               {64, 5, 3, 9}, {128, 3, 4, 130}, {64, 17, 2, 64}, {64, 128, 2, 100}};
  unsigned int n;
  int g;

  for (n = 0; n < sizeof cases / sizeof cases[0]; n++) {
    char what[80];
    const uint32_t *mask = n % 2 ? some_mask : no_mask;
    uint32_t cut_seed = 0x9E3779B9u + n;

    snprintf(what, sizeof what, "N = %d, L = %d, P = %d", cases[n].chains, cases[n].length,
             cases[n].pulses);
    expect("configured", both_configure(cases[n].chains, 4, cases[n].length, cases[n].pulses,
                                        mask, cut_seed),
           LBM_OK);
    for (g = 0; g < ref.cells; g += 7) {
      int type;
      int a;
      int b;
      int d;

      lbm_cut_gate(g / ref.length, g % ref.length, &type, &a, &b, &d);
      if (type != ref.type[g] || a != ref.input[g][0] || b != ref.input[g][1] ||
          d != ref.input[g][2])
        break;
    }
    expect("CUT gates as built by the rule", g >= ref.cells, 1);
    compare_signature(what, 0x00000001u, cases[n].count);
    compare_signature(what, 0xDEADBEEFu, cases[n].count);

    both_fault(LBM_STUCK_AT_0, 1, 0);
    both_fault(LBM_STUCK_AT_1, cases[n].chains - 1, cases[n].length - 1);
    both_fault(LBM_SLOW_TO_RISE, 2, cases[n].length / 2);
    both_fault(LBM_SLOW_TO_FALL, 5, 0);
    compare_signature(what, 0x7u, cases[n].count);
    lbm_set_at_speed(0);
    ref.at_speed = 0;
    compare_signature(what, 0x7u, cases[n].count);
    lbm_set_at_speed(1);
    ref.at_speed = 1;
    both_fault(LBM_X_SOURCE, 9, 0);
    compare_signature(what, 0x5A5A5A5Au, cases[n].count);
  }
}

/* A slow-to-rise fault on a cell whose gate rises is caught at speed only */
static void test_transition(void)
{
  static const uint32_t no_mask[4] = {0, 0, 0, 0};
  unsigned int clean;
  unsigned int faulty;
  unsigned int slow;
  int found = 0;
  int g;

  both_configure(32, 4, 4, 2, no_mask, 77);
  lbm_signature(0x31u, 40, &clean);
  for (g = 0; g < ref.cells && !found; g++) {
    lbm_fault_clear();
    lbm_fault_add(LBM_SLOW_TO_RISE, g / 4, g % 4);
    lbm_signature(0x31u, 40, &faulty);
    if (faulty == clean)
      continue;
    found = 1;
    lbm_set_at_speed(0);
    lbm_signature(0x31u, 40, &slow);
    lbm_set_at_speed(1);
    expect("slow-to-rise without at-speed pulses gives the good signature", slow, clean);
  }
  expect("some slow-to-rise fault is caught at P = 2", found, 1);

  lbm_configure(32, 4, 4, 1, 2, 1, 0, 0, 0, 0, 77);
  lbm_signature(0x31u, 40, &clean);
  for (g = 0; g < 128; g++) {
    lbm_fault_clear();
    lbm_fault_add(g % 2 ? LBM_SLOW_TO_FALL : LBM_SLOW_TO_RISE, g / 4, g % 4);
    lbm_signature(0x31u, 40, &faulty);
    if (faulty != clean)
      break;
  }
  expect("no transition fault is caught at P = 1", g, 128);
}

static void test_run(void)
{
  static const uint32_t no_mask[4] = {0, 0, 0, 0};
  unsigned int first;
  unsigned int third;

  uint32_t ring = 0x11u;
  int shift;

  both_configure(64, 4, 8, 2, no_mask, 1234);
  for (shift = 1; shift <= 20; shift++) {
    if (shift > 1)
      ring = ref_ring_step(ring);
    if (shift == 1 || shift == 9 || shift == 20) {
      char label[64];

      snprintf(label, sizeof label, "chain 63 at shift %d of seed 0x11", shift);
      expect(label, lbm_chain_in(0x11u, shift, 63), ref_phase_shift(ring, 63));
      snprintf(label, sizeof label, "chain 6 at shift %d of seed 0x11", shift);
      expect(label, lbm_chain_in(0x11u, shift, 6), ref_phase_shift(ring, 6));
    }
  }
  {
    const unsigned char *tap = lbm_table_ps_tap[6];
    uint32_t one_tap = 1u << tap[2];
    uint32_t two_taps = (1u << tap[0]) | (1u << tap[1]);

    expect("first shift of a seed with one tap of chain 6", lbm_chain_in(one_tap, 1, 6), 1);
    expect("first shift of a seed with two taps of chain 6", lbm_chain_in(two_taps, 1, 6), 0);
  }
  lbm_signature(0x11u, 10, &first);
  lbm_signature(0x33u, 12, &third);
  lbm_set_interval(0, 0x11u, 10, first);
  lbm_set_interval(1, 0x22u, 11, 0);
  lbm_set_interval(2, 0x33u, 12, third);
  expect("run refused for FIRST above LAST", lbm_run(2, 1), LBM_REFUSE_RANGE);
  expect("run refused for a count of 0", lbm_run(0, 3), LBM_REFUSE_COUNT);
  lbm_set_interval(3, 0, 5, 0);
  expect("run refused for a seed of 0", lbm_run(0, 3), LBM_REFUSE_SEED);
  expect("run of 0 to 2", lbm_run(0, 2), LBM_OK);
  expect("verdict fail", lbm_verdict(), LBM_VERDICT_FAIL);
  expect("first failing interval", lbm_fail_interval(), 1);
  expect("ACTUAL of interval 0", lbm_actual(0), first);
  expect("ACTUAL of interval 2", lbm_actual(2), third);
  lbm_set_interval(1, 0x22u, 11, lbm_actual(1));
  lbm_run(0, 2);
  expect("verdict pass", lbm_verdict(), LBM_VERDICT_PASS);
  expect("no failing interval", lbm_fail_interval(), -1);
  expect("CUT reset after the run", lbm_cut_cell(10, 3), 0);
}

/* External mode */

static unsigned int ext_edge(unsigned int channel_in, unsigned int *dont_care)
{
  unsigned int channel_out;
  unsigned int unknown;

  lbm_ext_edge(channel_in, &channel_out, &unknown);
  if (dont_care)
    *dont_care = unknown;
  return channel_out;
}

/* One load with a random CUT state and random header codes, against the stream rule: the
   response bit sampled at datapath edge n leaves after edge n + 2 under the codes active
   before edge n + 1 */
static void test_stream(uint32_t seed)
{
  enum { CHAINS = 32, CHANNELS = 4, LENGTH = 8 };
  int cell_value[CHAINS][LENGTH];
  unsigned int code[CHANNELS];
  unsigned int want[64];
  unsigned int got[64];
  unsigned int unknown[64];
  uint32_t state = seed;
  int header;
  int init;
  int edges;
  int edge;
  int chain;
  int cell;
  int k;
  int x_chain;
  int x_bit;

  lbm_configure(CHAINS, CHANNELS, LENGTH, 2, 2, 1, 1u << 4, 0, 0, 0, 99);
  header = lbm_ext_header_edges();
  init = lbm_ext_init_edges();
  edges = header + init + LENGTH;
  expect("header edges at 32 chains, 4 channels", header, 4);
  expect("initialization edges at 4 channels", init, 8);
  lbm_ext_begin();
  expect("CUT unknown at entry", lbm_cut_cell(0, 0), LBM_X);
  for (chain = 0; chain < CHAINS; chain++) {
    for (cell = 0; cell < LENGTH; cell++) {
      cell_value[chain][cell] = (int)(xorshift32(&state) & 1u);
      lbm_cut_set_cell(chain, cell, cell_value[chain][cell]);
    }
  }
  for (k = 0; k < CHANNELS; k++)
    code[k] = xorshift32(&state) % 16;

  /* One X, on a chain its code observes */
  x_bit = (int)(xorshift32(&state) % LENGTH);
  x_chain = code[1] & 0x8 ? (int)(code[1] & 0x7) * CHANNELS + 1 : 9;
  lbm_cut_set_cell(x_chain, LENGTH - 1 - x_bit, LBM_X);

  memset(want, 0, sizeof want);
  for (edge = 0; edge < LENGTH; edge++) {
    int n = header + init + edge;

    for (chain = 0; chain < CHAINS; chain++) {
      int group = chain % CHANNELS;
      int observed = chain != 4 && (!(code[group] & 0x8) ||
                                    (int)(code[group] & 0x7) == chain / CHANNELS);

      if (observed && !(chain == x_chain && edge == x_bit))
        want[n + 2] ^= (unsigned int)cell_value[chain][LENGTH - 1 - edge] << group;
    }
  }
  for (edge = 0; edge < edges + 2; edge++) {
    unsigned int channel_in = 0;

    for (k = 0; k < CHANNELS; k++)
      if (edge < header)
        channel_in |= ((code[k] >> (header - 1 - edge)) & 1u) << k;
    got[edge] = ext_edge(channel_in, &unknown[edge]);
  }
  for (edge = 0; edge < edges + 2; edge++) {
    char label[80];
    unsigned int x_group = edge == header + init + x_bit + 2 ? 1u << 1 : 0;

    snprintf(label, sizeof label, "stream %u: channel_out after edge %d", seed, edge);
    expect(label, got[edge] & ~unknown[edge], want[edge] & ~x_group);
    snprintf(label, sizeof label, "stream %u: don't-care after edge %d", seed, edge);
    expect(label, unknown[edge], x_group);
  }
}

/* The bit nearest scan-in leaves in the next load's header, after its second edge */
static void test_last_bit(void)
{
  enum { LENGTH = 6 };
  int header;
  int init;
  int edge;
  int at = -1;
  int ones = 0;
  int chain;

  lbm_configure(32, 1, LENGTH, 1, 2, 1, 0, 0, 0, 0, 5);
  header = lbm_ext_header_edges();
  init = lbm_ext_init_edges();
  lbm_ext_begin();
  for (chain = 0; chain < 32; chain++)
    for (edge = 0; edge < LENGTH; edge++)
      lbm_cut_set_cell(chain, edge, 0);
  lbm_cut_set_cell(7, 0, 1);
  for (edge = 0; edge < 2 * (header + init + LENGTH); edge++) {
    if (ext_edge(0, NULL)) {
      at = edge;
      ones++;
    }
  }
  expect("bit nearest scan-in leaves once", ones, 1);
  expect("bit nearest scan-in leaves after the next load's second header edge", at,
         header + init + LENGTH + 1);

  lbm_ext_begin();
  for (chain = 0; chain < 32; chain++)
    for (edge = 0; edge < LENGTH; edge++)
      lbm_cut_set_cell(chain, edge, 0);
  lbm_cut_set_cell(7, LENGTH - 1, 1);
  at = -1;
  for (edge = 0; edge < header + init + LENGTH + 2; edge++)
    if (ext_edge(0, NULL))
      at = edge;
  expect("bit nearest scan-out leaves after the third shift edge", at, header + init + 2);
  lbm_ext_begin();
  expect("channel_out zero after the first edge from entry", ext_edge(1, NULL), 0);
}

/* Ring after t steps from the cleared state, with the channel bits of initialization and
   shift edges 0 to t - 1 injected */
static uint32_t ref_ext_ring(const unsigned int *bits, int channels, int t)
{
  int log2_channels = channels == 1 ? 0 : channels == 2 ? 1 : channels == 4 ? 2 : 3;
  uint32_t ring = 0;
  int step;
  int k;

  for (step = 0; step < t; step++) {
    ring = ref_ring_step(ring);
    for (k = 0; k < channels; k++)
      ring ^= ((bits[step] >> k) & 1u) << lbm_table_inj_stage[log2_channels][k];
  }
  return ring;
}

/* A capture from a state of 0, 1 and X with transition faults on half the cells, cell by cell
   against the scalar CUT. A transition fault acts only on a held 0 or 1 and a gate value of
   exactly 1 or 0, so an X on either side passes the gate value through. */
static void test_capture_x(uint32_t seed)
{
  static const uint32_t no_mask[4] = {0, 0, 0, 0};
  enum { CHAINS = 32, LENGTH = 16 };
  uint32_t state = seed;
  int round;
  int wrong = 0;
  int chain;
  int cell;

  both_configure(CHAINS, 4, LENGTH, 4, no_mask, seed);
  for (chain = 0; chain < CHAINS; chain++)
    for (cell = 0; cell < LENGTH; cell += 2)
      both_fault(chain % 2 ? LBM_SLOW_TO_FALL : LBM_SLOW_TO_RISE, chain, cell + (chain / 2) % 2);
  ref.held_x_rise = 0;
  ref.gate_x_rise = 0;
  ref.held_x_fall = 0;
  ref.gate_x_fall = 0;
  lbm_ext_begin();
  for (round = 0; round < 20; round++) {
    for (chain = 0; chain < CHAINS; chain++) {
      for (cell = 0; cell < LENGTH; cell++) {
        int value = (int)(xorshift32(&state) % 3);

        ref.value[chain * LENGTH + cell] = value;
        lbm_cut_set_cell(chain, cell, value);
      }
    }
    lbm_ext_capture();
    ref_capture();
    for (chain = 0; chain < CHAINS; chain++)
      for (cell = 0; cell < LENGTH; cell++)
        wrong += lbm_cut_cell(chain, cell) != ref.value[chain * LENGTH + cell];
  }
  expect("captures from 0, 1 and X: cells unlike the scalar CUT", wrong, 0);
  expect("slow-to-rise met a held X under a rising gate", ref.held_x_rise > 0, 1);
  expect("slow-to-rise met a gate X over a held 0", ref.gate_x_rise > 0, 1);
  expect("slow-to-fall met a held X under a falling gate", ref.held_x_fall > 0, 1);
  expect("slow-to-fall met a gate X over a held 1", ref.gate_x_fall > 0, 1);
}

/* Drive one load of random channel bits and check that cell x of chain c holds
   PS(R_(I+L-2-x))[c], then flip the bits of the last two shift edges and check that no cell
   changes. Loads follow a capture or another load. */
static void test_ext_load(int chains, int channels, int length, uint32_t seed)
{
  unsigned int bits[4200];
  unsigned int cells[128];
  uint32_t state = seed;
  int header;
  int init;
  int load;
  int edge;
  int chain;
  int cell;
  int wrong;
  int changed;
  char label[120];

  lbm_configure(chains, channels, length, 2, 2, 1, 0, 0, 0, 0, 11);
  header = lbm_ext_header_edges();
  init = lbm_ext_init_edges();
  lbm_ext_begin();
  for (load = 0; load < 3; load++) {
    for (edge = 0; edge < init + length; edge++)
      bits[edge] = xorshift32(&state) & ((1u << channels) - 1);
    for (edge = 0; edge < header; edge++)
      ext_edge(xorshift32(&state) & ((1u << channels) - 1), NULL);
    for (edge = 0; edge < init + length; edge++)
      ext_edge(bits[edge], NULL);

    wrong = 0;
    for (cell = 0; cell < length; cell++) {
      uint32_t ring = ref_ext_ring(bits, channels, init + length - 2 - cell);

      for (chain = 0; chain < chains; chain++)
        wrong += lbm_cut_cell(chain, cell) != ref_phase_shift(ring, chain);
    }
    snprintf(label, sizeof label, "N = %d, K = %d, L = %d, load %d: cells wrong", chains,
             channels, length, load);
    expect(label, wrong, 0);
    for (chain = 0; chain < chains; chain++)
      cells[chain] = (unsigned int)lbm_cut_cell(chain, 0);
    if (load == 0)
      lbm_ext_capture();
  }

  /* The same load again with the last two shift edges flipped, then the third last */
  for (load = 0; load < 2; load++) {
    int flip = load == 0 ? 2 : 3;

    for (edge = 0; edge < header; edge++)
      ext_edge(0, NULL);
    for (edge = 0; edge < init + length; edge++)
      ext_edge(edge >= init + length - flip ? bits[edge] ^ 1u : bits[edge], NULL);
    changed = 0;
    for (chain = 0; chain < chains; chain++)
      changed += (unsigned int)lbm_cut_cell(chain, 0) != cells[chain];
    snprintf(label, sizeof label, "N = %d, K = %d, L = %d: cell 0 changed by the last %d edges",
             chains, channels, length, flip);
    expect(label, changed != 0, flip == 3);
  }
}

/* A cube of distinct random cells, kept in cells and values for the replay */
static void random_cube(uint32_t *state, int chains, int length, int care, int *cells,
                        int *values)
{
  static unsigned char taken[128 * 4096];
  int placed = 0;

  memset(taken, 0, (size_t)chains * (size_t)length);
  lbm_cube_clear();
  while (placed < care) {
    int g = (int)(xorshift32(state) % (uint32_t)(chains * length));
    int value;

    if (taken[g])
      continue;
    taken[g] = 1;
    value = (int)(xorshift32(state) & 1u);
    lbm_cube_care(g / length, g % length, value);
    if (cells) {
      cells[placed] = g;
      values[placed] = value;
    }
    placed++;
  }
}

/* Drive an encoded load from entry and count the care bits the cells hold */
static int replay_cube(int length, const int *cells, const int *values, int care)
{
  int edges = lbm_ext_load_edges();
  int edge;
  int i;
  int held = 0;

  lbm_ext_begin();
  for (edge = 0; edge < edges; edge++) {
    unsigned int channel_in;

    lbm_cube_channel(edge, &channel_in);
    ext_edge(channel_in, NULL);
  }
  for (i = 0; i < care; i++)
    held += lbm_cut_cell(cells[i] / length, cells[i] % length) == values[i];
  return held;
}

static void test_encoder(void)
{
  enum { CHAINS = 64, CHANNELS = 4, LENGTH = 128, CARE = 164 };
  static int cells[CARE];
  static int values[CARE];
  uint32_t state = 2024;
  int encoded = 0;
  int replayed = 0;
  int cube;
  int i;

  lbm_configure(CHAINS, CHANNELS, LENGTH, 2, 2, 1, 0, 0, 0, 0, 3);
  for (cube = 0; cube < 20; cube++) {
    random_cube(&state, CHAINS, LENGTH, CARE, cells, values);
    lbm_cube_fill(cube % 2 ? 0x1234u + (unsigned int)cube : 0);
    if (lbm_cube_encode() != 1)
      continue;
    encoded++;
    replayed += replay_cube(LENGTH, cells, values, CARE) == CARE;
  }
  expect("most of 20 cubes at 2% encodable", encoded >= 18, 1);
  expect("every encoded cube loads its care bits", replayed, encoded);

  lbm_cube_clear();
  lbm_cube_care(5, 17, 1);
  lbm_cube_care(5, 17, 0);
  expect("a cell cared as 0 and 1 is unencodable", lbm_cube_encode(), 0);

  /* 128 chains of one cell and 1 channel: every care bit is a form of the 32-bit ring, so 128
     random values are consistent only with odds of 2^-96 */
  lbm_configure(128, 1, 1, 1, 2, 1, 0, 0, 0, 0, 3);
  random_cube(&state, 128, 1, 128, NULL, NULL);
  expect("128 random care bits on a 32-bit ring unencodable", lbm_cube_encode(), 0);
  lbm_cube_clear();
  lbm_cube_care(3, 0, 1);
  expect("a single care bit encodable", lbm_cube_encode(), 1);

  /* Mask codes appear in the header, flag first, index from its top bit */
  lbm_configure(64, 4, 16, 2, 2, 1, 0, 0, 0, 0, 3);
  lbm_cube_clear();
  lbm_cube_mask(0, 0x10 | 0x0B);
  lbm_cube_mask(2, 0x11);
  lbm_cube_encode();
  {
    unsigned int bits[5];
    unsigned int want[5] = {0x5, 0x1, 0x0, 0x1, 0x5};

    for (i = 0; i < 5; i++) {
      char label[40];

      lbm_cube_channel(i, &bits[i]);
      snprintf(label, sizeof label, "header edge %d", i);
      expect(label, bits[i], want[i]);
    }
  }
}

int main(void)
{
  setvbuf(stdout, NULL, _IOLBF, 0);
  test_primitives();
  test_configuration();
  test_hand_signatures();
  test_against_scalar();
  test_transition();
  test_run();
  test_stream(42);
  test_stream(43);
  test_stream(44);
  test_stream(45);
  test_last_bit();
  test_capture_x(31);
  test_ext_load(32, 1, 1, 5);
  test_ext_load(32, 4, 8, 6);
  test_ext_load(64, 4, 128, 7);
  test_ext_load(128, 8, 20, 8);
  test_ext_load(64, 2, 3, 9);
  test_encoder();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
