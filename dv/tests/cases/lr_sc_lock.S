    .equ    ROUNDS, 40

    .text
    .globl main
main:
    la      a0, lock
    la      a1, count
    la      a2, scratch
    li      a3, ROUNDS
    li      t4, 1

    # acquire: spin while the lock is held, retry a failed SC
1:  lr.w.aq t0, (a0)
    bnez    t0, 1b
    sc.w    t1, t4, (a0)
    bnez    t1, 1b

    # critical section, with private traffic beside the shared count
    ld      t2, 0(a1)
    addi    t2, t2, 1
    sd      t2, 0(a1)
    andi    t3, a3, 7
    slli    t3, t3, 3
    add     t3, t3, a2
    ld      t5, 0(t3)
    add     t5, t5, a3
    sd      t5, 0(t3)

    # release: the count is written before the lock word
    fence   rw, w
    sw      zero, 0(a0)
    addi    a3, a3, -1
    bnez    a3, 1b

    # the count holds exactly the rounds taken
    ld      t2, 0(a1)
    addi    a0, t2, -ROUNDS
    ret

    .data
    .balign 64
lock:
    .word   0
    .balign 64
count:
    .dword  0
    .balign 64
scratch:
    .zero   64
    .balign 64
