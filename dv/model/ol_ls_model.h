/* Olivenite lockstep reference model and program builders, DPI-C entry points */

#ifndef OL_LS_MODEL_H
#define OL_LS_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Return codes. Errors of the model or of a call are negative. */
#define LSM_OK 0
#define LSM_ERR_WORDS (-1)
#define LSM_ERR_BOOT (-2)
#define LSM_ERR_INIT (-3)
#define LSM_ERR_HALTED (-4)
#define LSM_ERR_IE (-5)
#define LSM_ERR_RANGE (-6)
#define LSM_ERR_FULL (-7)
#define LSM_ERR_QUERY (-8)
#define LSM_NO_MATCH (-9)
#define LSM_ERR_SIZE (-10)

/* Opcodes */
#define LSM_OP_NOP 0x00
#define LSM_OP_ADD 0x01
#define LSM_OP_SUB 0x02
#define LSM_OP_AND 0x03
#define LSM_OP_OR 0x04
#define LSM_OP_XOR 0x05
#define LSM_OP_SLL 0x06
#define LSM_OP_SRL 0x07
#define LSM_OP_SLT 0x08
#define LSM_OP_MUL 0x09
#define LSM_OP_MAC 0x0A
#define LSM_OP_MACZ 0x0B
#define LSM_OP_ADDI 0x10
#define LSM_OP_ANDI 0x11
#define LSM_OP_ORI 0x12
#define LSM_OP_XORI 0x13
#define LSM_OP_LUI 0x14
#define LSM_OP_LW 0x18
#define LSM_OP_LBU 0x19
#define LSM_OP_SW 0x1A
#define LSM_OP_SB 0x1B
#define LSM_OP_BEQ 0x20
#define LSM_OP_BNE 0x21
#define LSM_OP_BLT 0x22
#define LSM_OP_BGE 0x23
#define LSM_OP_JAL 0x24
#define LSM_OP_JALR 0x25
#define LSM_OP_FENCE 0x28
#define LSM_OP_IBAR 0x29
#define LSM_OP_TRAP 0x2A
#define LSM_OP_ERET 0x2B
#define LSM_OP_HALT 0x3F

/* Fixed state words, and the index that stands for the PC in queries (as CKPT_PC_INDEX) */
#define LSM_ACC_LO 12
#define LSM_ACC_HI 13
#define LSM_EPC 14
#define LSM_STATUS 15
#define LSM_PC_INDEX 64

/* Trap causes, as in STATUS bits 7:4 */
#define LSM_CAUSE_NONE 0
#define LSM_CAUSE_IRQ 1
#define LSM_CAUSE_LOAD 2
#define LSM_CAUSE_FETCH 3
#define LSM_CAUSE_ILLEGAL 4
#define LSM_CAUSE_ALIGN 5
#define LSM_CAUSE_TRAP 6

/* Retire flags, bit for bit as retire_flags_t */
#define LSM_FLAG_DEVICE 1
#define LSM_FLAG_LOAD 2
#define LSM_FLAG_STORE 4

/* Data-port access kinds, as kind_e */
#define LSM_KIND_LOAD 0
#define LSM_KIND_STORE 1
#define LSM_KIND_FENCE 2

/* SoC map */
#define LSM_MEM_BYTES 0x10000u
#define LSM_MEM_WORDS 16384
#define LSM_DEVICE_BASE 0x80000000u
#define LSM_FIFO_ADDR 0x80000000u
#define LSM_TRACE_ADDR 0x80000004u
#define LSM_IRQ_STATUS_ADDR 0x80000008u
#define LSM_IRQ_CLEAR_ADDR 0x8000000Cu
#define LSM_SLOW_ADDR 0x80000010u
#define LSM_ERROR_FIRST 0x80000020u
#define LSM_ERROR_LAST 0x8000003Fu
#define LSM_TRAP_VECTOR 0x00000100u

/* Encoders: register form, 14-bit immediate form and 20-bit immediate form */
unsigned int lsm_enc_r(int op, int a, int b, int c);
unsigned int lsm_enc_i(int op, int a, int b, int imm14);
unsigned int lsm_enc_j(int op, int a, int imm20);

/* Setup */

/* Start the model afresh: W state words (16, 32 or 64), PC at boot_addr (word-aligned), every
   word zero, memory zero, no error words, interrupt lines low, device state and logs empty,
   history at instruction 0. */
int lsm_init(int words, unsigned int boot_addr);

/* Back to the boot state for a START after a run: every word zero and the PC at boot_addr.
   Memory, error words, interrupt lines, device state and logs are kept, and the history starts
   again at instruction 0. */
int lsm_reboot(unsigned int boot_addr);

/* Memory image: one word (address below 0x1_0000, bits 1:0 ignored), or all 16384 words at once
   for the SoC model. Writes go around the history, so make them before the first step. */
unsigned int lsm_mem_read(unsigned int addr);
int lsm_mem_write(unsigned int addr, unsigned int data);
void lsm_mem_image(unsigned int image[16384]);
void lsm_mem_load(const unsigned int image[16384]);

/* Memory words that answer with an error on both ports (the SoC model must be told the same).
   The error target 0x8000_0020 to 0x8000_003F always answers with an error. */
int lsm_set_error_word(unsigned int addr, int on);
int lsm_error_word(unsigned int addr);

/* Interrupt lines as raised by the test (OR), and as they stand. The lines only affect reads of
   the interrupt status register, whose value the model cannot time, so programs checked
   against the model do not read it while lines are raised at random. */
void lsm_raise_irq(unsigned int lines);
unsigned int lsm_irq_lines(void);

/* Execution */

/* Execute one instruction, or its trap entry, as instruction n + 1. Returns LSM_OK, or
   LSM_ERR_HALTED after HALT has retired, LSM_ERR_INIT or LSM_ERR_FULL. */
int lsm_step(void);

/* Run until HALT retires or max_steps instructions have been executed. Returns the number
   executed, or a negative error. */
int lsm_run(int max_steps);

/* Take an interrupt before the next instruction: a trap entry with cause 1 as instruction
   n + 1, EPC = PC. Returns LSM_ERR_IE and changes nothing when STATUS.IE is 0. Allowed after
   HALT, whose address is then the EPC. */
int lsm_interrupt(void);

/* Current state */
int lsm_steps(void);
int lsm_halted(void);
int lsm_words(void);
unsigned int lsm_pc(void);
unsigned int lsm_reg(int index);

/* Retire record of instruction n (1 to lsm_steps()): the address of the instruction (for an
   interrupt, of the one not executed), next PC, flags and both writes. Unused writes are all
   zero. Returns the trap cause (0 for none), or LSM_ERR_RANGE. */
int lsm_record(int n, unsigned int *pc, unsigned int *next_pc, int *flags, int *w0_valid,
               int *w0_index, unsigned int *w0_data, int *w1_valid, int *w1_index,
               unsigned int *w1_data);

/* Data-port access of instruction n: kind (LSM_KIND_*), core device attribute, word address,
   byte enables, data (write data as on the bus, SB in all four lanes, or the read word for a
   load, zero for a fence), error response, and replayed = 1 for a device load answered from
   the replay register, which the SoC does not see again. Returns 1 with an access, 0 without
   (a misaligned LW or SW issues none), or LSM_ERR_RANGE. */
int lsm_access(int n, int *kind, int *device, unsigned int *addr, int *be, unsigned int *data,
               int *err, int *replayed);

/* History */

/* State word index (below W, or LSM_PC_INDEX for the PC) after instruction n (0 is boot) */
unsigned int lsm_state_at(int n, int index);

/* Store instructions (every SW and SB: memory, device and error) and device accesses (loads and
   stores at or above 0x8000_0000, each instruction counted once) among instructions 1 to n */
int lsm_stores_upto(int n);
int lsm_devices_upto(int n);

/* State query, for restores: clear it, set every state word below W and the PC (index
   LSM_PC_INDEX) once, then ask for the first instruction n >= from whose state equals it.
   Returns n, LSM_NO_MATCH, or LSM_ERR_QUERY while some word is not set. first_diff gives the
   first index (words then PC) where the query differs from the state after n, or -1. */
void lsm_query_clear(void);
int lsm_query_set(int index, unsigned int data);
int lsm_query_match(int from);
int lsm_query_first_diff(int n);

/* Rewind to the state after instruction n, undoing later stores, device writes and device
   reads. A device load of instruction n + 1 was sent (the core retired it), so it stays done:
   the FIFO is not popped again, and when instruction n + 1 is executed again with the same
   address and byte enables it gets the same data and error, marked replayed. */
int lsm_rewind(int n);

/* SoC side, net of rewinds */

/* Device accesses in the order the SoC sees them, each once: write, word address, byte
   enables, data (read data for a read, zero with an error) and error. */
int lsm_dev_count(void);
int lsm_dev_at(int i, int *write, unsigned int *addr, int *be, unsigned int *data, int *err);

/* Traced device writes (every device write but those to the error target) */
int lsm_trace_count(void);
int lsm_trace_at(int i, unsigned int *addr, int *be, unsigned int *data);

/* FIFO pops and slow-target reads */
int lsm_fifo_pops(void);
int lsm_slow_reads(void);

/* FIFO value of pop k */
unsigned int lsm_fifo_value(int k);

/* Store bus errors: the count, and the word address of the last one (0 when none) */
int lsm_bus_errors(unsigned int *last_addr);

/* Program builders (ol_ls_programs.c). Each calls lsm_init(words, boot_addr) and writes its
   program, data and error words into the model's own image. The testbench then copies the
   image (lsm_mem_image) and the error words (lsm_error_word, or the list below) into the SoC
   model. Code stays in 0x0000_0000 to 0x0000_7FFF and data in 0x0000_8000 to 0x0000_FFFF.
   Every program has the common trap handler at 0x100 and ends in HALT, and a boot address in
   0x100 to 0x1FF (the handler) is refused with LSM_ERR_BOOT. Each returns the number of code
   words written, or a negative error. */

int lsp_radar(unsigned int seed, int words, unsigned int boot_addr);
int lsp_polling(unsigned int seed, int words, unsigned int boot_addr);
int lsp_interrupt(unsigned int seed, int words, unsigned int boot_addr);
int lsp_store_load(unsigned int seed, int words, unsigned int boot_addr);
int lsp_store_burst(unsigned int seed, int words, unsigned int boot_addr);
int lsp_load_burst(unsigned int seed, int words, unsigned int boot_addr);
int lsp_fence(unsigned int seed, int words, unsigned int boot_addr);
int lsp_code_write(unsigned int seed, int words, unsigned int boot_addr);
int lsp_fetch_error(unsigned int seed, int words, unsigned int boot_addr);
int lsp_load_error(unsigned int seed, int words, unsigned int boot_addr);
int lsp_traps(unsigned int seed, int words, unsigned int boot_addr);

/* Long loop of loads, MACs and stores, iterations times round (1 to 100000) */
int lsp_long_loop(unsigned int seed, int words, unsigned int boot_addr, int iterations);

/* Random program of about length static instructions (16 to 6000) with options */
#define LSP_RANDOM_DEVICE 1
#define LSP_RANDOM_TRAPS 2
#define LSP_RANDOM_IRQ 4
int lsp_random(unsigned int seed, int words, unsigned int boot_addr, int length, int options);

/* Error words set by the last builder, for the SoC model */
int lsp_error_count(void);
unsigned int lsp_error_at(int i);

/* Addresses the programs use */
#define LSP_HANDLER_BASE 0x00000100u
#define LSP_MAIN_BASE 0x00000200u
#define LSP_TRAP_LOG 0x00008000u
#define LSP_DATA_BASE 0x00008100u

#ifdef __cplusplus
}
#endif

#endif
