/* Runtime entry, gadgets and trap return */
.option norvc

.section .text.start
.globl _start
_start:
  la sp, stack_top
  la t0, isa_trap
  csrw mtvec, t0
  call main
1:
  j 1b

/* Drop to the prepared mode at a0, with the access address in a1 and the store value in a2 */
.text
.globl isa_enter
isa_enter:
  la t0, isa_saved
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
  li t1, 1
  la t2, isa_armed
  sd t1, 0(t2)

  # Clear mstatus.MPV left by the last trap with an MRET that stays in M-mode,
  # because the emulator does not take writes of MPV
  csrr t3, mstatus
  li t4, 1
  slli t4, t4, 39
  not t4, t4
  and t3, t3, t4
  li t4, 0x1800
  csrs mstatus, t4
  la t5, 1f
  csrw mepc, t5
  mret
1:
  csrw mstatus, t3
  csrw mepc, a0
  mv a0, a1
  mv a1, zero
  mret

/* Every trap of a lower mode ends the access and returns from isa_enter */
.align 4
.globl isa_trap
isa_trap:
  la t0, isa_armed
  ld t1, 0(t0)
  beqz t1, isa_runaway
  sd zero, 0(t0)
  la t0, isa_result
  sd a0, 0(t0)
  sd a1, 8(t0)
  csrr t1, mcause
  sd t1, 16(t0)
  csrr t1, mtval
  sd t1, 24(t0)
  csrr t1, 0x34b
  sd t1, 32(t0)
  csrr t1, mepc
  sd t1, 40(t0)
  la t0, isa_saved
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

/* HS-mode handler of the traps delegated from VS-mode and VU-mode, which hands over to M-mode */
.align 4
.globl isa_hs_trap
isa_hs_trap:
  la t0, isa_hs_result
  sd a0, 0(t0)
  sd a1, 8(t0)
  csrr t1, scause
  sd t1, 16(t0)
  csrr t1, stval
  sd t1, 24(t0)
  csrr t1, 0x643
  sd t1, 32(t0)
  csrr t1, sepc
  sd t1, 40(t0)
  li t1, 1
  sd t1, 48(t0)
  ecall

/* HS-mode step into VS-mode or VU-mode, sepc and hstatus.SPV set beforehand */
.align 2
.globl isa_sret
isa_sret:
  sret

/* A trap of the runtime itself stops the run */
isa_runaway:
  la sp, stack_top
  csrr a0, mcause
  csrr a1, mepc
  csrr a2, mtval
  call isa_fatal_trap
2:
  j 2b

/* Access gadgets at fixed offsets of their page */
.section .gadgets, "ax"
.align 12
.globl isa_gadgets
isa_gadgets:
  ld a1, 0(a0)
  ebreak
.align 4
  sd a2, 0(a0)
  ebreak
.align 4
  amoswap.d a1, a2, (a0)
  ebreak
.align 4
  jalr zero, 0(a0)

.bss
.align 3
.globl isa_saved
isa_saved:
  .zero 128
.globl isa_result
isa_result:
  .zero 48
.globl isa_hs_result
isa_hs_result:
  .zero 56
isa_armed:
  .zero 8
