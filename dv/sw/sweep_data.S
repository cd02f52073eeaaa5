# Sweep inputs, generated at build time

  .section .rodata
  .align 3
  .globl sweep_count
sweep_count:
  .dword (sweep_inputs_end - sweep_inputs) / 16
  .globl sweep_inputs
sweep_inputs:
  .incbin SWEEP_INPUTS
sweep_inputs_end:

  # Reserve one 16-byte result per input
  .section .signature, "aw", @nobits
  .align 4
  .skip sweep_inputs_end - sweep_inputs
