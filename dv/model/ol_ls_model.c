/* Olivenite lockstep transaction-level reference model */

#include "ol_ls_model.h"

#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define MAX_WORDS 64
#define SNAP_EVERY 256
#define MAX_STEPS (1 << 22)
#define BUCKET_BITS 16
#define BUCKETS (1 << BUCKET_BITS)
#define NO_STEP (-1)

#define STATUS_IE 0x1u
#define STATUS_CAUSE 0xF0u

struct access {
  uint8_t valid;
  uint8_t kind;
  uint8_t device;
  uint8_t be;
  uint8_t err;
  uint8_t replayed;
  uint32_t addr;
  uint32_t data;
};

/* One retired instruction or trap entry, with what it takes to undo it and the SoC counters as
   they stood after it */
struct step {
  uint32_t pc;
  uint32_t next_pc;
  uint8_t cause;
  uint8_t flags;
  uint8_t halted;
  uint8_t mem_written;
  uint8_t w_valid[2];
  uint8_t w_index[2];
  uint32_t w_old[2];
  uint32_t w_new[2];
  struct access access;
  uint32_t mem_index;
  uint32_t mem_old;
  uint32_t irq_cleared;
  uint32_t fifo_pops;
  uint32_t slow_reads;
  uint32_t trace_len;
  uint32_t dev_len;
  uint32_t bus_errors;
  uint32_t bus_error_addr;
  uint32_t stores;
  uint32_t devices;
  uint64_t hash;
  int32_t chain;
};

struct dev_entry {
  uint8_t write;
  uint8_t be;
  uint8_t err;
  uint32_t addr;
  uint32_t data;
};

static struct {
  int ready;
  int words;

  /* Architectural state, and the hash of its words without the PC */
  uint32_t reg[MAX_WORDS];
  uint32_t pc;
  int halted;
  uint64_t hash;

  /* SoC */
  uint32_t mem[LSM_MEM_WORDS];
  uint8_t error_word[LSM_MEM_WORDS];
  uint32_t irq_lines;
  uint32_t fifo_pops;
  uint32_t slow_reads;
  uint32_t bus_errors;
  uint32_t bus_error_addr;
  struct dev_entry *dev;
  int dev_len;
  int dev_cap;
  struct dev_entry *trace;
  int trace_len;
  int trace_cap;

  /* History: steps[0] is the boot record, steps[n] instruction n */
  struct step *steps;
  int count;
  int cap;
  uint32_t *snaps;
  int snap_cap;
  int32_t bucket[BUCKETS];

  /* Device load of instruction replay_step, already seen by the SoC */
  int replay_valid;
  int replay_step;
  uint32_t replay_addr;
  int replay_be;
  uint32_t replay_data;
  int replay_err;

  /* Restore query and the last reconstructed state */
  uint32_t query[MAX_WORDS + 1];
  uint8_t query_set[MAX_WORDS + 1];
  int cache_n;
  uint32_t cache[MAX_WORDS + 1];
} m;

/* Encoders */

unsigned int lsm_enc_r(int op, int a, int b, int c)
{
  return ((unsigned)(op & 0x3F) << 26) | ((unsigned)(a & 0x3F) << 20) |
         ((unsigned)(b & 0x3F) << 14) | ((unsigned)(c & 0x3F) << 8);
}

unsigned int lsm_enc_i(int op, int a, int b, int imm14)
{
  return ((unsigned)(op & 0x3F) << 26) | ((unsigned)(a & 0x3F) << 20) |
         ((unsigned)(b & 0x3F) << 14) | ((unsigned)imm14 & 0x3FFFu);
}

unsigned int lsm_enc_j(int op, int a, int imm20)
{
  return ((unsigned)(op & 0x3F) << 26) | ((unsigned)(a & 0x3F) << 20) |
         ((unsigned)imm20 & 0xFFFFFu);
}

/* State hash: a sum of mixed (index, value) pairs, so one write updates it in place */

static uint64_t mix(uint32_t index, uint32_t value)
{
  uint64_t z = ((uint64_t)index << 32) ^ value ^ 0x9E3779B97F4A7C15ull;

  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t hash_words(const uint32_t *words)
{
  uint64_t h = 0;
  int i;

  for (i = 0; i < m.words; i++) h += mix((uint32_t)i, words[i]);
  return h;
}

static uint32_t sx14(uint32_t imm)
{
  return (imm & 0x2000u) ? (imm | 0xFFFFC000u) : imm;
}

static uint32_t sx20(uint32_t imm)
{
  return (imm & 0x80000u) ? (imm | 0xFFF00000u) : imm;
}

unsigned int lsm_fifo_value(int k)
{
  return ((uint32_t)k * 0x9E3779B9u) ^ 0x5A5A0000u;
}

static uint32_t lanes(int be)
{
  uint32_t mask = 0;
  int i;

  for (i = 0; i < 4; i++)
    if (be & (1 << i)) mask |= 0xFFu << (8 * i);
  return mask;
}

/* Growable logs */

static int dev_push(int write, uint32_t addr, int be, uint32_t data, int err)
{
  if (m.dev_len == m.dev_cap) {
    int cap = m.dev_cap ? 2 * m.dev_cap : 1024;
    struct dev_entry *grown = (struct dev_entry *)realloc(m.dev, (size_t)cap * sizeof(*grown));
    if (!grown) return LSM_ERR_FULL;
    m.dev = grown;
    m.dev_cap = cap;
  }
  m.dev[m.dev_len].write = (uint8_t)write;
  m.dev[m.dev_len].addr = addr;
  m.dev[m.dev_len].be = (uint8_t)be;
  m.dev[m.dev_len].data = data;
  m.dev[m.dev_len].err = (uint8_t)err;
  m.dev_len++;
  return LSM_OK;
}

static int trace_push(uint32_t addr, int be, uint32_t data)
{
  if (m.trace_len == m.trace_cap) {
    int cap = m.trace_cap ? 2 * m.trace_cap : 1024;
    struct dev_entry *grown = (struct dev_entry *)realloc(m.trace, (size_t)cap * sizeof(*grown));
    if (!grown) return LSM_ERR_FULL;
    m.trace = grown;
    m.trace_cap = cap;
  }
  m.trace[m.trace_len].write = 1;
  m.trace[m.trace_len].addr = addr;
  m.trace[m.trace_len].be = (uint8_t)be;
  m.trace[m.trace_len].data = data;
  m.trace[m.trace_len].err = 0;
  m.trace_len++;
  return LSM_OK;
}

static int steps_reserve(int n)
{
  if (n >= MAX_STEPS) return LSM_ERR_FULL;
  if (n >= m.cap) {
    int cap = m.cap ? 2 * m.cap : 4096;
    struct step *grown;
    if (cap > MAX_STEPS) cap = MAX_STEPS;
    grown = (struct step *)realloc(m.steps, (size_t)cap * sizeof(*grown));
    if (!grown) return LSM_ERR_FULL;
    m.steps = grown;
    m.cap = cap;
  }
  if (n % SNAP_EVERY == 0 && n / SNAP_EVERY >= m.snap_cap) {
    int cap = m.snap_cap ? 2 * m.snap_cap : 64;
    uint32_t *grown = (uint32_t *)realloc(m.snaps, (size_t)cap * (MAX_WORDS + 1) * sizeof(*grown));
    if (!grown) return LSM_ERR_FULL;
    m.snaps = grown;
    m.snap_cap = cap;
  }
  return LSM_OK;
}

/* Close step n: SoC counters, hash chain and snapshot */
static void step_close(int n)
{
  struct step *s = &m.steps[n];
  const struct step *before = n ? &m.steps[n - 1] : NULL;
  uint32_t slot = (uint32_t)((m.hash + mix(LSM_PC_INDEX, m.pc)) & (BUCKETS - 1));

  s->halted = (uint8_t)m.halted;
  s->next_pc = m.pc;
  s->fifo_pops = m.fifo_pops;
  s->slow_reads = m.slow_reads;
  s->trace_len = (uint32_t)m.trace_len;
  s->dev_len = (uint32_t)m.dev_len;
  s->bus_errors = m.bus_errors;
  s->bus_error_addr = m.bus_error_addr;
  s->stores = before ? before->stores : 0;
  s->devices = before ? before->devices : 0;
  if (s->access.valid && s->access.kind == LSM_KIND_STORE) s->stores++;
  if (s->access.valid && s->access.device) s->devices++;
  s->hash = m.hash + mix(LSM_PC_INDEX, m.pc);
  s->chain = m.bucket[slot];
  m.bucket[slot] = n;

  if (n % SNAP_EVERY == 0) {
    uint32_t *snap = &m.snaps[(size_t)(n / SNAP_EVERY) * (MAX_WORDS + 1)];
    memcpy(snap, m.reg, sizeof(m.reg));
    snap[MAX_WORDS] = m.pc;
  }
}

/* Setup */

int lsm_reboot(unsigned int boot_addr)
{
  int i;

  if (!m.words) return LSM_ERR_INIT;
  if (boot_addr & 3u) return LSM_ERR_BOOT;
  if (steps_reserve(0) != LSM_OK) return LSM_ERR_FULL;

  memset(m.reg, 0, sizeof(m.reg));
  m.pc = boot_addr;
  m.halted = 0;
  m.hash = hash_words(m.reg);
  m.replay_valid = 0;
  m.cache_n = -1;
  for (i = 0; i < BUCKETS; i++) m.bucket[i] = NO_STEP;

  m.count = 0;
  memset(&m.steps[0], 0, sizeof(m.steps[0]));
  m.steps[0].pc = boot_addr;
  step_close(0);
  m.ready = 1;
  return LSM_OK;
}

int lsm_init(int words, unsigned int boot_addr)
{
  if (words != 16 && words != 32 && words != 64) return LSM_ERR_WORDS;
  if (boot_addr & 3u) return LSM_ERR_BOOT;

  m.ready = 0;
  m.words = words;
  memset(m.mem, 0, sizeof(m.mem));
  memset(m.error_word, 0, sizeof(m.error_word));
  m.irq_lines = 0;
  m.fifo_pops = 0;
  m.slow_reads = 0;
  m.bus_errors = 0;
  m.bus_error_addr = 0;
  m.dev_len = 0;
  m.trace_len = 0;
  lsm_query_clear();
  return lsm_reboot(boot_addr);
}

unsigned int lsm_mem_read(unsigned int addr)
{
  if (addr >= LSM_MEM_BYTES) return 0;
  return m.mem[addr >> 2];
}

int lsm_mem_write(unsigned int addr, unsigned int data)
{
  if (addr >= LSM_MEM_BYTES) return LSM_ERR_RANGE;
  m.mem[addr >> 2] = data;
  return LSM_OK;
}

void lsm_mem_image(unsigned int image[16384])
{
  memcpy(image, m.mem, sizeof(m.mem));
}

void lsm_mem_load(const unsigned int image[16384])
{
  memcpy(m.mem, image, sizeof(m.mem));
}

int lsm_set_error_word(unsigned int addr, int on)
{
  if (addr >= LSM_MEM_BYTES) return LSM_ERR_RANGE;
  m.error_word[addr >> 2] = (uint8_t)(on != 0);
  return LSM_OK;
}

int lsm_error_word(unsigned int addr)
{
  if (addr >= LSM_MEM_BYTES) return 0;
  return m.error_word[addr >> 2];
}

void lsm_raise_irq(unsigned int lines)
{
  m.irq_lines |= lines;
}

unsigned int lsm_irq_lines(void)
{
  return m.irq_lines;
}

/* Execution */

static void write_word(struct step *s, int port, int index, uint32_t value)
{
  s->w_valid[port] = 1;
  s->w_index[port] = (uint8_t)index;
  s->w_old[port] = m.reg[index];
  s->w_new[port] = value;
  m.hash += mix((uint32_t)index, value) - mix((uint32_t)index, m.reg[index]);
  m.reg[index] = value;
}

/* Trap entry in place of the instruction: IE cleared, cause in bits 7:4, the rest kept */
static void trap(struct step *s, int cause, uint32_t epc, int flags)
{
  uint32_t status = (m.reg[LSM_STATUS] & ~(STATUS_IE | STATUS_CAUSE)) | ((uint32_t)cause << 4);

  s->cause = (uint8_t)cause;
  s->flags = (uint8_t)flags;
  write_word(s, 0, LSM_EPC, epc);
  write_word(s, 1, LSM_STATUS, status);
  m.pc = LSM_TRAP_VECTOR;
}

/* Data-port read of one word, with the SoC's side effects. Gives the error response. */
static int soc_read(struct step *s, uint32_t addr, int be, uint32_t *data)
{
  int device = addr >= LSM_DEVICE_BASE;
  int err = 0;
  uint32_t value = 0;

  s->access.valid = 1;
  s->access.kind = LSM_KIND_LOAD;
  s->access.device = (uint8_t)device;
  s->access.addr = addr;
  s->access.be = (uint8_t)be;

  if (!device) {
    if (addr < LSM_MEM_BYTES && !m.error_word[addr >> 2])
      value = m.mem[addr >> 2];
    else
      err = 1;
  } else if (m.replay_valid && m.replay_step == m.count + 1 && m.replay_addr == addr &&
             m.replay_be == be) {
    value = m.replay_data;
    err = m.replay_err;
    s->access.replayed = 1;
  } else {
    if (addr >= LSM_ERROR_FIRST && addr <= LSM_ERROR_LAST) {
      err = 1;
    } else if (addr == LSM_FIFO_ADDR) {
      value = lsm_fifo_value((int)m.fifo_pops);
      m.fifo_pops++;
    } else if (addr == LSM_TRACE_ADDR) {
      value = (uint32_t)m.trace_len;
    } else if (addr == LSM_IRQ_STATUS_ADDR) {
      value = m.irq_lines;
    } else if (addr == LSM_SLOW_ADDR) {
      value = m.slow_reads;
      m.slow_reads++;
    }
    dev_push(0, addr, be, value, err);
  }
  m.replay_valid = 0;

  s->access.data = value;
  s->access.err = (uint8_t)err;
  *data = value;
  return err;
}

/* Data-port write, completed whether or not the SoC answers with an error */
static void soc_write(struct step *s, uint32_t addr, int be, uint32_t wdata)
{
  int device = addr >= LSM_DEVICE_BASE;
  int err = 0;
  uint32_t mask = lanes(be);

  s->access.valid = 1;
  s->access.kind = LSM_KIND_STORE;
  s->access.device = (uint8_t)device;
  s->access.addr = addr;
  s->access.be = (uint8_t)be;
  s->access.data = wdata;
  m.replay_valid = 0;

  if (!device) {
    if (addr < LSM_MEM_BYTES && !m.error_word[addr >> 2]) {
      s->mem_written = 1;
      s->mem_index = addr >> 2;
      s->mem_old = m.mem[addr >> 2];
      m.mem[addr >> 2] = (m.mem[addr >> 2] & ~mask) | (wdata & mask);
    } else {
      err = 1;
    }
  } else if (addr >= LSM_ERROR_FIRST && addr <= LSM_ERROR_LAST) {
    err = 1;
    dev_push(1, addr, be, wdata, 1);
  } else {
    dev_push(1, addr, be, wdata, 0);
    trace_push(addr, be, wdata);
    if (addr == LSM_IRQ_CLEAR_ADDR) {
      s->irq_cleared = m.irq_lines & wdata & mask;
      m.irq_lines &= ~(wdata & mask);
    }
  }

  if (err) {
    m.bus_errors++;
    m.bus_error_addr = addr;
  }
  s->access.err = (uint8_t)err;
}

/* Register fields used by each opcode: bit 0 a, bit 1 b, bit 2 c; -1 for an illegal opcode */
static int fields_used(int op)
{
  switch (op) {
    case LSM_OP_NOP:
    case LSM_OP_MACZ:
    case LSM_OP_FENCE:
    case LSM_OP_IBAR:
    case LSM_OP_TRAP:
    case LSM_OP_ERET:
    case LSM_OP_HALT:
      return 0;
    case LSM_OP_ADD:
    case LSM_OP_SUB:
    case LSM_OP_AND:
    case LSM_OP_OR:
    case LSM_OP_XOR:
    case LSM_OP_SLL:
    case LSM_OP_SRL:
    case LSM_OP_SLT:
    case LSM_OP_MUL:
      return 7;
    case LSM_OP_MAC:
      return 6;
    case LSM_OP_LUI:
    case LSM_OP_JAL:
      return 1;
    case LSM_OP_ADDI:
    case LSM_OP_ANDI:
    case LSM_OP_ORI:
    case LSM_OP_XORI:
    case LSM_OP_LW:
    case LSM_OP_LBU:
    case LSM_OP_SW:
    case LSM_OP_SB:
    case LSM_OP_BEQ:
    case LSM_OP_BNE:
    case LSM_OP_BLT:
    case LSM_OP_BGE:
    case LSM_OP_JALR:
      return 3;
    default:
      return -1;
  }
}

static void execute(struct step *s)
{
  uint32_t pc = m.pc;
  uint32_t instr;
  uint32_t rb;
  uint32_t rc;
  uint32_t imm14;
  uint32_t addr;
  uint32_t data;
  int op;
  int a;
  int b;
  int c;
  int used;

  s->pc = pc;
  m.pc = pc + 4;

  /* Fetch */
  if (pc >= LSM_MEM_BYTES || m.error_word[pc >> 2]) {
    trap(s, LSM_CAUSE_FETCH, pc, 0);
    return;
  }
  instr = m.mem[pc >> 2];
  op = (int)(instr >> 26);
  a = (int)((instr >> 20) & 0x3F);
  b = (int)((instr >> 14) & 0x3F);
  c = (int)((instr >> 8) & 0x3F);
  imm14 = instr & 0x3FFFu;

  /* Decode */
  used = fields_used(op);
  if (used < 0 || ((used & 1) && a >= m.words) || ((used & 2) && b >= m.words) ||
      ((used & 4) && c >= m.words)) {
    trap(s, LSM_CAUSE_ILLEGAL, pc, 0);
    return;
  }
  rb = (used & 2) ? m.reg[b] : 0;
  rc = (used & 4) ? m.reg[c] : 0;

  switch (op) {
    case LSM_OP_NOP:
      break;
    case LSM_OP_ADD:
      write_word(s, 0, a, rb + rc);
      break;
    case LSM_OP_SUB:
      write_word(s, 0, a, rb - rc);
      break;
    case LSM_OP_AND:
      write_word(s, 0, a, rb & rc);
      break;
    case LSM_OP_OR:
      write_word(s, 0, a, rb | rc);
      break;
    case LSM_OP_XOR:
      write_word(s, 0, a, rb ^ rc);
      break;
    case LSM_OP_SLL:
      write_word(s, 0, a, rb << (rc & 31u));
      break;
    case LSM_OP_SRL:
      write_word(s, 0, a, rb >> (rc & 31u));
      break;
    case LSM_OP_SLT:
      write_word(s, 0, a, (int32_t)rb < (int32_t)rc ? 1u : 0u);
      break;
    case LSM_OP_MUL:
      write_word(s, 0, a, rb * rc);
      break;
    case LSM_OP_MAC: {
      uint64_t acc = ((uint64_t)m.reg[LSM_ACC_HI] << 32) | m.reg[LSM_ACC_LO];
      acc += (uint64_t)((int64_t)(int32_t)rb * (int64_t)(int32_t)rc);
      write_word(s, 0, LSM_ACC_LO, (uint32_t)acc);
      write_word(s, 1, LSM_ACC_HI, (uint32_t)(acc >> 32));
      break;
    }
    case LSM_OP_MACZ:
      write_word(s, 0, LSM_ACC_LO, 0);
      write_word(s, 1, LSM_ACC_HI, 0);
      break;
    case LSM_OP_ADDI:
      write_word(s, 0, a, rb + sx14(imm14));
      break;
    case LSM_OP_ANDI:
      write_word(s, 0, a, rb & imm14);
      break;
    case LSM_OP_ORI:
      write_word(s, 0, a, rb | imm14);
      break;
    case LSM_OP_XORI:
      write_word(s, 0, a, rb ^ imm14);
      break;
    case LSM_OP_LUI:
      write_word(s, 0, a, (instr & 0xFFFFFu) << 12);
      break;
    case LSM_OP_LW:
    case LSM_OP_LBU: {
      int device;
      int be;
      addr = rb + sx14(imm14);
      if (op == LSM_OP_LW && (addr & 3u)) {
        trap(s, LSM_CAUSE_ALIGN, pc, 0);
        break;
      }
      device = addr >= LSM_DEVICE_BASE;
      be = op == LSM_OP_LW ? 0xF : 1 << (addr & 3u);
      if (soc_read(s, addr & ~3u, be, &data)) {
        trap(s, LSM_CAUSE_LOAD, pc, LSM_FLAG_LOAD | (device ? LSM_FLAG_DEVICE : 0));
        break;
      }
      if (op == LSM_OP_LBU) data = (data >> (8 * (addr & 3u))) & 0xFFu;
      s->flags = (uint8_t)(LSM_FLAG_LOAD | (device ? LSM_FLAG_DEVICE : 0));
      write_word(s, 0, a, data);
      break;
    }
    case LSM_OP_SW:
    case LSM_OP_SB: {
      int device;
      uint32_t value = m.reg[a];
      addr = rb + sx14(imm14);
      if (op == LSM_OP_SW && (addr & 3u)) {
        trap(s, LSM_CAUSE_ALIGN, pc, 0);
        break;
      }
      device = addr >= LSM_DEVICE_BASE;
      if (op == LSM_OP_SW)
        soc_write(s, addr, 0xF, value);
      else
        soc_write(s, addr & ~3u, 1 << (addr & 3u), (value & 0xFFu) * 0x01010101u);
      s->flags = (uint8_t)(LSM_FLAG_STORE | (device ? LSM_FLAG_DEVICE : 0));
      break;
    }
    case LSM_OP_BEQ:
    case LSM_OP_BNE:
    case LSM_OP_BLT:
    case LSM_OP_BGE: {
      uint32_t ra = m.reg[a];
      int taken;
      if (op == LSM_OP_BEQ)
        taken = ra == rb;
      else if (op == LSM_OP_BNE)
        taken = ra != rb;
      else if (op == LSM_OP_BLT)
        taken = (int32_t)ra < (int32_t)rb;
      else
        taken = (int32_t)ra >= (int32_t)rb;
      if (taken) m.pc = pc + 4u * sx14(imm14);
      break;
    }
    case LSM_OP_JAL:
      write_word(s, 0, a, pc + 4);
      m.pc = pc + 4u * sx20(instr & 0xFFFFFu);
      break;
    case LSM_OP_JALR:
      m.pc = (rb + sx14(imm14)) & ~3u;
      write_word(s, 0, a, pc + 4);
      break;
    case LSM_OP_FENCE:
    case LSM_OP_IBAR:
      s->access.valid = 1;
      s->access.kind = LSM_KIND_FENCE;
      m.replay_valid = 0;
      break;
    case LSM_OP_TRAP:
      trap(s, LSM_CAUSE_TRAP, pc + 4, 0);
      break;
    case LSM_OP_ERET:
      m.pc = m.reg[LSM_EPC];
      write_word(s, 0, LSM_STATUS, m.reg[LSM_STATUS] | STATUS_IE);
      break;
    case LSM_OP_HALT:
      m.pc = pc;
      m.halted = 1;
      break;
    default:
      break;
  }
}

static struct step *step_open(int *n)
{
  struct step *s;

  if (steps_reserve(m.count + 1) != LSM_OK) return NULL;
  *n = m.count + 1;
  s = &m.steps[*n];
  memset(s, 0, sizeof(*s));
  if (m.replay_valid && m.replay_step != *n) m.replay_valid = 0;
  return s;
}

int lsm_step(void)
{
  struct step *s;
  int n;

  if (!m.ready) return LSM_ERR_INIT;
  if (m.halted) return LSM_ERR_HALTED;
  s = step_open(&n);
  if (!s) return LSM_ERR_FULL;
  execute(s);
  m.replay_valid = 0;
  m.count = n;
  m.cache_n = -1;
  step_close(n);
  return LSM_OK;
}

int lsm_run(int max_steps)
{
  int done = 0;

  while (done < max_steps && !m.halted) {
    int rc = lsm_step();
    if (rc != LSM_OK) return rc;
    done++;
  }
  return done;
}

int lsm_interrupt(void)
{
  struct step *s;
  int n;

  if (!m.ready) return LSM_ERR_INIT;
  if (!(m.reg[LSM_STATUS] & STATUS_IE)) return LSM_ERR_IE;
  s = step_open(&n);
  if (!s) return LSM_ERR_FULL;
  s->pc = m.pc;
  trap(s, LSM_CAUSE_IRQ, m.pc, 0);
  m.halted = 0;
  m.replay_valid = 0;
  m.count = n;
  m.cache_n = -1;
  step_close(n);
  return LSM_OK;
}

/* Current state */

int lsm_steps(void)
{
  return m.count;
}

int lsm_halted(void)
{
  return m.halted;
}

int lsm_words(void)
{
  return m.words;
}

unsigned int lsm_pc(void)
{
  return m.pc;
}

unsigned int lsm_reg(int index)
{
  if (index < 0 || index >= m.words) return 0;
  return m.reg[index];
}

int lsm_record(int n, unsigned int *pc, unsigned int *next_pc, int *flags, int *w0_valid,
               int *w0_index, unsigned int *w0_data, int *w1_valid, int *w1_index,
               unsigned int *w1_data)
{
  const struct step *s;

  if (!m.ready || n < 1 || n > m.count) return LSM_ERR_RANGE;
  s = &m.steps[n];
  *pc = s->pc;
  *next_pc = s->next_pc;
  *flags = s->flags;
  *w0_valid = s->w_valid[0];
  *w0_index = s->w_valid[0] ? s->w_index[0] : 0;
  *w0_data = s->w_valid[0] ? s->w_new[0] : 0;
  *w1_valid = s->w_valid[1];
  *w1_index = s->w_valid[1] ? s->w_index[1] : 0;
  *w1_data = s->w_valid[1] ? s->w_new[1] : 0;
  return s->cause;
}

int lsm_access(int n, int *kind, int *device, unsigned int *addr, int *be, unsigned int *data,
               int *err, int *replayed)
{
  const struct access *x;

  if (!m.ready || n < 1 || n > m.count) return LSM_ERR_RANGE;
  x = &m.steps[n].access;
  *kind = x->kind;
  *device = x->device;
  *addr = x->addr;
  *be = x->be;
  *data = x->data;
  *err = x->err;
  *replayed = x->replayed;
  return x->valid;
}

/* History */

/* State after instruction n into m.cache: the snapshot at or below n, then the writes after it */
static void reconstruct(int n)
{
  int base = n - n % SNAP_EVERY;
  int i;

  if (m.cache_n == n) return;
  memcpy(m.cache, &m.snaps[(size_t)(base / SNAP_EVERY) * (MAX_WORDS + 1)],
         (MAX_WORDS + 1) * sizeof(uint32_t));
  for (i = base + 1; i <= n; i++) {
    const struct step *s = &m.steps[i];
    if (s->w_valid[0]) m.cache[s->w_index[0]] = s->w_new[0];
    if (s->w_valid[1]) m.cache[s->w_index[1]] = s->w_new[1];
  }
  m.cache[MAX_WORDS] = m.steps[n].next_pc;
  m.cache_n = n;
}

unsigned int lsm_state_at(int n, int index)
{
  if (!m.ready || n < 0 || n > m.count) return 0;
  if (index == LSM_PC_INDEX) return m.steps[n].next_pc;
  if (index < 0 || index >= m.words) return 0;
  reconstruct(n);
  return m.cache[index];
}

int lsm_stores_upto(int n)
{
  if (!m.ready || n < 0 || n > m.count) return LSM_ERR_RANGE;
  return (int)m.steps[n].stores;
}

int lsm_devices_upto(int n)
{
  if (!m.ready || n < 0 || n > m.count) return LSM_ERR_RANGE;
  return (int)m.steps[n].devices;
}

void lsm_query_clear(void)
{
  memset(m.query, 0, sizeof(m.query));
  memset(m.query_set, 0, sizeof(m.query_set));
}

int lsm_query_set(int index, unsigned int data)
{
  if (index == LSM_PC_INDEX) {
    m.query[MAX_WORDS] = data;
    m.query_set[MAX_WORDS] = 1;
    return LSM_OK;
  }
  if (index < 0 || index >= m.words) return LSM_ERR_RANGE;
  m.query[index] = data;
  m.query_set[index] = 1;
  return LSM_OK;
}

static int query_complete(void)
{
  int i;

  if (!m.query_set[MAX_WORDS]) return 0;
  for (i = 0; i < m.words; i++)
    if (!m.query_set[i]) return 0;
  return 1;
}

int lsm_query_first_diff(int n)
{
  int i;

  if (!m.ready || n < 0 || n > m.count) return LSM_ERR_RANGE;
  reconstruct(n);
  for (i = 0; i < m.words; i++)
    if (m.query[i] != m.cache[i]) return i;
  if (m.query[MAX_WORDS] != m.cache[MAX_WORDS]) return LSM_PC_INDEX;
  return -1;
}

int lsm_query_match(int from)
{
  uint64_t h;
  int32_t n;
  int best = LSM_NO_MATCH;

  if (!m.ready) return LSM_ERR_INIT;
  if (!query_complete()) return LSM_ERR_QUERY;
  h = hash_words(m.query) + mix(LSM_PC_INDEX, m.query[MAX_WORDS]);
  for (n = m.bucket[h & (BUCKETS - 1)]; n != NO_STEP; n = m.steps[n].chain) {
    if (n < from || m.steps[n].hash != h) continue;
    if (best != LSM_NO_MATCH && n >= best) continue;
    if (lsm_query_first_diff(n) == -1) best = n;
  }
  return best;
}

int lsm_rewind(int n)
{
  struct step kept;
  int keep_read = 0;
  int i;

  if (!m.ready) return LSM_ERR_INIT;
  if (n < 0 || n > m.count) return LSM_ERR_RANGE;
  if (n == m.count) return LSM_OK;

  /* A device load right after n was seen by the SoC, so its effects stay and it is replayed */
  memcpy(&kept, &m.steps[n + 1], sizeof(kept));
  if (kept.access.valid && kept.access.kind == LSM_KIND_LOAD && kept.access.device) {
    keep_read = 1;
    m.replay_valid = 1;
    m.replay_step = n + 1;
    m.replay_addr = kept.access.addr;
    m.replay_be = kept.access.be;
    m.replay_data = kept.access.data;
    m.replay_err = kept.access.err;
  } else {
    m.replay_valid = 0;
  }

  for (i = m.count; i > n; i--) {
    const struct step *s = &m.steps[i];
    if (s->w_valid[1]) m.reg[s->w_index[1]] = s->w_old[1];
    if (s->w_valid[0]) m.reg[s->w_index[0]] = s->w_old[0];
    if (s->mem_written) m.mem[s->mem_index] = s->mem_old;
    m.irq_lines |= s->irq_cleared;
    m.bucket[s->hash & (BUCKETS - 1)] = s->chain;
  }

  m.count = n;
  m.pc = m.steps[n].next_pc;
  m.halted = m.steps[n].halted;
  m.hash = hash_words(m.reg);
  m.cache_n = -1;
  m.bus_errors = m.steps[n].bus_errors;
  m.bus_error_addr = m.steps[n].bus_error_addr;
  if (keep_read) {
    m.fifo_pops = kept.fifo_pops;
    m.slow_reads = kept.slow_reads;
    m.trace_len = (int)kept.trace_len;
    m.dev_len = (int)kept.dev_len;
  } else {
    m.fifo_pops = m.steps[n].fifo_pops;
    m.slow_reads = m.steps[n].slow_reads;
    m.trace_len = (int)m.steps[n].trace_len;
    m.dev_len = (int)m.steps[n].dev_len;
  }
  return LSM_OK;
}

/* SoC side */

int lsm_dev_count(void)
{
  return m.dev_len;
}

int lsm_dev_at(int i, int *write, unsigned int *addr, int *be, unsigned int *data, int *err)
{
  if (i < 0 || i >= m.dev_len) return LSM_ERR_RANGE;
  *write = m.dev[i].write;
  *addr = m.dev[i].addr;
  *be = m.dev[i].be;
  *data = m.dev[i].data;
  *err = m.dev[i].err;
  return LSM_OK;
}

int lsm_trace_count(void)
{
  return m.trace_len;
}

int lsm_trace_at(int i, unsigned int *addr, int *be, unsigned int *data)
{
  if (i < 0 || i >= m.trace_len) return LSM_ERR_RANGE;
  *addr = m.trace[i].addr;
  *be = m.trace[i].be;
  *data = m.trace[i].data;
  return LSM_OK;
}

int lsm_fifo_pops(void)
{
  return (int)m.fifo_pops;
}

int lsm_slow_reads(void)
{
  return (int)m.slow_reads;
}

int lsm_bus_errors(unsigned int *last_addr)
{
  *last_addr = m.bus_error_addr;
  return (int)m.bus_errors;
}
