# ============================================================================
# wd_crt0.S  Bare-metal start-up for the test programs
# ============================================================================

    .section .text.init, "ax"
    .globl _start
_start:
    .option push
    .option norelax
    la      gp, __global_pointer$
    .option pop
    la      sp, __stack_top
    la      tp, __tls_base
    mv      s0, zero

    # floating point on, so FP loads and stores do not trap
    li      t0, 0x2000
    csrs    mstatus, t0
    csrwi   fcsr, 0

    # clear .bss
    la      t0, __bss_start
    la      t1, __bss_end
1:  bgeu    t0, t1, 2f
    sd      zero, 0(t0)
    addi    t0, t0, 8
    j       1b

2:  call    main

    # HTIF exit: tohost = (code << 1) | 1
    slli    a0, a0, 1
    ori     a0, a0, 1
    la      t0, tohost
3:  sd      a0, 0(t0)
    j       3b

    .section .tohost, "aw", @progbits
    .align  6
    .globl  tohost
tohost:
    .dword  0
    .align  6
    .globl  fromhost
fromhost:
    .dword  0
