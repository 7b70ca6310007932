# Reset entry, M-mode trap return and the probe page

  .section .text.start, "ax"
  .globl _start
_start:
  la sp, vt_stack_top
  la t0, vt_machine_trap
  csrw mtvec, t0
  call vt_main

  # exit code is the number of failed cases
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

# vt_enter(va, pc) drops to the privilege already set in mstatus and runs
# pc with a0 = va. The probe ends with an ecall, and vt_machine_trap then
# restores the saved registers and returns to the caller of vt_enter.
  .text
  .globl vt_enter
vt_enter:
  la t0, vt_saved
  sd ra, 0(t0)
  sd sp, 8(t0)
  sd s0, 16(t0)
  sd s1, 24(t0)
  sd s2, 32(t0)
  sd s3, 40(t0)
  sd s4, 48(t0)
  sd s5, 56(t0)
  sd s6, 64(t0)
  sd s7, 72(t0)
  sd s8, 80(t0)
  sd s9, 88(t0)
  sd s10, 96(t0)
  sd s11, 104(t0)
  sd gp, 112(t0)
  sd tp, 120(t0)
  csrw mepc, a1
  mret

  .balign 4
vt_machine_trap:
  la t0, vt_trap
  sd a0, 0(t0)
  sd a1, 8(t0)
  sd a2, 16(t0)
  sd a3, 24(t0)
  csrr t1, mcause
  sd t1, 32(t0)
  csrr t1, mtval
  sd t1, 40(t0)

  la t0, vt_saved
  ld ra, 0(t0)
  ld sp, 8(t0)
  ld s0, 16(t0)
  ld s1, 24(t0)
  ld s2, 32(t0)
  ld s3, 40(t0)
  ld s4, 48(t0)
  ld s5, 56(t0)
  ld s6, 64(t0)
  ld s7, 72(t0)
  ld s8, 80(t0)
  ld s9, 88(t0)
  ld s10, 96(t0)
  ld s11, 104(t0)
  ld gp, 112(t0)
  ld tp, 120(t0)
  ret

  .bss
  .balign 8
vt_saved:
  .zero 128

  .balign 16
vt_stack:
  .zero 8192
vt_stack_top:

# This page runs in S, VS or HS mode with the translation of the case, so
# the code must stay inside it and touch no memory but the probed address.
  .section .probe, "ax"
  .globl vt_probe_load
  .globl vt_probe_store
  .globl vt_probe_fetch
  .globl vt_probe_hlv
  .globl vt_probe_hsv
  .globl vt_probe_hlvx
  .globl vt_probe_amo
  .globl vt_probe_trap
vt_probe_load:
  li a1, 0
  li a2, 0
  li a3, 0
  ld a0, 0(a0)
  ecall

  # the stored value is STORE_MARK of vt_spike_gen.py
vt_probe_store:
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0x5a5a5a5aa5a5a5a5
  sd a4, 0(a0)
  li a0, 0
  ecall

  # the data frame holds "lui a0, frame" and "ecall"
vt_probe_fetch:
  li a1, 0
  li a2, 0
  li a3, 0
  jr a0

vt_probe_hlv:
  li a1, 0
  li a2, 0
  li a3, 0
  hlv.d a0, (a0)
  ecall

vt_probe_hsv:
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0x5a5a5a5aa5a5a5a5
  hsv.d a4, (a0)
  li a0, 0
  ecall

vt_probe_hlvx:
  li a1, 0
  li a2, 0
  li a3, 0
  hlvx.wu a0, (a0)
  ecall

  # the old word goes to a0 and is dropped, the marker is checked in memory
vt_probe_amo:
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0x5a5a5a5aa5a5a5a5
  amoswap.d a0, a4, (a0)
  li a0, 0
  ecall

  # stvec: delegated faults come here in HS mode
  .balign 4
vt_probe_trap:
  csrr a1, scause
  csrr a2, htval
  csrr a3, stval
  li a0, 0
  ecall

# The same probes for U and VU mode, on a page that every first stage maps
# with U set. Their faults still go to vt_probe_trap in S or HS mode.
  .section .probe_user, "ax"
  .globl vt_user_load
  .globl vt_user_store
  .globl vt_user_fetch
  .globl vt_user_amo
vt_user_load:
  li a1, 0
  li a2, 0
  li a3, 0
  ld a0, 0(a0)
  ecall

vt_user_store:
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0x5a5a5a5aa5a5a5a5
  sd a4, 0(a0)
  li a0, 0
  ecall

vt_user_fetch:
  li a1, 0
  li a2, 0
  li a3, 0
  jr a0

vt_user_amo:
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0x5a5a5a5aa5a5a5a5
  amoswap.d a0, a4, (a0)
  li a0, 0
  ecall
