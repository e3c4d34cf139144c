    .section .text.start, "ax"
    .globl _start
_start:
    .option push
    .option norelax
    la      gp, __global_pointer$
    .option pop
    la      sp, stack_top

    # floating-point unit on, as a user-mode process has it
    li      t0, 0x2000
    csrs    mstatus, t0
    call    main

    # exit through the host interface: tohost = (code << 1) | 1
    slli    a0, a0, 1
    ori     a0, a0, 1
    la      t0, tohost
    sd      a0, 0(t0)
1:  j       1b

    .section .tohost, "aw", @progbits
    .balign 64
    .globl  tohost
tohost:
    .dword  0
    .balign 64
    .globl  fromhost
fromhost:
    .dword  0

    .bss
    .balign 16
    .space  8192
stack_top:
