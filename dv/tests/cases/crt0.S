    .section .text.start, "ax"
    .globl _start
_start:
    .option push
    .option norelax
    la      gp, __global_pointer$
    .option pop
    la      sp, stack_top
    call    main
    li      a7, 93
    ecall

    .bss
    .balign 16
    .space  8192
stack_top:
