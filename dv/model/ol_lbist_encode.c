/* Encodable share of random cubes, each encodable cube replayed through the external datapath */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ol_lbist_model.h"

#define LENGTH 128
#define CUBES 10000
#define CUBE_SEED 1u
#define MAX_CELLS (128 * LENGTH)

static int passed;
static int failed;

static uint32_t xorshift32(uint32_t *state)
{
  uint32_t s = *state;

  s ^= s << 13;
  s ^= s >> 17;
  s ^= s << 5;
  *state = s;
  return s;
}

static void check(const char *what, int ok)
{
  printf("%s %s\n", ok ? "PASS" : "FAIL", what);
  if (ok)
    passed++;
  else
    failed++;
}

/* Replay the last encoded cube from a fresh session and count the care bits the cells miss */
static int replay(const int *cells, const int *values, int care)
{
  int edges = lbm_ext_load_edges();
  int edge;
  int i;
  int missed = 0;

  lbm_ext_begin();
  for (edge = 0; edge < edges; edge++) {
    unsigned int channel_in;
    unsigned int channel_out;
    unsigned int dont_care;

    if (lbm_cube_channel(edge, &channel_in) != LBM_OK ||
        lbm_ext_edge(channel_in, &channel_out, &dont_care) < 0)
      return care;
  }
  for (i = 0; i < care; i++)
    missed += lbm_cut_cell(cells[i] / LENGTH, cells[i] % LENGTH) != values[i];
  return missed;
}

/* Encode CUBES random cubes with the given share of cells specified, in hundredths of a
   percent. Returns the encodable share in hundredths of a percent, or -1 when the model
   refused the setup, the encoder failed or a replay missed a care bit. */
static int measure(int chains, int channels, int share)
{
  static unsigned char taken[MAX_CELLS];
  static int cells[MAX_CELLS];
  static int values[MAX_CELLS];
  int total = chains * LENGTH;
  int care = (total * share + 5000) / 10000;
  uint32_t state = CUBE_SEED;
  int encodable = 0;
  int errors = 0;
  int bad_replays = 0;
  int cube;
  char what[160];

  if (lbm_configure(chains, channels, LENGTH, 2, 2, 1, 0, 0, 0, 0, 1) != LBM_OK) {
    snprintf(what, sizeof what, "N = %d, K = %d: configuration refused", chains, channels);
    check(what, 0);
    return -1;
  }

  for (cube = 0; cube < CUBES; cube++) {
    int placed = 0;
    int result;

    memset(taken, 0, (size_t)total);
    lbm_cube_clear();
    while (placed < care) {
      int g = (int)(xorshift32(&state) % (uint32_t)total);

      if (taken[g])
        continue;
      taken[g] = 1;
      cells[placed] = g;
      values[placed] = (int)(xorshift32(&state) >> 31);
      lbm_cube_care(g / LENGTH, g % LENGTH, values[placed]);
      placed++;
    }
    lbm_cube_fill(xorshift32(&state) | 1u);

    result = lbm_cube_encode();
    if (result < 0) {
      errors++;
      continue;
    }
    if (result == 0)
      continue;
    encodable++;
    if (replay(cells, values, care) != 0)
      bad_replays++;
  }

  printf("N = %d, K = %d, L = %d, %d.%02d%% of the cells (%d care bits): %d of %d cubes "
         "encodable, %d.%02d%%\n",
         chains, channels, LENGTH, share / 100, share % 100, care, encodable, CUBES,
         encodable * 10000 / CUBES / 100, encodable * 10000 / CUBES % 100);
  snprintf(what, sizeof what, "N = %d, K = %d, %d.%02d%%: %d encodable cubes replayed, %d missed "
           "a care bit, %d encoder errors", chains, channels, share / 100, share % 100, encodable,
           bad_replays, errors);
  check(what, bad_replays == 0 && errors == 0);
  return bad_replays || errors ? -1 : encodable * 10000 / CUBES;
}

int main(void)
{
  int share;

  setvbuf(stdout, NULL, _IOLBF, 0);
  printf("%d cubes per figure from xorshift32 seed %u, cells drawn without repetition\n", CUBES,
         CUBE_SEED);

  share = measure(64, 4, 200);
  check("N = 64, K = 4, 2%: at least 99% encodable", share >= 9900);

  measure(64, 4, 100);
  measure(64, 4, 300);
  measure(32, 1, 200);
  measure(128, 8, 200);

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
