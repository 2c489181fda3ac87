// Fumitory-MCC transaction-level reference model, C interface
#ifndef FM_MODEL_H
#define FM_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FM_VLEN_MAX 256
#define FM_VREG_WORDS (FM_VLEN_MAX / 32)
#define FM_MAX_VREG_WRITES 8
#define FM_MAX_STORES (FM_VLEN_MAX * 8 / 8)

typedef struct fm_model fm_model_t;

typedef struct {
  unsigned clusters;
  unsigned cores_per_cluster;
  unsigned vlen;
  uint32_t tcdm_bytes;
  uint32_t tcdm_banks;
  uint32_t l2_bytes;
  uint32_t boot_address;
  // Descriptors complete at launch when set. Otherwise the harness retires
  // them with fm_model_dma_retire when the design reports a completion.
  int dma_immediate;
} fm_model_config_t;

typedef enum {
  FM_BUILD_LARGE = 0,
  FM_BUILD_SMALL = 1
} fm_build_t;

typedef enum {
  FM_STEP_COMMIT = 0,
  FM_STEP_TRAP = 1,
  FM_STEP_INTERRUPT = 2,
  FM_STEP_STALLED = 3,
  FM_STEP_FINISHED = 4,
  FM_STEP_HALTED = 5
} fm_step_status_t;

typedef struct {
  uint32_t address;
  uint32_t data;
  uint32_t size;
} fm_store_t;

typedef struct {
  fm_step_status_t status;
  uint32_t hart;
  uint32_t priv;
  uint32_t pc;
  uint32_t insn;
  uint32_t insn_length;
  int rd;
  uint32_t rd_value;
  // rd_value came wholly or in part from fm_model_set_timed_value
  uint32_t timed;
  uint32_t vreg_count;
  uint32_t vreg_index[FM_MAX_VREG_WRITES];
  uint32_t vreg_data[FM_MAX_VREG_WRITES][FM_VREG_WORDS];
  uint32_t store_count;
  fm_store_t stores[FM_MAX_STORES];
  uint32_t cause;
  uint32_t tval;
  uint32_t vstart;
} fm_commit_t;

void fm_model_default_config(fm_build_t build, fm_model_config_t *config);
fm_model_t *fm_model_create(const fm_model_config_t *config);
void fm_model_destroy(fm_model_t *model);

// Memory image
int fm_model_load_elf(fm_model_t *model, const char *path, uint32_t *entry);
int fm_model_read_memory(fm_model_t *model, uint32_t address, void *data, size_t length);
int fm_model_write_memory(fm_model_t *model, uint32_t address, const void *data, size_t length);

// Accesses to the range get an error response: a precise access fault for
// loads, fetches and vector accesses, local interrupt 16 for scalar stores,
// error completion for the DMA
int fm_model_add_error_range(fm_model_t *model, uint32_t base, uint32_t size);

// Words that harts of different clusters race on by design, such as a flag
// that one cluster polls while another sets it. A scalar load from the range
// returns the value given with fm_model_set_timed_value, where one is given,
// because only the design knows which store it saw.
int fm_model_add_race_range(fm_model_t *model, uint32_t base, uint32_t size);

// Harts
unsigned fm_model_hart_count(const fm_model_t *model);
void fm_model_reset_hart(fm_model_t *model, unsigned hart, uint32_t pc);
void fm_model_set_fetch_enable(fm_model_t *model, unsigned hart, int enable);
fm_step_status_t fm_model_step(fm_model_t *model, unsigned hart, fm_commit_t *commit);
uint32_t fm_model_read_xreg(const fm_model_t *model, unsigned hart, unsigned index);

// Overwrites a register after a commit whose value depends on timing the
// model does not know (mcycle, event counters, activity counters, MISSES)
void fm_model_write_xreg(fm_model_t *model, unsigned hart, unsigned index, uint32_t value);
uint32_t fm_model_read_pc(const fm_model_t *model, unsigned hart);
int fm_model_read_csr(fm_model_t *model, unsigned hart, unsigned csr, uint32_t *value);

// Lockstep with a design. A held hart takes no interrupt, so a pending one
// cancels no wait load either, until the harness releases it where the
// design took the interrupt.
void fm_model_hold_interrupts(fm_model_t *model, unsigned hart, int hold);

// The value the design wrote to the destination of the instruction that the
// next step of this hart executes. That step uses it only for reads whose
// value the specification leaves to timing: mcycle, cycle and the event
// counters, mip, the DMA, doorbell and bus-error bits of EVT_STATUS and
// EVT_WAIT, DMA STATUS and PUSH, a DESC_STATUS that the design still reads
// as pending, DOORBELL, ACTIVITY and MISSES, and scalar loads from a race range.
void fm_model_set_timed_value(fm_model_t *model, unsigned hart, uint32_t value);

// Shared memory keeps its power-up contents, which the specification leaves
// undefined, so the model tracks which bytes any master has written. Every
// load, AMO or DMA read that touches a byte no one wrote is queued here and
// still returns the model's zero. Writes that the model does not perform
// itself, such as those of the debug module's system bus access, are marked
// with fm_model_mark_written.
typedef enum {
  FM_MASTER_CORE = 0,
  FM_MASTER_LANE = 1,
  FM_MASTER_DMA = 2
} fm_master_t;

typedef struct {
  uint32_t address;
  uint32_t hart;
  uint32_t pc;
  fm_master_t master;
} fm_unwritten_read_t;

int fm_model_take_unwritten_read(fm_model_t *model, fm_unwritten_read_t *read);
void fm_model_mark_written(fm_model_t *model, uint32_t address, size_t length);

// Interrupt lines, as mip bit numbers (3 software, 7 timer, 11 external, 16 and up local)
void fm_model_set_interrupt(fm_model_t *model, unsigned hart, unsigned bit, int level);

// Host register block. Return 0, or 1 where the design answers with PSLVERR.
// The debug module window is not modelled and answers 1.
int fm_model_apb_read(fm_model_t *model, uint32_t offset, uint32_t *value);
int fm_model_apb_write(fm_model_t *model, uint32_t offset, uint32_t value);
uint32_t fm_model_irq_lines(const fm_model_t *model);

// DMA completion in deferred mode. An id of -1 retires the oldest queued descriptor.
int fm_model_dma_retire(fm_model_t *model, unsigned cluster, int id);
unsigned fm_model_dma_pending(const fm_model_t *model, unsigned cluster);

// Test end: a word store of (code << 1) | 1 to the mailbox
#define FM_TEST_MAILBOX 0x90000000u
int fm_model_finished(const fm_model_t *model, uint32_t *exit_code);

// One line of the commit log, without newline. Returns the length written.
size_t fm_model_format_commit(const fm_model_t *model, const fm_commit_t *commit, char *text,
                              size_t capacity);

#ifdef __cplusplus
}
#endif

#endif
