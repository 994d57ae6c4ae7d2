/* Reference model self-test, with results worked out by hand */

#define _POSIX_C_SOURCE 200809L

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/stat.h>
#include <unistd.h>

#include "../../sw/ol_regs.h"
#include "ol_model.h"

#define ONES32 0xFFFFFFFFll
#define ONES64 (-1ll)

static int passed;
static int failed;
static const char *case_dir = "dv/tests/cases";
static char scratch_dir[256];
static int saved_stderr = -1;
static char error_path[300];

static void expect(const char *what, long long got, long long want)
{
  if (got == want) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: got 0x%llx, expected 0x%llx\n", what, got, want);
  }
}

/* Model errors go to stderr. While a test provokes one on purpose we catch it in a file, to keep
   the log clean and to check that the model did complain. */
static void errors_begin(void)
{
  int fd;

  fflush(stderr);
  snprintf(error_path, sizeof error_path, "%s/olm_errors_XXXXXX", scratch_dir);
  fd = mkstemp(error_path);
  if (fd < 0) {
    perror("mkstemp");
    exit(2);
  }
  saved_stderr = dup(2);
  dup2(fd, 2);
  close(fd);
}

static void errors_end(const char *what)
{
  struct stat info;

  fflush(stderr);
  dup2(saved_stderr, 2);
  close(saved_stderr);
  expect(what, stat(error_path, &info) == 0 && info.st_size > 0, 1);
  unlink(error_path);
}

static int load_text(const char *text)
{
  char path[300];
  FILE *file;
  int fd;
  int count;

  snprintf(path, sizeof path, "%s/olm_faults_XXXXXX", scratch_dir);
  fd = mkstemp(path);
  if (fd < 0 || (file = fdopen(fd, "w")) == NULL) {
    perror("fault list");
    exit(2);
  }
  fputs(text, file);
  fclose(file);
  count = olm_load_faults(path);
  unlink(path);
  return count;
}

static int load_case(const char *name)
{
  char path[512];

  snprintf(path, sizeof path, "%s/%s", case_dir, name);
  return olm_load_faults(path);
}

/* One memory of 4,096 words of 32 bits with 2 column bits, cleared */
static void setup_default(void)
{
  olm_reset(1);
  olm_set_geom(0, 12, 32, 2);
}

/* The sixteen-memory build, as ol_pkg::GEOM_MIXED gives it */
static void setup_mixed(void)
{
  static const int geometry[16][3] = {{12, 32, 2}, {8, 8, 1},   {13, 64, 2}, {10, 16, 1},
                                      {11, 64, 2}, {9, 32, 2},  {12, 16, 1}, {8, 48, 2},
                                      {10, 32, 2}, {11, 8, 1},  {9, 64, 1},  {8, 24, 2},
                                      {10, 64, 2}, {12, 8, 2},  {9, 16, 1},  {11, 40, 2}};
  int m;

  olm_reset(16);
  for (m = 0; m < 16; m++) {
    olm_set_geom(m, geometry[m][0], geometry[m][1], geometry[m][2]);
  }
}

static int march_cm(int mask)
{
  return olm_run(mask, OL_ALG_ROM, OL_BG_SOLID, 0, 0, 0, 1);
}

static void expect_ff(const char *what, int mem, int element, int step, int addr,
                      long long expected, long long actual)
{
  char label[160];

  snprintf(label, sizeof label, "%s: verdict", what);
  expect(label, olm_verdict(mem), OL_VERDICT_FAIL);
  snprintf(label, sizeof label, "%s: first fail valid", what);
  expect(label, olm_ff_valid(mem), 1);
  snprintf(label, sizeof label, "%s: first fail element", what);
  expect(label, olm_ff_element(mem), element);
  snprintf(label, sizeof label, "%s: first fail step", what);
  expect(label, olm_ff_step(mem), step);
  snprintf(label, sizeof label, "%s: first fail address", what);
  expect(label, olm_ff_addr(mem), addr);
  snprintf(label, sizeof label, "%s: first fail expected", what);
  expect(label, olm_ff_expected(mem), expected);
  snprintf(label, sizeof label, "%s: first fail actual", what);
  expect(label, olm_ff_actual(mem), actual);
}

static void expect_pass(const char *what, int mem)
{
  char label[160];

  snprintf(label, sizeof label, "%s: verdict", what);
  expect(label, olm_verdict(mem), OL_VERDICT_PASS);
  snprintf(label, sizeof label, "%s: first fail valid", what);
  expect(label, olm_ff_valid(mem), 0);
}

static void expect_log(const char *what, int i, int addr, int element, int step, long long mask)
{
  char label[160];

  snprintf(label, sizeof label, "%s: log %d address", what, i);
  expect(label, olm_log_addr(i), addr);
  snprintf(label, sizeof label, "%s: log %d element", what, i);
  expect(label, olm_log_element(i), element);
  snprintf(label, sizeof label, "%s: log %d step", what, i);
  expect(label, olm_log_step(i), step);
  snprintf(label, sizeof label, "%s: log %d mask", what, i);
  expect(label, olm_log_mask(i), mask);
}

/* Microcode and registers */
static void test_programs(void)
{
  static const int march[] = {0x0002, 0x0124, 0x0064, 0x0125, 0x0065, 0x0032};
  static const int retention[] = {0x0002, 0x0022, 0x0042, 0x0072};
  int e;

  for (e = 0; e < 6; e++) {
    expect("March C- ROM word", olm_program_word(OL_ALG_ROM, e), march[e]);
  }
  for (e = 0; e < 4; e++) {
    expect("retention pass word", olm_program_word(OL_ALG_RETENTION, e), retention[e]);
  }
}

static void test_registers(void)
{
  expect("ID", olm_reg("ID"), 0x000);
  expect("CMD", olm_reg("CMD"), 0x004);
  expect("SW_REPAIR", olm_reg("SW_REPAIR"), 0x04C);
  expect("FF_INFO", olm_reg("FF_INFO"), 0x104);
  expect("REPAIR_W1", olm_reg("REPAIR_W1"), 0x12C);
  expect("MEM_CFG(3)", olm_reg("MEM_CFG(3)"), 0x08C);
  expect("MEM_CFG[15]", olm_reg("MEM_CFG[15]"), 0x0BC);
  expect("UCODE0(0)", olm_reg("UCODE0(0)"), 0x200);
  expect("UCODE1[15]", olm_reg("UCODE1[15]"), 0x27C);
  expect("unknown name", olm_reg("CMDX"), 0xFFFFFFFFll);
  expect("index out of range", olm_reg("MEM_CFG(16)"), 0xFFFFFFFFll);
  expect("unclosed index", olm_reg("UCODE0(3"), 0xFFFFFFFFll);
  expect("mixed brackets", olm_reg("UCODE0(3]"), 0xFFFFFFFFll);
}

/* Fuse words: 0x168AD123 has bytes 16 8A D1 23, word 1 adds 01, so the parity is 0x6F. */
static void test_fuse(void)
{
  expect("fuse word 0", (unsigned)olm_fuse_word(0, 1, 1, 0x123, 1, 0x456, 1, 5), 0x168AD123);
  expect("fuse word 1", (unsigned)olm_fuse_word(1, 1, 1, 0x123, 1, 0x456, 1, 5), 0x6F000001);
  expect("fuse word 1, bad parity", (unsigned)olm_fuse_word(1, 0, 1, 0x123, 1, 0x456, 1, 5),
         0x6E000001);
  expect("fuse word 0, row 0 and I/O 63", (unsigned)olm_fuse_word(0, 1, 1, 0xFFF, 0, 0, 1, 63),
         0xFC001FFF);
  expect("fuse word 1, row 0 and I/O 63", (unsigned)olm_fuse_word(1, 1, 1, 0xFFF, 0, 0, 1, 63),
         0x1D000001);
  expect("empty record word 1", (unsigned)olm_fuse_word(1, 1, 0, 0, 0, 0, 0, 0), 0);
}

/* March C- on solid backgrounds, column-fast */
static void test_stuck_at(void)
{
  setup_default();
  expect("stuck-at-1 load", load_text("0 sa1 5.3\n"), 1);
  expect("stuck-at-1 run", march_cm(1), 0);
  expect_ff("stuck-at-1", 0, 1, 0, 5, 0, 0x8);
  expect("stuck-at-1 log count", olm_log_count(), 3);
  expect_log("stuck-at-1", 0, 5, 1, 0, 0x8);
  expect_log("stuck-at-1", 1, 5, 3, 0, 0x8);
  expect_log("stuck-at-1", 2, 5, 5, 0, 0x8);
  expect("stuck-at-1 log memory", olm_log_mem(2), 0);
  olm_run(1, OL_ALG_ROM, OL_BG_SOLID, 0, 0, 0, 0);
  expect("a run without logging keeps the log", olm_log_count(), 3);

  setup_default();
  load_text("0 sa0 5.3\n");
  march_cm(1);
  expect_ff("stuck-at-0", 0, 2, 0, 5, ONES32, 0xFFFFFFF7);
  expect("stuck-at-0 log count", olm_log_count(), 2);
  expect_log("stuck-at-0", 1, 5, 4, 0, 0x8);

  setup_default();
  march_cm(1);
  expect_pass("fault-free", 0);
  expect("fault-free log count", olm_log_count(), 0);
  expect("fault-free contents", olm_peek(0, 4095), 0);
}

static void test_transition(void)
{
  setup_default();
  load_text("0 tf_up 9.0\n");
  march_cm(1);
  expect_ff("transition up", 0, 2, 0, 9, ONES32, 0xFFFFFFFE);
  expect("transition up log count", olm_log_count(), 2);
  expect_log("transition up", 1, 9, 4, 0, 0x1);

  setup_default();
  load_text("0 tf_down 9.0\n");
  olm_poke(0, 9, 1);
  march_cm(1);
  expect_ff("transition down, preload 1", 0, 1, 0, 9, 0, 0x1);
}

static void test_coupling(void)
{
  setup_default();
  load_text("0 cfid 10.0 up 20.0 1\n");
  march_cm(1);
  expect_ff("idempotent coupling", 0, 1, 0, 20, 0, 0x1);
  expect("idempotent coupling log count", olm_log_count(), 1);

  setup_default();
  load_text("0 cfst 100.0 1 200.0 0\n");
  march_cm(1);
  expect_ff("state coupling", 0, 2, 0, 200, ONES32, 0xFFFFFFFE);
}

/* {up(w0); up(r0,w1); up(r1,w1,r1)}: 0x0002, 0x0124 and 0x0778 */
static void test_write_disturb(void)
{
  setup_default();
  load_text("0 cfwd 7.2 1 7.2\n");
  olm_poke(0, 7, ONES32);
  march_cm(1);
  expect_pass("w1 disturb under March C-", 0);

  olm_set_ucode(0, 0, 0x0002);
  olm_set_ucode(0, 1, 0x0124);
  olm_set_ucode(0, 2, 0x0778);
  expect("read-write-read run", olm_run(1, OL_ALG_RAM0, OL_BG_SOLID, 0, 0, 0, 1), 0);
  expect_ff("w1 disturb under r1,w1,r1", 0, 2, 2, 7, ONES32, 0xFFFFFFFB);
  expect("w1 disturb log count", olm_log_count(), 1);

  setup_default();
  load_text("0 cfwd 7.2 1 9.2\n");
  olm_set_ucode(1, 0, 0x0002);
  olm_set_ucode(1, 1, 0x0124);
  olm_set_ucode(1, 2, 0x0778);
  olm_run(1, OL_ALG_RAM1, OL_BG_SOLID, 0, 0, 0, 1);
  expect_ff("w1 disturb on another cell", 0, 2, 0, 9, ONES32, 0xFFFFFFFB);

  setup_default();
  load_text("0 cfwd 0x55.6 0 0x55.6\n");
  olm_poke(0, 0x55, 0x40);
  march_cm(1);
  expect_pass("w0 disturb, cell preloaded with 1", 0);
  march_cm(1);
  expect_ff("w0 disturb, second run", 0, 1, 0, 0x55, 0, 0x40);
}

static void test_decoder(void)
{
  setup_default();
  load_text("0 af_none 30\n");
  march_cm(1);
  expect_ff("no cell", 0, 2, 0, 30, ONES32, 0);

  setup_default();
  load_text("0 af_shared 40 50\n");
  march_cm(1);
  expect_ff("shared cell", 0, 1, 0, 50, 0, ONES32);

  setup_default();
  load_text("0 af_extra 60 61\n");
  march_cm(1);
  expect_ff("extra cell above", 0, 1, 0, 61, 0, ONES32);

  setup_default();
  load_text("0 af_extra 70 69\n");
  march_cm(1);
  expect_ff("extra cell below", 0, 2, 0, 70, ONES32, 0);
}

/* Address 0 is row 0 column 0, address 4 row 1 column 0, address 1 row 0 column 1. */
static void test_backgrounds(void)
{
  setup_default();
  load_text("0 sa0 0.1\n");
  olm_run(1, OL_ALG_ROM, OL_BG_CHECKER, 0, 0, 0, 0);
  expect_ff("checkerboard, row 0", 0, 1, 0, 0, 0xAAAAAAAA, 0xAAAAAAA8);

  setup_default();
  load_text("0 sa0 4.1\n");
  olm_run(1, OL_ALG_ROM, OL_BG_CHECKER, 0, 0, 0, 0);
  expect_ff("checkerboard, row 1", 0, 2, 0, 4, 0xAAAAAAAA, 0xAAAAAAA8);

  setup_default();
  load_text("0 sa1 1.1\n");
  olm_run(1, OL_ALG_ROM, OL_BG_CHECKER, 0, 0, 0, 0);
  expect_ff("checkerboard, column 1", 0, 1, 0, 1, 0x55555555, 0x55555557);

  setup_default();
  load_text("0 sa0 5.3\n");
  olm_run(1, OL_ALG_ROM, OL_BG_CHECKER, 0, 0, 0, 0);
  expect_ff("checkerboard, row 1 column 1", 0, 1, 0, 5, 0xAAAAAAAA, 0xAAAAAAA2);

  setup_default();
  load_text("0 sa1 4.0\n");
  olm_run(1, OL_ALG_ROM, OL_BG_ROW_STRIPE, 0, 0, 0, 0);
  expect_ff("row stripes", 0, 2, 0, 4, 0, 0x1);

  setup_default();
  load_text("0 sa1 1.1\n");
  olm_run(1, OL_ALG_ROM, OL_BG_COL_STRIPE, 0, 0, 0, 0);
  expect_ff("column stripes", 0, 1, 0, 1, 0x55555555, 0x55555557);

  setup_default();
  load_text("0 sa0 4.1\n");
  olm_run(1, OL_ALG_ROM, OL_BG_COL_STRIPE, 0, 0, 0, 0);
  expect_ff("column stripes, row 1", 0, 1, 0, 4, 0xAAAAAAAA, 0xAAAAAAA8);
}

/* With 8 address bits and 1 column bit, row-fast index 1 is address 2 and index 128 address 1. */
static void test_row_fast(void)
{
  olm_reset(1);
  olm_set_geom(0, 8, 8, 1);
  load_text("0 sa1 1.0\n0 sa1 2.0\n");
  olm_run(1, OL_ALG_ROM, OL_BG_SOLID, 0, 1, 0, 1);
  expect_ff("row-fast", 0, 1, 0, 2, 0, 0x1);
  expect("row-fast log count", olm_log_count(), 6);
  expect_log("row-fast", 1, 1, 1, 0, 0x1);
  expect_log("row-fast", 2, 1, 3, 0, 0x1);
  expect_log("row-fast", 3, 2, 3, 0, 0x1);
  expect_log("row-fast", 4, 2, 5, 0, 0x1);
  expect_log("row-fast", 5, 1, 5, 0, 0x1);

  olm_run(1, OL_ALG_ROM, OL_BG_SOLID, 1, 1, 0, 1);
  expect_log("row-fast, either down", 4, 1, 5, 0, 0x1);
  expect_log("row-fast, either down", 5, 2, 5, 0, 0x1);

  /* Memory 1 runs beside a memory of 512 words and keeps its own map. */
  olm_reset(2);
  olm_set_geom(0, 9, 16, 1);
  olm_set_geom(1, 8, 8, 1);
  load_text("0 sa1 3.0\n1 sa1 1.0\n1 sa1 2.0\n");
  olm_run(3, OL_ALG_ROM, OL_BG_SOLID, 0, 1, 0, 0);
  expect_ff("batch, larger memory", 0, 1, 0, 3, 0, 0x1);
  expect_ff("batch, smaller memory", 1, 1, 0, 2, 0, 0x1);
}

/* S' = {S[6:0],0} ^ (S[7] ? 0x1B : 0) ^ d gives 0xC1, then 0x82 ^ 0x1B = 0x99, then
   0x32 ^ 0x1B ^ 0x01 = 0x28. */
static void test_misr(void)
{
  olm_reset(1);
  olm_set_geom(0, 8, 8, 1);
  olm_poke(0, 253, 0xC1);
  olm_poke(0, 255, 0x01);
  olm_set_ucode(1, 0, 0x0030);
  olm_run(1, OL_ALG_RAM1, OL_BG_SOLID, 0, 0, 1, 1);
  expect("signature", olm_misr(0), 0x28);
  expect_pass("signature run", 0);
  expect("signature run log count", olm_log_count(), 0);
}

static void test_repair(void)
{
  setup_default();
  load_text("0 sa1 5.3\n");
  olm_set_repair(0, 1, 1, 0, 0, 0, 0);
  march_cm(1);
  expect_pass("array fault under spare row 0", 0);
  olm_set_repair(0, 0, 0, 0, 0, 1, 3);
  march_cm(1);
  expect_pass("array fault under the spare I/O", 0);
  olm_set_repair(0, 0, 0, 0, 0, 1, 40);
  march_cm(1);
  expect_ff("spare I/O beyond the width", 0, 1, 0, 5, 0, 0x8);

  setup_default();
  load_text("0 sa1 s0.1.3\n");
  olm_set_repair(0, 1, 1, 0, 0, 0, 0);
  march_cm(1);
  expect_ff("spare row 0 fault", 0, 1, 0, 5, 0, 0x8);
  olm_set_repair(0, 0, 0, 0, 0, 0, 0);
  march_cm(1);
  expect_pass("spare row 0 fault, no repair", 0);

  setup_default();
  load_text("0 sa1 s1.1.3\n");
  olm_set_repair(0, 1, 1, 1, 1, 0, 0);
  march_cm(1);
  expect_pass("both entries on one row, entry 0 wins", 0);
  olm_set_repair(0, 0, 1, 1, 1, 0, 0);
  march_cm(1);
  expect_ff("spare row 1 fault", 0, 1, 0, 5, 0, 0x8);

  setup_default();
  load_text("0 sa0 io.5\n");
  olm_set_repair(0, 0, 0, 0, 0, 1, 3);
  march_cm(1);
  expect_ff("spare I/O fault", 0, 2, 0, 5, ONES32, 0xFFFFFFF7);

  setup_default();
  load_text("0 sa0 io.s0.1\n");
  olm_set_repair(0, 1, 1, 0, 0, 1, 3);
  march_cm(1);
  expect_ff("spare I/O cell of a spare-row word", 0, 2, 0, 5, ONES32, 0xFFFFFFF7);
  olm_set_repair(0, 1, 1, 0, 0, 0, 0);
  march_cm(1);
  expect_pass("spare I/O cell of a spare-row word, no I/O repair", 0);
}

/* Retention pass {w0; pause; r0; w1; pause; r1} */
static void test_retention(void)
{
  setup_default();
  load_text("0 ret 100.0 1 1000\n0 ret 200.1 0 50\n");
  olm_set_retention_delay(1000);
  expect("retention run", olm_run(1, OL_ALG_RETENTION, OL_BG_SOLID, 0, 0, 0, 1), 0);
  expect_ff("retention", 0, 1, 0, 200, 0, 0x2);
  expect("retention log count", olm_log_count(), 2);
  expect_log("retention", 1, 100, 3, 0, 0x1);

  olm_set_retention_delay(999);
  olm_run(1, OL_ALG_RETENTION, OL_BG_SOLID, 0, 0, 0, 1);
  expect_ff("retention, short pause", 0, 1, 0, 200, 0, 0x2);
  expect("retention, short pause log count", olm_log_count(), 1);

  olm_set_retention_delay(49);
  olm_run(1, OL_ALG_RETENTION, OL_BG_SOLID, 0, 0, 0, 1);
  expect_pass("retention, shorter pause", 0);

  olm_set_retention_delay(1000);
  march_cm(1);
  expect_pass("retention under March C-", 0);
}

/* Retention marks and the kept fail map */
static void test_retention_marks(void)
{
  int i;

  setup_default();
  load_text("0 sa1 100.0\n0 ret 200.1 0 1000\n");
  olm_set_retention_delay(1000);
  march_cm(1);
  olm_failmap_keep(0, 1);
  expect("retention mark, March C- record", olm_ff_retention(0), 0);
  olm_run(1, OL_ALG_ROM, OL_BG_SOLID, 0, 0, 0, 1);
  for (i = 0; i < olm_log_count(); i++) {
    expect("retention mark, March C- entry", olm_log_retention(i), 0);
  }
  olm_run(1, OL_ALG_RETENTION, OL_BG_SOLID, 0, 0, 0, 1);
  olm_failmap_keep(0, 0);
  expect("retention mark, retention pass record", olm_ff_retention(0), 1);
  expect("retention mark, retention pass entries", olm_log_count(), 2);
  for (i = 0; i < olm_log_count(); i++) {
    expect("retention mark, retention pass entry", olm_log_retention(i), 1);
  }

  expect("kept map, no repair", olm_repair_covers(0, 0, 0, 0, 0, 0, 0), 0);
  expect("kept map, row of 100 only", olm_repair_covers(0, 1, 100 >> 2, 0, 0, 0, 0), 0);
  expect("kept map, both rows", olm_repair_covers(0, 1, 100 >> 2, 1, 200 >> 2, 0, 0), 1);
  expect("kept map, row of 200 and I/O 0", olm_repair_covers(0, 0, 0, 1, 200 >> 2, 1, 0), 1);
  expect("kept map search", olm_bira_exhaustive(0), 1);
}

/* Single accesses and the order of effects within one write */
static void test_accesses(void)
{
  setup_default();
  load_text("0 af_extra 0x10 0x11\n"
            "0 cfid 0x30.0 up 0x30.1 0\n"
            "0 cfst 0x40.0 1 0x40.1 0\n"
            "0 sa1 0x50.0\n"
            "0 cfwd 0x50.0 1 0x50.4\n"
            "0 cfid 0x60.0 up 0x61.0 1\n");

  olm_write(0, 0x10, 0xFF00FF00, ONES32);
  expect("extra cell, both written", olm_peek(0, 0x11), 0xFF00FF00);
  olm_write(0, 0x11, 0x0000FFFF, ONES32);
  expect("extra cell reads the AND", olm_read(0, 0x10), 0x0000FF00);

  olm_write(0, 0x30, 0x3, ONES32);
  expect("coupling acts after the write", olm_read(0, 0x30), 0x1);
  olm_write(0, 0x40, 0x3, ONES32);
  expect("state coupling acts after the write", olm_read(0, 0x40), 0x1);
  olm_write(0, 0x50, 0x1, ONES32);
  expect("stuck aggressor disturbs", olm_read(0, 0x50), 0x11);

  olm_write(0, 0x60, 0x1, 0x2);
  expect("masked aggressor bit", olm_read(0, 0x61), 0);
  olm_write(0, 0x60, 0x1, 0x1);
  expect("written aggressor bit", olm_read(0, 0x61), 0x1);

  olm_write(0, 0x70, 0x12345678, 0x0000FFFF);
  expect("bit mask", olm_read(0, 0x70), 0x5678);
  olm_write(0, 0x70, 0xFFFFFFFFFFll, ONES64);
  expect("bits above the width", olm_read(0, 0x70), ONES32);

  olm_poke(0, 0x80, 0xABCD);
  olm_set_repair(0, 1, 0x80 >> 2, 0, 0, 0, 0);
  expect("repaired row reads the spare", olm_read(0, 0x80), 0);
  olm_write(0, 0x80, 0x1234, ONES32);
  expect("spare row written", olm_read(0, 0x80), 0x1234);
  expect("array row untouched", olm_peek(0, 0x80), 0xABCD);
}

static void test_loader(void)
{
  setup_mixed();
  expect("mixed list", load_case("mixed.faults"), 16);
  setup_default();
  expect("mixed list, one memory", load_case("mixed.faults"), 1);

  setup_default();
  errors_begin();
  expect("missing file", olm_load_faults("no/such/list.faults"), -1);
  expect("unknown kind", load_text("0 sa2 5.3\n"), -1);
  expect("bit beyond the width", load_text("0 sa1 5.32\n"), -1);
  expect("address beyond the memory", load_text("0 sa1 4096.0\n"), -1);
  expect("memory 16", load_text("16 sa1 5.3\n"), -1);
  expect("missing field", load_text("0 cfst 1.0 1 2.0\n"), -1);
  expect("extra field", load_text("0 sa1 5.3 1\n"), -1);
  expect("bad direction", load_text("0 cfid 1.0 rise 2.0 1\n"), -1);
  expect("aggressor is the victim", load_text("0 cfid 1.0 up 1.0 1\n"), -1);
  expect("spare row 2", load_text("0 sa1 s2.0.0\n"), -1);
  expect("spare column 4", load_text("0 sa1 s0.4.0\n"), -1);
  expect("I/O cell with a bit", load_text("0 sa1 io.5.3\n"), -1);
  expect("zero hold time", load_text("0 ret 5.3 1 0\n"), -1);
  expect("two decoder faults", load_text("0 af_none 9\n0 af_extra 9 10\n"), -1);
  expect("decoder fault on itself", load_text("0 af_shared 9 9\n"), -1);
  expect("two stuck-at faults", load_text("0 sa1 5.3\n0 sa0 5.3\n"), -1);
  expect("bad line after good ones", load_text("0 sa1 5.3\n# note\n0 sa1 6.3 extra\n"), -1);
  errors_end("loader complained");

  march_cm(1);
  expect_pass("a bad list adds nothing", 0);
  expect("comments and blank lines", load_text("# list\n\n0 sa1 6.3 # on bit 3\n"), 1);
  expect("hex fields", load_text("0 sa0 0x7.0x1F\n"), 1);
  march_cm(1);
  expect_ff("lists add up", 0, 1, 0, 6, 0, 0x8);
  olm_clear_faults();
  march_cm(1);
  expect_pass("cleared faults", 0);
}

static void test_bad_arguments(void)
{
  setup_default();
  errors_begin();
  expect("empty mask", olm_run(0, 0, 0, 0, 0, 0, 0), -1);
  expect("memory beyond the build", olm_run(2, 0, 0, 0, 0, 0, 0), -1);
  expect("algorithm 4", olm_run(1, 4, 0, 0, 0, 0, 0), -1);
  expect("background 4", olm_run(1, 0, 4, 0, 0, 0, 0), -1);
  expect("address mode 2", olm_run(1, 0, 0, 0, 2, 0, 0), -1);
  expect("negative retention delay", olm_set_retention_delay(-1), -1);
  olm_reset(2);
  olm_set_geom(0, 12, 32, 2);
  expect("memory without geometry", olm_run(3, 0, 0, 0, 0, 0, 0), -1);
  errors_end("bad arguments reported");
}

/* The case files, with the results their headers give */
static void test_cases(void)
{
  setup_default();
  expect("sa0.faults", load_case("sa0.faults"), 1);
  march_cm(1);
  expect_ff("sa0.faults", 0, 2, 0, 0x123, ONES32, 0xFFFFFF7F);

  setup_default();
  load_case("sa1.faults");
  march_cm(1);
  expect_ff("sa1.faults", 0, 1, 0, 0xA5C, 0, 0x80000000);

  setup_default();
  load_case("tf_up.faults");
  march_cm(1);
  expect_ff("tf_up.faults", 0, 2, 0, 0x2B1, ONES32, 0xFFFFEFFF);

  setup_default();
  load_case("tf_down.faults");
  march_cm(1);
  expect_ff("tf_down.faults", 0, 3, 0, 0x7E0, 0, 0x1);

  setup_default();
  load_case("cfid_up.faults");
  march_cm(1);
  expect_ff("cfid_up.faults", 0, 1, 0, 0x180, 0, 0x10);

  setup_default();
  load_case("cfid_down.faults");
  march_cm(1);
  expect_ff("cfid_down.faults", 0, 2, 0, 0x400, ONES32, 0xFFFFFDFF);

  setup_default();
  load_case("cfst.faults");
  march_cm(1);
  expect_ff("cfst.faults", 0, 2, 0, 0x300, ONES32, 0xFFFFFFFE);

  setup_default();
  load_case("cfwd_w0.faults");
  march_cm(1);
  expect_ff("cfwd_w0.faults", 0, 1, 0, 0x055, 0, 0x40);

  setup_default();
  load_case("cfwd_w1.faults");
  march_cm(1);
  expect_pass("cfwd_w1.faults", 0);
  olm_set_ucode(0, 0, 0x0002);
  olm_set_ucode(0, 1, 0x0124);
  olm_set_ucode(0, 2, 0x0778);
  olm_run(1, OL_ALG_RAM0, OL_BG_SOLID, 0, 0, 0, 1);
  expect_ff("cfwd_w1.faults under r1,w1,r1", 0, 2, 2, 0x0AA, ONES32, 0xFFFFFFFB);

  setup_default();
  load_case("af_none.faults");
  march_cm(1);
  expect_ff("af_none.faults", 0, 2, 0, 0x321, ONES32, 0);

  setup_default();
  load_case("af_extra.faults");
  march_cm(1);
  expect_ff("af_extra.faults", 0, 1, 0, 0x011, 0, ONES32);

  setup_default();
  load_case("af_shared.faults");
  march_cm(1);
  expect_ff("af_shared.faults", 0, 1, 0, 0x0A0, 0, ONES32);

  setup_default();
  load_case("retention.faults");
  march_cm(1);
  expect_pass("retention.faults under March C-", 0);
  olm_set_retention_delay(40000);
  olm_run(1, OL_ALG_RETENTION, OL_BG_SOLID, 0, 0, 0, 1);
  expect_ff("retention.faults", 0, 1, 0, 0x444, 0, 0x20);
  expect("retention.faults log count", olm_log_count(), 2);
  expect_log("retention.faults", 1, 0x888, 3, 0, 0x100000);

  setup_default();
  load_case("spare_row.faults");
  march_cm(1);
  expect_pass("spare_row.faults, no repair", 0);
  olm_set_repair(0, 1, 7, 0, 0, 0, 0);
  march_cm(1);
  expect_ff("spare_row.faults, row 0 on row 7", 0, 1, 0, 29, 0, 0x8);
  olm_set_repair(0, 0, 0, 1, 9, 0, 0);
  march_cm(1);
  expect_ff("spare_row.faults, row 1 on row 9", 0, 2, 0, 38, ONES32, 0xFFFDFFFF);

  setup_default();
  load_case("spare_io.faults");
  olm_set_repair(0, 0, 0, 0, 0, 1, 4);
  march_cm(1);
  expect_ff("spare_io.faults", 0, 2, 0, 0x0F0, ONES32, 0xFFFFFFEF);
}

static void test_mixed(void)
{
  static const struct {
    int mem;
    int element;
    int addr;
    long long expected;
    long long actual;
  } fails[] = {{0, 1, 0xFFF, 0, 0x80000000},
               {1, 2, 0x000, 0xFF, 0xFE},
               {2, 2, 0x1FFF, ONES64, 0x7FFFFFFFFFFFFFFFll},
               {3, 1, 0x002, 0, 0x8000},
               {4, 2, 0x7FF, ONES64, 0},
               {5, 2, 0x020, ONES32, 0xFFFFFFFD},
               {6, 1, 0x101, 0, 0xFFFF},
               {7, 1, 0x080, 0, 0x800000000000ll},
               {8, 4, 0x3FE, ONES32, 0xFFFEFFFF},
               {9, 2, 0x400, 0xFF, 0},
               {10, 2, 0x1FF, ONES64, -2ll},
               {13, 1, 0x800, 0, 0x80},
               {15, 2, 0x000, 0xFFFFFFFFFFll, 0x7FFFFFFFFFll}};
  char label[64];
  size_t i;

  setup_mixed();
  load_case("mixed.faults");
  expect("mixed run", olm_run(0xFFFF, OL_ALG_ROM, OL_BG_SOLID, 0, 0, 0, 0), 0);
  for (i = 0; i < sizeof fails / sizeof fails[0]; i++) {
    snprintf(label, sizeof label, "mixed.faults memory %d", fails[i].mem);
    expect_ff(label, fails[i].mem, fails[i].element, 0, fails[i].addr, fails[i].expected,
              fails[i].actual);
  }
  expect_pass("mixed.faults memory 11", 11);
  expect_pass("mixed.faults memory 12", 12);
  expect_pass("mixed.faults memory 14", 14);

  olm_set_repair(14, 0, 0, 1, 0, 0, 0);
  olm_run(1 << 14, OL_ALG_ROM, OL_BG_SOLID, 0, 0, 0, 0);
  expect_ff("mixed.faults memory 14, spare row 1 on row 0", 14, 1, 0, 1, 0, 0x8000);
  expect("mixed.faults memory 0 keeps its record", olm_ff_addr(0), 0xFFF);
}

/* Exhaustive BIRA on hand-made maps of 4,096 words with 4 words per row */
static void expect_bira(const char *what, int repairable, int row0, int row1, int io)
{
  char label[160];

  snprintf(label, sizeof label, "%s: verdict", what);
  expect(label, olm_bira_exhaustive(0), repairable);
  snprintf(label, sizeof label, "%s: row 0", what);
  expect(label, olm_bira_row(0), row0);
  snprintf(label, sizeof label, "%s: row 1", what);
  expect(label, olm_bira_row(1), row1);
  snprintf(label, sizeof label, "%s: I/O", what);
  expect(label, olm_bira_io(), io);
}

static void test_bira(void)
{
  setup_default();
  expect_bira("empty map", 1, -1, -1, -1);

  olm_failmap_add(0, 0, 1ll << 5);
  olm_failmap_add(0, 4, 1ll << 5);
  olm_failmap_add(0, 8, 1ll << 5);
  expect_bira("one bit in three rows", 1, -1, -1, 5);

  olm_failmap_clear(0);
  olm_failmap_add(0, 0, 1ll << 1);
  olm_failmap_add(0, 4, 1ll << 2);
  olm_failmap_add(0, 8, 1ll << 3);
  expect_bira("three rows, three bits", 1, 1, 2, 1);
  olm_failmap_add(0, 12, 1ll << 4);
  expect_bira("four rows, four bits", 0, -1, -1, -1);

  olm_failmap_clear(0);
  olm_failmap_add(0, 1, 0x6);
  olm_failmap_add(0, 4, 0x80);
  olm_failmap_add(0, 9, 0x80);
  olm_failmap_add(0, 14, 0x80);
  expect_bira("two-bit word and a failing I/O", 1, 0, -1, 7);

  olm_failmap_add(0, 5, 0x6);
  olm_failmap_add(0, 16, 0x200);
  expect_bira("two two-bit rows, a failing I/O and one more row", 0, -1, -1, -1);

  olm_failmap_clear(0);
  olm_failmap_add(0, 0, 0x1);
  olm_failmap_add(0, 4095, 0x80000000);
  expect_bira("two rows", 1, 0, 1023, -1);

  setup_default();
  load_case("bira.faults");
  march_cm(1);
  expect_bira("bira.faults", 1, 0x010, 0x1FC, 17);
  olm_set_repair(0, 1, 0x010, 1, 0x1FC, 1, 17);
  march_cm(1);
  expect_pass("bira.faults repaired", 0);
}

/* In-field walks with soft repair, column-fast and ascending on a cleared memory 0 */
static int infield(int alg, int soft)
{
  return olm_run_infield_soft(0, alg, OL_BG_SOLID, 0, soft);
}

static void expect_soft(const char *what, int status, int count, int reruns, int rerun_fails)
{
  char label[160];

  snprintf(label, sizeof label, "%s: soft status", what);
  expect(label, olm_soft_status(0), status);
  snprintf(label, sizeof label, "%s: rows taken", what);
  expect(label, olm_soft_count(0), count);
  snprintf(label, sizeof label, "%s: reruns", what);
  expect(label, olm_soft_reruns(0), reruns);
  snprintf(label, sizeof label, "%s: failed reruns", what);
  expect(label, olm_soft_rerun_fails(0), rerun_fails);
}

static void test_soft_repair(void)
{
  const int repaired = OL_MEMST_SOFT_REPAIRED;
  const int exhausted = OL_MEMST_SOFT_EXHAUSTED;

  setup_default();
  load_case("soft_two_rows.faults");
  infield(OL_ALG_ROM, 0);
  expect_ff("soft_two_rows.faults, no soft repair", 0, 2, 0, 0x201, ONES32, 0xFFFFFFFE);
  expect_soft("soft_two_rows.faults, no soft repair", 0, 0, 0, 0);
  expect("no soft repair, register", olm_repair_word(0, 0), 0);

  olm_write(0, 0xA5C, 0, ONES64);
  expect("stuck word before the walk", olm_read(0, 0xA5C), 0x80000000);
  infield(OL_ALG_ROM, 1);
  expect_ff("soft_two_rows.faults", 0, 2, 0, 0x201, ONES32, 0xFFFFFFFE);
  expect_soft("soft_two_rows.faults", repaired, 2, 2, 0);
  expect("soft_two_rows.faults row 0", olm_soft_row(0, 0), 0x080);
  expect("soft_two_rows.faults entry 0", olm_soft_entry(0, 0), 0);
  expect("soft_two_rows.faults row 1", olm_soft_row(0, 1), 0x297);
  expect("soft_two_rows.faults entry 1", olm_soft_entry(0, 1), 1);
  expect("soft_two_rows.faults REPAIR_W0", olm_repair_word(0, 0), 0x0252F080);
  expect("soft_two_rows.faults REPAIR_W1", olm_repair_word(0, 1), 0x20000000);
  expect("saved word moved into the spare", olm_read(0, 0xA5C), 0x80000000);
  olm_write(0, 0xA5C, 0, ONES64);
  expect("repaired word after a write", olm_read(0, 0xA5C), 0);
  infield(OL_ALG_ROM, 1);
  expect_pass("soft_two_rows.faults after the repair", 0);
  expect_soft("soft_two_rows.faults after the repair", 0, 0, 0, 0);

  setup_default();
  load_case("soft_spare_fail.faults");
  infield(OL_ALG_ROM, 1);
  expect_ff("soft_spare_fail.faults", 0, 1, 0, 0xA5C, 0, 0x80000000);
  expect_soft("soft_spare_fail.faults", repaired | exhausted, 1, 1, 1);
  expect("soft_spare_fail.faults entry", olm_soft_entry(0, 0), 0);
  expect("soft_spare_fail.faults REPAIR_W0", olm_repair_word(0, 0), 0x1297);
  olm_write(0, 0xA5D, 0, ONES64);
  expect("word on the defective spare", olm_read(0, 0xA5D), 0x8);
  expect("word on the defective spare is a fault word", olm_fault_word(0, 0xA5D), 1);
  expect("other word of the spare", olm_fault_word(0, 0xA5E), 0);

  setup_default();
  load_case("sa1.faults");
  olm_set_repair(0, 1, 0x10, 1, 0x20, 0, 0);
  infield(OL_ALG_ROM, 1);
  expect_ff("both entries in use", 0, 1, 0, 0xA5C, 0, 0x80000000);
  expect_soft("both entries in use", exhausted, 0, 0, 0);
  expect("both entries in use, register", olm_repair_word(0, 0), 0x02041010);

  setup_default();
  load_text("0 sa1 s0.1.3\n");
  olm_set_repair(0, 1, 7, 0, 0, 0, 0);
  infield(OL_ALG_ROM, 1);
  expect_ff("fail in a spare row in use", 0, 1, 0, 29, 0, 0x8);
  expect_soft("fail in a spare row in use", exhausted, 0, 0, 0);
  expect("fail in a spare row, register", olm_repair_word(0, 0), 0x1007);

  setup_default();
  load_case("soft_two_in_window.faults");
  infield(OL_ALG_ROM, 1);
  expect_ff("soft_two_in_window.faults", 0, 1, 0, 0x001, 0, 0x1);
  expect_soft("soft_two_in_window.faults", repaired | exhausted, 2, 1, 0);
  expect("soft_two_in_window.faults row 0", olm_soft_row(0, 0), 0);
  expect("soft_two_in_window.faults row 1", olm_soft_row(0, 1), 1);
  expect("soft_two_in_window.faults entry 1", olm_soft_entry(0, 1), 1);

  setup_default();
  load_case("window_edge.faults");
  infield(OL_ALG_ROM, 1);
  expect_ff("window_edge.faults", 0, 5, 0, 0x403, 0, 0x20);
  expect_soft("window_edge.faults", repaired, 1, 1, 0);
  expect("window_edge.faults row", olm_soft_row(0, 0), 0x100);
  olm_run_infield_soft(0, OL_ALG_ROM, OL_BG_SOLID, 1, 0);
  expect_pass("window_edge.faults descending, repaired", 0);

  setup_default();
  load_case("soft_first_window.faults");
  infield(OL_ALG_ROM, 1);
  expect_ff("soft_first_window.faults", 0, 1, 0, 0x005, 0, 0x8);
  expect_soft("soft_first_window.faults", repaired, 1, 1, 0);
  expect("soft_first_window.faults row", olm_soft_row(0, 0), 1);

  setup_default();
  load_case("fifo_fill.faults");
  olm_set_infield_log(1);
  infield(OL_ALG_ROM, 0);
  olm_set_infield_log(0);
  expect_ff("fifo_fill.faults", 0, 1, 0, 0x010, 0, 0x1);
  expect("fifo_fill.faults log count", olm_log_count(), 48);
  expect_log("fifo_fill.faults", 0, 0x010, 1, 0, 0x1);
  expect_log("fifo_fill.faults", 4, 0x013, 3, 0, 0x1);
  expect_log("fifo_fill.faults", 11, 0x013, 5, 0, 0x1);
  expect_log("fifo_fill.faults", 12, 0x010, 1, 0, 0x1);
  expect_log("fifo_fill.faults", 15, 0x013, 1, 0, 0x1);

  /* the retention program in a window has no pause */
  setup_default();
  load_case("retention.faults");
  olm_set_retention_delay(40000);
  infield(OL_ALG_RETENTION, 1);
  expect_pass("retention.faults in-field", 0);
  load_case("sa1.faults");
  infield(OL_ALG_RETENTION, 1);
  expect_ff("retention program in-field", 0, 1, 0, 0xA5C, 0, 0x80000000);
  expect_soft("retention program in-field", repaired, 1, 1, 0);

  /* free-row software repair */
  setup_default();
  load_text("0 sa1 0x14.0\n");
  olm_write(0, 0x14, 0, ONES64);
  expect("stuck word before the software repair", olm_read(0, 0x14), 1);
  expect("fault word", olm_fault_word(0, 0x14), 1);
  expect("fault-free word", olm_fault_word(0, 0x15), 0);
  expect("first free row", olm_sw_repair_free(0, 5), 0);
  expect("data follows the row into the spare", olm_read(0, 0x14), 1);
  olm_write(0, 0x14, 0, ONES64);
  expect("spare word after a write", olm_read(0, 0x14), 0);
  expect("repaired word keeps its array fault", olm_fault_word(0, 0x14), 1);
  expect("row already in a spare", olm_sw_repair_free(0, 5), -2);
  expect("second free row", olm_sw_repair_free(0, 9), 1);
  expect("no free row", olm_sw_repair_free(0, 11), -1);
  expect("row in a spare with no free row", olm_sw_repair_free(0, 9), -1);
  expect("software repair register", olm_repair_word(0, 0), 0x02013005);
}

/* Instance contexts: a fault and a log in one state are not seen from another */
static void test_contexts(void)
{
  setup_default();
  load_text("0 sa1 5.3\n");
  march_cm(1);
  expect("context 0 log count", olm_log_count(), 3);

  expect("select context 1", olm_select(1), 0);
  expect("context 1 starts empty", olm_log_count(), 0);
  setup_default();
  olm_poke(0, 7, 0x1234);
  expect("context 1 poke", olm_peek(0, 7), 0x1234);
  march_cm(1);
  expect_pass("context 1 without the fault", 0);

  expect("select context 0", olm_select(0), 0);
  expect("context 0 keeps its verdict", olm_verdict(0), OL_VERDICT_FAIL);
  expect("context 0 keeps its log", olm_log_count(), 3);
  expect_log("context 0 after a switch", 0, 5, 1, 0, 0x8);

  expect("select context 1 again", olm_select(1), 0);
  expect_pass("context 1 after a switch", 0);
  expect("context 1 log count", olm_log_count(), 0);

  errors_begin();
  expect("context 4", olm_select(4), -1);
  errors_end("context beyond the four reported");
  olm_select(0);
}

/* Live walks, driven here in the order the window protocol gives: saves ascending, the pass,
   the rerun when a spare was taken, then the leaving words' restores ascending */
typedef void (*live_hook)(int base, int stage);

static int live_op_errors;

static void live_op(int addr, int we, long long data)
{
  if (olm_live_test_op(0, addr, we, data, ONES32) != 0) {
    live_op_errors++;
  }
}

static void live_pass(int base, int alg)
{
  int element;

  for (element = 0; element < 16; element++) {
    unsigned word = (unsigned)olm_program_word(alg, element);
    int ops = (int)((word >> OL_UC_COUNT_SHIFT) & 0x3u) + 1;
    int down = (word & 0x3u) == OL_UC_ORDER_DOWN;
    int n;
    for (n = 0; n < 8; n++) {
      int addr = base + (down ? 7 - n : n);
      int step;
      for (step = 0; step < ops; step++) {
        if (word & OL_UC_KIND_READ(step)) {
          live_op(addr, 0, 0);
        } else {
          live_op(addr, 1, (word & OL_UC_POL_ONE(step)) ? ONES32 : 0);
        }
      }
    }
    if (word & OL_UC_LAST) {
      break;
    }
  }
}

static void live_walk(int alg, int soft, live_hook hook)
{
  int base;
  int i;

  live_op_errors = 0;
  olm_live_begin(0);
  olm_live_walk(0, alg, OL_BG_SOLID, 0, soft);
  for (base = 0; base + 8 <= 4096; base += 4) {
    int leaving = base + 12 > 4096 ? 8 : 4;
    int reruns = olm_soft_reruns(0);
    for (i = base == 0 ? 0 : 4; i < 8; i++) {
      live_op(base + i, 0, 0);
    }
    if (hook) {
      hook(base, 0);
    }
    live_pass(base, alg);
    if (olm_soft_reruns(0) != reruns) {
      live_pass(base, alg);
    }
    if (hook) {
      hook(base, 1);
    }
    for (i = 0; i < leaving; i++) {
      live_op(base + i, 1, olm_live_read(0, base + i));
    }
    if (hook) {
      hook(base, 2);
    }
  }
  expect("live walk: every operation taken", live_op_errors, 0);
  expect("live walk: nothing left redirected", olm_live_walk_end(0) > 0, 1);
  expect("live walk: follow ends cleanly", olm_live_end(0), 0);
}

static long long live_seen[4];

static void hook_redirected_write(int base, int stage)
{
  if (base == 0xA58 && stage == 0) {
    olm_live_write(0, 0xA5C, 0x00000001, ONES32);
    live_seen[0] = olm_live_read(0, 0xA5C);
    olm_live_write(0, 0xA5C, 0xFFFFFFFF, 0x0000FF00);
    live_seen[1] = olm_live_read(0, 0xA5C);
  }
  if (base == 0xA5C && stage == 1) {
    live_seen[2] = olm_live_read(0, 0xA5C);
  }
}

static void hook_after_restore(int base, int stage)
{
  if (base == 0xA5C && stage == 2) {
    live_seen[0] = olm_live_read(0, 0xA5C);
    olm_live_write(0, 0xA5C, 0x0000FFFF, ONES32);
    live_seen[1] = olm_live_read(0, 0xA5C);
  }
}

static void test_live_walk(void)
{
  long long words[4096];
  int verdict;
  int ff[3];
  int repair[2];
  int a;
  int same;

  /* with no functional access the live walk is the transaction-level walk */
  setup_default();
  load_case("soft_two_rows.faults");
  for (a = 0; a < 4096; a++) {
    olm_poke(0, a, (a * 0x9E3779B1u) & 0xFFFFFFFFu);
  }
  olm_run_infield_soft(0, OL_ALG_ROM, OL_BG_SOLID, 0, 1);
  verdict = olm_verdict(0);
  ff[0] = olm_ff_element(0);
  ff[1] = olm_ff_addr(0);
  ff[2] = olm_soft_reruns(0);
  repair[0] = olm_repair_word(0, 0);
  repair[1] = olm_repair_word(0, 1);
  for (a = 0; a < 4096; a++) {
    words[a] = olm_read(0, a);
  }
  setup_default();
  load_case("soft_two_rows.faults");
  for (a = 0; a < 4096; a++) {
    olm_poke(0, a, (a * 0x9E3779B1u) & 0xFFFFFFFFu);
  }
  live_walk(OL_ALG_ROM, 1, NULL);
  expect("live soft_two_rows: verdict", olm_verdict(0), verdict);
  expect("live soft_two_rows: first-fail element", olm_ff_element(0), ff[0]);
  expect("live soft_two_rows: first-fail address", olm_ff_addr(0), ff[1]);
  expect("live soft_two_rows: reruns", olm_soft_reruns(0), ff[2]);
  expect("live soft_two_rows: REPAIR_W0", olm_repair_word(0, 0), repair[0]);
  expect("live soft_two_rows: REPAIR_W1", olm_repair_word(0, 1), repair[1]);
  same = 1;
  for (a = 0; a < 4096; a++) {
    same &= olm_read(0, a) == words[a];
  }
  expect("live soft_two_rows: functional words", same, 1);

  /* a write before the save reaches the stuck cell, and the save carries it into the spare */
  setup_default();
  load_case("sa1.faults");
  olm_live_begin(0);
  olm_live_write(0, 0xA5C, 0x12345678, ONES32);
  expect("write before the save: read", olm_live_read(0, 0xA5C), 0x92345678);
  olm_live_end(0);
  live_walk(OL_ALG_ROM, 1, NULL);
  expect("write before the save: spare taken", olm_repair_word(0, 0), 0x1297);
  expect("write before the save: read after the walk", olm_read(0, 0xA5C), 0x92345678);

  /* a write to the redirected word updates the shadow entry alone, which lands in the spare */
  setup_default();
  load_case("sa1.faults");
  live_walk(OL_ALG_ROM, 1, hook_redirected_write);
  expect("write while redirected: read", live_seen[0], 0x00000001);
  expect("write while redirected: bit mask", live_seen[1], 0x0000FF01);
  expect("write while redirected: read in the next window", live_seen[2], 0x0000FF01);
  expect("write while redirected: read after the walk", olm_read(0, 0xA5C), 0x0000FF01);

  /* without soft repair the restore writes the shadow entry back into the stuck cell */
  setup_default();
  load_case("sa1.faults");
  live_walk(OL_ALG_ROM, 0, hook_redirected_write);
  expect("no soft repair: read while redirected", live_seen[1], 0x0000FF01);
  expect("no soft repair: read after the walk", olm_read(0, 0xA5C), 0x8000FF01);

  /* after its restore the row reads and writes the spare, which holds the stuck bit as saved */
  setup_default();
  load_case("sa1.faults");
  live_walk(OL_ALG_ROM, 1, hook_after_restore);
  expect("after the restore: read", live_seen[0], 0x80000000);
  expect("after the restore: write", live_seen[1], 0x0000FFFF);

  /* a transition fault set by a functional write fails already in element 1 */
  setup_default();
  load_case("tf_down.faults");
  olm_live_begin(0);
  olm_live_write(0, 0x7E0, 1, 1);
  olm_live_end(0);
  live_walk(OL_ALG_ROM, 0, NULL);
  expect_ff("tf_down.faults set before the save", 0, 1, 0, 0x7E0, 0, 1);

  /* operations out of order, and a restore of other data, are refused */
  setup_default();
  olm_live_begin(0);
  olm_live_walk(0, OL_ALG_ROM, OL_BG_SOLID, 0, 0);
  for (a = 0; a < 8; a++) {
    expect("first save", olm_live_test_op(0, a, 0, 0, 0), 0);
  }
  errors_begin();
  expect("element write of the wrong data", olm_live_test_op(0, 0, 1, 1, ONES32), -1);
  errors_end("element write of the wrong data: error line");
  olm_live_cut(0);
  olm_live_write(0, 3, 0x55, ONES32);
  errors_begin();
  expect("restore of other data", olm_live_test_op(0, 3, 1, 0x54, ONES32), -1);
  errors_end("restore of other data: error line");
  expect("restore of the shadow entry", olm_live_test_op(0, 3, 1, 0x55, ONES32), 0);
  errors_begin();
  expect("walk ended with words redirected", olm_live_walk_end(0), -1);
  expect("follow ended with words redirected", olm_live_end(0), -1);
  errors_end("words left redirected: error line");
}

/* Free-row software requests on a followed memory, and a collar reset that drops the window */
static void test_live_sw_repair(void)
{
  int a;

  /* a repair window alone: the row moves into the spare at its first restore */
  setup_default();
  load_case("sa1.faults");
  olm_live_begin(0);
  olm_live_write(0, 0xA5C, 0, ONES32);
  expect("sw repair: stuck cell before the save", olm_live_read(0, 0xA5C), 0x80000000);
  expect("sw repair: request taken", olm_live_sw_repair(0, 0x297), 0);
  expect("sw repair: not served before the save", olm_live_sw_result(0), -3);
  for (a = 0xA5C; a < 0xA60; a++) {
    live_op(a, 0, 0);
  }
  olm_live_write(0, 0xA5D, 0x1234, ONES32);
  expect("sw repair: not served while saved", olm_live_sw_result(0), -3);
  live_op_errors = 0;
  for (a = 0xA5C; a < 0xA60; a++) {
    live_op(a, 1, olm_live_read(0, a));
  }
  expect("sw repair: restores taken", live_op_errors, 0);
  expect("sw repair: entry 0", olm_live_sw_result(0), 0);
  expect("sw repair: REPAIR_W0", olm_repair_word(0, 0), 0x1297);
  expect("sw repair: saved stuck value in the spare", olm_live_read(0, 0xA5C), 0x80000000);
  expect("sw repair: redirected write in the spare", olm_live_read(0, 0xA5D), 0x1234);
  olm_live_write(0, 0xA5C, 0, ONES32);
  expect("sw repair: spare cell clean", olm_live_read(0, 0xA5C), 0);

  /* the same row again: a repair window, and the row is already in a spare */
  olm_live_sw_repair(0, 0x297);
  for (a = 0xA5C; a < 0xA60; a++) {
    live_op(a, 0, 0);
  }
  for (a = 0xA5C; a < 0xA60; a++) {
    live_op(a, 1, olm_live_read(0, a));
  }
  expect("sw repair: row already in a spare", olm_live_sw_result(0), -2);
  expect("sw repair: REPAIR_W0 unchanged", olm_repair_word(0, 0), 0x1297);
  expect("sw repair: follow ends cleanly", olm_live_end(0), 0);

  /* a row of the live window changes at the end of the pass */
  setup_default();
  olm_live_begin(0);
  olm_live_walk(0, OL_ALG_ROM, OL_BG_SOLID, 0, 0);
  live_op_errors = 0;
  for (a = 0; a < 8; a++) {
    live_op(a, 0, 0);
  }
  olm_live_sw_repair(0, 1);
  live_pass(0, OL_ALG_ROM);
  expect("live window: entry taken at the end of the pass", olm_live_sw_result(0), 0);
  expect("live window: REPAIR_W0", olm_repair_word(0, 0), 0x1001);
  olm_live_write(0, 5, 0x5A5A, ONES32);
  for (a = 0; a < 8; a++) {
    live_op(a, 1, olm_live_read(0, a));
  }
  expect("live window: operations taken", live_op_errors, 0);
  expect("live window: row read from the spare", olm_read(0, 5), 0x5A5A);
  expect("live window: walk ends", olm_live_walk_end(0) > 0, 1);
  expect("live window: follow ends cleanly", olm_live_end(0), 0);

  /* a collar reset drops the window, and a redirected write is lost with it */
  setup_default();
  olm_poke(0, 2, 0x77);
  olm_live_begin(0);
  olm_live_walk(0, OL_ALG_ROM, OL_BG_SOLID, 0, 0);
  for (a = 0; a < 8; a++) {
    live_op(a, 0, 0);
  }
  olm_live_write(0, 2, 0x1234, ONES32);
  expect("drop: redirected write", olm_live_read(0, 2), 0x1234);
  olm_live_drop(0);
  expect("drop: word back in the array", olm_live_read(0, 2), 0x77);
  olm_live_write(0, 2, 0x99, ONES32);
  expect("drop: write reaches the array", olm_read(0, 2), 0x99);
  expect("drop: walk ends after its one pass", olm_live_walk_end(0), 1);
  expect("drop: follow ends cleanly", olm_live_end(0), 0);

  /* an abort that meets the saves of the next window closes it before its pass */
  setup_default();
  olm_live_begin(0);
  olm_live_walk(0, OL_ALG_ROM, OL_BG_SOLID, 0, 0);
  live_op_errors = 0;
  for (a = 0; a < 8; a++) {
    live_op(a, 0, 0);
  }
  live_pass(0, OL_ALG_ROM);
  for (a = 0; a < 4; a++) {
    live_op(a, 1, olm_live_read(0, a));
  }
  olm_live_cut(0);
  for (a = 8; a < 12; a++) {
    live_op(a, 0, 0);
  }
  /* word 4 keeps the 0 that the pass would write first, so its restore is taken as a pass write
     until the restore of word 5 shows otherwise */
  for (a = 5; a < 12; a++) {
    olm_live_write(0, a, 0x100 + a, ONES32);
  }
  for (a = 4; a < 12; a++) {
    live_op(a, 1, olm_live_read(0, a));
  }
  expect("cut at the saves: close taken", live_op_errors, 0);
  expect("cut at the saves: walk ends", olm_live_walk_end(0), 2);
  expect("cut at the saves: follow ends cleanly", olm_live_end(0), 0);
  expect("cut at the saves: restored word", olm_read(0, 5), 0x105);
}

int main(int argc, char **argv)
{
  const char *tmp = getenv("TMPDIR");

  if (argc > 1) {
    case_dir = argv[1];
  }
  snprintf(scratch_dir, sizeof scratch_dir, "%s", tmp && *tmp ? tmp : "/tmp");

  test_programs();
  test_registers();
  test_fuse();
  test_stuck_at();
  test_transition();
  test_coupling();
  test_write_disturb();
  test_decoder();
  test_backgrounds();
  test_row_fast();
  test_misr();
  test_repair();
  test_retention();
  test_retention_marks();
  test_accesses();
  test_loader();
  test_bad_arguments();
  test_cases();
  test_mixed();
  test_bira();
  test_soft_repair();
  test_live_walk();
  test_live_sw_repair();
  test_contexts();

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
