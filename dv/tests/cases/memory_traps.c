/* Access faults inside unit-stride, strided, indexed, segment, whole-register and mask accesses */

#include "runtime.h"

static const uint16_t gather_index16[8] = {40, 8, 56, 0, 24, 16, 28, 48};
static const uint64_t gather_offsets[8] = {40, 8, 56, 0, 24, 16, 28, 48};
static const uint32_t scatter_index32[8] = {0, 6, 100, 2, 102, 50, 200, 4};
static const uint64_t scatter_offsets[8] = {0, 6, 100, 2, 102, 50, 200, 4};
static const uint8_t gather_index8[8] = {64, 8, 16, 0, 24, 32, 40, 48};
static const uint64_t gather_offsets8[8] = {64, 8, 16, 0, 24, 32, 40, 48};

static void unit_stride(void) {
  uintptr_t base;

  /* Fault a load at element 5, then guard element 5 alone, which QEMU misses */
  base = arena_at(1, 256);
  guard_from(base, 4, 4, 8, 0, 5);
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v8, (%[base])", [base] "r"(base));
  VRUN("e32, m1, ta, ma", 8, 0, "vadd.vv v16, v8, v8");
  guard_element(base, 4, 0, 4, 8, 0, 5);
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v12, (%[base])", [base] "r"(base));

  /* Fault element 0 of a four-group load */
  base = arena_at(2, 64);
  guard_element(base, 1, 0, 1, 100, 0, 0);
  VRUN("e8, m4, ta, ma", 100, 0, "vle8.v v8, (%[base])", [base] "r"(base));

  /* Fault element 17 of a two-group store */
  base = arena_at(3, 2);
  guard_from(base, 2, 2, 30, 0, 17);
  VRUN("e16, m2, ta, ma", 30, 0, "vse16.v v8, (%[base])", [base] "r"(base));

  /* Fault element 0 of a store */
  base = arena_at(3, 1024);
  guard_element(base, 4, 0, 4, 8, 0, 0);
  VRUN("e32, m1, ta, ma", 8, 0, "vse32.v v8, (%[base])", [base] "r"(base));

  /* Enter with vstart at or above vl, which touches no element */
  base = arena_at(3, 2048);
  guard_element(base, 4, 0, 4, 6, 10, 0);
  VRUN("e32, m1, ta, ma", 6, 10, "vle32.v v8, (%[base])", [base] "r"(base));

  /* Enter a store with vstart 3 */
  base = arena_at(3, 3072);
  VRUN("e8, m1, ta, ma", 20, 3, "vse8.v v8, (%[base])", [base] "r"(base));
}

static void strided(void) {
  uintptr_t base;
  long stride;

  /* Fault a load with a 12-byte stride at element 6 */
  base = arena_at(4, 0);
  stride = 12;
  guard_element(base, stride, 0, 4, 8, 0, 6);
  VRUN("e32, m1, ta, ma", 8, 0, "vlse32.v v8, (%[base]), %[stride]", [base] "r"(base),
       [stride] "r"(stride));

  /* Fault a store with a negative stride at element 3, step over it, then run it clean */
  base = arena_at(5, 2048);
  stride = -24;
  guard_element(base, stride, 0, 8, 8, 0, 3);
  resume_mode(0);
  VRUN("e64, m2, ta, ma", 8, 0, "vsse64.v v8, (%[base]), %[stride]", [base] "r"(base),
       [stride] "r"(stride));
  resume_mode(1);
  VRUN("e64, m2, ta, ma", 8, 0, "vsse64.v v8, (%[base]), %[stride]", [base] "r"(base),
       [stride] "r"(stride));
}

static void indexed(void) {
  uintptr_t base;

  /* Gather unordered with elements 4 and 6 in the guard */
  VRUN("e16, mf2, ta, ma", 8, 0, "vle16.v v4, (%[index])", [index] "r"(gather_index16));
  base = arena_at(6, 512);
  guard_set(base + 24, base + 32);
  guard_plan_from(base, 0, gather_offsets, 4, 8, 0);
  VRUN("e32, m1, ta, ma", 8, 0, "vluxei16.v v8, (%[base]), v4", [base] "r"(base));

  /* Scatter in order with elements 2 and 4 in the guard */
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v4, (%[index])", [index] "r"(scatter_index32));
  base = arena_at(6, 2048);
  guard_set(base + 100, base + 104);
  guard_plan_from(base, 0, scatter_offsets, 2, 8, 0);
  VRUN("e16, mf2, ta, ma", 8, 0, "vsoxei32.v v8, (%[base]), v4", [base] "r"(base));

  /* Gather 64-bit data in order, faulting at element 0 */
  VRUN("e8, mf4, ta, ma", 8, 0, "vle8.v v4, (%[index])", [index] "r"(gather_index8));
  base = arena_at(6, 3072);
  guard_element(base, 0, gather_offsets8, 8, 8, 0, 0);
  VRUN("e64, m2, ta, ma", 8, 0, "vloxei8.v v8, (%[base]), v4", [base] "r"(base));
}

static void segment(void) {
  uintptr_t base;

  /* Fault a three-field load from field 1 of segment 5 on */
  base = arena_at(7, 0);
  guard_set(base + 32, base + 32 + PAGE_SIZE);
  guard_plan_from(base, 6, 0, 6, 10, 0);
  VRUN("e16, m1, ta, ma", 10, 0, "vlseg3e16.v v8, (%[base])", [base] "r"(base));

  /* Fault a two-field store at segment 3 */
  base = arena_at(7, 2048);
  guard_set(base + 28, base + 28 + PAGE_SIZE);
  guard_plan_from(base, 8, 0, 8, 8, 0);
  VRUN("e32, m1, ta, ma", 8, 0, "vsseg2e32.v v8, (%[base])", [base] "r"(base));
}

static void whole_and_mask(void) {
  uintptr_t base;

  /* Fault a two-register load at element 11, whatever vl is */
  base = arena_at(8, 0);
  guard_from(base, 4, 4, 16, 0, 11);
  VRUN("e8, m1, ta, ma", 5, 0, "vl2re32.v v8, (%[base])", [base] "r"(base));

  /* Fault a 100-bit mask load at byte 9 */
  base = arena_at(9, 3);
  guard_element(base, 1, 0, 1, 13, 0, 9);
  VRUN("e8, m4, ta, ma", 100, 0, "vlm.v v8, (%[base])", [base] "r"(base));

  /* Store a whole register */
  base = arena_at(9, 1024);
  VRUN("e8, m1, ta, ma", 5, 0, "vs1r.v v8, (%[base])", [base] "r"(base));
}

int main(void) {
  put_text("program memory_traps\n");
  unit_stride();
  strided();
  indexed();
  segment();
  whole_and_mask();
  return 0;
}
