/* Fault-only-first loads that trap at element 0 or trim vl at a later element */

#include "runtime.h"

int main(void) {
  uintptr_t base;
  uint64_t trimmed;

  put_text("program fault_first\n");

  /* Trap at element 0 */
  base = arena_at(1, 512);
  guard_element(base, 4, 0, 4, 8, 0, 0);
  VRUN("e32, m1, ta, ma", 8, 0, "vle32ff.v v8, (%[base])", [base] "r"(base));

  /* Trim at element 40, the first byte of a guarded page */
  base = arena_at(3, -40);
  guard_set(arena_at(3, 0), arena_at(3, 64));
  guard_plan_from(base, 1, 0, 1, 64, 0);
  VRUN("e8, m2, ta, ma", 64, 0, "vle8ff.v v8, (%[base])", [base] "r"(base));

  /* Trim 64-bit data at element 3 and use the trimmed vl after */
  base = arena_at(5, -24);
  guard_set(arena_at(5, 0), arena_at(5, 64));
  guard_plan_from(base, 8, 0, 8, 8, 0);
  VRUN("e64, m2, ta, ma", 8, 0, "vle64ff.v v8, (%[base])", [base] "r"(base));
  trimmed = last_run.vl;
  VRUN("e64, m2, ta, ma", trimmed, 0, "vadd.vv v16, v8, v8");
  base = arena_at(5, -1024);
  VRUN("e64, m2, ta, ma", trimmed, 0, "vse64.v v16, (%[base])", [base] "r"(base));

  /* Guard element 12 alone, inside the access range, which QEMU misses */
  base = arena_at(6, 1000);
  guard_element(base, 2, 0, 2, 16, 0, 12);
  VRUN("e16, m1, ta, ma", 16, 0, "vle16ff.v v8, (%[base])", [base] "r"(base));

  /* Enter with vstart 2 and trim at element 2, which is not element 0 */
  base = arena_at(8, -8);
  guard_set(arena_at(8, 0), arena_at(8, 64));
  guard_plan_from(base, 4, 0, 4, 8, 2);
  VRUN("e32, m1, ta, ma", 8, 2, "vle32ff.v v8, (%[base])", [base] "r"(base));

  /* Trim two-field segments at segment 5 */
  base = arena_at(10, -40);
  guard_set(arena_at(10, 0), arena_at(10, 64));
  guard_plan_from(base, 8, 0, 8, 8, 0);
  VRUN("e32, m1, ta, ma", 8, 0, "vlseg2e32ff.v v8, (%[base])", [base] "r"(base));

  /* Load without a fault */
  base = arena_at(11, 0);
  VRUN("e32, m1, ta, ma", 8, 0, "vle32ff.v v8, (%[base])", [base] "r"(base));

  /* Trap at element 0 on a page boundary and step over the load */
  base = arena_at(12, 0);
  guard_set(base, base + 64);
  guard_plan_from(base, 1, 0, 1, 32, 0);
  resume_mode(0);
  VRUN("e8, m1, ta, ma", 32, 0, "vle8ff.v v8, (%[base])", [base] "r"(base));
  resume_mode(1);
  return 0;
}
