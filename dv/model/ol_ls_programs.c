/* Olivenite lockstep test programs, written into the reference model's memory image */

#include <stdint.h>
#include <string.h>

#include "ol_ls_model.h"

#define CODE_LIMIT 0x8000u
#define HANDLER_LIMIT 0x200u
#define MAX_LABELS 8192
#define MAX_FIXUPS 8192
#define MAX_PENDING 16

/* Register use: r0 stays zero, r3 is the link, r5 the loop counter, r6 the device base and r7
   the data base. The handler owns r8 to r11: r8 counts interrupts, r11 is the trap log offset. */
#define R_ZERO 0
#define R_LINK 3
#define R_COUNT 5
#define R_DEV 6
#define R_DATA 7
#define R_IRQS 8
#define R_SCRATCH0 9
#define R_SCRATCH1 10
#define R_LOG 11

/* Assembler */

struct fixup {
  uint32_t at;
  int label;
  int wide;
};

static struct {
  uint32_t at;
  uint32_t limit;
  uint32_t boot;
  int boot_jump;
  int in_handler;
  int error;
  int count;
  int words;
  uint32_t rng;
  uint32_t label[MAX_LABELS];
  uint8_t placed[MAX_LABELS];
  int labels;
  struct fixup fix[MAX_FIXUPS];
  int fixups;
  int pending_label[MAX_PENDING];
  int pending_left[MAX_PENDING];
  int pendings;
} as;

static uint32_t rnd(void)
{
  uint32_t s = as.rng;

  s ^= s << 13;
  s ^= s >> 17;
  s ^= s << 5;
  as.rng = s;
  return s;
}

static int pick(int n)
{
  return (int)(rnd() % (uint32_t)n);
}

/* Signed 15-bit sample */
static int32_t sample(void)
{
  return (int32_t)(rnd() & 0x7FFFu) - 0x4000;
}

static void emit(uint32_t word)
{
  if (as.error) return;
  if (as.at >= as.limit || (as.boot_jump && as.at == as.boot) ||
      (!as.in_handler && as.at >= LSP_HANDLER_BASE && as.at < HANDLER_LIMIT)) {
    as.error = LSM_ERR_SIZE;
    return;
  }
  lsm_mem_write(as.at, word);
  as.at += 4;
  as.count++;
}

static void r3(int op, int a, int b, int c)
{
  emit(lsm_enc_r(op, a, b, c));
}

static void i2(int op, int a, int b, int imm)
{
  emit(lsm_enc_i(op, a, b, imm));
}

static int label(void)
{
  if (as.labels >= MAX_LABELS) {
    as.error = LSM_ERR_SIZE;
    return 0;
  }
  as.placed[as.labels] = 0;
  return as.labels++;
}

static void place(int l)
{
  as.label[l] = as.at;
  as.placed[l] = 1;
}

static int label_at(uint32_t addr)
{
  int l = label();

  as.label[l] = addr;
  as.placed[l] = 1;
  return l;
}

static void refer(int l, int wide)
{
  if (as.fixups >= MAX_FIXUPS) {
    as.error = LSM_ERR_SIZE;
    return;
  }
  as.fix[as.fixups].at = as.at;
  as.fix[as.fixups].label = l;
  as.fix[as.fixups].wide = wide;
  as.fixups++;
}

static void branch(int op, int a, int b, int l)
{
  refer(l, 0);
  i2(op, a, b, 0);
}

static void jal(int a, int l)
{
  refer(l, 1);
  emit(lsm_enc_j(LSM_OP_JAL, a, 0));
}

/* Load a constant in one or two words, or always two for a fixed layout */
static void li(int r, uint32_t value)
{
  if ((int32_t)value >= -8192 && (int32_t)value < 8192) {
    i2(LSM_OP_ADDI, r, R_ZERO, (int)value);
    return;
  }
  emit(lsm_enc_j(LSM_OP_LUI, r, (int)(value >> 12)));
  if (value & 0xFFFu) i2(LSM_OP_ORI, r, r, (int)(value & 0xFFFu));
}

static void li2(int r, uint32_t value)
{
  emit(lsm_enc_j(LSM_OP_LUI, r, (int)(value >> 12)));
  i2(LSM_OP_ORI, r, r, (int)(value & 0xFFFu));
}

static void resolve(void)
{
  int i;

  for (i = 0; i < as.fixups && !as.error; i++) {
    const struct fixup *f = &as.fix[i];
    uint32_t word = lsm_mem_read(f->at);
    int32_t offset;

    if (!as.placed[f->label]) {
      as.error = LSM_ERR_SIZE;
      break;
    }
    offset = ((int32_t)as.label[f->label] - (int32_t)f->at) / 4;
    if (f->wide) {
      if (offset < -(1 << 19) || offset >= (1 << 19)) as.error = LSM_ERR_SIZE;
      word = (word & ~0xFFFFFu) | ((uint32_t)offset & 0xFFFFFu);
    } else {
      if (offset < -(1 << 13) || offset >= (1 << 13)) as.error = LSM_ERR_SIZE;
      word = (word & ~0x3FFFu) | ((uint32_t)offset & 0x3FFFu);
    }
    lsm_mem_write(f->at, word);
  }
  as.fixups = 0;
}

/* Common trap handler. Interrupts clear every line and count. Other causes log EPC and STATUS
   in a ring of 32 entries, skip a load with an error, an illegal or a misaligned instruction,
   and continue a failed fetch at the link register. */
static void handler(void)
{
  int other = label();
  int fetch = label();
  int done = label();

  i2(LSM_OP_ANDI, R_SCRATCH1, LSM_STATUS, 0xF0);
  i2(LSM_OP_ADDI, R_SCRATCH0, R_ZERO, LSM_CAUSE_IRQ << 4);
  branch(LSM_OP_BNE, R_SCRATCH1, R_SCRATCH0, other);
  emit(lsm_enc_j(LSM_OP_LUI, R_SCRATCH0, (int)(LSM_DEVICE_BASE >> 12)));
  i2(LSM_OP_ADDI, R_SCRATCH1, R_ZERO, -1);
  i2(LSM_OP_SW, R_SCRATCH1, R_SCRATCH0, (int)(LSM_IRQ_CLEAR_ADDR - LSM_DEVICE_BASE));
  i2(LSM_OP_ADDI, R_IRQS, R_IRQS, 1);
  emit(lsm_enc_r(LSM_OP_ERET, 0, 0, 0));

  place(other);
  emit(lsm_enc_j(LSM_OP_LUI, R_SCRATCH0, (int)(LSP_TRAP_LOG >> 12)));
  r3(LSM_OP_ADD, R_SCRATCH0, R_SCRATCH0, R_LOG);
  i2(LSM_OP_SW, LSM_EPC, R_SCRATCH0, 0);
  i2(LSM_OP_SW, LSM_STATUS, R_SCRATCH0, 4);
  i2(LSM_OP_ADDI, R_LOG, R_LOG, 8);
  i2(LSM_OP_ANDI, R_LOG, R_LOG, 0xF8);
  i2(LSM_OP_ADDI, R_SCRATCH0, R_ZERO, LSM_CAUSE_FETCH << 4);
  branch(LSM_OP_BEQ, R_SCRATCH1, R_SCRATCH0, fetch);
  i2(LSM_OP_ADDI, R_SCRATCH0, R_ZERO, LSM_CAUSE_TRAP << 4);
  branch(LSM_OP_BEQ, R_SCRATCH1, R_SCRATCH0, done);
  i2(LSM_OP_ADDI, LSM_EPC, LSM_EPC, 4);
  place(done);
  emit(lsm_enc_r(LSM_OP_ERET, 0, 0, 0));
  place(fetch);
  r3(LSM_OP_ADD, LSM_EPC, R_LINK, R_ZERO);
  emit(lsm_enc_r(LSM_OP_ERET, 0, 0, 0));
}

/* Start a program: the model afresh, the handler, and the main code at the boot address, or
   at 0x200 behind a branch from the boot address when it does not fit there */
static int begin(unsigned int seed, int words, uint32_t boot, int size_words, uint32_t limit)
{
  int rc = lsm_init(words, boot);
  uint32_t main_base;

  memset(&as, 0, sizeof(as));
  if (rc != LSM_OK) return rc;
  if (boot >= CODE_LIMIT || (boot >= LSP_HANDLER_BASE && boot < HANDLER_LIMIT))
    return LSM_ERR_BOOT;
  as.words = words;
  as.rng = (seed ^ 0x2545F491u) * 0x9E3779B9u;
  if (as.rng == 0) as.rng = 1;
  as.limit = limit;

  as.at = LSP_HANDLER_BASE;
  as.in_handler = 1;
  handler();
  resolve();
  as.in_handler = 0;
  as.count = 0;

  main_base = boot;
  if (boot < HANDLER_LIMIT || boot + 4u * (uint32_t)size_words > limit) {
    main_base = HANDLER_LIMIT;
    lsm_mem_write(boot, lsm_enc_i(LSM_OP_BEQ, R_ZERO, R_ZERO, ((int)HANDLER_LIMIT - (int)boot) / 4));
    as.boot_jump = 1;
  }
  as.at = main_base;
  return as.error;
}

static int finish(void)
{
  emit(lsm_enc_r(LSM_OP_HALT, 0, 0, 0));
  resolve();
  if (as.error) return as.error;
  return as.count;
}

static void fill_data(uint32_t base, int count)
{
  int i;

  for (i = 0; i < count; i++) lsm_mem_write(base + 4u * (uint32_t)i, rnd());
}

/* Radar butterflies: t = w * y by MAC, out0 = x + t, out1 = x - t, with x in Q30 and the
   others in Q15, then a 64-bit dot product of full-range words */
int lsp_radar(unsigned int seed, int words, unsigned int boot_addr)
{
  const int a_off = 0x000;
  const int b_off = 0x100;
  const int t_off = 0x200;
  const int o0_off = 0x300;
  const int o1_off = 0x400;
  int rc = begin(seed, words, boot_addr, 96, CODE_LIMIT);
  int butterflies;
  int loop;
  int dot;
  int i;

  if (rc != LSM_OK) return rc;
  butterflies = 8 + pick(25);

  for (i = 0; i < butterflies; i++) {
    uint32_t base = LSP_DATA_BASE + 8u * (uint32_t)i;
    lsm_mem_write(base + a_off, (uint32_t)sample() << 15);
    lsm_mem_write(base + a_off + 4, (uint32_t)sample() << 15);
    lsm_mem_write(base + b_off, (uint32_t)sample());
    lsm_mem_write(base + b_off + 4, (uint32_t)sample());
    lsm_mem_write(base + t_off, (uint32_t)sample());
    lsm_mem_write(base + t_off + 4, (uint32_t)sample());
  }
  fill_data(0x9000, 32);
  fill_data(0x9200, 32);

  /* Butterflies */
  li(R_DATA, LSP_DATA_BASE);
  li(R_COUNT, (uint32_t)butterflies);
  loop = label();
  place(loop);
  r3(LSM_OP_MACZ, 0, 0, 0);
  i2(LSM_OP_LW, 1, R_DATA, b_off);
  i2(LSM_OP_LW, 2, R_DATA, t_off);
  r3(LSM_OP_MAC, 0, 2, 1);
  i2(LSM_OP_LW, 3, R_DATA, b_off + 4);
  i2(LSM_OP_LW, 4, R_DATA, t_off + 4);
  r3(LSM_OP_SUB, 6, R_ZERO, 4);
  r3(LSM_OP_MAC, 0, 6, 3);
  r3(LSM_OP_ADD, 6, LSM_ACC_LO, R_ZERO);
  r3(LSM_OP_MACZ, 0, 0, 0);
  r3(LSM_OP_MAC, 0, 2, 3);
  r3(LSM_OP_MAC, 0, 4, 1);
  i2(LSM_OP_LW, 1, R_DATA, a_off);
  r3(LSM_OP_ADD, 2, 1, 6);
  i2(LSM_OP_SW, 2, R_DATA, o0_off);
  r3(LSM_OP_SUB, 2, 1, 6);
  i2(LSM_OP_SW, 2, R_DATA, o1_off);
  i2(LSM_OP_LW, 1, R_DATA, a_off + 4);
  r3(LSM_OP_ADD, 2, 1, LSM_ACC_LO);
  i2(LSM_OP_SW, 2, R_DATA, o0_off + 4);
  r3(LSM_OP_SUB, 2, 1, LSM_ACC_LO);
  i2(LSM_OP_SW, 2, R_DATA, o1_off + 4);
  i2(LSM_OP_ADDI, R_DATA, R_DATA, 8);
  i2(LSM_OP_ADDI, R_COUNT, R_COUNT, -1);
  branch(LSM_OP_BNE, R_COUNT, R_ZERO, loop);

  /* Dot product */
  r3(LSM_OP_MACZ, 0, 0, 0);
  li(R_DATA, 0x9000);
  li(R_COUNT, 32);
  dot = label();
  place(dot);
  i2(LSM_OP_LW, 1, R_DATA, 0);
  i2(LSM_OP_LW, 2, R_DATA, 0x200);
  r3(LSM_OP_MAC, 0, 1, 2);
  i2(LSM_OP_ADDI, R_DATA, R_DATA, 4);
  i2(LSM_OP_ADDI, R_COUNT, R_COUNT, -1);
  branch(LSM_OP_BNE, R_COUNT, R_ZERO, dot);
  li(R_DATA, 0x9400);
  i2(LSM_OP_SW, LSM_ACC_LO, R_DATA, 0);
  i2(LSM_OP_SW, LSM_ACC_HI, R_DATA, 4);
  return finish();
}

/* Device polling: pop the FIFO, trace a running mix, read the trace count and the slow target */
int lsp_polling(unsigned int seed, int words, unsigned int boot_addr)
{
  int rc = begin(seed, words, boot_addr, 64, CODE_LIMIT);
  int rounds;
  int lane;
  int loop;

  if (rc != LSM_OK) return rc;
  rounds = 16 + pick(32);
  lane = pick(4);

  li(R_DEV, LSM_DEVICE_BASE);
  li(R_DATA, LSP_DATA_BASE);
  li2(4, rnd());
  li(R_COUNT, (uint32_t)rounds);
  loop = label();
  place(loop);
  i2(LSM_OP_LW, 1, R_DEV, 0);
  r3(LSM_OP_XOR, 4, 4, 1);
  i2(LSM_OP_SW, 4, R_DEV, 4);
  i2(LSM_OP_SW, 1, R_DATA, 0);
  i2(LSM_OP_LW, 2, R_DEV, 4);
  i2(LSM_OP_SW, 2, R_DATA, 4);
  i2(LSM_OP_LBU, 3, R_DEV, lane);
  i2(LSM_OP_SB, 3, R_DATA, 8 + lane);
  i2(LSM_OP_ADDI, R_DATA, R_DATA, 12);
  i2(LSM_OP_ADDI, R_COUNT, R_COUNT, -1);
  branch(LSM_OP_BNE, R_COUNT, R_ZERO, loop);

  i2(LSM_OP_LW, 1, R_DEV, (int)(LSM_SLOW_ADDR - LSM_DEVICE_BASE));
  i2(LSM_OP_LW, 2, R_DEV, (int)(LSM_SLOW_ADDR - LSM_DEVICE_BASE));
  r3(LSM_OP_ADD, 1, 1, 2);
  i2(LSM_OP_SW, 1, R_DEV, 0x40);
  i2(LSM_OP_SB, 4, R_DEV, 0x45);
  i2(LSM_OP_LW, 3, R_DEV, 0x48);
  i2(LSM_OP_SW, 1, R_DEV, (int)(LSM_SLOW_ADDR - LSM_DEVICE_BASE));
  i2(LSM_OP_LW, 2, R_DEV, 4);
  i2(LSM_OP_SW, 2, R_DATA, 0);
  i2(LSM_OP_SW, 3, R_DATA, 4);
  i2(LSM_OP_SW, 4, R_DATA, 8);
  return finish();
}

/* Interrupts enabled around a loop whose results do not depend on where they are taken. The
   handler clears every line and counts in r8, which is stored at the end. */
int lsp_interrupt(unsigned int seed, int words, unsigned int boot_addr)
{
  int rc = begin(seed, words, boot_addr, 64, CODE_LIMIT);
  int rounds;
  int loop;

  if (rc != LSM_OK) return rc;
  rounds = 64 + pick(64);
  fill_data(LSP_DATA_BASE, rounds);

  li(R_DEV, LSM_DEVICE_BASE);
  li(R_DATA, LSP_DATA_BASE);
  li(R_COUNT, (uint32_t)rounds);
  i2(LSM_OP_ORI, LSM_STATUS, LSM_STATUS, 1);
  loop = label();
  place(loop);
  i2(LSM_OP_LW, 1, R_DATA, 0);
  r3(LSM_OP_ADD, 4, 4, 1);
  r3(LSM_OP_MUL, 2, 1, 1);
  r3(LSM_OP_MAC, 0, 1, 2);
  i2(LSM_OP_LW, 2, R_DEV, 0);
  r3(LSM_OP_XOR, 4, 4, 2);
  i2(LSM_OP_SW, 4, R_DATA, 0x200);
  i2(LSM_OP_ADDI, R_DATA, R_DATA, 4);
  i2(LSM_OP_ADDI, R_COUNT, R_COUNT, -1);
  branch(LSM_OP_BNE, R_COUNT, R_ZERO, loop);
  i2(LSM_OP_ANDI, LSM_STATUS, LSM_STATUS, 0x3FFE);

  li(R_DATA, 0x9000);
  i2(LSM_OP_SW, 4, R_DATA, 0);
  i2(LSM_OP_SW, LSM_ACC_LO, R_DATA, 4);
  i2(LSM_OP_SW, LSM_ACC_HI, R_DATA, 8);
  i2(LSM_OP_SW, R_IRQS, R_DATA, 12);
  return finish();
}

/* Store then load of the same word, in every width pairing, and a load passing a store */
int lsp_store_load(unsigned int seed, int words, unsigned int boot_addr)
{
  int rc = begin(seed, words, boot_addr, 256, CODE_LIMIT);
  int k;

  if (rc != LSM_OK) return rc;
  fill_data(LSP_DATA_BASE, 64);

  li(R_DATA, LSP_DATA_BASE);
  li2(1, rnd());
  li2(3, rnd());
  li2(4, rnd());
  for (k = 0; k < 32; k++) {
    int offset = 4 * pick(64);
    int other = 4 * ((offset / 4 + 1 + pick(63)) % 64);
    int lane = pick(4);
    int result = 0x200 + 4 * k;

    switch (pick(6)) {
      case 0:
        i2(LSM_OP_SW, 1, R_DATA, offset);
        i2(LSM_OP_LW, 2, R_DATA, offset);
        break;
      case 1:
        i2(LSM_OP_SB, 3, R_DATA, offset + lane);
        i2(LSM_OP_LW, 2, R_DATA, offset);
        break;
      case 2:
        i2(LSM_OP_SW, 4, R_DATA, offset);
        i2(LSM_OP_LBU, 2, R_DATA, offset + lane);
        break;
      case 3:
        i2(LSM_OP_SB, 1, R_DATA, offset + lane);
        i2(LSM_OP_LBU, 2, R_DATA, offset + lane);
        break;
      case 4:
        i2(LSM_OP_SW, 1, R_DATA, offset);
        i2(LSM_OP_LW, 2, R_DATA, other);
        break;
      default:
        i2(LSM_OP_SW, 1, R_DATA, offset);
        i2(LSM_OP_SB, 3, R_DATA, offset + lane);
        i2(LSM_OP_LW, 2, R_DATA, offset);
        break;
    }
    i2(LSM_OP_SW, 2, R_DATA, result);
    i2(LSM_OP_ADDI, 1, 1, 0x123);
    r3(LSM_OP_XOR, 3, 3, 1);
    r3(LSM_OP_ADD, 4, 4, 3);
  }
  return finish();
}

/* Runs of stores longer than the deepest commit queue, to memory and to the device */
int lsp_store_burst(unsigned int seed, int words, unsigned int boot_addr)
{
  int rc = begin(seed, words, boot_addr, 192, CODE_LIMIT);
  int loop;
  int i;

  if (rc != LSM_OK) return rc;
  li(R_DATA, LSP_DATA_BASE);
  li(R_DEV, LSM_DEVICE_BASE);
  li2(1, rnd());
  li2(3, rnd());
  li2(4, rnd());

  for (i = 0; i < 40; i++) i2(LSM_OP_SW, i % 3 == 0 ? 1 : (i % 3 == 1 ? 3 : 4), R_DATA, 4 * i);
  for (i = 0; i < 20; i++) i2(LSM_OP_SB, i % 2 ? 3 : 4, R_DATA, 0x100 + i);

  li(2, LSP_DATA_BASE + 0x200);
  li(R_COUNT, 3);
  loop = label();
  place(loop);
  for (i = 0; i < 20; i++) i2(LSM_OP_SW, i % 2 ? 1 : 3, 2, 4 * i);
  i2(LSM_OP_ADDI, 2, 2, 0x50);
  i2(LSM_OP_ADDI, 1, 1, 1);
  i2(LSM_OP_ADDI, R_COUNT, R_COUNT, -1);
  branch(LSM_OP_BNE, R_COUNT, R_ZERO, loop);

  for (i = 0; i < 18; i++) i2(LSM_OP_SW, i % 2 ? 1 : 4, R_DEV, 0x40 + 4 * i);

  i2(LSM_OP_LW, 1, R_DATA, 4 * pick(40));
  i2(LSM_OP_LW, 3, R_DATA, 0x100 + 4 * pick(5));
  i2(LSM_OP_LW, 4, R_DEV, 4);
  r3(LSM_OP_ADD, 1, 1, 3);
  i2(LSM_OP_SW, 1, R_DATA, 0x400);
  i2(LSM_OP_SW, 4, R_DATA, 0x404);
  return finish();
}

/* Runs of loads, alone and while stores to other words are held */
int lsp_load_burst(unsigned int seed, int words, unsigned int boot_addr)
{
  static const int rotate[5] = {1, 2, 3, 4, 6};
  int rc = begin(seed, words, boot_addr, 256, CODE_LIMIT);
  int group;
  int i;

  if (rc != LSM_OK) return rc;
  fill_data(LSP_DATA_BASE, 128);

  li(R_DATA, LSP_DATA_BASE);
  for (group = 0; group < 8; group++) {
    for (i = 0; i < 5; i++) i2(LSM_OP_LW, rotate[i], R_DATA, 4 * pick(128));
    for (i = 0; i < 5; i++) r3(LSM_OP_ADD, R_COUNT, R_COUNT, rotate[i]);
  }
  for (i = 0; i < 40; i++) i2(LSM_OP_LW, rotate[i % 5], R_DATA, 4 * i);
  for (i = 0; i < 16; i++) i2(LSM_OP_LBU, rotate[i % 5], R_DATA, 0x80 + i);
  r3(LSM_OP_XOR, R_COUNT, R_COUNT, 6);

  if (words >= 32) {
    for (i = 0; i < 16; i++) i2(LSM_OP_LW, 16 + i, R_DATA, 0x40 + 4 * i);
    for (i = 1; i < 16; i++) r3(LSM_OP_ADD, 16, 16, 16 + i);
    r3(LSM_OP_ADD, R_COUNT, R_COUNT, 16);
  }

  for (i = 0; i < 6; i++) i2(LSM_OP_SW, rotate[i % 5], R_DATA, 0x300 + 4 * i);
  for (i = 0; i < 16; i++) i2(LSM_OP_LW, rotate[i % 5], R_DATA, 4 * i);
  for (i = 0; i < 5; i++) r3(LSM_OP_ADD, R_COUNT, R_COUNT, rotate[i]);
  i2(LSM_OP_SW, R_COUNT, R_DATA, 0x400);
  return finish();
}

/* Fences behind held stores, ahead of loads and device accesses */
int lsp_fence(unsigned int seed, int words, unsigned int boot_addr)
{
  int rc = begin(seed, words, boot_addr, 192, CODE_LIMIT);
  int loop;
  int round;
  int i;

  if (rc != LSM_OK) return rc;
  li(R_DATA, LSP_DATA_BASE);
  li(R_DEV, LSM_DEVICE_BASE);
  li2(1, rnd());
  li2(3, rnd());

  for (round = 0; round < 4; round++) {
    for (i = 0; i < 10; i++) i2(LSM_OP_SW, i % 2 ? 1 : 3, R_DATA, 0x40 * round + 4 * i);
    emit(lsm_enc_r(LSM_OP_FENCE, 0, 0, 0));
    i2(LSM_OP_LW, 2, R_DATA, 0x40 * round);
    i2(LSM_OP_LW, 4, R_DATA, 0x40 * round + 36);
    r3(LSM_OP_ADD, 1, 1, 2);
    r3(LSM_OP_XOR, 3, 3, 4);
  }

  i2(LSM_OP_SW, 1, R_DATA, 0x200);
  i2(LSM_OP_SW, 3, R_DATA, 0x204);
  emit(lsm_enc_r(LSM_OP_FENCE, 0, 0, 0));
  i2(LSM_OP_LW, 2, R_DEV, 0);
  i2(LSM_OP_SW, 2, R_DEV, 4);
  emit(lsm_enc_r(LSM_OP_FENCE, 0, 0, 0));
  i2(LSM_OP_LW, 4, R_DEV, 4);

  li(2, LSP_DATA_BASE + 0x300);
  li(R_COUNT, 8);
  loop = label();
  place(loop);
  i2(LSM_OP_SW, 1, 2, 0);
  i2(LSM_OP_SB, 4, 2, 1 + pick(3));
  emit(lsm_enc_r(LSM_OP_FENCE, 0, 0, 0));
  i2(LSM_OP_LW, 3, 2, 0);
  r3(LSM_OP_ADD, 1, 1, 3);
  i2(LSM_OP_ADDI, 2, 2, 4);
  i2(LSM_OP_ADDI, R_COUNT, R_COUNT, -1);
  branch(LSM_OP_BNE, R_COUNT, R_ZERO, loop);
  emit(lsm_enc_r(LSM_OP_IBAR, 0, 0, 0));

  i2(LSM_OP_SW, 1, R_DATA, 0x208);
  i2(LSM_OP_SW, 4, R_DATA, 0x20C);
  return finish();
}

/* Code written through the data port, a barrier, and the new code run. The target starts with
   different code, so a stale fetch changes the results. */
int lsp_code_write(unsigned int seed, int words, unsigned int boot_addr)
{
  const uint32_t target = 0x7E00u;
  const uint32_t source = 0x9000u;
  int rc = begin(seed, words, boot_addr, 96, target);
  int call;
  int copy;
  int step;
  uint32_t patch;

  if (rc != LSM_OK) return rc;
  step = 1 + pick(100);

  /* Old code at the target and the first new version in data */
  lsm_mem_write(target + 0, lsm_enc_i(LSM_OP_ADDI, 1, 1, 1000));
  lsm_mem_write(target + 4, lsm_enc_i(LSM_OP_XORI, 2, 2, 0x3FF));
  lsm_mem_write(target + 8, lsm_enc_i(LSM_OP_ADDI, 4, 4, 77));
  lsm_mem_write(target + 12, lsm_enc_i(LSM_OP_JALR, R_LINK, R_LINK, 0));
  lsm_mem_write(source + 0, lsm_enc_i(LSM_OP_ADDI, 1, 1, step));
  lsm_mem_write(source + 4, lsm_enc_i(LSM_OP_ADDI, 2, 2, 7));
  lsm_mem_write(source + 8, lsm_enc_r(LSM_OP_MUL, 2, 2, 1));
  lsm_mem_write(source + 12, lsm_enc_i(LSM_OP_JALR, R_LINK, R_LINK, 0));
  call = label_at(target);

  i2(LSM_OP_ADDI, 1, R_ZERO, 5);
  i2(LSM_OP_ADDI, 2, R_ZERO, 3);

  /* First version, copied */
  li(R_DATA, source);
  li(R_DEV, target);
  li(R_COUNT, 4);
  copy = label();
  place(copy);
  i2(LSM_OP_LW, 4, R_DATA, 0);
  i2(LSM_OP_SW, 4, R_DEV, 0);
  i2(LSM_OP_ADDI, R_DATA, R_DATA, 4);
  i2(LSM_OP_ADDI, R_DEV, R_DEV, 4);
  i2(LSM_OP_ADDI, R_COUNT, R_COUNT, -1);
  branch(LSM_OP_BNE, R_COUNT, R_ZERO, copy);
  emit(lsm_enc_r(LSM_OP_IBAR, 0, 0, 0));
  jal(R_LINK, call);
  li(R_DATA, 0x9100);
  i2(LSM_OP_SW, 1, R_DATA, 0);
  i2(LSM_OP_SW, 2, R_DATA, 4);

  /* Second version, built in registers, run twice */
  li(R_DEV, target);
  li2(4, lsm_enc_i(LSM_OP_ADDI, 1, 1, 100));
  i2(LSM_OP_SW, 4, R_DEV, 0);
  li2(4, lsm_enc_i(LSM_OP_XORI, 2, 2, 0x55));
  i2(LSM_OP_SW, 4, R_DEV, 4);
  li2(4, lsm_enc_i(LSM_OP_JALR, R_LINK, R_LINK, 0));
  i2(LSM_OP_SW, 4, R_DEV, 8);
  emit(lsm_enc_r(LSM_OP_IBAR, 0, 0, 0));
  jal(R_LINK, call);
  jal(R_LINK, call);

  /* The word right after a barrier, patched just before it */
  li2(4, lsm_enc_i(LSM_OP_ADDI, 1, 1, 3));
  patch = as.at + 16;
  li2(R_DEV, patch);
  i2(LSM_OP_SW, 4, R_DEV, 0);
  emit(lsm_enc_r(LSM_OP_IBAR, 0, 0, 0));
  i2(LSM_OP_ADDI, 1, 1, 5000);

  i2(LSM_OP_SW, 1, R_DATA, 8);
  i2(LSM_OP_SW, 2, R_DATA, 12);
  return finish();
}

/* Fetches that answer with an error: the device region, memory's hole and an error word. The
   handler continues at the link register each time. */
int lsp_fetch_error(unsigned int seed, int words, unsigned int boot_addr)
{
  static const uint32_t targets[5] = {0x80000100u, 0x00020000u, 0x00007F00u, 0x80000000u,
                                      0x7FFFFFFCu};
  int rc = begin(seed, words, boot_addr, 64, 0x7F00u);
  int i;

  if (rc != LSM_OK) return rc;
  if (boot_addr == 0x7F00u) return LSM_ERR_BOOT;
  lsm_set_error_word(0x7F00u, 1);
  lsm_mem_write(0x7F00u, lsm_enc_r(LSM_OP_HALT, 0, 0, 0));

  i2(LSM_OP_ADDI, 1, R_ZERO, pick(64));
  for (i = 0; i < 5; i++) {
    li2(R_DEV, targets[(i + (int)(seed % 5u)) % 5]);
    i2(LSM_OP_JALR, R_LINK, R_DEV, 0);
    i2(LSM_OP_ADDI, 1, 1, 1 << i);
  }
  li(R_DATA, LSP_DATA_BASE);
  i2(LSM_OP_SW, 1, R_DATA, 0);
  return finish();
}

/* Loads answered with an error, each followed by stores, and stores answered with an error */
int lsp_load_error(unsigned int seed, int words, unsigned int boot_addr)
{
  int rc = begin(seed, words, boot_addr, 96, CODE_LIMIT);
  uint32_t error_addr;
  int lane;

  if (rc != LSM_OK) return rc;
  error_addr = 0x9F00u + 4u * (uint32_t)pick(16);
  lane = pick(4);
  lsm_set_error_word(error_addr, 1);
  lsm_mem_write(error_addr, 0xDEADBEEFu);

  li(R_DATA, LSP_DATA_BASE);
  li(R_DEV, LSM_DEVICE_BASE);
  li(2, error_addr);
  li(4, 0x00020000u);
  li2(1, rnd());

  i2(LSM_OP_LW, 3, 2, 0);
  i2(LSM_OP_SW, 1, R_DATA, 0);
  i2(LSM_OP_SW, 1, R_DATA, 4);
  i2(LSM_OP_SB, 1, R_DATA, 9);

  i2(LSM_OP_LW, 3, R_DEV, (int)(LSM_ERROR_FIRST - LSM_DEVICE_BASE));
  i2(LSM_OP_SW, 1, R_DATA, 12);
  i2(LSM_OP_SW, 1, R_DEV, 4);

  i2(LSM_OP_LBU, 3, R_DEV, (int)(LSM_ERROR_FIRST - LSM_DEVICE_BASE) + 0x10 + lane);
  i2(LSM_OP_SW, 1, R_DATA, 16);

  i2(LSM_OP_LBU, 3, 2, lane);
  i2(LSM_OP_SB, 1, R_DATA, 20 + lane);

  i2(LSM_OP_SW, 1, 2, 0);
  i2(LSM_OP_SW, 1, R_DEV, (int)(LSM_ERROR_FIRST - LSM_DEVICE_BASE) + 4);
  i2(LSM_OP_SB, 1, 4, lane);
  i2(LSM_OP_SW, 1, R_DATA, 24);

  i2(LSM_OP_LW, 3, 4, 8);
  i2(LSM_OP_SW, 1, R_DATA, 28);
  i2(LSM_OP_LW, 3, R_DEV, 4);
  i2(LSM_OP_SW, 3, R_DATA, 32);
  i2(LSM_OP_SW, R_LOG, R_DATA, 36);
  return finish();
}

/* Every synchronous trap cause but the fetch error, each followed by a store */
int lsp_traps(unsigned int seed, int words, unsigned int boot_addr)
{
  static const int illegal_ops[6] = {0x0C, 0x0F, 0x15, 0x1C, 0x2C, 0x3E};
  int rc = begin(seed, words, boot_addr, 128, CODE_LIMIT);
  int loop;

  if (rc != LSM_OK) return rc;
  li(R_DATA, LSP_DATA_BASE);
  i2(LSM_OP_ADDI, 1, R_ZERO, 1 + pick(100));
  li(R_COUNT, 3);
  loop = label();
  place(loop);

  emit(lsm_enc_r(LSM_OP_TRAP, 0, 0, 0));
  i2(LSM_OP_SW, 1, R_DATA, 0);
  emit(lsm_enc_r(illegal_ops[pick(6)], 1, 2, 3));
  i2(LSM_OP_SW, 1, R_DATA, 4);
  if (words < 64) {
    r3(LSM_OP_ADD, words + pick(64 - words), 1, 1);
    i2(LSM_OP_SW, 1, R_DATA, 8);
    i2(LSM_OP_ADDI, 1, words, 1);
    i2(LSM_OP_SW, 1, R_DATA, 12);
    r3(LSM_OP_MAC, 0, 1, 63);
  } else {
    emit(lsm_enc_r(0x3D, 0, 0, 0));
  }
  i2(LSM_OP_SW, 1, R_DATA, 16);
  i2(LSM_OP_LW, 2, R_DATA, 2);
  i2(LSM_OP_SW, 1, R_DATA, 20);
  i2(LSM_OP_SW, 1, R_DATA, 25);
  i2(LSM_OP_SW, 1, R_DATA, 28);
  i2(LSM_OP_LW, 2, R_DATA, 31);
  i2(LSM_OP_SB, 1, R_DATA, 33);
  i2(LSM_OP_LBU, 2, R_DATA, 33);
  r3(LSM_OP_ADD, 1, 1, 2);
  i2(LSM_OP_ADDI, R_DATA, R_DATA, 40);
  i2(LSM_OP_ADDI, R_COUNT, R_COUNT, -1);
  branch(LSM_OP_BNE, R_COUNT, R_ZERO, loop);
  i2(LSM_OP_SW, R_LOG, R_DATA, 0);
  return finish();
}

/* Long loop of back-to-back loads, MACs and back-to-back stores over a 64-word window */
int lsp_long_loop(unsigned int seed, int words, unsigned int boot_addr, int iterations)
{
  int rc;
  int loop;

  if (iterations < 1 || iterations > 100000) return LSM_ERR_RANGE;
  rc = begin(seed, words, boot_addr, 64, CODE_LIMIT);
  if (rc != LSM_OK) return rc;
  fill_data(LSP_DATA_BASE, 256);

  li(R_DATA, LSP_DATA_BASE);
  li(R_COUNT, (uint32_t)iterations);
  i2(LSM_OP_ADDI, R_DEV, R_ZERO, 2);
  loop = label();
  place(loop);
  i2(LSM_OP_ANDI, 1, R_COUNT, 63);
  r3(LSM_OP_SLL, 1, 1, R_DEV);
  r3(LSM_OP_ADD, 4, R_DATA, 1);
  i2(LSM_OP_LW, 1, 4, 0);
  i2(LSM_OP_LW, 2, 4, 0x100);
  i2(LSM_OP_LW, 3, 4, 0x200);
  r3(LSM_OP_MAC, 0, 1, 2);
  r3(LSM_OP_ADD, 1, 1, R_COUNT);
  r3(LSM_OP_XOR, 2, 2, 3);
  i2(LSM_OP_SW, 1, 4, 0);
  i2(LSM_OP_SW, 2, 4, 0x100);
  i2(LSM_OP_SW, LSM_ACC_LO, 4, 0x200);
  i2(LSM_OP_SW, LSM_ACC_HI, 4, 0x300);
  i2(LSM_OP_ADDI, R_COUNT, R_COUNT, -1);
  branch(LSM_OP_BNE, R_COUNT, R_ZERO, loop);
  li(R_DATA, 0x9400);
  i2(LSM_OP_SW, LSM_ACC_LO, R_DATA, 0);
  i2(LSM_OP_SW, LSM_ACC_HI, R_DATA, 4);
  return finish();
}

/* Random programs. Registers r1, r2, r4, the accumulator and r16 up are written at random, and
   memory between 0x8100 and 0xBFFF through r7 = 0xA000, half the time in a pool of eight words
   so that stores and loads meet. Loops are not nested and have their own counter, branches go
   forward within their block, and the subroutine has no calls. */

#define RANDOM_BASE 0xA000u
#define RANDOM_LOW 0x8100u
#define RANDOM_HIGH 0xC000u
#define RANDOM_RESULTS 0xC000u
#define RANDOM_ERROR_WORD 0xFF00u
#define RANDOM_POOL 8

static struct {
  int dest[64];
  int dests;
  int pool[RANDOM_POOL];
  int options;
  int sub;
  int in_sub;
} gen;

static int any_reg(void)
{
  return pick(as.words);
}

static int dest_reg(void)
{
  return gen.dest[pick(gen.dests)];
}

static int mem_offset(int aligned)
{
  int offset;

  if (pick(2))
    offset = gen.pool[pick(RANDOM_POOL)];
  else
    offset = (int)RANDOM_LOW - (int)RANDOM_BASE + 4 * pick((int)(RANDOM_HIGH - RANDOM_LOW) / 4);
  if (!aligned) offset += pick(4);
  return offset;
}

static void tick(void)
{
  int i = 0;

  while (i < as.pendings) {
    if (--as.pending_left[i] == 0) {
      place(as.pending_label[i]);
      as.pendings--;
      as.pending_label[i] = as.pending_label[as.pendings];
      as.pending_left[i] = as.pending_left[as.pendings];
    } else {
      i++;
    }
  }
}

static void flush_pending(void)
{
  int i;

  for (i = 0; i < as.pendings; i++) place(as.pending_label[i]);
  as.pendings = 0;
}

static void forward_jump(void)
{
  int l;

  if (as.pendings >= MAX_PENDING) {
    emit(lsm_enc_r(LSM_OP_NOP, 0, 0, 0));
    return;
  }
  l = label();
  if (pick(5) == 0)
    jal(dest_reg(), l);
  else
    branch(LSM_OP_BEQ + pick(4), any_reg(), any_reg(), l);
  as.pending_label[as.pendings] = l;
  as.pending_left[as.pendings] = 1 + pick(4);
  as.pendings++;
}

static void device_item(void)
{
  switch (pick(10)) {
    case 0:
    case 1:
    case 2:
      i2(LSM_OP_LW, dest_reg(), R_DEV, 0);
      break;
    case 3:
      i2(LSM_OP_LBU, dest_reg(), R_DEV, pick(4));
      break;
    case 4:
      i2(LSM_OP_LW, dest_reg(), R_DEV, (int)(LSM_TRACE_ADDR - LSM_DEVICE_BASE));
      break;
    case 5:
      i2(LSM_OP_LW, dest_reg(), R_DEV, (int)(LSM_SLOW_ADDR - LSM_DEVICE_BASE));
      break;
    case 6:
      i2(LSM_OP_LW, dest_reg(), R_DEV, 0x40 + 4 * pick(48));
      break;
    case 7:
      i2(LSM_OP_SW, any_reg(), R_DEV, (int)(LSM_TRACE_ADDR - LSM_DEVICE_BASE));
      break;
    case 8:
      i2(LSM_OP_SW, any_reg(), R_DEV, pick(2) ? 0x40 + 4 * pick(48) : 0x10);
      break;
    default:
      i2(LSM_OP_SB, any_reg(), R_DEV, 0x40 + pick(192));
      break;
  }
}

static void trap_item(void)
{
  static const int illegal_ops[6] = {0x0C, 0x0D, 0x16, 0x1F, 0x30, 0x3E};
  int address;

  switch (pick(9)) {
    case 0:
      emit(lsm_enc_r(LSM_OP_TRAP, 0, 0, 0));
      break;
    case 1:
      emit(lsm_enc_r(illegal_ops[pick(6)], pick(64), pick(64), pick(64)));
      break;
    case 2:
      if (as.words < 64)
        r3(LSM_OP_XOR, as.words + pick(64 - as.words), any_reg(), any_reg());
      else
        emit(lsm_enc_r(0x0E, 0, 0, 0));
      break;
    case 3:
      i2(LSM_OP_LW, dest_reg(), R_DATA, mem_offset(1) + 1 + pick(3));
      break;
    case 4:
      i2(LSM_OP_SW, any_reg(), R_DATA, mem_offset(1) + 1 + pick(3));
      break;
    case 5:
      if (pick(2))
        i2(LSM_OP_LW, dest_reg(), R_DEV, (int)(LSM_ERROR_FIRST - LSM_DEVICE_BASE) + 4 * pick(8));
      else
        i2(LSM_OP_SW, any_reg(), R_DEV, (int)(LSM_ERROR_FIRST - LSM_DEVICE_BASE) + 4 * pick(8));
      break;
    case 6:
      address = dest_reg();
      emit(lsm_enc_j(LSM_OP_LUI, address, (int)(RANDOM_ERROR_WORD >> 12)));
      i2(pick(2) ? LSM_OP_LW : LSM_OP_SW, pick(2) ? dest_reg() : any_reg(), address,
         (int)(RANDOM_ERROR_WORD & 0xFFFu));
      break;
    case 7:
      address = dest_reg();
      emit(lsm_enc_j(LSM_OP_LUI, address, 0x20 + pick(0x100)));
      i2(pick(2) ? LSM_OP_LBU : LSM_OP_SB, pick(2) ? dest_reg() : any_reg(), address, pick(64));
      break;
    default:
      i2(LSM_OP_LBU, dest_reg(), R_DEV, (int)(LSM_ERROR_FIRST - LSM_DEVICE_BASE) + pick(32));
      break;
  }
}

static void random_item(void)
{
  static const int alu[9] = {LSM_OP_ADD, LSM_OP_SUB, LSM_OP_AND, LSM_OP_OR, LSM_OP_XOR,
                             LSM_OP_SLL, LSM_OP_SRL, LSM_OP_SLT, LSM_OP_MUL};
  int weight = pick(100);

  if (weight >= 80 && weight < 92 && !(gen.options & LSP_RANDOM_DEVICE)) weight = 0;
  if (weight >= 92 && !(gen.options & LSP_RANDOM_TRAPS)) weight = 1;

  if (weight < 22)
    r3(alu[pick(9)], dest_reg(), any_reg(), any_reg());
  else if (weight < 34)
    i2(LSM_OP_ADDI + pick(4), dest_reg(), any_reg(), (int)(rnd() & 0x3FFFu));
  else if (weight < 37)
    emit(lsm_enc_j(LSM_OP_LUI, dest_reg(), (int)(rnd() & 0xFFFFFu)));
  else if (weight < 44)
    r3(LSM_OP_MAC, 0, any_reg(), any_reg());
  else if (weight < 46)
    r3(LSM_OP_MACZ, 0, 0, 0);
  else if (weight < 53)
    i2(LSM_OP_LW, dest_reg(), R_DATA, mem_offset(1));
  else if (weight < 56)
    i2(LSM_OP_LBU, dest_reg(), R_DATA, mem_offset(0));
  else if (weight < 63)
    i2(LSM_OP_SW, any_reg(), R_DATA, mem_offset(1));
  else if (weight < 66)
    i2(LSM_OP_SB, any_reg(), R_DATA, mem_offset(0));
  else if (weight < 68)
    emit(lsm_enc_r(LSM_OP_FENCE, 0, 0, 0));
  else if (weight < 69)
    emit(lsm_enc_r(LSM_OP_IBAR, 0, 0, 0));
  else if (weight < 70)
    emit(lsm_enc_r(LSM_OP_NOP, 0, 0, 0));
  else if (weight < 77)
    forward_jump();
  else if (weight < 80 && !gen.in_sub)
    jal(R_LINK, gen.sub);
  else if (weight < 80)
    r3(LSM_OP_MAC, 0, any_reg(), any_reg());
  else if (weight < 92)
    device_item();
  else
    trap_item();
}

static void loop_block(void)
{
  int top;
  int body;
  int i;

  flush_pending();
  li(R_COUNT, (uint32_t)(2 + pick(5)));
  top = label();
  place(top);
  body = 3 + pick(8);
  for (i = 0; i < body; i++) {
    random_item();
    tick();
  }
  flush_pending();
  i2(LSM_OP_ADDI, R_COUNT, R_COUNT, -1);
  branch(LSM_OP_BNE, R_COUNT, R_ZERO, top);
}

int lsp_random(unsigned int seed, int words, unsigned int boot_addr, int length, int options)
{
  int rc;
  int start;
  int items;
  int i;

  if (length < 16 || length > 6000) return LSM_ERR_RANGE;
  rc = begin(seed, words, boot_addr, length + 320, CODE_LIMIT);
  if (rc != LSM_OK) return rc;
  memset(&gen, 0, sizeof(gen));
  gen.options = options;

  gen.dest[gen.dests++] = 1;
  gen.dest[gen.dests++] = 2;
  gen.dest[gen.dests++] = 4;
  gen.dest[gen.dests++] = LSM_ACC_LO;
  gen.dest[gen.dests++] = LSM_ACC_HI;
  for (i = 16; i < words; i++) gen.dest[gen.dests++] = i;
  for (i = 0; i < RANDOM_POOL; i++)
    gen.pool[i] = (int)RANDOM_LOW - (int)RANDOM_BASE +
                  4 * pick((int)(RANDOM_HIGH - RANDOM_LOW) / 4);

  fill_data(RANDOM_LOW, (int)(RANDOM_HIGH - RANDOM_LOW) / 4);
  if (options & LSP_RANDOM_TRAPS) {
    lsm_set_error_word(RANDOM_ERROR_WORD, 1);
    lsm_mem_write(RANDOM_ERROR_WORD, rnd());
  }

  /* Prologue */
  li(R_DEV, LSM_DEVICE_BASE);
  li(R_DATA, RANDOM_BASE);
  li2(1, rnd());
  li2(2, rnd());
  li2(4, rnd());
  if (options & LSP_RANDOM_IRQ) i2(LSM_OP_ORI, LSM_STATUS, LSM_STATUS, 1);
  gen.sub = label();

  /* Body */
  start = as.count;
  while (as.count - start < length && !as.error) {
    if (pick(8) == 0) {
      loop_block();
    } else {
      random_item();
      tick();
    }
  }
  flush_pending();

  /* Results */
  if (options & LSP_RANDOM_IRQ) i2(LSM_OP_ANDI, LSM_STATUS, LSM_STATUS, 0x3FFE);
  li(R_DATA, RANDOM_RESULTS);
  for (i = 0; i < words; i++)
    if (i != LSM_EPC && i != LSM_STATUS) i2(LSM_OP_SW, i, R_DATA, 4 * i);
  emit(lsm_enc_r(LSM_OP_HALT, 0, 0, 0));

  /* Subroutine */
  place(gen.sub);
  gen.in_sub = 1;
  items = 2 + pick(8);
  for (i = 0; i < items; i++) {
    random_item();
    tick();
  }
  flush_pending();
  i2(LSM_OP_JALR, R_LINK, R_LINK, 0);

  resolve();
  if (as.error) return as.error;
  return as.count;
}

/* Error words set by the last builder */

int lsp_error_count(void)
{
  int count = 0;
  unsigned int addr;

  for (addr = 0; addr < LSM_MEM_BYTES; addr += 4) count += lsm_error_word(addr) != 0;
  return count;
}

unsigned int lsp_error_at(int i)
{
  unsigned int addr;

  for (addr = 0; addr < LSM_MEM_BYTES; addr += 4)
    if (lsm_error_word(addr) && i-- == 0) return addr;
  return 0;
}
