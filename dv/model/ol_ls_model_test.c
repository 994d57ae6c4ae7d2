/* Lockstep reference model self-test, against hand-worked results and an independent kernel */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ol_ls_model.h"

#define R(op, a, b, c) lsm_enc_r(LSM_OP_##op, a, b, c)
#define I(op, a, b, imm) lsm_enc_i(LSM_OP_##op, a, b, imm)
#define J(op, a, imm) lsm_enc_j(LSM_OP_##op, a, imm)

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

static void load(int words, uint32_t boot, const uint32_t *code, int count)
{
  int i;

  expect("init", lsm_init(words, boot), LSM_OK);
  for (i = 0; i < count; i++) lsm_mem_write(boot + 4u * (uint32_t)i, code[i]);
}

static void step(const char *what)
{
  expect(what, lsm_step(), LSM_OK);
}

/* The record of the last instruction, with unused writes given as index and data 0 */
static void record(const char *what, uint32_t next_pc, int flags, int w0_index, uint32_t w0_data,
                   int w1_index, uint32_t w1_data, int cause)
{
  unsigned int pc;
  unsigned int next;
  unsigned int d0;
  unsigned int d1;
  int f;
  int v0;
  int i0;
  int v1;
  int i1;
  int got_cause;
  char label[160];

  got_cause = lsm_record(lsm_steps(), &pc, &next, &f, &v0, &i0, &d0, &v1, &i1, &d1);
  snprintf(label, sizeof(label), "%s cause", what);
  expect(label, got_cause, cause);
  snprintf(label, sizeof(label), "%s next_pc", what);
  expect(label, next, next_pc);
  snprintf(label, sizeof(label), "%s flags", what);
  expect(label, f, flags);
  snprintf(label, sizeof(label), "%s write0", what);
  expect(label, ((long long)v0 << 40) | ((long long)i0 << 32) | d0,
         w0_index < 0 ? 0 : ((1ll << 40) | ((long long)w0_index << 32) | w0_data));
  snprintf(label, sizeof(label), "%s write1", what);
  expect(label, ((long long)v1 << 40) | ((long long)i1 << 32) | d1,
         w1_index < 0 ? 0 : ((1ll << 40) | ((long long)w1_index << 32) | w1_data));
}

/* The data-port access of the last instruction; kind -1 for none */
static void access(const char *what, int kind, int device, uint32_t addr, int be, uint32_t data,
                   int err, int replayed)
{
  int k;
  int d;
  int b;
  int e;
  int r;
  unsigned int a;
  unsigned int x;
  int valid = lsm_access(lsm_steps(), &k, &d, &a, &b, &x, &e, &r);
  char label[160];

  snprintf(label, sizeof(label), "%s access valid", what);
  expect(label, valid, kind >= 0);
  if (kind < 0 || !valid) return;
  snprintf(label, sizeof(label), "%s access", what);
  expect(label, ((long long)k << 8) | (d << 4) | b, ((long long)kind << 8) | (device << 4) | be);
  snprintf(label, sizeof(label), "%s access addr", what);
  expect(label, a, addr);
  snprintf(label, sizeof(label), "%s access data", what);
  expect(label, x, data);
  snprintf(label, sizeof(label), "%s access err, replayed", what);
  expect(label, (e << 1) | r, (err << 1) | replayed);
}

static void test_alu(void)
{
  const uint32_t code[] = {
      I(ADDI, 1, 0, 5),       I(ADDI, 2, 0, 0x3FFD),  R(ADD, 3, 1, 2),     R(SUB, 4, 1, 2),
      R(AND, 5, 1, 2),        R(OR, 6, 1, 2),         R(XOR, 7, 1, 2),     R(SLL, 8, 1, 2),
      R(SRL, 9, 2, 1),        R(SLT, 10, 2, 1),       R(SLT, 11, 1, 2),    R(MUL, 3, 1, 2),
      I(ANDI, 4, 2, 0x3FFF),  I(ORI, 5, 0, 0x2000),   I(XORI, 6, 2, 0x3FFF), J(LUI, 7, 0xABCDE),
      I(ADDI, 8, 0, 0x2000),  R(NOP, 63, 63, 63),     R(ADD, 1, 1, 1),
  };
  const uint32_t boot = 0x400;

  load(16, boot, code, (int)(sizeof(code) / sizeof(code[0])));
  step("addi");
  record("addi", boot + 4, 0, 1, 5, -1, 0, 0);
  access("addi", -1, 0, 0, 0, 0, 0, 0);
  step("addi negative");
  record("addi negative", boot + 8, 0, 2, 0xFFFFFFFDu, -1, 0, 0);
  step("add");
  record("add", boot + 12, 0, 3, 2, -1, 0, 0);
  step("sub");
  record("sub", boot + 16, 0, 4, 8, -1, 0, 0);
  step("and");
  record("and", boot + 20, 0, 5, 5, -1, 0, 0);
  step("or");
  record("or", boot + 24, 0, 6, 0xFFFFFFFDu, -1, 0, 0);
  step("xor");
  record("xor", boot + 28, 0, 7, 0xFFFFFFF8u, -1, 0, 0);
  step("sll");
  record("sll by 29", boot + 32, 0, 8, 0xA0000000u, -1, 0, 0);
  step("srl");
  record("srl by 5, logical", boot + 36, 0, 9, 0x07FFFFFFu, -1, 0, 0);
  step("slt");
  record("slt -3 < 5", boot + 40, 0, 10, 1, -1, 0, 0);
  step("slt");
  record("slt 5 < -3", boot + 44, 0, 11, 0, -1, 0, 0);
  step("mul");
  record("mul 5 * -3", boot + 48, 0, 3, 0xFFFFFFF1u, -1, 0, 0);
  step("andi");
  record("andi zero-extends", boot + 52, 0, 4, 0x3FFD, -1, 0, 0);
  step("ori");
  record("ori zero-extends", boot + 56, 0, 5, 0x2000, -1, 0, 0);
  step("xori");
  record("xori", boot + 60, 0, 6, 0xFFFFC002u, -1, 0, 0);
  step("lui");
  record("lui", boot + 64, 0, 7, 0xABCDE000u, -1, 0, 0);
  step("addi");
  record("addi sign-extends 0x2000", boot + 68, 0, 8, 0xFFFFE000u, -1, 0, 0);
  step("nop");
  record("nop with unused fields at 63", boot + 72, 0, -1, 0, -1, 0, 0);
  step("add");
  record("add to itself", boot + 76, 0, 1, 10, -1, 0, 0);
  expect("register 2 after", lsm_reg(2), 0xFFFFFFFDu);
  expect("register 0 stays", lsm_reg(0), 0);
  expect("pc after", lsm_pc(), boot + 76);
  expect("steps", lsm_steps(), 19);
}

static void test_mac(void)
{
  const uint32_t code[] = {
      I(ADDI, 1, 0, 0x3FFE), J(LUI, 2, 0x40000), R(MAC, 0, 1, 2), R(MAC, 0, 2, 1),
      R(MAC, 63, 2, 2),      R(MACZ, 0, 0, 0),   I(ADDI, 12, 0, -1), I(ADDI, 3, 0, 1),
      R(MAC, 0, 3, 3),       R(MAC, 0, 3, 1),    R(MAC, 0, 1, 1),  R(MAC, 0, 12, 13),
  };

  load(16, 0, code, (int)(sizeof(code) / sizeof(code[0])));
  step("setup");
  step("setup");
  step("mac");
  record("mac -2 * 2^30", 12, 0, 12, 0x80000000u, 13, 0xFFFFFFFFu, 0);
  step("mac");
  record("mac -2^31 more", 16, 0, 12, 0, 13, 0xFFFFFFFFu, 0);
  step("mac");
  record("mac 2^60, a ignored", 20, 0, 12, 0, 13, 0x0FFFFFFFu, 0);
  step("macz");
  record("macz", 24, 0, 12, 0, 13, 0, 0);
  step("setup");
  step("setup");
  step("mac");
  record("mac carry into ACC_HI", 36, 0, 12, 0, 13, 1, 0);
  step("mac");
  record("mac 1 * -2 borrows from ACC_HI", 40, 0, 12, 0xFFFFFFFEu, 13, 0, 0);
  step("mac");
  record("mac -2 * -2", 44, 0, 12, 2, 13, 1, 0);
  step("mac");
  record("mac of the accumulator words", 48, 0, 12, 4, 13, 1, 0);
}

static void test_memory(void)
{
  const uint32_t code[] = {
      J(LUI, 7, 0x8),        I(LW, 1, 7, 0x100),   I(LBU, 2, 7, 0x101),  I(LBU, 3, 7, 0x103),
      I(ADDI, 4, 0, 0xAB),   I(SB, 4, 7, 0x102),   I(LW, 5, 7, 0x100),   I(SW, 1, 7, 0x104),
      I(LW, 6, 7, 0x104),    I(SB, 4, 7, -1),      I(LBU, 8, 7, -1),     I(LW, 9, 7, -4),
  };

  load(32, 0x1000, code, (int)(sizeof(code) / sizeof(code[0])));
  lsm_mem_write(0x8100, 0x11223344u);
  lsm_mem_write(0x7FFC, 0xCAFEF00Du);
  step("lui");
  step("lw");
  record("lw", 0x1008, LSM_FLAG_LOAD, 1, 0x11223344u, -1, 0, 0);
  access("lw", LSM_KIND_LOAD, 0, 0x8100, 0xF, 0x11223344u, 0, 0);
  step("lbu");
  record("lbu byte 1", 0x100C, LSM_FLAG_LOAD, 2, 0x33, -1, 0, 0);
  access("lbu byte 1", LSM_KIND_LOAD, 0, 0x8100, 0x2, 0x11223344u, 0, 0);
  step("lbu");
  record("lbu byte 3", 0x1010, LSM_FLAG_LOAD, 3, 0x11, -1, 0, 0);
  step("addi");
  step("sb");
  record("sb", 0x1018, LSM_FLAG_STORE, -1, 0, -1, 0, 0);
  access("sb lane 2", LSM_KIND_STORE, 0, 0x8100, 0x4, 0xABABABABu, 0, 0);
  expect("sb merged", lsm_mem_read(0x8100), 0x11AB3344u);
  step("lw");
  record("lw after sb", 0x101C, LSM_FLAG_LOAD, 5, 0x11AB3344u, -1, 0, 0);
  step("sw");
  access("sw", LSM_KIND_STORE, 0, 0x8104, 0xF, 0x11223344u, 0, 0);
  step("lw");
  record("lw after sw", 0x1024, LSM_FLAG_LOAD, 6, 0x11223344u, -1, 0, 0);
  step("sb negative offset");
  access("sb at 0x7FFF", LSM_KIND_STORE, 0, 0x7FFC, 0x8, 0xABABABABu, 0, 0);
  expect("sb byte 3", lsm_mem_read(0x7FFC), 0xABFEF00Du);
  step("lbu negative offset");
  record("lbu at 0x7FFF", 0x102C, LSM_FLAG_LOAD, 8, 0xAB, -1, 0, 0);
  step("lw negative offset");
  record("lw at 0x7FFC", 0x1030, LSM_FLAG_LOAD, 9, 0xABFEF00Du, -1, 0, 0);
  expect("stores up to 12", lsm_stores_upto(12), 3);
  expect("stores up to 5", lsm_stores_upto(5), 0);
  expect("stores up to 6", lsm_stores_upto(6), 1);
  expect("devices", lsm_devices_upto(12), 0);
}

static void test_branches(void)
{
  const uint32_t code[] = {
      I(ADDI, 1, 0, -1),  /* 0x00 */
      I(ADDI, 2, 0, 1),   /* 0x04 */
      I(BEQ, 1, 2, 10),   /* 0x08 not taken */
      I(BNE, 1, 2, 2),    /* 0x0C taken to 0x14 */
      R(HALT, 0, 0, 0),   /* 0x10 */
      I(BLT, 1, 2, 2),    /* 0x14 taken: -1 < 1, to 0x1C */
      R(HALT, 0, 0, 0),   /* 0x18 */
      I(BGE, 1, 2, 5),    /* 0x1C not taken */
      I(BGE, 2, 2, 2),    /* 0x20 taken, equal, to 0x28 */
      R(HALT, 0, 0, 0),   /* 0x24 */
      I(BLT, 2, 1, 5),    /* 0x28 not taken */
      J(JAL, 3, 3),       /* 0x2C to 0x38, r3 = 0x30 */
      R(HALT, 0, 0, 0),   /* 0x30 */
      R(HALT, 0, 0, 0),   /* 0x34 */
      I(BEQ, 0, 0, 0x3FFF), /* 0x38 back to 0x34?  no: taken to 0x34 */
  };

  load(16, 0, code, (int)(sizeof(code) / sizeof(code[0])));
  step("addi");
  step("addi");
  step("beq");
  record("beq not taken", 0x0C, 0, -1, 0, -1, 0, 0);
  step("bne");
  record("bne taken", 0x14, 0, -1, 0, -1, 0, 0);
  step("blt");
  record("blt signed taken", 0x1C, 0, -1, 0, -1, 0, 0);
  step("bge");
  record("bge not taken", 0x20, 0, -1, 0, -1, 0, 0);
  step("bge");
  record("bge equal taken", 0x28, 0, -1, 0, -1, 0, 0);
  step("blt");
  record("blt 1 < -1 not taken", 0x2C, 0, -1, 0, -1, 0, 0);
  step("jal");
  record("jal", 0x38, 0, 3, 0x30, -1, 0, 0);
  step("beq back");
  record("beq backward", 0x34, 0, -1, 0, -1, 0, 0);
  step("halt");
  record("halt", 0x34, 0, -1, 0, -1, 0, 0);
  expect("halted", lsm_halted(), 1);
  expect("step after halt", lsm_step(), LSM_ERR_HALTED);
  expect("pc after halt", lsm_pc(), 0x34);

  {
    const uint32_t jumps[] = {
        I(ADDI, 4, 0, 0x43),  /* 0x200 */
        I(JALR, 4, 4, 0x10),  /* 0x204 to (0x43 + 0x10) & ~3 = 0x50, r4 = 0x208 */
    };
    load(16, 0x200, jumps, 2);
    lsm_mem_write(0x50, J(JAL, 5, 0xFFFFF));
    lsm_mem_write(0x4C, R(FENCE, 0, 0, 0));
    lsm_mem_write(0x48, R(IBAR, 0, 0, 0));
    lsm_mem_write(0x44, J(JAL, 1, 0x80000));
    step("addi");
    step("jalr");
    record("jalr uses r[b] before its write", 0x50, 0, 4, 0x208, -1, 0, 0);
    step("jal back");
    record("jal -1", 0x4C, 0, 5, 0x54, -1, 0, 0);
    step("fence");
    access("fence", LSM_KIND_FENCE, 0, 0, 0, 0, 0, 0);
    record("fence", 0x50, 0, -1, 0, -1, 0, 0);
  }
  {
    const uint32_t code2[] = {R(IBAR, 0, 0, 0), J(JAL, 1, 0x80000)};
    load(16, 0x2000, code2, 2);
    step("ibar");
    record("ibar", 0x2004, 0, -1, 0, -1, 0, 0);
    access("ibar", LSM_KIND_FENCE, 0, 0, 0, 0, 0, 0);
    step("jal most negative");
    record("jal -2^19 wraps", 0x2004u - 0x200000u, 0, 1, 0x2008, -1, 0, 0);
  }
}

static void test_traps(void)
{
  const uint32_t code[] = {
      R(TRAP, 0, 0, 0),      /* 0x1000 */
      lsm_enc_r(0x0C, 0, 0, 0), /* 0x1004 illegal opcode */
      R(ADD, 16, 1, 1),      /* 0x1008 illegal at W = 16 */
      R(MAC, 40, 1, 1),      /* 0x100C legal, a unused */
      I(ADDI, 1, 0, 0x101),  /* 0x1010 */
      R(OR, 15, 15, 1),      /* 0x1014 STATUS = IE plus bit 8 */
      I(LW, 2, 0, 2),        /* 0x1018 misaligned */
      I(SW, 2, 0, 0x3FFF),   /* 0x101C misaligned */
      I(SB, 1, 0, 0x3FFF),   /* 0x1020 to 0xFFFFFFFF: device, traced */
      R(ERET, 0, 0, 0),      /* 0x1024 */
  };

  load(16, 0x1000, code, (int)(sizeof(code) / sizeof(code[0])));
  lsm_mem_write(0x100, R(HALT, 0, 0, 0));
  step("trap");
  record("trap cause 6", 0x100, 0, LSM_EPC, 0x1004, LSM_STATUS, 0x60, LSM_CAUSE_TRAP);
  lsm_rewind(0);
  lsm_mem_write(0x1000, R(NOP, 0, 0, 0));
  step("nop");
  step("illegal");
  record("illegal opcode", 0x100, 0, LSM_EPC, 0x1004, LSM_STATUS, 0x40, LSM_CAUSE_ILLEGAL);
  lsm_rewind(1);
  lsm_mem_write(0x1004, R(NOP, 0, 0, 0));
  step("nop");
  step("illegal field");
  record("field at W", 0x100, 0, LSM_EPC, 0x1008, LSM_STATUS, 0x40, LSM_CAUSE_ILLEGAL);
  lsm_rewind(2);
  lsm_mem_write(0x1008, R(NOP, 0, 0, 0));
  step("nop");
  step("mac a unused");
  record("mac with a above W", 0x1010, 0, 12, 0, 13, 0, 0);
  step("addi");
  step("or status");
  record("status written by or", 0x1018, 0, LSM_STATUS, 0x101, -1, 0, 0);
  step("lw misaligned");
  record("lw misaligned", 0x100, 0, LSM_EPC, 0x1018, LSM_STATUS, 0x150, LSM_CAUSE_ALIGN);
  access("lw misaligned issues nothing", -1, 0, 0, 0, 0, 0, 0);
  expect("interrupt with IE clear", lsm_interrupt(), LSM_ERR_IE);
  lsm_rewind(6);
  lsm_mem_write(0x1018, R(NOP, 0, 0, 0));
  step("nop");
  step("sw misaligned");
  record("sw misaligned", 0x100, 0, LSM_EPC, 0x101C, LSM_STATUS, 0x150, LSM_CAUSE_ALIGN);
  access("sw misaligned issues nothing", -1, 0, 0, 0, 0, 0, 0);
  expect("no store counted", lsm_stores_upto(8), 0);
  lsm_rewind(7);
  expect("interrupt with IE set", lsm_interrupt(), LSM_OK);
  record("interrupt", 0x100, 0, LSM_EPC, 0x101C, LSM_STATUS, 0x110, LSM_CAUSE_IRQ);
  step("halt in handler");
  lsm_rewind(7);
  lsm_mem_write(0x101C, R(NOP, 0, 0, 0));
  step("nop");
  step("sb to the top of the device region");
  record("sb device", 0x1024, LSM_FLAG_STORE | LSM_FLAG_DEVICE, -1, 0, -1, 0, 0);
  access("sb device", LSM_KIND_STORE, 1, 0xFFFFFFFCu, 0x8, 0x01010101u, 0, 0);
  expect("sb device traced", lsm_trace_count(), 1);
  step("eret");
  record("eret to an EPC of zero", 0x0, 0, LSM_STATUS, 0x101, -1, 0, 0);
  step("fetch at 0");
  record("eret to EPC 0", 0x4, 0, -1, 0, -1, 0, 0);

  /* Fetch errors */
  {
    const uint32_t code2[] = {J(LUI, 6, 0x80000), I(ORI, 6, 6, 0x100), I(JALR, 3, 6, 0)};
    load(16, 0x200, code2, 3);
    step("lui");
    step("ori");
    step("jalr");
    record("jalr into the device region", 0x80000100u, 0, 3, 0x20C, -1, 0, 0);
    step("fetch error");
    record("fetch error device", 0x100, 0, LSM_EPC, 0x80000100u, LSM_STATUS, 0x30,
           LSM_CAUSE_FETCH);
    access("fetch error issues nothing", -1, 0, 0, 0, 0, 0, 0);
    expect("no device access", lsm_dev_count(), 0);
  }
  {
    const uint32_t code3[] = {J(LUI, 6, 0x10), I(JALR, 0, 6, 0)};
    load(16, 0x200, code3, 2);
    step("lui");
    step("jalr");
    step("fetch error hole");
    record("fetch error at 0x1_0000", 0x100, 0, LSM_EPC, 0x10000, LSM_STATUS, 0x30,
           LSM_CAUSE_FETCH);
    load(16, 0x300, code3, 0);
    lsm_set_error_word(0x300, 1);
    step("fetch error word");
    record("fetch of an error word", 0x100, 0, LSM_EPC, 0x300, LSM_STATUS, 0x30, LSM_CAUSE_FETCH);
  }

  /* Load errors, with stores after them */
  {
    const uint32_t code4[] = {
        J(LUI, 7, 0x8),       I(LW, 1, 7, 0x200),    I(SW, 7, 7, 0x204),
        J(LUI, 6, 0x80000),   I(LBU, 1, 6, 0x23),    I(SW, 7, 7, 0x208),
        I(SW, 7, 6, 0x3C),    I(SB, 7, 7, 0x201),    J(LUI, 5, 0x20),
        I(LW, 1, 5, 0),       I(SW, 7, 5, 4),
    };
    load(16, 0x400, code4, (int)(sizeof(code4) / sizeof(code4[0])));
    lsm_mem_write(0x100, I(ADDI, 14, 14, 4));
    lsm_mem_write(0x104, R(ERET, 0, 0, 0));
    lsm_set_error_word(0x8200, 1);
    lsm_mem_write(0x8200, 0x12345678u);
    step("lui");
    step("lw error word");
    record("load error memory", 0x100, LSM_FLAG_LOAD, LSM_EPC, 0x404, LSM_STATUS, 0x20,
           LSM_CAUSE_LOAD);
    access("load error memory", LSM_KIND_LOAD, 0, 0x8200, 0xF, 0, 1, 0);
    step("skip");
    step("eret");
    record("eret after skip", 0x408, 0, LSM_STATUS, 0x21, -1, 0, 0);
    step("sw after load error");
    record("store after load error", 0x40C, LSM_FLAG_STORE, -1, 0, -1, 0, 0);
    step("lui");
    step("lbu error target");
    record("device load error", 0x100, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, LSM_EPC, 0x410,
           LSM_STATUS, 0x20, LSM_CAUSE_LOAD);
    access("device load error", LSM_KIND_LOAD, 1, 0x80000020u, 0x8, 0, 1, 0);
    step("skip");
    step("eret");
    step("sw");
    step("sw error target");
    record("store error target", 0x41C, LSM_FLAG_STORE | LSM_FLAG_DEVICE, -1, 0, -1, 0, 0);
    access("store error target", LSM_KIND_STORE, 1, 0x8000003Cu, 0xF, 0x8000, 1, 0);
    step("sb error word");
    access("store error word", LSM_KIND_STORE, 0, 0x8200, 0x2, 0, 1, 0);
    expect("error word not written", lsm_mem_read(0x8200), 0x12345678u);
    step("lui");
    step("lw hole");
    record("load error hole", 0x100, LSM_FLAG_LOAD, LSM_EPC, 0x424, LSM_STATUS, 0x20,
           LSM_CAUSE_LOAD);
    step("skip");
    step("eret");
    step("sw hole");
    access("store to the hole", LSM_KIND_STORE, 0, 0x20004u, 0xF, 0x8000, 1, 0);
    {
      unsigned int last;
      expect("bus errors", lsm_bus_errors(&last), 3);
      expect("last bus error address", last, 0x20004u);
    }
    expect("device log", lsm_dev_count(), 2);
    expect("error target not traced", lsm_trace_count(), 0);
    expect("stores", lsm_stores_upto(lsm_steps()), 5);
    expect("device accesses", lsm_devices_upto(lsm_steps()), 2);
  }
}

static void test_devices(void)
{
  const uint32_t code[] = {
      J(LUI, 6, 0x80000),  I(LW, 1, 6, 0),       I(LW, 2, 6, 0),     I(LW, 3, 6, 0),
      I(LBU, 4, 6, 1),     I(SW, 4, 6, 4),       I(LW, 5, 6, 4),     I(LW, 7, 6, 0x10),
      I(LW, 7, 6, 0x10),   I(LW, 8, 6, 8),       I(ADDI, 9, 0, 1),   I(SB, 9, 6, 0xC),
      I(LW, 8, 6, 8),      I(LW, 10, 6, 0xC),    I(LW, 11, 6, 0x44), I(SW, 11, 6, 0x10),
  };
  int write;
  int be;
  int err;
  unsigned int addr;
  unsigned int data;

  load(16, 0, code, (int)(sizeof(code) / sizeof(code[0])));
  lsm_raise_irq(0x5);
  step("lui");
  step("fifo 0");
  record("fifo pop 0", 8, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 1, 0x5A5A0000u, -1, 0, 0);
  access("fifo pop 0", LSM_KIND_LOAD, 1, 0x80000000u, 0xF, 0x5A5A0000u, 0, 0);
  step("fifo 1");
  record("fifo pop 1", 12, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 2, 0xC46D79B9u, -1, 0, 0);
  step("fifo 2");
  record("fifo pop 2", 16, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 3, 0x6634F372u, -1, 0, 0);
  step("fifo 3 byte");
  record("fifo pop 3, byte 1", 20, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 4, 0x6D, -1, 0, 0);
  access("fifo pop 3", LSM_KIND_LOAD, 1, 0x80000000u, 0x2, 0x80FC6D2Bu, 0, 0);
  expect("fifo value 3", lsm_fifo_value(3), 0x80FC6D2Bu);
  step("trace write");
  record("device store", 24, LSM_FLAG_STORE | LSM_FLAG_DEVICE, -1, 0, -1, 0, 0);
  step("trace read");
  record("trace count", 28, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 5, 1, -1, 0, 0);
  step("slow 0");
  record("slow read 0", 32, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 7, 0, -1, 0, 0);
  step("slow 1");
  record("slow read 1", 36, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 7, 1, -1, 0, 0);
  step("irq status");
  record("irq status", 40, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 8, 5, -1, 0, 0);
  step("addi");
  step("irq clear by byte");
  access("irq clear", LSM_KIND_STORE, 1, 0x8000000Cu, 0x1, 0x01010101u, 0, 0);
  expect("irq lines after clear", lsm_irq_lines(), 4);
  step("irq status");
  record("irq status after clear", 52, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 8, 4, -1, 0, 0);
  step("irq clear read");
  record("irq clear reads zero", 56, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 10, 0, -1, 0, 0);
  step("other device");
  record("other device reads zero", 60, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 11, 0, -1, 0, 0);
  step("slow write");
  expect("fifo pops", lsm_fifo_pops(), 4);
  expect("slow reads", lsm_slow_reads(), 2);
  expect("trace count", lsm_trace_count(), 3);
  expect("device log", lsm_dev_count(), 14);
  expect("devices up to 16", lsm_devices_upto(16), 14);
  expect("stores up to 16", lsm_stores_upto(16), 3);
  lsm_trace_at(1, &addr, &be, &data);
  expect("trace 1 address", addr, 0x8000000Cu);
  expect("trace 1 byte enables", be, 0x1);
  expect("trace 1 data", data, 0x01010101u);
  lsm_dev_at(13, &write, &addr, &be, &data, &err);
  expect("device log 13", ((long long)write << 40) | ((long long)addr << 4) | be,
         (1ll << 40) | (0x80000010ll << 4) | 0xF);
  lsm_dev_at(4, &write, &addr, &be, &data, &err);
  expect("device log 4 trace write", ((long long)write << 32) | data, (1ll << 32) | 0x6D);
  lsm_dev_at(5, &write, &addr, &be, &data, &err);
  expect("device log 5 trace count read", ((long long)write << 32) | data, 1);
}

static void test_rewind(void)
{
  const uint32_t code[] = {
      J(LUI, 6, 0x80000), I(LW, 1, 6, 0),   I(LW, 2, 6, 0),  J(LUI, 7, 0x8),
      I(SW, 2, 7, 0x100), I(SW, 2, 6, 0xC), I(LW, 3, 6, 0x10), I(ADDI, 4, 0, 1),
      R(HALT, 0, 0, 0),
  };
  int kind;
  int device;
  int be;
  int err;
  int replayed;
  unsigned int addr;
  unsigned int data;
  int n;

  load(32, 0, code, (int)(sizeof(code) / sizeof(code[0])));
  lsm_raise_irq(0xF0);
  expect("run", lsm_run(100), 9);
  expect("fifo pops", lsm_fifo_pops(), 2);
  expect("memory", lsm_mem_read(0x8100), 0xC46D79B9u);
  expect("irq cleared", lsm_irq_lines(), 0xF0u & ~0xC46D79B9u);
  expect("state query before", lsm_state_at(3, 2), 0xC46D79B9u);

  /* Back to just before the second FIFO read, which the SoC has seen */
  expect("rewind", lsm_rewind(2), LSM_OK);
  expect("pc after rewind", lsm_pc(), 8);
  expect("r2 undone", lsm_reg(2), 0);
  expect("r1 kept", lsm_reg(1), 0x5A5A0000u);
  expect("store undone", lsm_mem_read(0x8100), 0);
  expect("irq clear undone", lsm_irq_lines(), 0xF0);
  expect("read kept at the SoC", lsm_fifo_pops(), 2);
  expect("device log keeps the read", lsm_dev_count(), 2);
  expect("trace undone", lsm_trace_count(), 0);
  expect("slow read undone", lsm_slow_reads(), 0);
  expect("not halted", lsm_halted(), 0);
  step("replayed read");
  record("replayed read", 12, LSM_FLAG_LOAD | LSM_FLAG_DEVICE, 2, 0xC46D79B9u, -1, 0, 0);
  access("replayed read", LSM_KIND_LOAD, 1, 0x80000000u, 0xF, 0xC46D79B9u, 0, 1);
  expect("no second pop", lsm_fifo_pops(), 2);
  expect("no second log entry", lsm_dev_count(), 2);

  /* Back past both reads: the first one stays seen, the second is undone */
  expect("rewind to 1", lsm_rewind(1), LSM_OK);
  expect("pops after rewind to 1", lsm_fifo_pops(), 1);
  step("replay first");
  access("first read replayed", LSM_KIND_LOAD, 1, 0x80000000u, 0xF, 0x5A5A0000u, 0, 1);
  step("second read again");
  access("second read popped again", LSM_KIND_LOAD, 1, 0x80000000u, 0xF, 0xC46D79B9u, 0, 0);
  expect("pops", lsm_fifo_pops(), 2);

  /* A rewind with nothing after it leaves a pending replay alone */
  expect("rewind to 2", lsm_rewind(2), LSM_OK);
  expect("rewind to 2 again", lsm_rewind(2), LSM_OK);
  step("replayed after two rewinds");
  lsm_access(3, &kind, &device, &addr, &be, &data, &err, &replayed);
  expect("replayed after two rewinds", replayed, 1);
  expect("run to the end", lsm_run(100), 6);
  expect("same memory", lsm_mem_read(0x8100), 0xC46D79B9u);
  expect("same pops", lsm_fifo_pops(), 2);
  expect("device log length", lsm_dev_count(), 4);

  /* State queries */
  lsm_query_clear();
  for (n = 0; n < 32; n++) lsm_query_set(n, lsm_state_at(5, n));
  expect("query incomplete", lsm_query_match(0), LSM_ERR_QUERY);
  lsm_query_set(LSM_PC_INDEX, lsm_state_at(5, LSM_PC_INDEX));
  expect("query pc", lsm_state_at(5, LSM_PC_INDEX), 0x14);
  expect("query matches 5", lsm_query_match(0), 5);
  expect("query from 6", lsm_query_match(6), LSM_NO_MATCH);
  lsm_query_set(31, 1);
  expect("query off by a word", lsm_query_match(0), LSM_NO_MATCH);
  expect("first difference", lsm_query_first_diff(5), 31);
  lsm_query_set(31, 0);
  lsm_query_set(LSM_PC_INDEX, 0x18);
  expect("first difference pc", lsm_query_first_diff(5), LSM_PC_INDEX);
  expect("stores up to 5", lsm_stores_upto(5), 1);
  expect("stores up to 4", lsm_stores_upto(4), 0);
  expect("devices up to 5", lsm_devices_upto(5), 2);
  expect("devices up to 6", lsm_devices_upto(6), 3);
  expect("bad rewind", lsm_rewind(10), LSM_ERR_RANGE);
}

/* A loop summing 10 down to 1, stored as a word and as a byte */
static void test_program(void)
{
  const uint32_t code[] = {
      I(ADDI, 1, 0, 10), I(ADDI, 2, 0, 0),   R(ADD, 2, 2, 1),     I(ADDI, 1, 1, -1),
      I(BNE, 1, 0, -2),  J(LUI, 3, 0x8),     I(SW, 2, 3, 0x100),  I(SB, 2, 3, 0x107),
      R(HALT, 0, 0, 0),
  };
  int n;

  load(64, 0x600, code, (int)(sizeof(code) / sizeof(code[0])));
  expect("steps", lsm_run(1000), 36);
  expect("sum", lsm_reg(2), 55);
  expect("counter", lsm_reg(1), 0);
  expect("base", lsm_reg(3), 0x8000);
  expect("word", lsm_mem_read(0x8100), 55);
  expect("byte", lsm_mem_read(0x8104), 0x37000000u);
  expect("pc", lsm_pc(), 0x620);
  expect("halted", lsm_halted(), 1);
  expect("stores", lsm_stores_upto(36), 2);

  /* Every state after n is found again at n, over a snapshot boundary too */
  for (n = 0; n <= 36; n++) {
    int i;
    lsm_query_clear();
    for (i = 0; i < 64; i++) lsm_query_set(i, lsm_state_at(n, i));
    lsm_query_set(LSM_PC_INDEX, lsm_state_at(n, LSM_PC_INDEX));
    /* HALT leaves the state of the instruction before it */
    expect("query of every n", lsm_query_match(0), n == 36 ? 35 : n);
  }
  expect("query of HALT from 36", lsm_query_match(36), 36);
}

/* The radar kernel against its own arithmetic, computed here from the input image */
static void test_radar(int words, uint32_t boot, unsigned int seed)
{
  int32_t expected_lo[32][4];
  int count = 0;
  uint64_t dot = 0;
  int i;
  char label[96];

  expect("radar build", lsp_radar(seed, words, boot) > 0, 1);
  for (i = 0; i < 32; i++) {
    uint32_t base = LSP_DATA_BASE + 8u * (uint32_t)i;
    int32_t xr = (int32_t)lsm_mem_read(base);
    int32_t xi = (int32_t)lsm_mem_read(base + 4);
    int32_t yr = (int32_t)lsm_mem_read(base + 0x100);
    int32_t yi = (int32_t)lsm_mem_read(base + 0x104);
    int32_t wr = (int32_t)lsm_mem_read(base + 0x200);
    int32_t wi = (int32_t)lsm_mem_read(base + 0x204);
    int32_t tr = wr * yr - wi * yi;
    int32_t ti = wr * yi + wi * yr;
    if (xr == 0 && yr == 0 && wr == 0) break;
    expected_lo[i][0] = xr + tr;
    expected_lo[i][1] = xi + ti;
    expected_lo[i][2] = xr - tr;
    expected_lo[i][3] = xi - ti;
    count++;
  }
  for (i = 0; i < 32; i++)
    dot += (uint64_t)((int64_t)(int32_t)lsm_mem_read(0x9000u + 4u * (uint32_t)i) *
                      (int64_t)(int32_t)lsm_mem_read(0x9200u + 4u * (uint32_t)i));

  expect("radar runs to HALT", lsm_run(100000) > 0 && lsm_halted(), 1);
  for (i = 0; i < count; i++) {
    uint32_t base = LSP_DATA_BASE + 8u * (uint32_t)i;
    snprintf(label, sizeof(label), "radar W=%d seed %u butterfly %d", words, seed, i);
    expect(label,
           lsm_mem_read(base + 0x300) == (uint32_t)expected_lo[i][0] &&
               lsm_mem_read(base + 0x304) == (uint32_t)expected_lo[i][1] &&
               lsm_mem_read(base + 0x400) == (uint32_t)expected_lo[i][2] &&
               lsm_mem_read(base + 0x404) == (uint32_t)expected_lo[i][3],
           1);
  }
  snprintf(label, sizeof(label), "radar W=%d seed %u dot product", words, seed);
  expect(label, (long long)(((uint64_t)lsm_mem_read(0x9404) << 32) | lsm_mem_read(0x9400)),
         (long long)dot);
}

/* Every builder terminates in HALT at each W and a few boot addresses, and traps only where
   the program means to */
static void test_builders(void)
{
  static const int word_counts[3] = {16, 32, 64};
  static const uint32_t boots[4] = {0x0, 0x200, 0x1000, 0x7FF0};
  int w;
  int b;
  unsigned int seed;
  char label[128];

  for (w = 0; w < 3; w++) {
    for (b = 0; b < 4; b++) {
      for (seed = 1; seed <= 3; seed++) {
        int words = word_counts[w];
        uint32_t boot = boots[b];
        int which;
        for (which = 0; which < 14; which++) {
          int rc;
          int steps;
          int traps = 0;
          int n;
          switch (which) {
            case 0: rc = lsp_radar(seed, words, boot); break;
            case 1: rc = lsp_polling(seed, words, boot); break;
            case 2: rc = lsp_interrupt(seed, words, boot); break;
            case 3: rc = lsp_store_load(seed, words, boot); break;
            case 4: rc = lsp_store_burst(seed, words, boot); break;
            case 5: rc = lsp_load_burst(seed, words, boot); break;
            case 6: rc = lsp_fence(seed, words, boot); break;
            case 7: rc = lsp_code_write(seed, words, boot); break;
            case 8: rc = lsp_fetch_error(seed, words, boot); break;
            case 9: rc = lsp_load_error(seed, words, boot); break;
            case 10: rc = lsp_traps(seed, words, boot); break;
            case 11: rc = lsp_long_loop(seed, words, boot, 500); break;
            case 12: rc = lsp_random(seed, words, boot, 400, LSP_RANDOM_DEVICE); break;
            default:
              rc = lsp_random(seed, words, boot, 800,
                              LSP_RANDOM_DEVICE | LSP_RANDOM_TRAPS | LSP_RANDOM_IRQ);
              break;
          }
          snprintf(label, sizeof(label), "builder %d W=%d boot 0x%x seed %u", which, words,
                   boot, seed);
          expect(label, rc > 0, 1);
          if (rc <= 0) continue;
          steps = lsm_run(1000000);
          expect(label, steps > 0 && lsm_halted(), 1);
          for (n = 1; n <= lsm_steps(); n++) {
            unsigned int pc;
            unsigned int next;
            unsigned int d0;
            unsigned int d1;
            int f;
            int v0;
            int i0;
            int v1;
            int i1;
            if (lsm_record(n, &pc, &next, &f, &v0, &i0, &d0, &v1, &i1, &d1) > 0) traps++;
          }
          if (which == 7) {
            snprintf(label, sizeof(label), "code write results W=%d seed %u", words, seed);
            expect(label, lsm_mem_read(0x9100) != 0 && lsm_mem_read(0x9108) != 0, 1);
          }
          if (which == 8) {
            snprintf(label, sizeof(label), "fetch errors W=%d seed %u", words, seed);
            expect(label, traps, 5);
          }
          if (which == 9) {
            unsigned int last;
            snprintf(label, sizeof(label), "load errors W=%d seed %u", words, seed);
            expect(label, traps, 5);
            expect(label, lsm_bus_errors(&last), 3);
          }
          if (which == 10) {
            snprintf(label, sizeof(label), "synchronous traps W=%d seed %u", words, seed);
            expect(label, traps, words < 64 ? 3 * 8 : 3 * 6);
          }
          if (which != 8 && which != 9 && which != 10 && which != 13) {
            snprintf(label, sizeof(label), "no trap in builder %d W=%d seed %u", which, words,
                     seed);
            expect(label, traps, 0);
          }
        }
      }
    }
  }
  expect("boot in the handler refused", lsp_radar(1, 16, 0x180), LSM_ERR_BOOT);
  expect("boot above code refused", lsp_radar(1, 16, 0x8000), LSM_ERR_BOOT);
}

/* Code written through the data port runs in its new version, by hand */
static void test_code_write(void)
{
  int steps;

  expect("code write build", lsp_code_write(7, 16, 0) > 0, 1);
  steps = lsm_run(10000);
  expect("code write halts", steps > 0 && lsm_halted(), 1);
  {
    /* seed 7 gives the step s; r1 = 5, then + s, r2 = (3 + 7) * (5 + s) */
    uint32_t first_r1 = lsm_mem_read(0x9100);
    uint32_t first_r2 = lsm_mem_read(0x9104);
    uint32_t s = first_r1 - 5;
    expect("first version r2", first_r2, 10u * (5u + s));
    expect("second version run twice, then the patched word", lsm_mem_read(0x9108),
           first_r1 + 200u + 3u);
    expect("second version r2", lsm_mem_read(0x910C), first_r2 ^ 0x55u ^ 0x55u);
    expect("step in range", s >= 1 && s <= 100, 1);
  }
}

/* Interrupts taken at any point leave the main results alone */
static void test_interrupt_program(void)
{
  uint32_t reference[4];
  int trial;

  expect("interrupt build", lsp_interrupt(5, 16, 0) > 0, 1);
  expect("interrupt program halts", lsm_run(100000) > 0 && lsm_halted(), 1);
  reference[0] = lsm_mem_read(0x9000);
  reference[1] = lsm_mem_read(0x9004);
  reference[2] = lsm_mem_read(0x9008);
  reference[3] = lsm_mem_read(0x900C);
  expect("no interrupt counted", reference[3], 0);

  for (trial = 1; trial <= 4; trial++) {
    int taken = 0;
    int n = 0;
    lsp_interrupt(5, 16, 0);
    while (!lsm_halted()) {
      if (++n % (7 * trial) == 0 && (lsm_reg(LSM_STATUS) & 1u)) {
        lsm_raise_irq(1u << trial);
        expect("interrupt taken", lsm_interrupt(), LSM_OK);
        taken++;
      }
      if (lsm_step() != LSM_OK) break;
    }
    expect("results with interrupts", lsm_mem_read(0x9000), reference[0]);
    expect("accumulator with interrupts", lsm_mem_read(0x9004), reference[1]);
    expect("accumulator high with interrupts", lsm_mem_read(0x9008), reference[2]);
    expect("interrupts counted", lsm_mem_read(0x900C), (uint32_t)taken);
    expect("lines cleared", lsm_irq_lines(), 0);
  }
}

int main(void)
{
  test_alu();
  test_mac();
  test_memory();
  test_branches();
  test_traps();
  test_devices();
  test_rewind();
  test_program();
  test_radar(16, 0, 1);
  test_radar(64, 0x2000, 99);
  test_code_write();
  test_interrupt_program();
  test_builders();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
