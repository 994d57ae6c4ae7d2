/* Olivenite-MBIST reference model, DPI-C entry points */

#ifndef OL_MODEL_H
#define OL_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Setup */
void olm_reset(int num_mems);
void olm_set_geom(int mem, int addr_bits, int width, int col_bits);
int olm_set_retention_delay(int cycles);
void olm_set_ucode(int bank, int elem, int word);
int olm_program_word(int alg, int elem);
unsigned olm_reg(const char *name);

/* Faults */
int olm_load_faults(const char *path);
void olm_clear_faults(void);

/* Array access */
void olm_poke(int mem, int addr, long long data);
long long olm_peek(int mem, int addr);
void olm_set_repair(int mem, int row0_en, int row0, int row1_en, int row1, int io_en, int io);
void olm_write(int mem, int addr, long long data, long long bmask);
long long olm_read(int mem, int addr);

/* Runs */
int olm_run(int mem_mask, int alg, int background, int either_down, int addr_mode, int misr,
            int log_en);

int olm_verdict(int mem);
int olm_ff_valid(int mem);
int olm_ff_addr(int mem);
int olm_ff_element(int mem);
int olm_ff_step(int mem);
long long olm_ff_expected(int mem);
long long olm_ff_actual(int mem);
long long olm_misr(int mem);

int olm_log_count(void);
int olm_log_mem(int i);
int olm_log_addr(int i);
int olm_log_element(int i);
int olm_log_step(int i);
long long olm_log_mask(int i);
int olm_ff_retention(int mem);
int olm_log_retention(int i);

/* Redundancy */
void olm_failmap_clear(int mem);
void olm_failmap_add(int mem, int addr, long long mask);
int olm_bira_exhaustive(int mem);
int olm_bira_row(int k);
int olm_bira_io(void);
void olm_failmap_keep(int mem, int restart);
int olm_repair_covers(int mem, int row0_en, int row0, int row1_en, int row1, int io_en, int io);

int olm_fuse_word(int index, int valid_record, int row0_en, int row0, int row1_en, int row1,
                  int io_en, int io);

int olm_run_infield(int mem, int alg, int background, int either_down);

/* In-field runs with soft repair, and software repair of a memory in service */
int olm_run_infield_soft(int mem, int alg, int background, int either_down, int soft);
int olm_soft_status(int mem);
int olm_soft_count(int mem);
int olm_soft_row(int mem, int i);
int olm_soft_entry(int mem, int i);
int olm_soft_reruns(int mem);
int olm_soft_rerun_fails(int mem);
int olm_repair_word(int mem, int index);
int olm_sw_repair_free(int mem, int row);
int olm_fault_word(int mem, int addr);
void olm_set_infield_log(int enable);

/* Live in-field walks, fed with the macro's operations in order */
int olm_live_begin(int mem);
int olm_live_walk(int mem, int alg, int background, int either_down, int soft);
int olm_live_test_op(int mem, int addr, int we, long long data, long long mask);
void olm_live_write(int mem, int addr, long long data, long long bmask);
long long olm_live_read(int mem, int addr);
void olm_live_cut(int mem);
void olm_live_drop(int mem);
int olm_live_sw_repair(int mem, int row);
int olm_live_sw_result(int mem);
int olm_live_walk_end(int mem);
int olm_live_end(int mem);

/* Instance contexts */
int olm_select(int index);

#ifdef __cplusplus
}
#endif

#endif
