/* Scan chains and capture logic of the testbench CUT, called from ol_lbist_cut_model */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

/* Verilator compiles DPI sources as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define CUT_MAX_CHAINS 128
#define CUT_MAX_LENGTH 4096

/* cell values */
#define V0 ((uint8_t)0)
#define V1 ((uint8_t)1)
#define VX ((uint8_t)2)

/* fault kinds */
#define STUCK_AT_0 0
#define STUCK_AT_1 1
#define SLOW_TO_RISE 2
#define SLOW_TO_FALL 3
#define X_SOURCE 4

static int chains;
static int length;
static int cells;

/* Cell (c, x) sits at value[c * length + (x + base) % length]. A shift moves base down by one
   instead of moving every cell, so a shift costs one write per chain. */
static uint8_t *value;
static uint8_t *before;
static int base;

static uint8_t *gate_type;
static int32_t *gate_a;
static int32_t *gate_b;
static int32_t *gate_d;
static int8_t *fault;

static int index_of(int chain, int cell)
{
    return chain * length + (cell + base) % length;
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

static uint8_t v_not(uint8_t a)
{
    return a == VX ? VX : (uint8_t)(1 - a);
}

static uint8_t v_and(uint8_t a, uint8_t b)
{
    if (a == V0 || b == V0) return V0;
    if (a == VX || b == VX) return VX;
    return V1;
}

static uint8_t v_or(uint8_t a, uint8_t b)
{
    if (a == V1 || b == V1) return V1;
    if (a == VX || b == VX) return VX;
    return V0;
}

static uint8_t v_xor(uint8_t a, uint8_t b)
{
    if (a == VX || b == VX) return VX;
    return a ^ b;
}

static uint8_t gate_value(int g, const uint8_t *in)
{
    uint8_t a = in[gate_a[g]];
    uint8_t b = in[gate_b[g]];
    uint8_t d = in[gate_d[g]];
    switch (gate_type[g]) {
    case 0: return v_and(a, b);
    case 1: return v_or(a, b);
    case 2: return v_xor(a, b);
    case 3: return v_not(v_and(a, b));
    case 4: return v_not(v_or(a, b));
    case 5: return v_not(v_xor(a, b));
    case 6: return v_and(v_and(a, b), d);
    default: return v_xor(v_xor(a, b), d);
    }
}

static void release_all(void)
{
    free(value);
    free(before);
    free(gate_type);
    free(gate_a);
    free(gate_b);
    free(gate_d);
    free(fault);
    value = before = gate_type = NULL;
    gate_a = gate_b = gate_d = NULL;
    fault = NULL;
    chains = length = cells = 0;
}

/* Build the capture logic of n chains of l cells from the seed. Every cell starts at X. */
int lbc_configure(int n, int l, unsigned int seed)
{
    uint32_t state = seed;
    release_all();
    if (n < 1 || n > CUT_MAX_CHAINS || l < 1 || l > CUT_MAX_LENGTH || seed == 0) {
        fprintf(stderr, "error: lbc_configure: bad chains %d, length %d or seed 0x%x\n", n, l,
                seed);
        return -1;
    }
    chains = n;
    length = l;
    cells = n * l;
    value = (uint8_t *)malloc((size_t)cells);
    before = (uint8_t *)malloc((size_t)cells);
    gate_type = (uint8_t *)malloc((size_t)cells);
    gate_a = (int32_t *)malloc(sizeof(int32_t) * (size_t)cells);
    gate_b = (int32_t *)malloc(sizeof(int32_t) * (size_t)cells);
    gate_d = (int32_t *)malloc(sizeof(int32_t) * (size_t)cells);
    fault = (int8_t *)malloc((size_t)cells);
    if (!value || !before || !gate_type || !gate_a || !gate_b || !gate_d || !fault) {
        fprintf(stderr, "error: lbc_configure: out of memory\n");
        release_all();
        return -1;
    }
    for (int g = 0; g < cells; g++) {
        gate_type[g] = (uint8_t)(xorshift32(&state) % 8u);
        gate_a[g] = (int32_t)(xorshift32(&state) % (uint32_t)cells);
        gate_b[g] = (int32_t)(xorshift32(&state) % (uint32_t)cells);
        gate_d[g] = (int32_t)(xorshift32(&state) % (uint32_t)cells);
    }
    memset(value, VX, (size_t)cells);
    memset(fault, -1, (size_t)cells);
    base = 0;
    return 0;
}

static int bad_cell(const char *caller, int chain, int cell)
{
    if (cells == 0) {
        fprintf(stderr, "error: %s: the CUT is not configured\n", caller);
        return 1;
    }
    if (chain < 0 || chain >= chains || cell < 0 || cell >= length) {
        fprintf(stderr, "error: %s: no cell %d of chain %d\n", caller, cell, chain);
        return 1;
    }
    return 0;
}

void lbc_fault_clear(void)
{
    if (fault) memset(fault, -1, (size_t)cells);
}

int lbc_fault_add(int kind, int chain, int cell)
{
    if (bad_cell("lbc_fault_add", chain, cell)) return -1;
    if (kind < STUCK_AT_0 || kind > X_SOURCE) {
        fprintf(stderr, "error: lbc_fault_add: bad fault kind %d\n", kind);
        return -1;
    }
    fault[chain * length + cell] = (int8_t)kind;
    return 0;
}

void lbc_reset(void)
{
    if (value) memset(value, V0, (size_t)cells);
}

void lbc_unknown(void)
{
    if (value) memset(value, VX, (size_t)cells);
}

static uint8_t pin_value(const svLogicVecVal *pins, int bit)
{
    uint32_t a = (pins[bit / 32].aval >> (bit % 32)) & 1u;
    uint32_t b = (pins[bit / 32].bval >> (bit % 32)) & 1u;
    return b ? VX : (uint8_t)a;
}

/* One shift pulse: chain_si holds the scan-in pins, bit c for chain c */
void lbc_shift(const svLogicVecVal *chain_si)
{
    if (cells == 0) return;
    base = (base + length - 1) % length;
    for (int c = 0; c < chains; c++) value[c * length + base] = pin_value(chain_si, c);
}

/* One capture pulse. Transition faults act only when the pulse is at speed. */
void lbc_capture(int at_speed)
{
    if (cells == 0) return;
    for (int c = 0; c < chains; c++)
        for (int x = 0; x < length; x++) before[c * length + x] = value[index_of(c, x)];
    base = 0;
    for (int g = 0; g < cells; g++) {
        uint8_t v = gate_value(g, before);
        switch (fault[g]) {
        case STUCK_AT_0: v = V0; break;
        case STUCK_AT_1: v = V1; break;
        case SLOW_TO_RISE:
            if (at_speed && before[g] == V0 && v == V1) v = V0;
            break;
        case SLOW_TO_FALL:
            if (at_speed && before[g] == V1 && v == V0) v = V1;
            break;
        case X_SOURCE: v = VX; break;
        default: break;
        }
        value[g] = v;
    }
}

/* Scan-out pins, the last cell of each chain, as 0, 1 or X */
void lbc_scan_out(svLogicVecVal *chain_so)
{
    for (int w = 0; w < CUT_MAX_CHAINS / 32; w++) {
        chain_so[w].aval = 0;
        chain_so[w].bval = 0;
    }
    for (int c = 0; c < chains; c++) {
        uint8_t v = value[index_of(c, length - 1)];
        if (v == VX) {
            chain_so[c / 32].aval |= 1u << (c % 32);
            chain_so[c / 32].bval |= 1u << (c % 32);
        } else if (v == V1) {
            chain_so[c / 32].aval |= 1u << (c % 32);
        }
    }
}

int lbc_cell(int chain, int cell)
{
    if (bad_cell("lbc_cell", chain, cell)) return -1;
    return value[index_of(chain, cell)];
}

int lbc_set_cell(int chain, int cell, int v)
{
    if (bad_cell("lbc_set_cell", chain, cell)) return -1;
    if (v < V0 || v > VX) {
        fprintf(stderr, "error: lbc_set_cell: bad value %d\n", v);
        return -1;
    }
    value[index_of(chain, cell)] = (uint8_t)v;
    return 0;
}

int lbc_gate(int chain, int cell, int *type, int *a, int *b, int *d)
{
    int g;
    if (bad_cell("lbc_gate", chain, cell)) return -1;
    g = chain * length + cell;
    *type = gate_type[g];
    *a = gate_a[g];
    *b = gate_b[g];
    *d = gate_d[g];
    return 0;
}

/* Cells whose gate reads a cell, kept for lbc_fanout_cell. Returns the count. */
static int32_t *fanout;
static int fanout_count;

int lbc_fanout(int chain, int cell)
{
    int g;
    if (bad_cell("lbc_fanout", chain, cell)) return -1;
    g = chain * length + cell;
    free(fanout);
    fanout = (int32_t *)malloc(sizeof(int32_t) * (size_t)cells);
    fanout_count = 0;
    if (!fanout) return -1;
    for (int h = 0; h < cells; h++) {
        int wide = gate_type[h] >= 6;
        if (gate_a[h] == g || gate_b[h] == g || (wide && gate_d[h] == g)) fanout[fanout_count++] = h;
    }
    return fanout_count;
}

/* Global index of fanout cell k of the last lbc_fanout */
int lbc_fanout_cell(int k)
{
    return (fanout && k >= 0 && k < fanout_count) ? fanout[k] : -1;
}

#ifdef __cplusplus
}
#endif
