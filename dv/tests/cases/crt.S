# =============================================================================
# crt.S : start-up and exit for the trace programs
# =============================================================================

  .section .text.start
  .globl _start
_start:
  la    sp, stack_top
  call  main

  # Exit code to the host, as (code << 1) | 1
  slli  a0, a0, 1
  ori   a0, a0, 1
  la    t0, tohost
  sd    a0, 0(t0)
1:
  j     1b

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
