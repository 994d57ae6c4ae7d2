/* Olivenite-MBIST transaction-level reference model */

#include "ol_model.h"

#include <ctype.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/ol_regs.h"

#define MAX_MEMS 16
#define MAX_WORDS 8192
#define MAX_ROWS (MAX_WORDS / 2)
#define SPARE_ROWS 2
#define MAX_COLS 4
#define NUM_ELEMS 16
#define UCODE_MASK 0x1FFFu
#define MAX_FAULTS 256
#define LINE_MAX_CHARS 512
#define MAX_TOKENS 8

/* Cells: data bit b of slot s is s * 64 + b, the spare I/O cell of slot s is IO_BASE + s. Slots
   below MAX_WORDS are array words, the others the words of the spare rows. */
#define SLOTS (MAX_WORDS + SPARE_ROWS * MAX_COLS)
#define IO_BASE (SLOTS * 64)

enum fault_kind {
  KIND_NONE,
  KIND_SA0,
  KIND_SA1,
  KIND_TF_UP,
  KIND_TF_DOWN,
  KIND_CFID,
  KIND_CFST,
  KIND_CFWD,
  KIND_AF_NONE,
  KIND_AF_EXTRA,
  KIND_AF_SHARED,
  KIND_RET
};

struct fault {
  int kind;
  int cell;
  int victim;
  int state;
  int value;
  long long hold;
};

struct event {
  int cell;
  int old;
  int now;
  int written;
};

struct log_entry {
  int mem;
  int addr;
  int element;
  int step;
  int retention;
  uint64_t mask;
};

struct memory {
  int addr_bits;
  int width;
  int col_bits;

  uint64_t data[SLOTS];
  uint8_t io_cells[SLOTS];

  struct fault faults[MAX_FAULTS];
  int num_faults;
  uint8_t hot[SLOTS];
  uint8_t hot_io[SLOTS];
  uint8_t decoder[MAX_WORDS];
  uint16_t decoder_other[MAX_WORDS];

  int row_en[SPARE_ROWS];
  int row[SPARE_ROWS];
  int io_en;
  int io;

  int verdict;
  int ff_valid;
  int ff_addr;
  int ff_element;
  int ff_step;
  int ff_retention;
  uint64_t ff_expected;
  uint64_t ff_actual;
  uint64_t misr;
  uint64_t failmap[MAX_ROWS];
};

static struct memory mems[MAX_MEMS];
static int num_mems;
static long long retention_delay;
static unsigned ucode_ram[2][NUM_ELEMS];

static struct log_entry *fail_log;
static int log_count;
static int log_capacity;

static int run_retention;
static uint64_t kept_failmap[MAX_MEMS][MAX_ROWS];

static int bira_rows[SPARE_ROWS] = {-1, -1};
static int bira_io = -1;

/* March C- and the retention pass, from the header's microcode fields */
#define UC_OPS(n) ((unsigned)((n) - 1) << OL_UC_COUNT_SHIFT)

static const unsigned rom_march[] = {
    OL_UC_ORDER_EITHER,
    OL_UC_ORDER_UP | UC_OPS(2) | OL_UC_KIND_READ(0) | OL_UC_POL_ONE(1),
    OL_UC_ORDER_UP | UC_OPS(2) | OL_UC_KIND_READ(0) | OL_UC_POL_ONE(0),
    OL_UC_ORDER_DOWN | UC_OPS(2) | OL_UC_KIND_READ(0) | OL_UC_POL_ONE(1),
    OL_UC_ORDER_DOWN | UC_OPS(2) | OL_UC_KIND_READ(0) | OL_UC_POL_ONE(0),
    OL_UC_ORDER_EITHER | OL_UC_LAST | OL_UC_KIND_READ(0)};

static const unsigned rom_retention[] = {
    OL_UC_ORDER_EITHER,
    OL_UC_ORDER_EITHER | OL_UC_KIND_READ(0),
    OL_UC_ORDER_EITHER | OL_UC_POL_ONE(0),
    OL_UC_ORDER_EITHER | OL_UC_LAST | OL_UC_KIND_READ(0) | OL_UC_POL_ONE(0)};

static void model_error(const char *format, ...)
{
  va_list args;
  fputs("error: olm: ", stderr);
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fputc('\n', stderr);
}

/* Geometry helpers */
static uint64_t width_mask(int width)
{
  return width >= 64 ? ~0ull : (1ull << width) - 1;
}

static int words_of(const struct memory *mem)
{
  return 1 << mem->addr_bits;
}

static int row_mask(const struct memory *mem)
{
  return (1 << (mem->addr_bits - mem->col_bits)) - 1;
}

static int valid_mem(int mem, const char *caller)
{
  if (mem < 0 || mem >= num_mems) {
    model_error("%s: memory %d is not one of the %d", caller, mem, num_mems);
    return 0;
  }
  if (mems[mem].addr_bits == 0) {
    model_error("%s: memory %d has no geometry", caller, mem);
    return 0;
  }
  return 1;
}

static int valid_addr(int mem, int addr, const char *caller)
{
  if (!valid_mem(mem, caller)) {
    return 0;
  }
  if (addr < 0 || addr >= words_of(&mems[mem])) {
    model_error("%s: address 0x%x is outside memory %d", caller, addr, mem);
    return 0;
  }
  return 1;
}

/* Setup */
void olm_reset(int count)
{
  memset(mems, 0, sizeof mems);
  num_mems = 0;
  if (count < 1 || count > MAX_MEMS) {
    model_error("olm_reset: %d memories", count);
  } else {
    num_mems = count;
  }
  retention_delay = 0;
  memset(ucode_ram, 0, sizeof ucode_ram);
  log_count = 0;
  bira_rows[0] = bira_rows[1] = -1;
  bira_io = -1;
}

void olm_set_geom(int mem, int addr_bits, int width, int col_bits)
{
  if (mem < 0 || mem >= num_mems) {
    model_error("olm_set_geom: memory %d is not one of the %d", mem, num_mems);
    return;
  }
  if (addr_bits < 8 || addr_bits > 13 || width < 8 || width > 64 || col_bits < 1 ||
      col_bits > 2) {
    model_error("olm_set_geom: memory %d with %d address bits, %d data bits, %d column bits",
                mem, addr_bits, width, col_bits);
    return;
  }
  mems[mem].addr_bits = addr_bits;
  mems[mem].width = width;
  mems[mem].col_bits = col_bits;
}

int olm_set_retention_delay(int cycles)
{
  if (cycles < 0) {
    model_error("olm_set_retention_delay: %d cycles", cycles);
    return -1;
  }
  retention_delay = cycles;
  return 0;
}

void olm_set_ucode(int bank, int elem, int word)
{
  if (bank < 0 || bank > 1 || elem < 0 || elem >= NUM_ELEMS) {
    model_error("olm_set_ucode: bank %d element %d", bank, elem);
    return;
  }
  ucode_ram[bank][elem] = (unsigned)word & UCODE_MASK;
}

int olm_program_word(int alg, int elem)
{
  if (elem < 0 || elem >= NUM_ELEMS) {
    return 0;
  }
  switch (alg) {
  case OL_ALG_ROM:
    return elem < (int)(sizeof rom_march / sizeof rom_march[0]) ? (int)rom_march[elem] : 0;
  case OL_ALG_RAM0:
    return (int)ucode_ram[0][elem];
  case OL_ALG_RAM1:
    return (int)ucode_ram[1][elem];
  case OL_ALG_RETENTION:
    return elem < (int)(sizeof rom_retention / sizeof rom_retention[0]) ? (int)rom_retention[elem]
                                                                        : 0;
  default:
    return 0;
  }
}

/* Register addresses by header name */
#define REG_ENTRY(name) {#name, OL_REG_##name}

static const struct {
  const char *name;
  unsigned addr;
} register_names[] = {
    REG_ENTRY(ID),          REG_ENTRY(CMD),          REG_ENTRY(STATUS),
    REG_ENTRY(IRQ_STATUS),  REG_ENTRY(IRQ_ENABLE),   REG_ENTRY(BUDGET),
    REG_ENTRY(ALG),         REG_ENTRY(MODE),         REG_ENTRY(SOFT_REPAIR),
    REG_ENTRY(RET_DELAY),   REG_ENTRY(MEM_SEL),      REG_ENTRY(RELEASE),
    REG_ENTRY(REFUSED),     REG_ENTRY(VERDICT_LO),   REG_ENTRY(VERDICT_HI),
    REG_ENTRY(FIFO_POP),    REG_ENTRY(FIFO_MASK_LO), REG_ENTRY(FIFO_MASK_HI),
    REG_ENTRY(FUSE_ERR),    REG_ENTRY(SW_REPAIR),    REG_ENTRY(MEM_STATUS),
    REG_ENTRY(FF_INFO),     REG_ENTRY(FF_EXP_LO),    REG_ENTRY(FF_EXP_HI),
    REG_ENTRY(FF_ACT_LO),   REG_ENTRY(FF_ACT_HI),    REG_ENTRY(MISR_LO),
    REG_ENTRY(MISR_HI),     REG_ENTRY(MISR_EXP_LO),  REG_ENTRY(MISR_EXP_HI),
    REG_ENTRY(REPAIR_W0),   REG_ENTRY(REPAIR_W1)};

/* Indexed registers are named like the header macro or the specification's table, MEM_CFG(3)
   or MEM_CFG[3]. */
unsigned olm_reg(const char *name)
{
  char base[32];
  size_t length;
  size_t i;
  char *end;
  long index;

  if (name == NULL) {
    return 0xFFFFFFFFu;
  }
  length = strcspn(name, "([");
  if (name[length] == '\0') {
    for (i = 0; i < sizeof register_names / sizeof register_names[0]; i++) {
      if (strcmp(name, register_names[i].name) == 0) {
        return register_names[i].addr;
      }
    }
    return 0xFFFFFFFFu;
  }

  if (length >= sizeof base || !isdigit((unsigned char)name[length + 1])) {
    return 0xFFFFFFFFu;
  }
  memcpy(base, name, length);
  base[length] = '\0';
  index = strtol(name + length + 1, &end, 10);
  if (index < 0 || index > 15 || *end != (name[length] == '(' ? ')' : ']') || end[1] != '\0') {
    return 0xFFFFFFFFu;
  }
  if (strcmp(base, "MEM_CFG") == 0) {
    return OL_REG_MEM_CFG((unsigned)index);
  }
  if (strcmp(base, "UCODE0") == 0) {
    return OL_REG_UCODE0((unsigned)index);
  }
  if (strcmp(base, "UCODE1") == 0) {
    return OL_REG_UCODE1((unsigned)index);
  }
  return 0xFFFFFFFFu;
}

/* Cells */
static int raw_get(const struct memory *mem, int cell)
{
  if (cell >= IO_BASE) {
    return mem->io_cells[cell - IO_BASE];
  }
  return (int)((mem->data[cell >> 6] >> (cell & 63)) & 1);
}

static void raw_set(struct memory *mem, int cell, int value)
{
  uint64_t bit;

  if (cell >= IO_BASE) {
    mem->io_cells[cell - IO_BASE] = (uint8_t)value;
    return;
  }
  bit = 1ull << (cell & 63);
  mem->data[cell >> 6] = value ? mem->data[cell >> 6] | bit : mem->data[cell >> 6] & ~bit;
}

static int stuck_value(const struct memory *mem, int cell)
{
  int i;

  for (i = 0; i < mem->num_faults; i++) {
    if (mem->faults[i].cell == cell) {
      if (mem->faults[i].kind == KIND_SA0) {
        return 0;
      }
      if (mem->faults[i].kind == KIND_SA1) {
        return 1;
      }
    }
  }
  return -1;
}

static int has_fault(const struct memory *mem, int kind, int cell)
{
  int i;

  for (i = 0; i < mem->num_faults; i++) {
    if (mem->faults[i].kind == kind && mem->faults[i].cell == cell) {
      return 1;
    }
  }
  return 0;
}

static int cell_value(const struct memory *mem, int cell)
{
  int stuck = stuck_value(mem, cell);
  return stuck >= 0 ? stuck : raw_get(mem, cell);
}

static void force_cell(struct memory *mem, int cell, int value)
{
  if (stuck_value(mem, cell) < 0) {
    raw_set(mem, cell, value);
  }
}

/* Routing of one bit through the repair and the address decoder */
static int io_bit(const struct memory *mem)
{
  return mem->io_en && mem->io < mem->width ? mem->io : -1;
}

static int word_slot(const struct memory *mem, int addr)
{
  int row = (addr >> mem->col_bits) & row_mask(mem);
  int k;

  for (k = 0; k < SPARE_ROWS; k++) {
    if (mem->row_en[k] && (mem->row[k] & row_mask(mem)) == row) {
      return MAX_WORDS + k * MAX_COLS + (addr & ((1 << mem->col_bits) - 1));
    }
  }
  return addr;
}

static int route(const struct memory *mem, int addr, int slot, int bit, int cells[2])
{
  if (bit == io_bit(mem)) {
    cells[0] = IO_BASE + slot;
    return 1;
  }
  if (slot != addr) {
    cells[0] = slot * 64 + bit;
    return 1;
  }
  switch (mem->decoder[addr]) {
  case KIND_AF_NONE:
    return 0;
  case KIND_AF_SHARED:
    cells[0] = mem->decoder_other[addr] * 64 + bit;
    return 1;
  case KIND_AF_EXTRA:
    cells[0] = addr * 64 + bit;
    cells[1] = mem->decoder_other[addr] * 64 + bit;
    return 2;
  default:
    cells[0] = addr * 64 + bit;
    return 1;
  }
}

static int fast_path(const struct memory *mem, int addr, int slot)
{
  if (slot == addr && mem->decoder[addr] != KIND_NONE) {
    return 0;
  }
  return !mem->hot[slot] && !(io_bit(mem) >= 0 && mem->hot_io[slot]);
}

/* Fault effects */
static void hold_state(struct memory *mem)
{
  int i;

  for (i = 0; i < mem->num_faults; i++) {
    const struct fault *fault = &mem->faults[i];
    if (fault->kind == KIND_CFST && cell_value(mem, fault->cell) == fault->state) {
      force_cell(mem, fault->victim, fault->value);
    }
  }
}

static void couple(struct memory *mem, const struct event *events, int count)
{
  int i;
  int e;

  for (i = 0; i < mem->num_faults; i++) {
    const struct fault *fault = &mem->faults[i];
    for (e = 0; e < count; e++) {
      if (events[e].cell != fault->cell) {
        continue;
      }
      if (fault->kind == KIND_CFID && events[e].old != events[e].now &&
          events[e].now == fault->state) {
        force_cell(mem, fault->victim, fault->value);
      } else if (fault->kind == KIND_CFWD && events[e].written == events[e].old &&
                 events[e].written == fault->state) {
        force_cell(mem, fault->victim, !cell_value(mem, fault->victim));
      }
    }
  }
}

static void write_slow(struct memory *mem, int addr, int slot, uint64_t data, uint64_t mask)
{
  struct event events[2 * 64];
  int count = 0;
  int bit;
  int cells[2];
  int n;
  int i;

  for (bit = 0; bit < mem->width; bit++) {
    if (!((mask >> bit) & 1)) {
      continue;
    }
    n = route(mem, addr, slot, bit, cells);
    for (i = 0; i < n; i++) {
      struct event *event = &events[count++];
      int stuck = stuck_value(mem, cells[i]);
      event->cell = cells[i];
      event->written = (int)((data >> bit) & 1);
      event->old = cell_value(mem, cells[i]);
      event->now = event->written;
      if (stuck >= 0) {
        event->now = stuck;
      } else if (event->written > event->old && has_fault(mem, KIND_TF_UP, cells[i])) {
        event->now = event->old;
      } else if (event->written < event->old && has_fault(mem, KIND_TF_DOWN, cells[i])) {
        event->now = event->old;
      }
      if (stuck < 0) {
        raw_set(mem, cells[i], event->now);
      }
    }
  }

  couple(mem, events, count);
  hold_state(mem);
}

static uint64_t read_slow(const struct memory *mem, int addr, int slot)
{
  uint64_t word = 0;
  int bit;
  int cells[2];
  int n;
  int value;

  for (bit = 0; bit < mem->width; bit++) {
    n = route(mem, addr, slot, bit, cells);
    if (n == 0) {
      continue;
    }
    value = cell_value(mem, cells[0]);
    if (n == 2) {
      value &= cell_value(mem, cells[1]);
    }
    word |= (uint64_t)value << bit;
  }
  return word;
}

static void write_word(struct memory *mem, int addr, uint64_t data, uint64_t mask)
{
  int slot = word_slot(mem, addr);
  int io = io_bit(mem);

  mask &= width_mask(mem->width);
  if (!fast_path(mem, addr, slot)) {
    write_slow(mem, addr, slot, data, mask);
    return;
  }
  if (io >= 0 && ((mask >> io) & 1)) {
    mem->io_cells[slot] = (uint8_t)((data >> io) & 1);
    mask &= ~(1ull << io);
  }
  mem->data[slot] = (mem->data[slot] & ~mask) | (data & mask);
}

static uint64_t read_word(const struct memory *mem, int addr)
{
  int slot = word_slot(mem, addr);
  int io = io_bit(mem);
  uint64_t word;

  if (!fast_path(mem, addr, slot)) {
    return read_slow(mem, addr, slot);
  }
  word = mem->data[slot] & width_mask(mem->width);
  if (io >= 0) {
    word = (word & ~(1ull << io)) | ((uint64_t)mem->io_cells[slot] << io);
  }
  return word;
}

/* At transaction level a retention cell decays only at a pause, and only if the pause alone
   reaches its hold time. */
static void retention_pause(struct memory *mem)
{
  int flipped = 0;
  int i;

  for (i = 0; i < mem->num_faults; i++) {
    const struct fault *fault = &mem->faults[i];
    if (fault->kind == KIND_RET && fault->hold <= retention_delay &&
        stuck_value(mem, fault->cell) < 0 && raw_get(mem, fault->cell) == fault->value) {
      raw_set(mem, fault->cell, !fault->value);
      flipped = 1;
    }
  }
  if (flipped) {
    hold_state(mem);
  }
}

/* Array access */
void olm_poke(int mem, int addr, long long data)
{
  if (valid_addr(mem, addr, "olm_poke")) {
    mems[mem].data[addr] = (uint64_t)data & width_mask(mems[mem].width);
  }
}

long long olm_peek(int mem, int addr)
{
  if (!valid_addr(mem, addr, "olm_peek")) {
    return 0;
  }
  return (long long)(mems[mem].data[addr] & width_mask(mems[mem].width));
}

void olm_set_repair(int mem, int row0_en, int row0, int row1_en, int row1, int io_en, int io)
{
  if (!valid_mem(mem, "olm_set_repair")) {
    return;
  }
  mems[mem].row_en[0] = row0_en != 0;
  mems[mem].row[0] = row0;
  mems[mem].row_en[1] = row1_en != 0;
  mems[mem].row[1] = row1;
  mems[mem].io_en = io_en != 0;
  mems[mem].io = io & (int)OL_FUSE_IO_MASK;
}

void olm_write(int mem, int addr, long long data, long long bmask)
{
  if (valid_addr(mem, addr, "olm_write")) {
    write_word(&mems[mem], addr, (uint64_t)data, (uint64_t)bmask);
  }
}

long long olm_read(int mem, int addr)
{
  if (!valid_addr(mem, addr, "olm_read")) {
    return 0;
  }
  return (long long)read_word(&mems[mem], addr);
}

/* Fault lists */
struct parsed_fault {
  int mem;
  struct fault fault;
};

static int parse_number(const char **text, long long limit, long long *value)
{
  const char *p = *text;
  int base = 10;
  long long result = 0;
  int digits = 0;

  if (p[0] == '0' && (p[1] == 'x' || p[1] == 'X')) {
    base = 16;
    p += 2;
  }
  for (;; p++) {
    int digit;
    if (isdigit((unsigned char)*p)) {
      digit = *p - '0';
    } else if (base == 16 && isxdigit((unsigned char)*p)) {
      digit = tolower((unsigned char)*p) - 'a' + 10;
    } else {
      break;
    }
    result = result * base + digit;
    if (result > limit) {
      return -1;
    }
    digits++;
  }
  if (digits == 0) {
    return -1;
  }
  *text = p;
  *value = result;
  return 0;
}

static int parse_whole(const char *text, long long limit, long long *value)
{
  return parse_number(&text, limit, value) == 0 && *text == '\0' ? 0 : -1;
}

/* A cell is ADDR.BIT in the array, sK.COL.BIT in spare row K, io.ADDR or io.sK.COL in the spare
   I/O column. The limits come from the geometry, or are the widest when the memory is not
   modelled in this build. */
static int parse_cell(const char *token, const struct memory *mem, int *cell)
{
  const char *p = token;
  int is_io = 0;
  long long spare;
  long long column;
  long long addr;
  long long bit;
  int words = mem ? words_of(mem) : MAX_WORDS;
  int columns = mem ? 1 << mem->col_bits : MAX_COLS;
  int width = mem ? mem->width : 64;
  int slot;

  if (strncmp(p, "io.", 3) == 0) {
    is_io = 1;
    p += 3;
  }
  if (*p == 's') {
    p++;
    if (parse_number(&p, SPARE_ROWS - 1, &spare) || *p++ != '.' ||
        parse_number(&p, columns - 1, &column)) {
      return -1;
    }
    slot = MAX_WORDS + (int)spare * MAX_COLS + (int)column;
  } else {
    if (parse_number(&p, words - 1, &addr)) {
      return -1;
    }
    slot = (int)addr;
  }
  if (is_io) {
    *cell = IO_BASE + slot;
    return *p == '\0' ? 0 : -1;
  }
  if (*p++ != '.' || parse_number(&p, width - 1, &bit) || *p != '\0') {
    return -1;
  }
  *cell = slot * 64 + (int)bit;
  return 0;
}

static int parse_line(char **tokens, int count, struct parsed_fault *parsed, const char **reason)
{
  static const struct {
    const char *name;
    int kind;
    int args;
  } kinds[] = {{"sa0", KIND_SA0, 1},         {"sa1", KIND_SA1, 1},
               {"tf_up", KIND_TF_UP, 1},     {"tf_down", KIND_TF_DOWN, 1},
               {"cfid", KIND_CFID, 4},       {"cfst", KIND_CFST, 4},
               {"cfwd", KIND_CFWD, 3},       {"af_none", KIND_AF_NONE, 1},
               {"af_extra", KIND_AF_EXTRA, 2}, {"af_shared", KIND_AF_SHARED, 2},
               {"ret", KIND_RET, 3}};
  struct fault *fault = &parsed->fault;
  const struct memory *mem;
  long long number;
  long long other;
  size_t i;

  memset(parsed, 0, sizeof *parsed);
  if (count < 2 || parse_whole(tokens[0], MAX_MEMS - 1, &number)) {
    *reason = "expected a memory index 0 to 15 and a fault kind";
    return -1;
  }
  parsed->mem = (int)number;
  mem = parsed->mem < num_mems ? &mems[parsed->mem] : NULL;
  if (mem && mem->addr_bits == 0) {
    *reason = "the memory has no geometry";
    return -1;
  }

  for (i = 0; i < sizeof kinds / sizeof kinds[0]; i++) {
    if (strcmp(tokens[1], kinds[i].name) == 0) {
      break;
    }
  }
  if (i == sizeof kinds / sizeof kinds[0]) {
    *reason = "unknown fault kind";
    return -1;
  }
  fault->kind = kinds[i].kind;
  if (count != 2 + kinds[i].args) {
    *reason = "wrong number of fields for this kind";
    return -1;
  }

  *reason = "bad field";
  switch (fault->kind) {
  case KIND_AF_NONE:
  case KIND_AF_EXTRA:
  case KIND_AF_SHARED:
    if (parse_whole(tokens[2], (mem ? words_of(mem) : MAX_WORDS) - 1, &number)) {
      return -1;
    }
    fault->cell = (int)number;
    if (fault->kind != KIND_AF_NONE) {
      if (parse_whole(tokens[3], (mem ? words_of(mem) : MAX_WORDS) - 1, &other)) {
        return -1;
      }
      if (other == number) {
        *reason = "a decoder fault names two different addresses";
        return -1;
      }
      fault->victim = (int)other;
    }
    return 0;
  case KIND_CFID:
    if (parse_cell(tokens[2], mem, &fault->cell) || parse_cell(tokens[4], mem, &fault->victim) ||
        parse_whole(tokens[5], 1, &number)) {
      return -1;
    }
    if (strcmp(tokens[3], "up") != 0 && strcmp(tokens[3], "down") != 0) {
      *reason = "the transition is up or down";
      return -1;
    }
    fault->state = strcmp(tokens[3], "up") == 0;
    fault->value = (int)number;
    break;
  case KIND_CFST:
    if (parse_cell(tokens[2], mem, &fault->cell) || parse_whole(tokens[3], 1, &number) ||
        parse_cell(tokens[4], mem, &fault->victim) || parse_whole(tokens[5], 1, &other)) {
      return -1;
    }
    fault->state = (int)number;
    fault->value = (int)other;
    break;
  case KIND_CFWD:
    if (parse_cell(tokens[2], mem, &fault->cell) || parse_whole(tokens[3], 1, &number) ||
        parse_cell(tokens[4], mem, &fault->victim)) {
      return -1;
    }
    fault->state = (int)number;
    return 0;
  case KIND_RET:
    if (parse_cell(tokens[2], mem, &fault->cell) || parse_whole(tokens[3], 1, &number) ||
        parse_whole(tokens[4], 0x7FFFFFFF, &fault->hold) || fault->hold < 1) {
      return -1;
    }
    fault->value = (int)number;
    return 0;
  default:
    if (parse_cell(tokens[2], mem, &fault->cell)) {
      return -1;
    }
    return 0;
  }

  if (fault->cell == fault->victim) {
    *reason = "aggressor and victim are the same cell";
    return -1;
  }
  return 0;
}

static void mark_hot(struct memory *mem, int cell)
{
  if (cell >= IO_BASE) {
    mem->hot_io[cell - IO_BASE] = 1;
  } else {
    mem->hot[cell >> 6] = 1;
  }
}

static int stuck_twice(const struct parsed_fault *list, int count, int index)
{
  const struct fault *fault = &list[index].fault;
  int i;

  if (fault->kind != KIND_SA0 && fault->kind != KIND_SA1) {
    return 0;
  }
  if (stuck_value(&mems[list[index].mem], fault->cell) >= 0) {
    return 1;
  }
  for (i = 0; i < count; i++) {
    if (i != index && list[i].mem == list[index].mem && list[i].fault.cell == fault->cell &&
        (list[i].fault.kind == KIND_SA0 || list[i].fault.kind == KIND_SA1)) {
      return 1;
    }
  }
  return 0;
}

static int decoder_twice(const struct parsed_fault *list, int index)
{
  const struct fault *fault = &list[index].fault;
  int i;

  if (fault->kind != KIND_AF_NONE && fault->kind != KIND_AF_EXTRA &&
      fault->kind != KIND_AF_SHARED) {
    return 0;
  }
  if (mems[list[index].mem].decoder[fault->cell] != KIND_NONE) {
    return 1;
  }
  for (i = 0; i < index; i++) {
    if (list[i].mem == list[index].mem && list[i].fault.cell == fault->cell &&
        list[i].fault.kind >= KIND_AF_NONE && list[i].fault.kind <= KIND_AF_SHARED) {
      return 1;
    }
  }
  return 0;
}

static int tokenize(char *line, char **tokens)
{
  int count = 0;
  char *p = line;

  for (;;) {
    while (*p && isspace((unsigned char)*p)) {
      p++;
    }
    if (*p == '\0') {
      return count;
    }
    if (count == MAX_TOKENS) {
      return MAX_TOKENS + 1;
    }
    tokens[count++] = p;
    while (*p && !isspace((unsigned char)*p)) {
      p++;
    }
    if (*p) {
      *p++ = '\0';
    }
  }
}

/* The whole file is checked before any fault is added, so a bad list changes nothing. Lines for
   memories beyond this build are checked for syntax and skipped. */
int olm_load_faults(const char *path)
{
  FILE *file;
  char line[LINE_MAX_CHARS];
  char *tokens[MAX_TOKENS];
  struct parsed_fault *list = NULL;
  int count = 0;
  int capacity = 0;
  int line_number = 0;
  int per_mem[MAX_MEMS] = {0};
  int status = 0;
  int i;

  file = path ? fopen(path, "r") : NULL;
  if (file == NULL) {
    model_error("olm_load_faults: cannot open %s", path ? path : "(null)");
    return -1;
  }

  while (status == 0 && fgets(line, sizeof line, file)) {
    const char *reason = NULL;
    char *comment;
    int tokens_found;

    line_number++;
    if (strchr(line, '\n') == NULL && !feof(file)) {
      model_error("%s:%d: line too long", path, line_number);
      status = -1;
      break;
    }
    comment = strchr(line, '#');
    if (comment) {
      *comment = '\0';
    }
    tokens_found = tokenize(line, tokens);
    if (tokens_found == 0) {
      continue;
    }
    if (count == capacity) {
      struct parsed_fault *grown;
      capacity = capacity ? 2 * capacity : 32;
      grown = (struct parsed_fault *)realloc(list, (size_t)capacity * sizeof *list);
      if (grown == NULL) {
        model_error("olm_load_faults: out of memory");
        status = -1;
        break;
      }
      list = grown;
    }
    if (tokens_found > MAX_TOKENS) {
      reason = "too many fields";
    } else if (parse_line(tokens, tokens_found, &list[count], &reason) == 0) {
      count++;
      continue;
    }
    model_error("%s:%d: %s", path, line_number, reason);
    status = -1;
  }
  fclose(file);

  for (i = 0; status == 0 && i < count; i++) {
    int mem = list[i].mem;
    if (mem >= num_mems) {
      continue;
    }
    if (stuck_twice(list, count, i)) {
      model_error("%s: memory %d has two stuck-at faults on one cell", path, mem);
      status = -1;
    } else if (decoder_twice(list, i)) {
      model_error("%s: memory %d has two decoder faults on address 0x%x", path, mem,
                  list[i].fault.cell);
      status = -1;
    } else if (mems[mem].num_faults + ++per_mem[mem] > MAX_FAULTS) {
      model_error("%s: memory %d has more than %d faults", path, mem, MAX_FAULTS);
      status = -1;
    }
  }

  if (status == 0) {
    for (i = 0; i < count; i++) {
      struct memory *mem;
      const struct fault *fault = &list[i].fault;
      if (list[i].mem >= num_mems) {
        continue;
      }
      mem = &mems[list[i].mem];
      mem->faults[mem->num_faults++] = *fault;
      if (fault->kind >= KIND_AF_NONE && fault->kind <= KIND_AF_SHARED) {
        mem->decoder[fault->cell] = (uint8_t)fault->kind;
        mem->decoder_other[fault->cell] = (uint16_t)fault->victim;
      } else {
        mark_hot(mem, fault->cell);
        if (fault->kind == KIND_CFID || fault->kind == KIND_CFST || fault->kind == KIND_CFWD) {
          mark_hot(mem, fault->victim);
        }
      }
      status++;
    }
  }
  free(list);
  return status;
}

void olm_clear_faults(void)
{
  int m;

  for (m = 0; m < MAX_MEMS; m++) {
    mems[m].num_faults = 0;
    memset(mems[m].hot, 0, sizeof mems[m].hot);
    memset(mems[m].hot_io, 0, sizeof mems[m].hot_io);
    memset(mems[m].decoder, 0, sizeof mems[m].decoder);
  }
}

/* Runs */
static int map_addr(const struct memory *mem, int index, int row_fast)
{
  int row_bits = mem->addr_bits - mem->col_bits;

  if (!row_fast) {
    return index;
  }
  return ((index & ((1 << row_bits) - 1)) << mem->col_bits) | (index >> row_bits);
}

static uint64_t background_word(const struct memory *mem, int background, int addr)
{
  const uint64_t odd_bits = 0xAAAAAAAAAAAAAAAAull;
  int col0 = addr & 1;
  int row0 = (addr >> mem->col_bits) & 1;

  switch (background) {
  case OL_BG_CHECKER:
    return row0 ^ col0 ? ~odd_bits : odd_bits;
  case OL_BG_ROW_STRIPE:
    return row0 ? ~0ull : 0;
  case OL_BG_COL_STRIPE:
    return col0 ? ~odd_bits : odd_bits;
  default:
    return 0;
  }
}

static uint64_t misr_next(uint64_t signature, uint64_t data, int width)
{
  uint64_t feedback = (signature >> (width - 1)) & 1 ? 0x1Bu : 0;
  return ((signature << 1) ^ feedback ^ data) & width_mask(width);
}

static void append_log(int mem, int addr, int element, int step, uint64_t mask)
{
  struct log_entry *entry;

  if (log_count == log_capacity) {
    int capacity = log_capacity ? 2 * log_capacity : 256;
    struct log_entry *grown =
        (struct log_entry *)realloc(fail_log, (size_t)capacity * sizeof *fail_log);
    if (grown == NULL) {
      model_error("fail log: out of memory");
      return;
    }
    fail_log = grown;
    log_capacity = capacity;
  }
  entry = &fail_log[log_count++];
  entry->mem = mem;
  entry->addr = addr;
  entry->element = element;
  entry->step = step;
  entry->retention = run_retention;
  entry->mask = mask;
}

static void compare(int m, int addr, int element, int step, uint64_t expected, int misr,
                    int log_en)
{
  struct memory *mem = &mems[m];
  uint64_t actual = read_word(mem, addr);
  uint64_t mask;

  if (misr) {
    mem->misr = misr_next(mem->misr, actual, mem->width);
    return;
  }
  mask = (actual ^ expected) & width_mask(mem->width);
  if (mask == 0) {
    return;
  }
  mem->verdict = OL_VERDICT_FAIL;
  if (!mem->ff_valid) {
    mem->ff_valid = 1;
    mem->ff_addr = addr;
    mem->ff_element = element;
    mem->ff_step = step;
    mem->ff_retention = run_retention;
    mem->ff_expected = expected;
    mem->ff_actual = actual;
  }
  mem->failmap[addr >> mem->col_bits] |= mask;
  if (log_en) {
    append_log(m, addr, element, step, mask);
  }
}

static void run_element(int mem_mask, int element, unsigned word, int index_bits, int background,
                        int either_down, int row_fast, int misr, int log_en)
{
  unsigned order = word & 0x3u;
  int ops = (int)((word >> OL_UC_COUNT_SHIFT) & 0x3u) + 1;
  int count = 1 << index_bits;
  int down;
  int n;
  int step;
  int m;

  if (order == OL_UC_ORDER_EITHER) {
    order = either_down ? OL_UC_ORDER_DOWN : OL_UC_ORDER_UP;
  }
  down = order == OL_UC_ORDER_DOWN;

  for (n = 0; n < count; n++) {
    int index = down ? count - 1 - n : n;
    for (step = 0; step < ops; step++) {
      int is_read = (word & OL_UC_KIND_READ(step)) != 0;
      uint64_t polarity = (word & OL_UC_POL_ONE(step)) ? ~0ull : 0;
      for (m = 0; m < num_mems; m++) {
        struct memory *mem = &mems[m];
        int addr;
        uint64_t data;
        if (!((mem_mask >> m) & 1) || index >= words_of(mem)) {
          continue;
        }
        addr = map_addr(mem, index, row_fast);
        data = (background_word(mem, background, addr) ^ polarity) & width_mask(mem->width);
        if (is_read) {
          compare(m, addr, element, step, data, misr, log_en);
        } else {
          write_word(mem, addr, data, ~0ull);
        }
      }
    }
  }
}

int olm_run(int mem_mask, int alg, int background, int either_down, int addr_mode, int misr,
            int log_en)
{
  int index_bits = 0;
  int element;
  int m;

  if (mem_mask <= 0 || mem_mask >= (1 << num_mems) || alg < 0 || alg > 3 || background < 0 ||
      background > 3 || (either_down & ~1) || (addr_mode & ~1) || (misr & ~1) || (log_en & ~1)) {
    model_error("olm_run: mask 0x%x, algorithm %d, background %d, either_down %d, address mode "
                "%d, misr %d, log %d",
                mem_mask, alg, background, either_down, addr_mode, misr, log_en);
    return -1;
  }
  for (m = 0; m < num_mems; m++) {
    if ((mem_mask >> m) & 1) {
      if (!valid_mem(m, "olm_run")) {
        return -1;
      }
      if (mems[m].addr_bits > index_bits) {
        index_bits = mems[m].addr_bits;
      }
    }
  }

  for (m = 0; m < num_mems; m++) {
    struct memory *mem = &mems[m];
    if ((mem_mask >> m) & 1) {
      mem->verdict = OL_VERDICT_PASS;
      mem->ff_valid = 0;
      mem->ff_addr = mem->ff_element = mem->ff_step = mem->ff_retention = 0;
      mem->ff_expected = mem->ff_actual = 0;
      mem->misr = 0;
      memset(mem->failmap, 0, sizeof mem->failmap);
    }
  }
  if (log_en) {
    log_count = 0;
  }
  run_retention = alg == OL_ALG_RETENTION;

  for (element = 0; element < NUM_ELEMS; element++) {
    unsigned word = (unsigned)olm_program_word(alg, element);
    if (alg == OL_ALG_RETENTION && (word & OL_UC_KIND_READ(0))) {
      for (m = 0; m < num_mems; m++) {
        if ((mem_mask >> m) & 1) {
          retention_pause(&mems[m]);
        }
      }
    }
    run_element(mem_mask, element, word, index_bits, background, either_down, addr_mode, misr,
                log_en);
    if (word & OL_UC_LAST) {
      break;
    }
  }
  return 0;
}

/* In-field window walk over one memory, column-fast. A window saves the words that enter it,
   runs every element over its eight words and restores the words that leave it, so the four
   words shared with the next window keep the data saved when they first entered. */
#define WINDOW_WORDS 8
#define WINDOW_SLIDE 4

int olm_run_infield(int mem, int alg, int background, int either_down)
{
  struct memory *target;
  uint64_t saved[MAX_WORDS];
  int words;
  int base;

  if (!valid_mem(mem, "olm_run_infield") || alg < 0 || alg > 3 || background < 0 ||
      background > 3 || (either_down & ~1)) {
    model_error("olm_run_infield: memory %d, algorithm %d, background %d, either_down %d", mem,
                alg, background, either_down);
    return -1;
  }
  target = &mems[mem];
  words = words_of(target);
  target->verdict = OL_VERDICT_PASS;
  target->ff_valid = 0;
  target->ff_addr = target->ff_element = target->ff_step = target->ff_retention = 0;
  run_retention = alg == OL_ALG_RETENTION;
  target->ff_expected = target->ff_actual = 0;
  target->misr = 0;
  memset(target->failmap, 0, sizeof target->failmap);

  for (base = 0; base + WINDOW_WORDS <= words; base += WINDOW_SLIDE) {
    int first_new = base == 0 ? 0 : WINDOW_WORDS - WINDOW_SLIDE;
    int last_window = base + WINDOW_SLIDE + WINDOW_WORDS > words;
    int leaving = last_window ? WINDOW_WORDS : WINDOW_SLIDE;
    int element;
    int i;

    for (i = first_new; i < WINDOW_WORDS; i++) {
      saved[base + i] = read_word(target, base + i);
    }

    for (element = 0; element < NUM_ELEMS; element++) {
      unsigned word = (unsigned)olm_program_word(alg, element);
      unsigned order = word & 0x3u;
      int ops = (int)((word >> OL_UC_COUNT_SHIFT) & 0x3u) + 1;
      int down;
      int n;

      if (order == OL_UC_ORDER_EITHER) {
        order = either_down ? OL_UC_ORDER_DOWN : OL_UC_ORDER_UP;
      }
      down = order == OL_UC_ORDER_DOWN;
      for (n = 0; n < WINDOW_WORDS; n++) {
        int addr = base + (down ? WINDOW_WORDS - 1 - n : n);
        int step;
        for (step = 0; step < ops; step++) {
          uint64_t polarity = (word & OL_UC_POL_ONE(step)) ? ~0ull : 0;
          uint64_t data = (background_word(target, background, addr) ^ polarity) &
                          width_mask(target->width);
          if (word & OL_UC_KIND_READ(step)) {
            compare(mem, addr, element, step, data, 0, 0);
          } else {
            write_word(target, addr, data, ~0ull);
          }
        }
      }
      if (word & OL_UC_LAST) {
        break;
      }
    }

    for (i = 0; i < leaving; i++) {
      write_word(target, base + i, saved[base + i], ~0ull);
    }
  }
  return 0;
}

/* Run records */
static const struct memory *record(int mem, const char *caller)
{
  if (mem < 0 || mem >= num_mems) {
    model_error("%s: memory %d is not one of the %d", caller, mem, num_mems);
    return NULL;
  }
  return &mems[mem];
}

int olm_verdict(int mem)
{
  const struct memory *entry = record(mem, "olm_verdict");
  return entry ? entry->verdict : -1;
}

int olm_ff_valid(int mem)
{
  const struct memory *entry = record(mem, "olm_ff_valid");
  return entry ? entry->ff_valid : 0;
}

int olm_ff_addr(int mem)
{
  const struct memory *entry = record(mem, "olm_ff_addr");
  return entry ? entry->ff_addr : -1;
}

int olm_ff_element(int mem)
{
  const struct memory *entry = record(mem, "olm_ff_element");
  return entry ? entry->ff_element : -1;
}

int olm_ff_step(int mem)
{
  const struct memory *entry = record(mem, "olm_ff_step");
  return entry ? entry->ff_step : -1;
}

long long olm_ff_expected(int mem)
{
  const struct memory *entry = record(mem, "olm_ff_expected");
  return entry ? (long long)entry->ff_expected : 0;
}

long long olm_ff_actual(int mem)
{
  const struct memory *entry = record(mem, "olm_ff_actual");
  return entry ? (long long)entry->ff_actual : 0;
}

long long olm_misr(int mem)
{
  const struct memory *entry = record(mem, "olm_misr");
  return entry ? (long long)entry->misr : 0;
}

/* Fail log */
static const struct log_entry *log_at(int i, const char *caller)
{
  if (i < 0 || i >= log_count) {
    model_error("%s: entry %d of %d", caller, i, log_count);
    return NULL;
  }
  return &fail_log[i];
}

int olm_log_count(void)
{
  return log_count;
}

int olm_log_mem(int i)
{
  const struct log_entry *entry = log_at(i, "olm_log_mem");
  return entry ? entry->mem : -1;
}

int olm_log_addr(int i)
{
  const struct log_entry *entry = log_at(i, "olm_log_addr");
  return entry ? entry->addr : -1;
}

int olm_log_element(int i)
{
  const struct log_entry *entry = log_at(i, "olm_log_element");
  return entry ? entry->element : -1;
}

int olm_log_step(int i)
{
  const struct log_entry *entry = log_at(i, "olm_log_step");
  return entry ? entry->step : -1;
}

long long olm_log_mask(int i)
{
  const struct log_entry *entry = log_at(i, "olm_log_mask");
  return entry ? (long long)entry->mask : 0;
}

/* Retention marks: a compare of the retention program, whether the option's pass or the program
   selected alone, offline or in-field, carries the retention bit in FF_INFO and in its fail FIFO
   entry */
int olm_ff_retention(int mem)
{
  const struct memory *entry = record(mem, "olm_ff_retention");
  return entry ? entry->ff_retention : -1;
}

int olm_log_retention(int i)
{
  const struct log_entry *entry = log_at(i, "olm_log_retention");
  return entry ? entry->retention : -1;
}

/* Fail map over the programs of one batch, which the retention option runs as two calls of
   olm_run. The map is also written back, so that olm_bira_exhaustive searches the whole batch. */
void olm_failmap_keep(int mem, int restart)
{
  int row;

  if (!valid_mem(mem, "olm_failmap_keep")) {
    return;
  }
  for (row = 0; row < MAX_ROWS; row++) {
    kept_failmap[mem][row] = (restart ? 0 : kept_failmap[mem][row]) | mems[mem].failmap[row];
    mems[mem].failmap[row] = kept_failmap[mem][row];
  }
}

/* 1 if the repair covers every failing cell of the kept map: the cell's row is a spare row or
   its bit is the spare I/O */
int olm_repair_covers(int mem, int row0_en, int row0, int row1_en, int row1, int io_en, int io)
{
  const struct memory *entry;
  uint64_t io_mask;
  int rows;
  int row;

  if (!valid_mem(mem, "olm_repair_covers")) {
    return -1;
  }
  entry = &mems[mem];
  rows = words_of(entry) >> entry->col_bits;
  io_mask = io_en && io < 64 ? 1ull << io : 0;
  for (row = 0; row < rows; row++) {
    if ((row0_en && row == row0) || (row1_en && row == row1)) {
      continue;
    }
    if (kept_failmap[mem][row] & ~io_mask) {
      return 0;
    }
  }
  return 1;
}

/* Redundancy */
void olm_failmap_clear(int mem)
{
  if (valid_mem(mem, "olm_failmap_clear")) {
    memset(mems[mem].failmap, 0, sizeof mems[mem].failmap);
  }
}

void olm_failmap_add(int mem, int addr, long long mask)
{
  if (valid_addr(mem, addr, "olm_failmap_add")) {
    struct memory *entry = &mems[mem];
    entry->failmap[addr >> entry->col_bits] |= (uint64_t)mask & width_mask(entry->width);
  }
}

/* Trying every spare I/O choice and counting the rows it leaves uncovered is the same as trying
   every pair of rows with it, because only rows that still hold a fail can help. No I/O is tried
   first, then the bits in ascending order, and the uncovered rows are taken in ascending order. */
int olm_bira_exhaustive(int mem)
{
  const struct memory *entry;
  int rows;
  int io;
  int row;

  bira_rows[0] = bira_rows[1] = -1;
  bira_io = -1;
  if (!valid_mem(mem, "olm_bira_exhaustive")) {
    return 0;
  }
  entry = &mems[mem];
  rows = words_of(entry) >> entry->col_bits;

  for (io = -1; io < entry->width; io++) {
    uint64_t covered = io < 0 ? 0 : 1ull << io;
    int picked[SPARE_ROWS + 1];
    int found = 0;
    for (row = 0; row < rows && found <= SPARE_ROWS; row++) {
      if (entry->failmap[row] & ~covered) {
        picked[found++] = row;
      }
    }
    if (found <= SPARE_ROWS) {
      bira_rows[0] = found > 0 ? picked[0] : -1;
      bira_rows[1] = found > 1 ? picked[1] : -1;
      bira_io = io;
      return 1;
    }
  }
  return 0;
}

int olm_bira_row(int k)
{
  return k >= 0 && k < SPARE_ROWS ? bira_rows[k] : -1;
}

int olm_bira_io(void)
{
  return bira_io;
}

/* Fuse record */
int olm_fuse_word(int index, int valid_record, int row0_en, int row0, int row1_en, int row1,
                  int io_en, int io)
{
  uint32_t word0;
  uint32_t word1;
  uint32_t parity;

  if (index != 0 && index != 1) {
    model_error("olm_fuse_word: word %d of a record", index);
    return 0;
  }
  word0 = ((uint32_t)row0 & OL_FUSE_ROW_MASK) << OL_FUSE_ROW0_SHIFT |
          (row0_en ? OL_FUSE_ROW0_EN : 0) |
          ((uint32_t)row1 & OL_FUSE_ROW_MASK) << OL_FUSE_ROW1_SHIFT |
          (row1_en ? OL_FUSE_ROW1_EN : 0) | ((uint32_t)io & OL_FUSE_IO_MASK) << OL_FUSE_IO_SHIFT;
  word1 = io_en ? OL_FUSE_W1_IO_EN : 0;
  parity = (word0 ^ word0 >> 8 ^ word0 >> 16 ^ word0 >> 24 ^ word1 ^ word1 >> 8 ^ word1 >> 16) &
           0xFFu;
  if (!valid_record) {
    parity ^= 0x01u;
  }
  word1 |= parity << OL_FUSE_W1_PARITY_SHIFT;
  return (int)(index == 0 ? word0 : word1);
}

/* Soft repair in an in-field walk. A window whose compares failed takes the lowest free row
   entry of the memory's own register for each failing row in ascending order, then runs its
   elements once more if it took one. The slide or close restores the saved words through the
   new mapping, so they land in the spare row. */
#define SOFT_MAX_ROWS 64

struct soft_result {
  int repaired;
  int exhausted;
  int reruns;
  int rerun_fails;
  int count;
  int rows[SOFT_MAX_ROWS];
  int entries[SOFT_MAX_ROWS];
};

static struct soft_result soft_results[MAX_MEMS];
static int infield_log;

static int row_of(const struct memory *mem, int addr)
{
  return (addr >> mem->col_bits) & row_mask(mem);
}

static int entry_naming(const struct memory *mem, int row)
{
  int k;

  for (k = 0; k < SPARE_ROWS; k++) {
    if (mem->row_en[k] && (mem->row[k] & row_mask(mem)) == row) {
      return k;
    }
  }
  return -1;
}

static int free_entry(const struct memory *mem)
{
  int k;

  for (k = 0; k < SPARE_ROWS; k++) {
    if (!mem->row_en[k]) {
      return k;
    }
  }
  return -1;
}

/* One pass of the program over the eight words at base. Returns a mask of the window's word
   offsets whose compares failed. */
static unsigned window_pass(int m, int base, int alg, int background, int either_down)
{
  struct memory *mem = &mems[m];
  unsigned failing = 0;
  int element;

  for (element = 0; element < NUM_ELEMS; element++) {
    unsigned word = (unsigned)olm_program_word(alg, element);
    unsigned order = word & 0x3u;
    int ops = (int)((word >> OL_UC_COUNT_SHIFT) & 0x3u) + 1;
    int n;

    if (order == OL_UC_ORDER_EITHER) {
      order = either_down ? OL_UC_ORDER_DOWN : OL_UC_ORDER_UP;
    }
    for (n = 0; n < WINDOW_WORDS; n++) {
      int offset = order == OL_UC_ORDER_DOWN ? WINDOW_WORDS - 1 - n : n;
      int addr = base + offset;
      int step;
      for (step = 0; step < ops; step++) {
        uint64_t polarity = (word & OL_UC_POL_ONE(step)) ? ~0ull : 0;
        uint64_t data =
            (background_word(mem, background, addr) ^ polarity) & width_mask(mem->width);
        if (!(word & OL_UC_KIND_READ(step))) {
          write_word(mem, addr, data, ~0ull);
          continue;
        }
        if (((read_word(mem, addr) ^ data) & width_mask(mem->width)) != 0) {
          failing |= 1u << offset;
        }
        compare(m, addr, element, step, data, 0, infield_log);
      }
    }
    if (word & OL_UC_LAST) {
      break;
    }
  }
  return failing;
}

/* The failing rows of the window at base take the lowest free entries, in ascending order.
   Returns the number of spares taken. */
static int take_spares(int m, int base, unsigned failing)
{
  struct memory *mem = &mems[m];
  struct soft_result *result = &soft_results[m];
  int taken = 0;
  int last_row = -1;
  int offset;

  for (offset = 0; offset < WINDOW_WORDS; offset++) {
    int row = row_of(mem, base + offset);
    int k;
    if (!((failing >> offset) & 1) || row == last_row) {
      continue;
    }
    last_row = row;
    if (entry_naming(mem, row) >= 0 || (k = free_entry(mem)) < 0) {
      result->exhausted = 1;
      continue;
    }
    mem->row_en[k] = 1;
    mem->row[k] = row;
    if (result->count < SOFT_MAX_ROWS) {
      result->rows[result->count] = row;
      result->entries[result->count] = k;
    }
    result->count++;
    result->repaired = 1;
    taken++;
  }
  return taken;
}

static void soft_repair_window(int m, int base, unsigned failing, int alg, int background,
                               int either_down)
{
  struct soft_result *result = &soft_results[m];

  if (take_spares(m, base, failing) > 0) {
    result->reruns++;
    if (window_pass(m, base, alg, background, either_down) != 0) {
      result->rerun_fails++;
      result->exhausted = 1;
    }
  }
}

int olm_run_infield_soft(int mem, int alg, int background, int either_down, int soft)
{
  struct memory *target;
  uint64_t saved[MAX_WORDS];
  int words;
  int base;

  if (!valid_mem(mem, "olm_run_infield_soft") || alg < 0 || alg > 3 || background < 0 ||
      background > 3 || (either_down & ~1) || (soft & ~1)) {
    model_error("olm_run_infield_soft: memory %d, algorithm %d, background %d, either_down %d, "
                "soft repair %d",
                mem, alg, background, either_down, soft);
    return -1;
  }
  target = &mems[mem];
  words = words_of(target);
  target->verdict = OL_VERDICT_PASS;
  target->ff_valid = 0;
  target->ff_addr = target->ff_element = target->ff_step = target->ff_retention = 0;
  run_retention = alg == OL_ALG_RETENTION;
  target->ff_expected = target->ff_actual = 0;
  target->misr = 0;
  memset(target->failmap, 0, sizeof target->failmap);
  memset(&soft_results[mem], 0, sizeof soft_results[mem]);

  for (base = 0; base + WINDOW_WORDS <= words; base += WINDOW_SLIDE) {
    int first_new = base == 0 ? 0 : WINDOW_WORDS - WINDOW_SLIDE;
    int last_window = base + WINDOW_SLIDE + WINDOW_WORDS > words;
    int leaving = last_window ? WINDOW_WORDS : WINDOW_SLIDE;
    unsigned failing;
    int i;

    for (i = first_new; i < WINDOW_WORDS; i++) {
      saved[base + i] = read_word(target, base + i);
    }
    failing = window_pass(mem, base, alg, background, either_down);
    if (soft && failing != 0) {
      soft_repair_window(mem, base, failing, alg, background, either_down);
    }
    for (i = 0; i < leaving; i++) {
      write_word(target, base + i, saved[base + i], ~0ull);
    }
  }
  return 0;
}

/* Fail logging of later soft-repair walks. The fail log is not cleared, as an in-field start
   leaves the fail FIFO as it is. */
void olm_set_infield_log(int enable)
{
  infield_log = enable != 0;
}

static const struct soft_result *soft_record(int mem, const char *caller)
{
  return record(mem, caller) ? &soft_results[mem] : NULL;
}

int olm_soft_status(int mem)
{
  const struct soft_result *result = soft_record(mem, "olm_soft_status");
  if (result == NULL) {
    return -1;
  }
  return (int)((result->repaired ? OL_MEMST_SOFT_REPAIRED : 0) |
               (result->exhausted ? OL_MEMST_SOFT_EXHAUSTED : 0));
}

int olm_soft_count(int mem)
{
  const struct soft_result *result = soft_record(mem, "olm_soft_count");
  return result ? result->count : -1;
}

int olm_soft_row(int mem, int i)
{
  const struct soft_result *result = soft_record(mem, "olm_soft_row");
  if (result == NULL || i < 0 || i >= result->count || i >= SOFT_MAX_ROWS) {
    model_error("olm_soft_row: memory %d has no soft repair %d", mem, i);
    return -1;
  }
  return result->rows[i];
}

int olm_soft_entry(int mem, int i)
{
  const struct soft_result *result = soft_record(mem, "olm_soft_entry");
  if (result == NULL || i < 0 || i >= result->count || i >= SOFT_MAX_ROWS) {
    model_error("olm_soft_entry: memory %d has no soft repair %d", mem, i);
    return -1;
  }
  return result->entries[i];
}

int olm_soft_reruns(int mem)
{
  const struct soft_result *result = soft_record(mem, "olm_soft_reruns");
  return result ? result->reruns : -1;
}

int olm_soft_rerun_fails(int mem)
{
  const struct soft_result *result = soft_record(mem, "olm_soft_rerun_fails");
  return result ? result->rerun_fails : -1;
}

/* The repair register as REPAIR_W0 (index 0) and REPAIR_W1 (index 1) show it */
int olm_repair_word(int mem, int index)
{
  const struct memory *entry;

  if (!valid_mem(mem, "olm_repair_word")) {
    return 0;
  }
  entry = &mems[mem];
  return olm_fuse_word(index, 1, entry->row_en[0], entry->row[0], entry->row_en[1], entry->row[1],
                       entry->io_en, entry->io);
}

/* A free-row software repair of a memory in service. The row's words are read through the old
   mapping and written back through the new one, which is what the repair window does and what
   the slide or close does when the row sits in the live in-field window. Returns the entry
   taken, -1 when both are in use, or else -2 when an enabled entry already names the row. The
   repair interrupt follows -1 alone, so a row named while both entries are in use gives -1. */
int olm_sw_repair_free(int mem, int row)
{
  struct memory *target;
  uint64_t saved[MAX_COLS];
  int columns;
  int first;
  int k;
  int c;

  if (!valid_mem(mem, "olm_sw_repair_free")) {
    return -1;
  }
  target = &mems[mem];
  if (row < 0 || row > row_mask(target)) {
    model_error("olm_sw_repair_free: row 0x%x is outside memory %d", row, mem);
    return -1;
  }
  k = free_entry(target);
  if (k < 0) {
    return -1;
  }
  if (entry_naming(target, row) >= 0) {
    return -2;
  }
  columns = 1 << target->col_bits;
  first = row << target->col_bits;
  for (c = 0; c < columns; c++) {
    saved[c] = read_word(target, first + c);
  }
  target->row_en[k] = 1;
  target->row[k] = row;
  for (c = 0; c < columns; c++) {
    write_word(target, first + c, saved[c], ~0ull);
  }
  return k;
}

/* A word whose array cells, or the spare cells it now maps to, carry a fault or a decoder
   fault. Tests keep random functional writes off such words while a repair may move them. */
int olm_fault_word(int mem, int addr)
{
  const struct memory *target;
  int slot;

  if (!valid_addr(mem, addr, "olm_fault_word")) {
    return 0;
  }
  target = &mems[mem];
  slot = word_slot(target, addr);
  return target->hot[addr] || target->decoder[addr] != KIND_NONE || target->hot[slot] ||
         (io_bit(target) >= 0 && (target->hot_io[addr] || target->hot_io[slot]));
}

/* Live in-field walk
   The testbench hands over every test-side operation in the order it reaches the macro, and
   every functional access in between. A functional access then lands where the hardware puts
   it: in the array before a word's save and after its restore, in the shadow entry in between.
   A read of a word in service is its save, a write of a redirected word outside a pass is its
   restore, and a pass starts once exactly the eight words of a new window are redirected. */
#define PASS_OPS (NUM_ELEMS * WINDOW_WORDS * 4)
#define SW_NONE (-3)

struct pass_op {
  int addr;
  int read;
  int element;
  int step;
  uint64_t data;
};

struct live_walk {
  int following;
  int walk;
  int alg;
  int background;
  int either_down;
  int soft;
  int base;
  int in_pass;
  int rerun;
  int cut;
  int maybe_restore;
  unsigned failing;
  struct pass_op ops[PASS_OPS];
  int count;
  int next;
  int sw_row;
  int sw_result;
  int redirected_count;
  uint8_t redirected[MAX_WORDS];
  uint64_t shadow[MAX_WORDS];
  long long saves;
  long long restores;
  long long passes;
};

static struct live_walk live[MAX_MEMS];

static struct live_walk *live_of(int mem, const char *caller)
{
  if (!valid_mem(mem, caller)) {
    return NULL;
  }
  if (!live[mem].following) {
    model_error("%s: memory %d is not followed, call olm_live_begin first", caller, mem);
    return NULL;
  }
  return &live[mem];
}

static void build_pass(int m, int base)
{
  struct live_walk *walk = &live[m];
  struct memory *mem = &mems[m];
  int element;

  walk->count = 0;
  walk->next = 0;
  walk->failing = 0;
  for (element = 0; element < NUM_ELEMS; element++) {
    unsigned word = (unsigned)olm_program_word(walk->alg, element);
    unsigned order = word & 0x3u;
    int ops = (int)((word >> OL_UC_COUNT_SHIFT) & 0x3u) + 1;
    int n;

    if (order == OL_UC_ORDER_EITHER) {
      order = walk->either_down ? OL_UC_ORDER_DOWN : OL_UC_ORDER_UP;
    }
    for (n = 0; n < WINDOW_WORDS; n++) {
      int addr = base + (order == OL_UC_ORDER_DOWN ? WINDOW_WORDS - 1 - n : n);
      int step;
      for (step = 0; step < ops; step++) {
        struct pass_op *op = &walk->ops[walk->count++];
        uint64_t polarity = (word & OL_UC_POL_ONE(step)) ? ~0ull : 0;
        op->addr = addr;
        op->read = (word & OL_UC_KIND_READ(step)) != 0;
        op->element = element;
        op->step = step;
        op->data = (background_word(mem, walk->background, addr) ^ polarity) &
                   width_mask(mem->width);
      }
    }
    if (word & OL_UC_LAST) {
      break;
    }
  }
  walk->in_pass = 1;
  walk->passes++;
}

/* Exactly the eight words of a window other than the last one are redirected */
static int window_ready(int m)
{
  struct live_walk *walk = &live[m];
  int words = words_of(&mems[m]);
  int base;
  int i;

  if (!walk->walk || walk->in_pass || walk->redirected_count != WINDOW_WORDS) {
    return -1;
  }
  for (base = 0; base < words && !walk->redirected[base]; base++) {
  }
  if (base % WINDOW_SLIDE != 0 || base + WINDOW_WORDS > words || base == walk->base) {
    return -1;
  }
  for (i = 0; i < WINDOW_WORDS; i++) {
    if (!walk->redirected[base + i]) {
      return -1;
    }
  }
  return base;
}

static int row_redirected(int m, int row)
{
  const struct memory *mem = &mems[m];
  int first = row << mem->col_bits;
  int c;

  for (c = 0; c < (1 << mem->col_bits); c++) {
    if (!live[m].redirected[first + c]) {
      return 0;
    }
  }
  return 1;
}

/* A software request changes the register while its row is redirected */
static void serve_sw_repair(int m)
{
  struct live_walk *walk = &live[m];
  struct memory *mem = &mems[m];
  int k;

  if (walk->sw_row < 0 || !row_redirected(m, walk->sw_row)) {
    return;
  }
  if ((k = free_entry(mem)) < 0) {
    walk->sw_result = -1;
  } else if (entry_naming(mem, walk->sw_row) >= 0) {
    walk->sw_result = -2;
  } else {
    mem->row_en[k] = 1;
    mem->row[k] = walk->sw_row;
    walk->sw_result = k;
  }
  walk->sw_row = -1;
}

static void end_pass(int m)
{
  struct live_walk *walk = &live[m];
  struct soft_result *result = &soft_results[m];

  walk->in_pass = 0;
  if (walk->rerun) {
    walk->rerun = 0;
    if (walk->failing != 0) {
      result->rerun_fails++;
      result->exhausted = 1;
    }
  } else if (walk->soft && walk->failing != 0 && !walk->cut &&
             take_spares(m, walk->base, walk->failing) > 0) {
    result->reruns++;
    walk->rerun = 1;
    build_pass(m, walk->base);
    return;
  }
  serve_sw_repair(m);
}

/* The ambiguous write after a cut was a restore: the pass ends and the word is in service, with
   any functional write it took since then */
static void resolve_restore(int m)
{
  struct live_walk *walk = &live[m];
  int addr = walk->maybe_restore;

  write_word(&mems[m], addr, walk->shadow[addr], ~0ull);
  walk->redirected[addr] = 0;
  walk->redirected_count--;
  walk->restores++;
  walk->in_pass = 0;
  walk->rerun = 0;
  walk->maybe_restore = -1;
}

int olm_live_begin(int mem)
{
  if (!valid_mem(mem, "olm_live_begin")) {
    return -1;
  }
  memset(&live[mem], 0, sizeof live[mem]);
  live[mem].following = 1;
  live[mem].base = -1;
  live[mem].sw_row = -1;
  live[mem].sw_result = SW_NONE;
  live[mem].maybe_restore = -1;
  return 0;
}

int olm_live_walk(int mem, int alg, int background, int either_down, int soft)
{
  struct live_walk *walk = live_of(mem, "olm_live_walk");
  struct memory *target;

  if (walk == NULL || alg < 0 || alg > 3 || background < 0 || background > 3 ||
      (either_down & ~1) || (soft & ~1) || walk->redirected_count != 0) {
    model_error("olm_live_walk: memory %d, algorithm %d, background %d, either_down %d, soft "
                "repair %d",
                mem, alg, background, either_down, soft);
    return -1;
  }
  target = &mems[mem];
  target->verdict = OL_VERDICT_PASS;
  target->ff_valid = 0;
  target->ff_addr = target->ff_element = target->ff_step = target->ff_retention = 0;
  target->ff_expected = target->ff_actual = 0;
  target->misr = 0;
  memset(target->failmap, 0, sizeof target->failmap);
  memset(&soft_results[mem], 0, sizeof soft_results[mem]);
  run_retention = alg == OL_ALG_RETENTION;
  walk->walk = 1;
  walk->alg = alg;
  walk->background = background;
  walk->either_down = either_down;
  walk->soft = soft;
  walk->base = -1;
  walk->in_pass = 0;
  walk->rerun = 0;
  walk->cut = 0;
  walk->passes = 0;
  return 0;
}

int olm_live_test_op(int mem, int addr, int we, long long data, long long mask)
{
  struct live_walk *walk = live_of(mem, "olm_live_test_op");
  struct memory *target;
  uint64_t wmask;
  int base;

  if (walk == NULL || !valid_addr(mem, addr, "olm_live_test_op")) {
    return -1;
  }
  target = &mems[mem];
  wmask = width_mask(target->width);

  /* After a cut, a pass write whose data equals the word's shadow entry may have been the first
     restore of the close. The next operation decides: another pass operation confirms the pass,
     anything else makes the write a restore. */
  if (walk->maybe_restore >= 0) {
    struct pass_op *op = &walk->ops[walk->next];
    if (!(walk->in_pass && op->addr == addr && op->read == !we &&
          (op->read || (((uint64_t)data ^ op->data) & wmask) == 0))) {
      resolve_restore(mem);
    }
    walk->maybe_restore = -1;
  }

  if (walk->in_pass) {
    struct pass_op *op = &walk->ops[walk->next];
    if (op->addr == addr && op->read == !we &&
        (op->read || (((uint64_t)data ^ op->data) & wmask) == 0)) {
      if (walk->cut && !op->read && walk->redirected[addr] &&
          ((op->data ^ walk->shadow[addr]) & wmask) == 0 && ((uint64_t)mask & wmask) == wmask) {
        walk->maybe_restore = addr;
      }
      if (op->read) {
        if (((read_word(target, addr) ^ op->data) & wmask) != 0) {
          walk->failing |= 1u << (addr - walk->base);
        }
        compare(mem, addr, op->element, op->step, op->data, 0, infield_log);
      } else {
        write_word(target, addr, op->data, ~0ull);
      }
      if (++walk->next == walk->count) {
        end_pass(mem);
      }
      return 0;
    }
    if (!walk->cut) {
      model_error("olm_live_test_op: memory %d %s 0x%x, expected %s 0x%x (element %d, step %d)",
                  mem, we ? "write" : "read", addr, op->read ? "read" : "write", op->addr,
                  op->element, op->step);
      return -1;
    }
    walk->in_pass = 0;
    walk->rerun = 0;
  }

  if (!we) {
    if (walk->redirected[addr]) {
      model_error("olm_live_test_op: memory %d read of 0x%x, which is redirected, outside a pass",
                  mem, addr);
      return -1;
    }
    walk->shadow[addr] = read_word(target, addr);
    walk->redirected[addr] = 1;
    walk->redirected_count++;
    walk->saves++;
  } else {
    if (!walk->redirected[addr]) {
      model_error("olm_live_test_op: memory %d write of 0x%x, a word in service", mem, addr);
      return -1;
    }
    if (walk->sw_row == row_of(target, addr) &&
        walk->redirected_count == 1 << target->col_bits) {
      serve_sw_repair(mem);
    }
    if ((((uint64_t)data ^ walk->shadow[addr]) & wmask) != 0 || ((uint64_t)mask & wmask) != wmask) {
      model_error("olm_live_test_op: memory %d restore of 0x%x writes 0x%llx with mask 0x%llx, "
                  "shadow 0x%llx",
                  mem, addr, (unsigned long long)(data & wmask), (unsigned long long)(mask & wmask),
                  (unsigned long long)walk->shadow[addr]);
      return -1;
    }
    write_word(target, addr, walk->shadow[addr], ~0ull);
    walk->redirected[addr] = 0;
    walk->redirected_count--;
    walk->restores++;
  }

  /* A cut stays until the walk ends, because an abort can meet the saves of a window whose
     pass then never runs */
  base = window_ready(mem);
  if (base >= 0) {
    walk->base = base;
    walk->rerun = 0;
    build_pass(mem, base);
  }
  return 0;
}

void olm_live_write(int mem, int addr, long long data, long long bmask)
{
  struct live_walk *walk = live_of(mem, "olm_live_write");
  uint64_t mask;

  if (walk == NULL || !valid_addr(mem, addr, "olm_live_write")) {
    return;
  }
  if (!walk->redirected[addr]) {
    write_word(&mems[mem], addr, (uint64_t)data, (uint64_t)bmask);
    return;
  }
  mask = (uint64_t)bmask & width_mask(mems[mem].width);
  walk->shadow[addr] = (walk->shadow[addr] & ~mask) | ((uint64_t)data & mask);
}

long long olm_live_read(int mem, int addr)
{
  struct live_walk *walk = live_of(mem, "olm_live_read");

  if (walk == NULL || !valid_addr(mem, addr, "olm_live_read")) {
    return 0;
  }
  if (walk->redirected[addr]) {
    return (long long)walk->shadow[addr];
  }
  return (long long)read_word(&mems[mem], addr);
}

/* An abort or a controller reset may cut the pass in progress short */
void olm_live_cut(int mem)
{
  struct live_walk *walk = live_of(mem, "olm_live_cut");
  if (walk != NULL) {
    walk->cut = 1;
  }
}

/* A collar reset drops the live window without a restore. The words return to the array as they
   stand, the pass in progress ends and a waiting software request is dropped. */
void olm_live_drop(int mem)
{
  struct live_walk *walk = live_of(mem, "olm_live_drop");

  if (walk == NULL) {
    return;
  }
  memset(walk->redirected, 0, sizeof walk->redirected);
  walk->redirected_count = 0;
  walk->in_pass = 0;
  walk->rerun = 0;
  walk->cut = 0;
  walk->base = -1;
  walk->sw_row = -1;
  walk->maybe_restore = -1;
}

/* A free-row software request. The register changes once the row is redirected, at the end of
   a pass or before the first restore of a repair window that holds the row alone. */
int olm_live_sw_repair(int mem, int row)
{
  struct live_walk *walk = live_of(mem, "olm_live_sw_repair");

  if (walk == NULL || row < 0 || row > row_mask(&mems[mem]) || walk->sw_row >= 0) {
    model_error("olm_live_sw_repair: memory %d row 0x%x", mem, row);
    return -1;
  }
  walk->sw_row = row;
  walk->sw_result = SW_NONE;
  return 0;
}

/* The entry the last request took, -1 none free, -2 row already in a spare, -3 not served */
int olm_live_sw_result(int mem)
{
  struct live_walk *walk = live_of(mem, "olm_live_sw_result");
  return walk == NULL ? SW_NONE : walk->sw_result;
}

/* The walk is over. Returns the number of passes, or -1 when a word is still redirected or a
   pass was left unfinished. */
int olm_live_walk_end(int mem)
{
  struct live_walk *walk = live_of(mem, "olm_live_walk_end");

  if (walk == NULL) {
    return -1;
  }
  walk->walk = 0;
  if (walk->maybe_restore >= 0) {
    resolve_restore(mem);
  }
  if (walk->redirected_count != 0 || (walk->in_pass && !walk->cut)) {
    model_error("olm_live_walk_end: memory %d has %d words redirected%s", mem,
                walk->redirected_count, walk->in_pass ? " and a pass in progress" : "");
    return -1;
  }
  walk->in_pass = 0;
  return (int)walk->passes;
}

int olm_live_end(int mem)
{
  struct live_walk *walk = live_of(mem, "olm_live_end");
  int busy;

  if (walk == NULL) {
    return -1;
  }
  busy = walk->redirected_count != 0 || walk->sw_row >= 0;
  if (busy) {
    model_error("olm_live_end: memory %d has %d words redirected and request row %d", mem,
                walk->redirected_count, walk->sw_row);
  }
  walk->following = 0;
  return busy ? -1 : 0;
}

/* Instance contexts
   A testbench with several instances keeps one model state per instance and switches between
   them. Only the memories in use are copied, so a switch is cheap at small builds. */
#define MAX_CONTEXTS 4

struct context {
  struct memory mems[MAX_MEMS];
  int num_mems;
  long long retention_delay;
  unsigned ucode_ram[2][NUM_ELEMS];
  struct log_entry *fail_log;
  int log_count;
  int log_capacity;
  int bira_rows[SPARE_ROWS];
  int bira_io;
};

static struct context *contexts[MAX_CONTEXTS];
static int context_now;

static void context_save(struct context *saved)
{
  memcpy(saved->mems, mems, (size_t)num_mems * sizeof mems[0]);
  saved->num_mems = num_mems;
  saved->retention_delay = retention_delay;
  memcpy(saved->ucode_ram, ucode_ram, sizeof ucode_ram);
  saved->fail_log = fail_log;
  saved->log_count = log_count;
  saved->log_capacity = log_capacity;
  memcpy(saved->bira_rows, bira_rows, sizeof bira_rows);
  saved->bira_io = bira_io;
}

static void context_load(const struct context *saved)
{
  memcpy(mems, saved->mems, (size_t)saved->num_mems * sizeof mems[0]);
  num_mems = saved->num_mems;
  retention_delay = saved->retention_delay;
  memcpy(ucode_ram, saved->ucode_ram, sizeof ucode_ram);
  fail_log = saved->fail_log;
  log_count = saved->log_count;
  log_capacity = saved->log_capacity;
  memcpy(bira_rows, saved->bira_rows, sizeof bira_rows);
  bira_io = saved->bira_io;
}

static struct context *context_at(int index)
{
  if (contexts[index] == NULL) {
    contexts[index] = (struct context *)calloc(1, sizeof *contexts[index]);
    if (contexts[index] != NULL) {
      contexts[index]->bira_rows[0] = contexts[index]->bira_rows[1] = -1;
      contexts[index]->bira_io = -1;
    }
  }
  return contexts[index];
}

/* A context seen for the first time starts empty, as after olm_reset with no memory */
int olm_select(int index)
{
  struct context *leaving;
  struct context *entering;

  if (index < 0 || index >= MAX_CONTEXTS) {
    model_error("olm_select: context %d", index);
    return -1;
  }
  if (index == context_now) {
    return 0;
  }
  leaving = context_at(context_now);
  entering = context_at(index);
  if (leaving == NULL || entering == NULL) {
    model_error("olm_select: out of memory");
    return -1;
  }
  context_save(leaving);
  context_load(entering);
  context_now = index;
  return 0;
}
