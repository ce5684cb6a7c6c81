// =============================================================================
// crt0.S
// Bare-metal start-up and HTIF exit
// =============================================================================

        .section .text.init, "ax", @progbits
        .globl  _start
_start:

        // global and stack pointers
        .option push
        .option norelax
        la      gp, __global_pointer$
        .option pop
        la      sp, __stack_top

        // trap vector and FPU enable
        la      t0, trap_entry
        csrw    mtvec, t0
        li      t0, 0x2000
        csrs    mstatus, t0
        csrwi   fcsr, 0

        // clear bss
        la      t0, __bss_start
        la      t1, __bss_end
clear_loop:
        bgeu    t0, t1, clear_done
        sd      zero, 0(t0)
        addi    t0, t0, 8
        j       clear_loop
clear_done:

        call    main

        // exit through tohost
        // A zero return is written as 1, which the host reads as a pass.
exit:
        slli    a0, a0, 1
        ori     a0, a0, 1
        la      t0, tohost
        sd      a0, 0(t0)
halt:
        j       halt

        // unexpected trap
        // Exit code 64 plus the cause keeps traps apart from the programs' own codes.
        .align  2
trap_entry:
        csrr    a0, mcause
        andi    a0, a0, 0x3f
        ori     a0, a0, 0x40
        j       exit

// ----------------------------------------------------------------------------
// Host interface
// ----------------------------------------------------------------------------
        .section .tohost, "aw", @progbits
        .align  6
        .globl  tohost
tohost:
        .dword  0
        .globl  fromhost
fromhost:
        .dword  0
