#include "common.h"

  .text
  .option norelax
  .option norvc

#define ITERATIONS 300

  # Every iteration rewrites the immediate of patch_site and runs fence.i.
  # A random branch decides whether patch_site is called first, so the call
  # path is often fetched, and the called line prefetched, on the wrong path.
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s0, ITERATIONS
  li s1, 0x2545f4914f6cdd1d
  li s2, 0
  la s3, patch_site
  lw s4, 0(s3)
  li s5, 1 << 20
  j loop

  # LOOP LINE
  # fence.i empties the I-cache in every iteration. From the restart, the
  # loop and three cold lines fill the return queue and take every fill
  # buffer. The prefetch pointer then takes the fourth cold line and the
  # called line. When the branch mispredicts, the redirect comes as soon as
  # the loop arrives, before fetch reaches the called line.
  #
  # The patch block leads the line so that the restarts after fence.i and
  # after the mispredict both fall in its lower half. A restart block in the
  # upper half that reaches halfword 15 also reads the next line, and the
  # prefetch pointer then takes the first cold lines instead.
  .balign 64
patch:
  add s4, s4, s5
  addi s2, s2, 1
  sw s4, 0(s3)
  addi s0, s0, -1
  beqz s0, finish
  fence.i
loop:
  xorshift s1, t1
  andi t0, s1, 1
  bnez t0, patch
  j cold
  place patch, 0x40

  # COLD LINES
  # The call ends the fourth line, so the called line is the block after it.
cold:
  .rept 62
    nop
  .endr
  place patch, 0x138
  call patch_site
  li s11, 1
  bne a0, s2, fail
  j patch

finish:
  li a0, 0
  j done
fail:
  mv a0, s11
done:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .balign 64
  .skip 1024
patch_site:
  addi a0, zero, 0
  ret
