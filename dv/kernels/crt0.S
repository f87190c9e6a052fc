	.text
	.globl _start
_start:
	.option push
	.option norelax
	la gp, __global_pointer$
	.option pop

	# own stack, so that stack addresses do not depend on where qemu maps its stack
	la sp, stack_top
	call main

	li a7, 93
	ecall

	.bss
	.balign 16
	.space 16384
stack_top:
