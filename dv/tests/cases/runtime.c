/* Bare-metal runtime for the RVV trap and flag programs */

#include "runtime.h"

#define UART_BASE 0x10000000UL
#define UART_LSR_THRE 0x20
#define FINISHER_BASE 0x100000UL
#define FINISHER_PASS 0x5555
#define FINISHER_FAIL 0x3333

volatile struct trap_log trap_log;
uint8_t arena[ARENA_PAGES * PAGE_SIZE] __attribute__((section(".arena"), aligned(PAGE_SIZE)));
struct vexec last_run;

static long guard_plan = -1;
static int retry = 1;
static uint64_t traps_before;
static uint64_t records;

static void put_char(char c) {
  volatile uint8_t *uart = (volatile uint8_t *)UART_BASE;
  while (!(uart[5] & UART_LSR_THRE)) {
  }
  uart[0] = (uint8_t)c;
}

void put_text(const char *text) {
  while (*text) put_char(*text++);
}

void put_dec(uint64_t value) {
  char digits[24];
  int count = 0;
  do {
    digits[count++] = (char)('0' + value % 10);
    value /= 10;
  } while (value);
  while (count) put_char(digits[--count]);
}

void put_hex(uint64_t value) {
  put_text("0x");
  for (int shift = 60; shift >= 0; shift -= 4) put_char("0123456789abcdef"[(value >> shift) & 0xf]);
}

static void put_field(const char *key, uint64_t value) {
  put_char(' ');
  put_text(key);
  put_char('=');
  put_dec(value);
}

static void put_signed(const char *key, long value) {
  put_char(' ');
  put_text(key);
  put_char('=');
  if (value < 0) {
    put_char('-');
    put_dec((uint64_t)-value);
  } else {
    put_dec((uint64_t)value);
  }
}

/* Mnemonic only: the operand text still holds the asm placeholders */
static void put_mnemonic(const char *insn) {
  while (*insn && *insn != ' ') put_char(*insn++);
}

void fail(const char *why) {
  volatile uint32_t *finisher = (volatile uint32_t *)FINISHER_BASE;
  put_text("error: ");
  put_text(why);
  put_text("\n");
  *finisher = (1u << 16) | FINISHER_FAIL;
  for (;;) {
  }
}

void finish(void) {
  volatile uint32_t *finisher = (volatile uint32_t *)FINISHER_BASE;
  put_text("done records=");
  put_dec(records);
  put_text(" traps=");
  put_dec(trap_log.count);
  put_text("\n");
  *finisher = FINISHER_PASS;
  for (;;) {
  }
}

/* Called from the handler for a trap it was not armed for */
void trap_unexpected(void) {
  put_text("unexpected trap cause=");
  put_dec(trap_log.cause);
  put_text(" epc=");
  put_hex(trap_log.epc);
  put_text(" tval=");
  put_hex(trap_log.tval);
  put_text("\n");
  fail("unexpected trap");
}

/* Guard [lo, hi) as PMP entry 1; both ends must be 4-byte aligned */
void guard_set(uintptr_t lo, uintptr_t hi) {
  if ((lo | hi) & 3) fail("guard not aligned");
  __asm__ volatile("csrw pmpaddr1, zero\n\t"
                   "csrw pmpaddr0, %0\n\t"
                   "csrw pmpaddr1, %1" ::"r"(lo >> 2),
                   "r"(hi >> 2)
                   : "memory");
  guard_plan = -1;
}

void guard_clear(void) {
  __asm__ volatile("csrw pmpaddr1, zero\n\t"
                   "csrw pmpaddr0, zero" ::
                       : "memory");
  guard_plan = -1;
}

/* Plan the first element in [start, count) whose bytes overlap the guard, or -1 */
long guard_plan_from(uintptr_t base, long stride, const uint64_t *offsets, long bytes, long count,
                     long start) {
  uint64_t lo;
  uint64_t hi;
  __asm__ volatile("csrr %0, pmpaddr0\n\tcsrr %1, pmpaddr1" : "=r"(lo), "=r"(hi));
  lo <<= 2;
  hi <<= 2;
  guard_plan = -1;
  for (long i = start; i < count; i++) {
    uintptr_t addr = offsets ? base + offsets[i] : base + (uintptr_t)(i * stride);
    if (addr < hi && addr + (uintptr_t)bytes > lo) {
      guard_plan = i;
      break;
    }
  }
  return guard_plan;
}

/* Guard the word-aligned span around one element, then plan from start */
void guard_element(uintptr_t base, long stride, const uint64_t *offsets, long bytes, long count,
                   long start, long elem) {
  uintptr_t addr = offsets ? base + offsets[elem] : base + (uintptr_t)(elem * stride);
  guard_set(addr & ~(uintptr_t)3, (addr + (uintptr_t)bytes + 3) & ~(uintptr_t)3);
  guard_plan_from(base, stride, offsets, bytes, count, start);
}

/*
 * Guard from one element to a page past it. QEMU checks only the first and last byte of
 * an access range against PMP, so a guard that the range spans whole is never seen.
 */
void guard_from(uintptr_t base, long stride, long bytes, long count, long start, long elem) {
  uintptr_t addr = (base + (uintptr_t)(elem * stride)) & ~(uintptr_t)3;
  guard_set(addr, addr + PAGE_SIZE);
  guard_plan_from(base, stride, 0, bytes, count, start);
}

uintptr_t arena_at(int page, long offset) {
  return (uintptr_t)arena + (uintptr_t)page * PAGE_SIZE + (uintptr_t)offset;
}

void resume_mode(int resume) { retry = resume; }

void vexec_begin(void) {
  traps_before = trap_log.count;
  trap_log.resume = (uint64_t)retry;
  trap_log.armed = 1;
}

static void put_record(const char *insn, uint64_t vtype, uint64_t vl_in, uint64_t start, long plan,
                       int trapped, uint64_t vstart, uint64_t vl, uint64_t fflags, uint64_t vxsat) {
  put_text("insn ");
  put_mnemonic(insn);
  put_text(" vtype=");
  put_hex(vtype);
  put_field("vl", vl_in);
  put_field("vstart", start);
  put_signed("plan", plan);
  put_field("trap", (uint64_t)trapped);
  put_field("cause", trapped ? trap_log.cause : 0);
  put_text(" tval=");
  put_hex(trapped ? trap_log.tval : 0);
  put_field("out_vstart", vstart);
  put_field("out_vl", vl);
  put_field("fflags", fflags);
  put_field("vxsat", vxsat);
  put_text("\n");
  records++;
}

/* Log the run, with a line of its own for a trap and another for the retry after it */
void vexec_end(const char *insn, uint64_t start, const struct vexec *result) {
  uint64_t traps = trap_log.count - traps_before;
  trap_log.armed = 0;
  last_run = *result;
  if (traps > 1) fail("more than one trap in one instruction");
  if (traps == 1) {
    put_record(insn, result->vtype, result->vl_in, start, guard_plan, 1, trap_log.vstart,
               trap_log.vl, trap_log.fflags, trap_log.vxsat);

    /* The handler opened the guard before the retry */
    if (trap_log.resume)
      put_record(insn, result->vtype, result->vl_in, trap_log.vstart, -1, 0, result->vstart,
                 result->vl, result->fflags, result->vxsat);
  } else {
    put_record(insn, result->vtype, result->vl_in, start, guard_plan, 0, result->vstart,
               result->vl, result->fflags, result->vxsat);
  }
  guard_clear();
}
