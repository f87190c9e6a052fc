	.text
	.globl _start
_start:
	lui	s0, 0x20

	# every integer load width and sign
	lb	a0, 7(s0)
	lbu	a1, 7(s0)
	lh	a2, 14(s0)
	lhu	a3, 14(s0)
	lw	a4, 12(s0)
	lwu	a5, 12(s0)
	ld	a6, 0(s0)

	# negative offset, registers above x15
	addi	s2, s0, 64
	ld	t3, -48(s2)

	# fp loads and a load to x0
	flw	fa6, 24(s0)
	fld	ft1, 32(s0)
	lw	zero, 0(s0)

	# pointer chase with rd equal to rs1, through cached code
	li	t0, 3
1:	ld	s0, 40(s0)
	addi	t0, t0, -1
	bnez	t0, 1b

	jal	ra, leaf
	li	a7, 93
	li	a0, 0
	ecall

leaf:
	lw	t1, -4(s2)
	ret

	.data
	.quad	0x80706050403020f1
	.word	0x12345678
	.word	0x9abcdef0
	.quad	0x0123456789abcdef
	.word	0x3fc00000
	.word	0
	.quad	0x4004000000000000
	.quad	0x20030
	.quad	0
	.word	0
	.word	0xcafef00d
	.quad	0, 0, 0
	.quad	0x20060
	.quad	0, 0, 0, 0, 0
	.quad	0
