# Reset entry, access launcher, trap handler and the S/U trampolines

    .section .text.start
    .globl _start
_start:
    la      sp, stack_top
    la      t0, trap_entry
    csrw    mtvec, t0
    call    main
1:  j       1b

# uint64_t run_access(uint64_t va, uint64_t pc, struct trap_record *record)
# Drops to the mode in mstatus.MPP at pc with a0 = va. Whatever trap comes next
# returns here, because every trap ends the access.
    .text
    .globl run_access
run_access:
    la      t0, saved
    sd      ra, 0(t0)
    sd      sp, 8(t0)
    sd      s0, 16(t0)
    sd      s1, 24(t0)
    sd      s2, 32(t0)
    sd      s3, 40(t0)
    sd      s4, 48(t0)
    sd      s5, 56(t0)
    sd      s6, 64(t0)
    sd      s7, 72(t0)
    sd      s8, 80(t0)
    sd      s9, 88(t0)
    sd      s10, 96(t0)
    sd      s11, 104(t0)
    sd      gp, 112(t0)
    sd      tp, 120(t0)
    sd      a2, 128(t0)
    li      t1, 1
    sd      t1, 136(t0)
    csrw    mepc, a1
    mret

    .align  4
trap_entry:
    la      t0, saved
    ld      t1, 136(t0)
    beqz    t1, stray_trap
    sd      zero, 136(t0)
    ld      t2, 128(t0)
    csrr    t1, mcause
    sd      t1, 0(t2)
    csrr    t1, mtval
    sd      t1, 8(t2)
    sd      a0, 16(t2)
    csrr    t1, mepc
    sd      t1, 24(t2)
    ld      ra, 0(t0)
    ld      sp, 8(t0)
    ld      s0, 16(t0)
    ld      s1, 24(t0)
    ld      s2, 32(t0)
    ld      s3, 40(t0)
    ld      s4, 48(t0)
    ld      s5, 56(t0)
    ld      s6, 64(t0)
    ld      s7, 72(t0)
    ld      s8, 80(t0)
    ld      s9, 88(t0)
    ld      s10, 96(t0)
    ld      s11, 104(t0)
    ld      gp, 112(t0)
    ld      tp, 120(t0)
    ret

# A trap outside an access is a bug in this program, so stop QEMU with a failure
stray_trap:
    li      t0, 0x100000
    li      t1, 0x00DE3333
    sw      t1, 0(t0)
1:  j       1b

    .bss
    .align  3
saved:
    .space  144

# Trampolines, mapped at the top of every address space. Compressed forms are
# avoided so the offsets match gen.py.
    .section .tramp, "ax"
    .option push
    .option norvc
    .globl tramp_page
tramp_page:
    ld      a0, 0(a0)
    ecall
    amoor.d a0, zero, (a0)
    ecall
    jr      a0
    .option pop
