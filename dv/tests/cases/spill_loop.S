    .text
    .globl main
main:
    addi    sp, sp, -32
    sd      ra, 24(sp)
    sd      s0, 16(sp)
    sd      s1, 8(sp)
    li      s0, 0
    li      s1, 6

    # repeat the recursion six times
1:  li      a0, 9
    call    fib
    add     s0, s0, a0
    addi    s1, s1, -1
    bnez    s1, 1b

    # fib(9) is 34
    li      t0, 204
    sub     a0, s0, t0
    ld      ra, 24(sp)
    ld      s0, 16(sp)
    ld      s1, 8(sp)
    addi    sp, sp, 32
    ret

    # recursion that spills ra, s0 and s1 at every level
fib:
    li      t0, 2
    blt     a0, t0, 2f
    addi    sp, sp, -48
    sd      ra, 40(sp)
    sd      s0, 32(sp)
    sd      s1, 24(sp)
    sw      a0, 12(sp)
    mv      s0, a0
    addi    a0, a0, -1
    call    fib
    mv      s1, a0
    lw      a0, 12(sp)
    addi    a0, a0, -2
    call    fib
    add     a0, a0, s1
    ld      ra, 40(sp)
    ld      s0, 32(sp)
    ld      s1, 24(sp)
    addi    sp, sp, 48
2:  ret
