/* Olivenite logic BIST reference model, DPI-C entry points */

#ifndef OL_LBIST_MODEL_H
#define OL_LBIST_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Errors of the model itself are negative. The positive codes 5 to 11 are those that
   STATUS.REFUSAL gives for a START with the same setting. */
#define LBM_OK 0
#define LBM_ERR_CHAINS (-1)
#define LBM_ERR_CHANNELS (-2)
#define LBM_ERR_CUT_SEED (-3)
#define LBM_ERR_NOT_CONFIGURED (-4)
#define LBM_ERR_RANGE (-5)
#define LBM_ERR_FAULT (-6)
#define LBM_ERR_MEMORY (-7)
#define LBM_ERR_NOT_ENCODED (-8)
#define LBM_REFUSE_LENGTH 5
#define LBM_REFUSE_PULSES 6
#define LBM_REFUSE_SETTLE 7
#define LBM_REFUSE_DIVIDE 8
#define LBM_REFUSE_RANGE 9
#define LBM_REFUSE_COUNT 10
#define LBM_REFUSE_SEED 11

/* Fault kinds */
#define LBM_STUCK_AT_0 0
#define LBM_STUCK_AT_1 1
#define LBM_SLOW_TO_RISE 2
#define LBM_SLOW_TO_FALL 3
#define LBM_X_SOURCE 4

/* Cell values */
#define LBM_X 2

/* Verdicts, as in STATUS.VERDICT */
#define LBM_VERDICT_NONE 0
#define LBM_VERDICT_PASS 1
#define LBM_VERDICT_FAIL 2

/* Configuration */

/* Set N, K, L, P, S, D, the static mask (bit b of mask w masks chain 32w+b) and the CUT seed,
   and build the CUT. Returns LBM_OK, a negative error for N, K or the seed, or the refusal
   code of the first bad field among L, P, S and D. A refused call leaves the model
   unconfigured, and every later call but this one returns LBM_ERR_NOT_CONFIGURED. Clears the
   fault list and the interval table, leaves the at-speed option, and sets every cell to 0. */
int lbm_configure(int chains, int channels, int length, int pulses, int settle, int divide,
                  unsigned int mask0, unsigned int mask1, unsigned int mask2, unsigned int mask3,
                  unsigned int cut_seed);

/* Rewrite one MASK word (0 to 3), as a register write would. Bits of chains at or above N
   are dropped. */
int lbm_set_mask(int word, unsigned int value);

/* Faults act at capture pulses only. One fault per cell, a second one on the same cell is
   an error. */
void lbm_fault_clear(void);
int lbm_fault_add(int kind, int chain, int cell);

/* With on = 0 no capture pulse counts as at speed, so transition faults never act. The
   default is 1, under which pulses 2 to P of each burst are at speed. */
void lbm_set_at_speed(int on);

/* The capture gate of cell g = chain * L + cell: type 0 to 7 and inputs a, b, d (d is used by
   types 6 and 7 only), for a cross-check of another CUT model. */
int lbm_cut_gate(int chain, int cell, int *type, int *a, int *b, int *d);

/* Datapath primitives with the table's constants */
unsigned int lbm_ring_step(unsigned int ring);
int lbm_phase_shift(unsigned int ring, int chain);
unsigned int lbm_misr_step(unsigned int misr, unsigned int lane);

/* Self-test */

/* Signature of one interval of T = count patterns from seed. Returns LBM_OK, or 1 when an X
   reached an observed response bit (the signature then takes the lane of such a bit as 0),
   or a negative error. */
int lbm_signature(unsigned int seed, int count, unsigned int *signature);

/* The value chain c takes at shift k of an interval, counted from 1 across its loads. Shift 1
   takes PS(seed). */
int lbm_chain_in(unsigned int seed, int shift, int chain);

/* Interval table entry i (0 to 15), as SEED, COUNT and EXPECTED */
int lbm_set_interval(int interval, unsigned int seed, int count, unsigned int expected);

/* Run intervals first to last. Returns LBM_OK when the run was made, the refusal code (9, 10
   or 11) when START would be refused for the range or the table, or a negative error. */
int lbm_run(int first, int last);

/* Results of the last run: verdict, first failing interval (-1 for none), and for each
   interval its ACTUAL and whether an X reached its MISR (both as of the last run that
   completed it, 0 before any) */
int lbm_verdict(void);
int lbm_fail_interval(void);
unsigned int lbm_actual(int interval);
int lbm_actual_unknown(int interval);

/* External mode */

/* Edges of one load: H header, I initialization, H + I + L in all */
int lbm_ext_header_edges(void);
int lbm_ext_init_edges(void);
int lbm_ext_load_edges(void);

/* Entry: clears the datapath and the mask codes, counts load phases from the header, and
   sets every cell to X, since the CUT ran functional cycles before the entry. */
int lbm_ext_begin(void);

/* One datapath edge with channel_in (bit k is channel k). Gives channel_out_o as it stands
   after the edge, and dont_care with bit k set where channel k carries an X or no defined
   value. Returns the phase of the edge (0 header, 1 initialization, 2 shift) or a negative
   error. The flush after the last pattern is two more edges. */
int lbm_ext_edge(unsigned int channel_in, unsigned int *channel_out, unsigned int *dont_care);

/* A capture window: P pulses under the CUT rule, and the next edge starts a header */
int lbm_ext_capture(void);

/* CUT state, in either mode: cell value 0, 1 or LBM_X */
int lbm_cut_cell(int chain, int cell);
int lbm_cut_set_cell(int chain, int cell, int value);

/* Every cell 0, as after the CUT reset handshake */
void lbm_cut_reset(void);

/* Cube encoder for one external load */

/* Empty cube, all mask codes 0 */
void lbm_cube_clear(void);

/* Cell (chain, cell) must hold value after the load */
int lbm_cube_care(int chain, int cell, int value);

/* Mask code of channel group k in the load's header: bit G is the select flag, bits G-1 to
   0 the chain index within the group, G = log2(N/K). It masks the response of the pattern
   before the load. */
int lbm_cube_mask(int group, unsigned int code);

/* Fill of the free channel bits: 0 for zeros, otherwise a seed of the xorshift32 generator */
void lbm_cube_fill(unsigned int seed);

/* Solve the cube. Returns 1 when it is encodable, 0 when not, or a negative error. */
int lbm_cube_encode(void);

/* Channel bits of load edge e (0 to H + I + L - 1) of the last encodable cube */
int lbm_cube_channel(int edge, unsigned int *channel_in);

#ifdef __cplusplus
}
#endif

#endif
