# Start-up code and the machine-mode trap handler

#define MSTATUS_MPP   (3 << 11)
#define MSTATUS_FS    (3 << 13)
#define MSTATUS_VS    (3 << 9)
#define MSTATUS_MPRV  (1 << 17)

#define PMP_TOR       0x08
#define PMP_NAPOT     0x18
#define PMP_RWX       0x07

  .section .text.start, "ax"
  .globl _start
_start:
  # Park every hart but the first
  csrr t0, mhartid
1:
  bnez t0, 1b

  la sp, __stack_top
  la t0, __trap_stack_top
  csrw mscratch, t0
  la t0, trap_entry
  csrw mtvec, t0

  # Clear the bss
  la t0, __bss_start
  la t1, __bss_end
2:
  bgeu t0, t1, 3f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 2b
3:

  # Make entry 1 the guard [pmpaddr0, pmpaddr1), empty for now, and open the rest with entry 2
  csrw pmpaddr0, zero
  csrw pmpaddr1, zero
  li t0, -1
  csrw pmpaddr2, t0
  li t0, ((PMP_NAPOT | PMP_RWX) << 16) | (PMP_TOR << 8)
  csrw pmpcfg0, t0

  # Data accesses run with user privilege, so the unlocked guard applies to them.
  # mret keeps MPRV because it returns to machine mode, and sets MPP back to user.
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_FS | MSTATUS_VS | MSTATUS_MPRV
  csrs mstatus, t0
  csrw fcsr, zero
  csrw vcsr, zero

  call main
  call finish
4:
  j 4b

# Record the trap, then open the guard and retry, or step over the instruction
  .text
  .align 4
  .globl trap_entry
trap_entry:
  csrrw sp, mscratch, sp
  addi sp, sp, -32
  sd t0, 0(sp)
  sd t1, 8(sp)
  sd t2, 16(sp)

  la t0, trap_log
  ld t1, 0(t0)
  addi t1, t1, 1
  sd t1, 0(t0)
  csrr t1, mcause
  sd t1, 8(t0)
  csrr t1, mtval
  sd t1, 16(t0)
  csrr t1, mepc
  sd t1, 24(t0)
  csrr t1, vstart
  sd t1, 32(t0)
  csrr t1, vl
  sd t1, 40(t0)
  csrr t1, fflags
  sd t1, 48(t0)
  csrr t1, vxsat
  sd t1, 56(t0)

  # Anything but an armed access fault ends the run
  ld t1, 64(t0)
  beqz t1, trap_fatal
  csrr t1, mcause
  li t2, 5
  beq t1, t2, 5f
  li t2, 7
  bne t1, t2, trap_fatal
5:
  ld t1, 72(t0)
  beqz t1, 6f
  csrr t1, pmpaddr0
  csrw pmpaddr1, t1
  j 7f
6:
  csrr t1, mepc
  addi t1, t1, 4
  csrw mepc, t1
7:
  ld t0, 0(sp)
  ld t1, 8(sp)
  ld t2, 16(sp)
  addi sp, sp, 32
  csrrw sp, mscratch, sp
  mret

trap_fatal:
  la sp, __trap_stack_top
  addi sp, sp, -64
  call trap_unexpected
8:
  j 8b
