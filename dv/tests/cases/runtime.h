/* Bare-metal runtime for the RVV trap and flag programs */

#ifndef RUNTIME_H
#define RUNTIME_H

#include <stdint.h>

#define PAGE_SIZE 4096
#define ARENA_PAGES 16

struct trap_log {
  uint64_t count;
  uint64_t cause;
  uint64_t tval;
  uint64_t epc;
  uint64_t vstart;
  uint64_t vl;
  uint64_t fflags;
  uint64_t vxsat;
  uint64_t armed;
  uint64_t resume;
};

struct vexec {
  uint64_t vl_in;
  uint64_t vtype;
  uint64_t vl;
  uint64_t vstart;
  uint64_t fflags;
  uint64_t vxsat;
};

extern volatile struct trap_log trap_log;
extern uint8_t arena[ARENA_PAGES * PAGE_SIZE];

void put_text(const char *text);
void put_dec(uint64_t value);
void put_hex(uint64_t value);

uintptr_t arena_at(int page, long offset);
void guard_from(uintptr_t base, long stride, long bytes, long count, long start, long elem);
void guard_set(uintptr_t lo, uintptr_t hi);
void guard_clear(void);
long guard_plan_from(uintptr_t base, long stride, const uint64_t *offsets, long bytes, long count,
                     long start);
void guard_element(uintptr_t base, long stride, const uint64_t *offsets, long bytes, long count,
                   long start, long elem);
void resume_mode(int resume);

void vexec_begin(void);
void vexec_end(const char *insn, uint64_t start, const struct vexec *result);
void finish(void);
void fail(const char *why);

/* Every vector register, for the clobber lists */
#define VREGS                                                                                  \
  "v0", "v1", "v2", "v3", "v4", "v5", "v6", "v7", "v8", "v9", "v10", "v11", "v12", "v13",      \
      "v14", "v15", "v16", "v17", "v18", "v19", "v20", "v21", "v22", "v23", "v24", "v25", "v26", \
      "v27", "v28", "v29", "v30", "v31"

/*
 * Run one vector instruction with a fresh vl, vstart, fflags and vxsat, then log it.
 * The handler may run between the instruction and the reads below, so the outputs
 * are early-clobber and the handler saves every register it uses.
 */
#define VRUN(VTYPE, AVL, START, INSN, ...)                                                     \
  do {                                                                                         \
    struct vexec run_result;                                                                   \
    uint64_t run_start = (START);                                                              \
    vexec_begin();                                                                             \
    __asm__ volatile("vsetvli %[vl_in], %[avl_in], " VTYPE "\n\t"                              \
                     "csrr %[vtype_out], vtype\n\t"                                            \
                     "csrw fflags, zero\n\t"                                                   \
                     "csrw vxsat, zero\n\t"                                                    \
                     "csrw vstart, %[start_in]\n\t" INSN "\n\t"                                \
                     "csrr %[vl_out], vl\n\t"                                                  \
                     "csrr %[vstart_out], vstart\n\t"                                          \
                     "csrr %[fflags_out], fflags\n\t"                                          \
                     "csrr %[vxsat_out], vxsat"                                                \
                     : [vl_in] "=&r"(run_result.vl_in), [vtype_out] "=&r"(run_result.vtype),   \
                       [vl_out] "=&r"(run_result.vl), [vstart_out] "=&r"(run_result.vstart),   \
                       [fflags_out] "=&r"(run_result.fflags),                                  \
                       [vxsat_out] "=&r"(run_result.vxsat)                                     \
                     : [avl_in] "r"((uint64_t)(AVL)), [start_in] "r"(run_start)__VA_OPT__(, )  \
                           __VA_ARGS__                                                         \
                     : "memory", VREGS);                                                       \
    vexec_end(INSN, run_start, &run_result);                                                   \
  } while (0)

/* Result of the last VRUN, for a program that reuses the trimmed vl */
extern struct vexec last_run;

#endif
