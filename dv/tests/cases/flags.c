/* Saturating and floating-point instructions that set vxsat and fflags */

#include "runtime.h"

static const float dividend[8] = {1.0f, 2.0f, 3.0f, 4.0f, 5.0f, 6.0f, 1.0f, 8.0f};
static const float divisor[8] = {1.0f, 2.0f, 0.0f, 4.0f, 5.0f, 6.0f, 3.0f, 8.0f};
static const float exact[8] = {1.0f, 2.0f, 4.0f, 8.0f, 16.0f, 32.0f, 64.0f, 128.0f};
static const float negative[8] = {4.0f, 9.0f, -1.0f, 16.0f, 25.0f, 36.0f, 49.0f, 64.0f};
static const float huge[8] = {1e30f, 1.0f, 2.0f, 3.0f, 4.0f, 5.0f, 6.0f, 7.0f};
static const float tiny[8] = {1e-30f, 1.0f, 2.0f, 3.0f, 4.0f, 5.0f, 6.0f, 7.0f};
static const float infinities[8] = {__builtin_inff(), -__builtin_inff(), 1.0f, 2.0f,
                                    3.0f, 4.0f, 5.0f, 6.0f};
static const uint32_t quiet_nan[8] = {0x3f800000, 0x7fc00000, 0x3f800000, 0x3f800000,
                                      0x3f800000, 0x3f800000, 0x3f800000, 0x3f800000};
static const double wide[8] = {1e300, 1.0, 2.0, 3.0, 4.0, 5.0, 6.0, 7.0};
static float long_dividend[32];
static float long_divisor[32];

static const int8_t bytes_high[32] = {100, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15,
                                      16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31};
static const int8_t bytes_low[32] = {100, 100, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                                     0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
static const int32_t words_min[8] = {1, 2, (int32_t)0x80000000, 4, 5, 6, 7, 8};
static const int32_t words_one[8] = {1, 1, 1, 1, 1, 1, 1, 1};
static const int16_t halves_min[16] = {(int16_t)0x8000, 2, 3, 4, 5, 6, 7, 8,
                                       9, 10, 11, 12, 13, 14, 15, 16};
static const uint16_t halves_small[16] = {1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16};
static const int16_t halves_wide[16] = {1000, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16};

static void saturating(void) {
  /* Saturate a signed byte add at element 0 */
  VRUN("e8, m1, ta, ma", 32, 0, "vle8.v v16, (%[src])", [src] "r"(bytes_high));
  VRUN("e8, m1, ta, ma", 32, 0, "vle8.v v24, (%[src])", [src] "r"(bytes_low));
  VRUN("e8, m1, ta, ma", 32, 0, "vsadd.vv v8, v16, v24");

  /* Enter the same add past the saturating element */
  VRUN("e8, m1, ta, ma", 32, 3, "vsadd.vv v8, v16, v24");

  /* Add without saturation */
  VRUN("e16, m1, ta, ma", 16, 0, "vle16.v v16, (%[src])", [src] "r"(halves_small));
  VRUN("e16, m1, ta, ma", 16, 0, "vsaddu.vv v8, v16, v16");

  /* Saturate a signed subtract at element 2 */
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v16, (%[src])", [src] "r"(words_min));
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v24, (%[src])", [src] "r"(words_one));
  VRUN("e32, m1, ta, ma", 8, 0, "vssub.vv v8, v16, v24");

  /* Saturate an unsigned byte subtract below zero */
  VRUN("e8, m1, ta, ma", 32, 0, "vssubu.vv v8, v24, v16");

  /* Multiply the minimum by itself */
  VRUN("e16, m1, ta, ma", 16, 0, "vle16.v v16, (%[src])", [src] "r"(halves_min));
  VRUN("e16, m1, ta, ma", 16, 0, "vsmul.vv v8, v16, v16");

  /* Clip from 16 to 8 bits */
  VRUN("e16, m2, ta, ma", 16, 0, "vle16.v v16, (%[src])", [src] "r"(halves_wide));
  VRUN("e8, m1, ta, ma", 16, 0, "vnclip.wi v8, v16, 0");

  /* Set nothing with vl 0 or vstart at or above vl */
  VRUN("e8, m1, ta, ma", 0, 0, "vsadd.vv v8, v16, v24");
  VRUN("e8, m1, ta, ma", 8, 9, "vsadd.vv v8, v16, v24");
}

static void floating(void) {
  /* Divide by zero at element 2, inexact at element 6 */
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v16, (%[src])", [src] "r"(dividend));
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v24, (%[src])", [src] "r"(divisor));
  VRUN("e32, m1, ta, ma", 8, 0, "vfdiv.vv v8, v16, v24");

  /* Enter at element 4, past the zero divisor */
  VRUN("e32, m1, ta, ma", 8, 4, "vfdiv.vv v8, v16, v24");

  /* Stop before the zero divisor */
  VRUN("e32, m1, ta, ma", 2, 0, "vfdiv.vv v8, v16, v24");
  VRUN("e32, m1, ta, ma", 0, 0, "vfdiv.vv v8, v16, v24");

  /* Add exactly */
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v16, (%[src])", [src] "r"(exact));
  VRUN("e32, m1, ta, ma", 8, 0, "vfadd.vv v8, v16, v16");

  /* Take the square root of a negative number */
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v16, (%[src])", [src] "r"(negative));
  VRUN("e32, m1, ta, ma", 8, 0, "vfsqrt.v v8, v16");

  /* Overflow and underflow a multiply */
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v16, (%[src])", [src] "r"(huge));
  VRUN("e32, m1, ta, ma", 8, 0, "vfmul.vv v8, v16, v16");
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v16, (%[src])", [src] "r"(tiny));
  VRUN("e32, m1, ta, ma", 8, 0, "vfmul.vv v8, v16, v16");

  /* Compare a quiet NaN into a mask, ordered and then equal */
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v16, (%[src])", [src] "r"(quiet_nan));
  VRUN("e32, m1, ta, ma", 8, 0, "vmflt.vv v8, v16, v16");
  VRUN("e32, m1, ta, ma", 8, 0, "vmfeq.vv v8, v16, v16");

  /* Sum opposite infinities */
  VRUN("e32, m1, ta, ma", 8, 0, "vle32.v v16, (%[src])", [src] "r"(infinities));
  VRUN("e32, m1, ta, ma", 8, 0, "vfredusum.vs v8, v16, v16");

  /* Narrow a double out of single range */
  VRUN("e64, m2, ta, ma", 8, 0, "vle64.v v16, (%[src])", [src] "r"(wide));
  VRUN("e32, m1, ta, ma", 8, 0, "vfncvt.f.f.w v8, v16");

  /* Divide by zero in the last of four groups */
  for (int i = 0; i < 32; i++) {
    long_dividend[i] = (float)(i + 1);
    long_divisor[i] = i == 25 ? 0.0f : 1.0f;
  }
  VRUN("e32, m4, ta, ma", 30, 0, "vle32.v v16, (%[src])", [src] "r"(long_dividend));
  VRUN("e32, m4, ta, ma", 30, 0, "vle32.v v24, (%[src])", [src] "r"(long_divisor));
  VRUN("e32, m4, ta, ma", 30, 0, "vfdiv.vv v8, v16, v24");
}

int main(void) {
  put_text("program flags\n");
  saturating();
  floating();
  return 0;
}
