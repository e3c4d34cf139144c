    .text
    .globl main
main:
    la      s0, buffer
    li      s2, 0

    # stores of every size with the sign bit set
    li      t0, 0x8899aabbccddeeff
    sd      t0, 0(s0)
    li      t0, 0x80
    sb      t0, 8(s0)
    li      t0, 0x7f
    sb      t0, 9(s0)
    li      t0, 0xfffe
    sh      t0, 10(s0)
    li      t0, 0x80000001
    sw      t0, 12(s0)
    li      t0, 0x0123456789abcdef
    sd      t0, 16(s0)
    li      t0, -2
    sh      t0, 22(s0)
    sb      t0, 19(s0)
    li      t0, 0x7ffffffe
    sw      t0, 24(s0)
    li      t0, -1
    sw      t0, 28(s0)

    # byte loads at every offset, signed and unsigned
    li      s1, 0
1:  add     t1, s0, s1
    lb      t2, 0(t1)
    lbu     t3, 0(t1)
    xor     s2, s2, t2
    add     s2, s2, t3
    addi    s1, s1, 1
    li      t0, 32
    blt     s1, t0, 1b

    # half loads
    li      s1, 0
2:  add     t1, s0, s1
    lh      t2, 0(t1)
    lhu     t3, 0(t1)
    xor     s2, s2, t2
    add     s2, s2, t3
    addi    s1, s1, 2
    li      t0, 32
    blt     s1, t0, 2b

    # word loads
    li      s1, 0
3:  add     t1, s0, s1
    lw      t2, 0(t1)
    lwu     t3, 0(t1)
    xor     s2, s2, t2
    add     s2, s2, t3
    addi    s1, s1, 4
    li      t0, 32
    blt     s1, t0, 3b

    # double loads, compressed forms through s0
    ld      t2, 0(s0)
    ld      t3, 8(s0)
    c.ld    a2, 16(s0)
    c.ld    a3, 24(s0)
    c.lw    a4, 12(s0)
    add     s2, s2, t2
    xor     s2, s2, t3
    add     s2, s2, a2
    xor     s2, s2, a3
    add     s2, s2, a4

    # known values
    lb      t2, 8(s0)
    li      t0, -128
    bne     t2, t0, fail
    lbu     t2, 8(s0)
    li      t0, 128
    bne     t2, t0, fail
    lh      t2, 10(s0)
    li      t0, -2
    bne     t2, t0, fail
    lwu     t2, 12(s0)
    li      t0, 0x80000001
    bne     t2, t0, fail
    lw      t2, 12(s0)
    li      t0, -2147483647
    bne     t2, t0, fail

    # floating-point loads are NaN-boxed
    flw     fa0, 24(s0)
    fld     fa1, 16(s0)
    fsw     fa0, 32(s0)
    fsd     fa1, 40(s0)
    c.fsd   fa1, 48(s0)
    c.fld   fa2, 48(s0)
    flw     fa3, 44(s0)
    fmv.x.d t2, fa3
    li      t0, 0xfffffffffffe4567
    bne     t2, t0, fail

    # compressed stack-relative forms
    addi    sp, sp, -32
    c.sdsp  s2, 0(sp)
    c.swsp  s2, 8(sp)
    c.ldsp  t2, 0(sp)
    c.lwsp  t3, 8(sp)
    c.sw    a4, 56(s0)
    c.sd    a2, 56(s0)
    c.lw    a5, 60(s0)
    addi    sp, sp, 32
    sext.w  t4, s2
    bne     t3, t4, fail
    bne     t2, s2, fail

    li      a0, 0
    ret
fail:
    li      a0, 1
    ret

    .data
    .balign 64
buffer:
    .space  64
