	.file	"pgw_ref_cbt.c"
	.text
	.type	note_reached, @function
note_reached:
.LFB6:
	.cfi_startproc
	movl	104(%rdi), %eax
	cmpl	$8, %eax
	je	.L4
	cmpl	$6, %eax
	jg	.L1
	jmp	.L2
.L4:
	movl	$5, %eax
.L2:
	cmpl	%eax, 108(%rdi)
	jge	.L1
	movl	%eax, 108(%rdi)
.L1:
	ret
	.cfi_endproc
.LFE6:
	.size	note_reached, .-note_reached
	.type	expected_pattern, @function
expected_pattern:
.LFB20:
	.cfi_startproc
	movl	92(%rdi), %eax
	notl	%eax
	andl	$63, %eax
	cmpl	$0, 240(%rdi)
	jne	.L5
	cmpl	$8, 104(%rdi)
	ja	.L7
	movl	104(%rdi), %edx
	leaq	.L9(%rip), %rcx
	movslq	(%rcx,%rdx,4), %rdx
	addq	%rcx, %rdx
	jmp	*%rdx
	.section	.rodata
	.align 4
	.align 4
.L9:
	.long	.L5-.L9
	.long	.L11-.L9
	.long	.L10-.L9
	.long	.L10-.L9
	.long	.L7-.L9
	.long	.L10-.L9
	.long	.L7-.L9
	.long	.L7-.L9
	.long	.L8-.L9
	.text
.L7:
	movl	$-1, %eax
	ret
.L8:
	cmpl	$0, 276(%rdi)
	je	.L5
	movl	244(%rdi), %eax
	notl	%eax
	andl	$63, %eax
	ret
.L11:
	movl	244(%rdi), %eax
	notl	%eax
	andl	$63, %eax
	ret
.L10:
	movslq	152(%rdi), %rax
	movl	164(%rdi,%rax,4), %eax
.L5:
	ret
	.cfi_endproc
.LFE20:
	.size	expected_pattern, .-expected_pattern
	.type	start_lanes, @function
start_lanes:
.LFB8:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$8, %rsp
	.cfi_def_cfa_offset 64
	movq	%rdi, %rbp
	movl	%edx, %r12d
	movq	%rcx, %r13
	movl	$0, 160(%rdi)
	leal	256(,%rsi,8), %r15d
	movl	$0, %ebx
	movl	$1, %r14d
	jmp	.L14
.L13:
	addq	$1, %rbx
	cmpq	$8, %rbx
	je	.L17
.L14:
	btl	%ebx, %r12d
	jnc	.L13
	movl	64(%rbp), %ecx
	movl	60(%rbp), %edx
	movl	0(%r13,%rbx,4), %esi
	leal	(%r15,%rbx), %edi
	subq	$8, %rsp
	.cfi_def_cfa_offset 72
	movl	52(%rbp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 80
	movl	68(%rbp), %r9d
	movl	56(%rbp), %r8d
	call	pgw_ref_edge_init@PLT
	movl	%r14d, %eax
	movl	%ebx, %ecx
	sall	%cl, %eax
	orl	%eax, 160(%rbp)
	addq	$16, %rsp
	.cfi_def_cfa_offset 64
	jmp	.L13
.L17:
	movl	$0, 156(%rbp)
	movl	$0, 152(%rbp)
	addq	$8, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE8:
	.size	start_lanes, .-start_lanes
	.type	start_row, @function
start_row:
.LFB15:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$32, %rsp
	.cfi_def_cfa_offset 48
	movq	%rdi, %rbx
	pxor	%xmm0, %xmm0
	movaps	%xmm0, (%rsp)
	movaps	%xmm0, 16(%rsp)
	movl	1308(%rdi), %eax
	cmpl	84(%rdi), %eax
	jg	.L24
	movl	$3, 104(%rdi)
	imull	100(%rdi), %eax
	addl	96(%rdi), %eax
	andl	$127, %eax
	movl	%eax, 144(%rdi)
	movl	$0, 1312(%rdi)
	movl	$0, 148(%rdi)
	movl	1316(%rdi), %eax
	movl	%eax, (%rsp)
	movq	%rsp, %rcx
	movl	$1, %edx
	call	start_lanes
.L18:
	addq	$32, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
.L24:
	.cfi_restore_state
	movl	$4, %eax
	cmpl	$0, 1320(%rdi)
	je	.L25
.L20:
	movl	%eax, 104(%rbx)
	jmp	.L18
.L25:
	call	note_reached
	movl	$2, 112(%rbx)
	movl	$7, %eax
	jmp	.L20
	.cfi_endproc
.LFE15:
	.size	start_row, .-start_row
	.type	load_patterns, @function
load_patterns:
.LFB10:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movq	%rdi, %rbp
	leal	256(%rsi), %r12d
	movl	76(%rdi), %edx
	movl	72(%rdi), %esi
	movl	$1, %r8d
	movl	$6, %ecx
	movl	%r12d, %edi
	call	pgw_ref_pat_init@PLT
	cmpl	$0, 52(%rbp)
	jle	.L26
	movl	$0, %ebx
.L29:
	movl	%r12d, %edi
	call	pgw_ref_pat_next_ca@PLT
	movl	%ebx, %edx
	andl	$1, %edx
	negl	%edx
	xorl	%edx, %eax
	andl	$63, %eax
	movl	%eax, 164(%rbp,%rbx,4)
	addq	$1, %rbx
	cmpl	%ebx, 52(%rbp)
	jg	.L29
.L26:
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE10:
	.size	load_patterns, .-load_patterns
	.type	note_edge, @function
note_edge:
.LFB5:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	leal	256(%rdx,%rsi,8), %ebp
	movl	$0, %esi
	movl	%ebp, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1732(%rbx)
	movl	$1, %esi
	movl	%ebp, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1736(%rbx)
	movl	$2, %esi
	movl	%ebp, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1740(%rbx)
	movl	$3, %esi
	movl	%ebp, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1744(%rbx)
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE5:
	.size	note_edge, .-note_edge
	.type	collect_ca, @function
collect_ca:
.LFB16:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdi, (%rsp)
	movl	%esi, 12(%rsp)
	movq	%rdx, %r14
	leal	256(,%rsi,8), %r15d
	movl	$0, %ebx
	movl	$0, %r13d
	movl	$0, %r12d
.L35:
	leal	(%r15,%rbx), %ebp
	movl	$3, %esi
	movl	%ebp, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, %edx
	andl	$1, %edx
	orl	%edx, %r12d
	shrl	$3, %eax
	andl	$1, %eax
	orl	%eax, %r13d
	movl	$2, %esi
	movl	%ebp, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, (%r14,%rbx,4)
	addq	$1, %rbx
	cmpq	$6, %rbx
	jne	.L35
	movl	$0, %edx
	movl	12(%rsp), %esi
	movq	(%rsp), %rdi
	call	note_edge
	testl	%r12d, %r12d
	jne	.L41
	testl	%r13d, %r13d
	jne	.L42
	movl	$1, %r12d
.L34:
	movl	%r12d, %eax
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L41:
	.cfi_restore_state
	movq	(%rsp), %rbx
	movq	%rbx, %rdi
	call	note_reached
	movl	$2, 112(%rbx)
	movl	$7, 104(%rbx)
	movl	$0, %r12d
	jmp	.L34
.L42:
	movq	(%rsp), %rbx
	movq	%rbx, %rdi
	call	note_reached
	movl	$6, 112(%rbx)
	movl	$7, 104(%rbx)
	jmp	.L34
	.cfi_endproc
.LFE16:
	.size	collect_ca, .-collect_ca
	.type	advance, @function
advance:
.LFB17:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$56, %rsp
	.cfi_def_cfa_offset 112
	movq	%rdi, %rbx
	movl	%esi, %ebp
	pxor	%xmm0, %xmm0
	movaps	%xmm0, 16(%rsp)
	movaps	%xmm0, 32(%rsp)
	leal	256(,%rsi,8), %r12d
	movl	$1, %r14d
	leaq	.L58(%rip), %r13
.L44:
	movq	%rbx, %rdi
	call	note_reached
	movl	104(%rbx), %eax
	subl	$6, %eax
	cmpl	$1, %eax
	jbe	.L43
	movl	$0, %r15d
	jmp	.L47
.L46:
	addl	$1, %r15d
	cmpl	$8, %r15d
	je	.L80
.L47:
	movl	160(%rbx), %eax
	btl	%r15d, %eax
	jnc	.L46
	leal	(%r15,%r12), %edi
	movl	$3, %esi
	call	pgw_ref_edge_result@PLT
	testl	%eax, %eax
	js	.L46
	movl	%r14d, %eax
	movl	%r15d, %ecx
	sall	%cl, %eax
	notl	%eax
	andl	%eax, 160(%rbx)
	jmp	.L46
.L80:
	cmpl	$0, 160(%rbx)
	jne	.L81
	cmpl	$8, 104(%rbx)
	ja	.L43
	movl	104(%rbx), %eax
	movslq	0(%r13,%rax,4), %rax
	addq	%r13, %rax
	jmp	*%rax
	.section	.rodata
	.align 4
	.align 4
.L58:
	.long	.L43-.L58
	.long	.L62-.L58
	.long	.L61-.L58
	.long	.L60-.L58
	.long	.L43-.L58
	.long	.L59-.L58
	.long	.L43-.L58
	.long	.L43-.L58
	.long	.L57-.L58
	.text
.L81:
	movl	$0, 152(%rbx)
	cmpl	$8, 104(%rbx)
	ja	.L43
	movl	104(%rbx), %eax
	leaq	.L50(%rip), %rdx
	movslq	(%rdx,%rax,4), %rax
	addq	%rdx, %rax
	jmp	*%rax
	.section	.rodata
	.align 4
	.align 4
.L50:
	.long	.L43-.L50
	.long	.L53-.L50
	.long	.L71-.L50
	.long	.L52-.L50
	.long	.L43-.L50
	.long	.L71-.L50
	.long	.L43-.L50
	.long	.L43-.L50
	.long	.L49-.L50
	.text
.L53:
	leal	256(,%rbp,8), %edi
	call	pgw_ref_edge_expected@PLT
	movl	%eax, 140(%rbx)
	jmp	.L43
.L49:
	leal	262(,%rbp,8), %edi
	call	pgw_ref_edge_expected@PLT
	movl	%eax, 140(%rbx)
	jmp	.L43
.L71:
	movl	$0, %r13d
	jmp	.L51
.L54:
	addq	$1, %r13
	cmpq	$6, %r13
	je	.L82
.L51:
	movl	160(%rbx), %eax
	btl	%r13d, %eax
	jnc	.L54
	leal	(%r12,%r13), %edi
	call	pgw_ref_edge_expected@PLT
	movl	%eax, 116(%rbx,%r13,4)
	jmp	.L54
.L82:
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	load_patterns
	jmp	.L43
.L52:
	leal	256(,%rbp,8), %edi
	call	pgw_ref_edge_expected@PLT
	movl	%eax, %ecx
	leaq	116(%rbx), %rdx
	leaq	140(%rbx), %r8
	movl	$0, %esi
	movl	$1, %r10d
	movl	$0, %r9d
	jmp	.L56
.L72:
	movl	%r10d, %esi
	movl	%r9d, %eax
.L55:
	movl	%eax, (%rdi)
	addq	$4, %rdx
	cmpq	%rdx, %r8
	je	.L83
.L56:
	movq	%rdx, %rdi
	movl	%ecx, %eax
	addl	1480(%rdx), %eax
	subl	$64, %eax
	js	.L72
	cmpl	$127, %eax
	jle	.L55
	movl	$1, %esi
	movl	$127, %eax
	jmp	.L55
.L83:
	orl	%esi, 1312(%rbx)
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	load_patterns
	jmp	.L43
.L62:
	leal	256(,%rbp,8), %r15d
	movl	$0, %esi
	movl	%r15d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1580(%rbx)
	movl	$1, %esi
	movl	%r15d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1584(%rbx)
	movl	$2, %esi
	movl	%r15d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1588(%rbx)
	movl	$3, %esi
	movl	%r15d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1592(%rbx)
	movl	$0, %edx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	note_edge
	movl	1592(%rbx), %eax
	testb	$1, %al
	jne	.L84
	testb	$8, %al
	jne	.L85
	movl	1588(%rbx), %eax
	movl	%eax, 140(%rbx)
	movl	%eax, 272(%rbx)
	movl	$2, 104(%rbx)
	movl	$0, 148(%rbx)
	movl	88(%rbx), %eax
	movl	%eax, 16(%rsp)
	movl	%eax, 20(%rsp)
	movl	%eax, 24(%rsp)
	movl	%eax, 28(%rsp)
	movl	%eax, 32(%rsp)
	movl	%eax, 36(%rsp)
	leaq	16(%rsp), %rcx
	movl	$63, %edx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	start_lanes
	jmp	.L44
.L84:
	movq	%rbx, %rdi
	call	note_reached
	movl	$2, 112(%rbx)
	movl	$7, 104(%rbx)
	jmp	.L43
.L85:
	movq	%rbx, %rdi
	call	note_reached
	movl	$6, 112(%rbx)
	movl	$7, 104(%rbx)
	jmp	.L43
.L61:
	leaq	1596(%rbx), %rdx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	collect_ca
	testl	%eax, %eax
	je	.L43
	leaq	1324(%rbx), %rdx
	movq	$0, 1324(%rbx)
	leaq	1580(%rbx), %rsi
	movq	$0, 1572(%rbx)
	leaq	1332(%rbx), %rdi
	andq	$-8, %rdi
	movq	%rdx, %rcx
	subq	%rdi, %rcx
	addl	$256, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	movq	%rdx, %rax
.L66:
	movl	$32768, (%rax)
	addq	$4, %rax
	cmpq	%rsi, %rax
	jne	.L66
	movl	80(%rbx), %eax
	movl	%eax, 1308(%rbx)
	movl	$64, 1316(%rbx)
	movl	$0, 1320(%rbx)
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	start_row
	jmp	.L44
.L60:
	leal	256(,%rbp,8), %r15d
	movl	$3, %esi
	movl	%r15d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, %edx
	andl	$9, %edx
	movl	%edx, 4(%rsp)
	andl	$6, %eax
	orl	1312(%rbx), %eax
	setne	%al
	movzbl	%al, %eax
	movl	%eax, 12(%rsp)
	movl	$0, %esi
	movl	%r15d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 8(%rsp)
	movl	$1, %esi
	movl	%r15d, %edi
	call	pgw_ref_edge_result@PLT
	movslq	1308(%rbx), %rcx
	sall	$7, %eax
	andl	$16256, %eax
	movl	8(%rsp), %esi
	andl	$127, %esi
	orl	%esi, %eax
	cmpl	$0, 4(%rsp)
	setne	%dl
	movzbl	%dl, %edx
	sall	$15, %edx
	orl	%edx, %eax
	movl	12(%rsp), %edi
	sall	$14, %edi
	orl	%edi, %eax
	movl	%eax, 1324(%rbx,%rcx,4)
	movl	$0, %edx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	note_edge
	cmpl	$0, 4(%rsp)
	je	.L86
.L67:
	addl	$1, 1308(%rbx)
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	start_row
	jmp	.L44
.L86:
	addl	$1, 1320(%rbx)
	movl	$2, %esi
	movl	%r15d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1316(%rbx)
	jmp	.L67
.L59:
	leaq	1636(%rbx), %rdx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	collect_ca
	testl	%eax, %eax
	je	.L43
	leal	256(,%rbp,8), %r12d
	leaq	116(%rbx), %rbp
	leaq	140(%rbx), %r13
.L68:
	movl	$0, %esi
	movl	%r12d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1544(%rbp)
	movl	$1, %esi
	movl	%r12d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1568(%rbp)
	movl	$3, %esi
	movl	%r12d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1592(%rbp)
	movl	1520(%rbp), %eax
	movl	%eax, 0(%rbp)
	movl	%eax, 132(%rbp)
	addl	$1, %r12d
	addq	$4, %rbp
	cmpq	%rbp, %r13
	jne	.L68
	movl	$8, 104(%rbx)
	movl	$0, 276(%rbx)
	movl	$0, 160(%rbx)
	movl	$0, 148(%rbx)
	movl	$0, 152(%rbx)
.L43:
	addq	$56, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L57:
	.cfi_restore_state
	cmpl	$0, 276(%rbx)
	je	.L43
	leal	262(,%rbp,8), %r12d
	movl	$0, %esi
	movl	%r12d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1580(%rbx)
	movl	$1, %esi
	movl	%r12d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1584(%rbx)
	movl	$2, %esi
	movl	%r12d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1588(%rbx)
	movl	$3, %esi
	movl	%r12d, %edi
	call	pgw_ref_edge_result@PLT
	movl	%eax, 1592(%rbx)
	movl	$6, %edx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	note_edge
	movl	1592(%rbx), %eax
	testb	$1, %al
	jne	.L87
	testb	$8, %al
	jne	.L88
	movl	1588(%rbx), %eax
	movl	%eax, 140(%rbx)
	movl	%eax, 272(%rbx)
	movl	$6, 104(%rbx)
	movq	%rbx, %rdi
	call	note_reached
	jmp	.L43
.L87:
	movq	%rbx, %rdi
	call	note_reached
	movl	$2, 112(%rbx)
	movl	$7, 104(%rbx)
	jmp	.L43
.L88:
	movq	%rbx, %rdi
	call	note_reached
	movl	$6, 112(%rbx)
	movl	$7, 104(%rbx)
	jmp	.L43
	.cfi_endproc
.LFE17:
	.size	advance, .-advance
	.globl	pgw_ref_cbt_eye
	.type	pgw_ref_cbt_eye, @function
pgw_ref_cbt_eye:
.LFB13:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	subq	$32, %rsp
	.cfi_def_cfa_offset 64
	movl	%edi, %ebp
	pxor	%xmm0, %xmm0
	movaps	%xmm0, (%rsp)
	movaps	%xmm0, 16(%rsp)
	cmpl	$15, %edi
	ja	.L92
	movl	%edx, %edi
	movl	%ecx, %eax
	movl	%r8d, %r12d
	movslq	%ebp, %rdx
	imulq	$1748, %rdx, %rdx
	leaq	cbt_ranks(%rip), %rcx
	cmpl	$0, (%rcx,%rdx)
	je	.L93
	movslq	%ebp, %rdx
	imulq	$1748, %rdx, %rdx
	cmpl	$4, 104(%rcx,%rdx)
	jne	.L94
	movq	%rdx, %rbx
	addq	%rcx, %rbx
	andl	$63, %esi
	movl	%esi, 1620(%rbx)
	andl	$127, %edi
	movl	%edi, 1624(%rbx)
	andl	$15, %eax
	movl	%eax, 1628(%rbx)
	andl	$1, %r12d
	movl	%r12d, 1632(%rbx)
	movl	$0, %edx
	jne	.L99
.L91:
	movl	%edi, %eax
	addl	1596(%rbx,%rdx), %eax
	subl	$64, %eax
	movl	$127, %ecx
	cmpl	%ecx, %eax
	cmovg	%ecx, %eax
	testl	%eax, %eax
	movl	$0, %ecx
	cmovs	%ecx, %eax
	movl	%eax, (%rsp,%rdx)
	addq	$4, %rdx
	cmpq	$24, %rdx
	jne	.L91
	movslq	%ebp, %rdx
	imulq	$1748, %rdx, %rdx
	leaq	cbt_ranks(%rip), %rax
	addq	%rdx, %rax
	movl	$5, 104(%rax)
	imull	100(%rax), %esi
	addl	96(%rax), %esi
	andl	$127, %esi
	movl	%esi, 144(%rax)
	movl	$0, 148(%rax)
	movq	%rsp, %rcx
	movl	$63, %edx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	start_lanes
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	advance
.L89:
	movl	%r12d, %eax
	addq	$32, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 32
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L99:
	.cfi_restore_state
	movq	%rbx, %rdi
	call	note_reached
	movl	$3, 112(%rbx)
	movl	$7, 104(%rbx)
	movl	$0, %r12d
	jmp	.L89
.L92:
	movl	$-1, %r12d
	jmp	.L89
.L93:
	movl	$-1, %r12d
	jmp	.L89
.L94:
	movl	$-1, %r12d
	jmp	.L89
	.cfi_endproc
.LFE13:
	.size	pgw_ref_cbt_eye, .-pgw_ref_cbt_eye
	.globl	pgw_ref_cbt_config
	.type	pgw_ref_cbt_config, @function
pgw_ref_cbt_config:
.LFB18:
	.cfi_startproc
	cmpl	$15, %edi
	ja	.L102
	cmpl	$11, %esi
	ja	.L103
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	imulq	$437, %rdi, %rdi
	addq	%rsi, %rdi
	leaq	cbt_ranks(%rip), %rax
	movl	%edx, 4(%rax,%rdi,4)
	movl	$0, %eax
	ret
.L102:
	movl	$-1, %eax
	ret
.L103:
	movl	$-1, %eax
	ret
	.cfi_endproc
.LFE18:
	.size	pgw_ref_cbt_config, .-pgw_ref_cbt_config
	.globl	pgw_ref_cbt_start
	.type	pgw_ref_cbt_start, @function
pgw_ref_cbt_start:
.LFB19:
	.cfi_startproc
	movl	%edi, %esi
	cmpl	$15, %edi
	ja	.L108
	movslq	%edi, %r8
	imulq	$1748, %r8, %r8
	leaq	cbt_ranks(%rip), %rax
	leaq	(%r8,%rax), %rdx
	leaq	4(%rax,%r8), %r9
	movdqu	(%r9), %xmm2
	movaps	%xmm2, -56(%rsp)
	movdqu	16(%r9), %xmm0
	movaps	%xmm0, -40(%rsp)
	movq	32(%r9), %r10
	movq	40(%r9), %r11
	movq	%r10, -24(%rsp)
	movq	%r11, -16(%rsp)
	movq	$0, (%rdx)
	movq	$0, 1740(%rdx)
	leaq	8(%rdx), %rdi
	andq	$-8, %rdi
	movq	%rdx, %rcx
	subq	%rdi, %rcx
	addl	$1748, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	movups	%xmm2, (%r9)
	movups	%xmm0, 16(%r9)
	movq	%r10, 32(%r9)
	movq	%r11, 40(%r9)
	movl	$1, (%rdx)
	movl	-56(%rsp), %eax
	movl	%eax, %ecx
	andl	$15, %ecx
	movl	%ecx, 52(%rdx)
	movl	%eax, %edi
	sarl	$4, %edi
	andl	$15, %edi
	movl	%edi, 56(%rdx)
	movl	%eax, %edi
	sarl	$8, %edi
	andl	$15, %edi
	movl	%edi, 60(%rdx)
	movl	%eax, %edi
	sarl	$12, %edi
	andl	$7, %edi
	movl	%edi, 64(%rdx)
	sarl	$16, %eax
	andl	$255, %eax
	movl	%eax, 68(%rdx)
	movl	-52(%rsp), %eax
	movl	%eax, %edi
	andl	$3, %edi
	movl	%edi, 72(%rdx)
	sarl	$8, %eax
	andl	$8388607, %eax
	movl	%eax, 76(%rdx)
	movl	-48(%rsp), %eax
	movl	%eax, %edi
	andl	$63, %edi
	movl	%edi, 80(%rdx)
	movl	%eax, %edi
	sarl	$8, %edi
	andl	$63, %edi
	movl	%edi, 84(%rdx)
	movl	%eax, %edi
	sarl	$16, %edi
	andl	$127, %edi
	movl	%edi, 88(%rdx)
	sarl	$24, %eax
	andl	$63, %eax
	movl	%eax, 92(%rdx)
	movl	-44(%rsp), %eax
	movl	%eax, %edi
	andl	$127, %edi
	movl	%edi, 96(%rdx)
	sarl	$8, %eax
	andl	$3, %eax
	movl	%eax, 100(%rdx)
	movl	$1, %edi
	testl	%ecx, %ecx
	je	.L106
	leaq	cbt_ranks(%rip), %rcx
	movl	52(%rcx,%r8), %edi
.L106:
	movslq	%esi, %rax
	imulq	$1748, %rax, %rax
	leaq	cbt_ranks(%rip), %rcx
	movl	%edi, 52(%rcx,%rax)
	movl	$0, %eax
	leaq	-40(%rsp), %rdi
.L107:
	movl	(%rdi,%rax), %ecx
	andl	$127, %ecx
	movl	%ecx, 116(%rdx,%rax)
	addq	$4, %rax
	cmpq	$24, %rax
	jne	.L107
	leaq	cbt_ranks(%rip), %rax
	movslq	%esi, %rsi
	imulq	$1748, %rsi, %rsi
	addq	%rax, %rsi
	movl	-16(%rsp), %edx
	andl	$127, %edx
	movl	%edx, 140(%rsi)
	leaq	248(%rax,%r8), %rdx
	leaq	116(%rax,%r8), %rax
	movdqu	(%rax), %xmm1
	movups	%xmm1, (%rdx)
	movdqu	12(%rax), %xmm3
	movups	%xmm3, 12(%rdx)
	movl	-12(%rsp), %eax
	andl	$127, %eax
	movl	%eax, 144(%rsi)
	movl	$0, 104(%rsi)
	movl	$0, %eax
	ret
.L108:
	movl	$-1, %eax
	ret
	.cfi_endproc
.LFE19:
	.size	pgw_ref_cbt_start, .-pgw_ref_cbt_start
	.globl	pgw_ref_cbt_expect
	.type	pgw_ref_cbt_expect, @function
pgw_ref_cbt_expect:
.LFB21:
	.cfi_startproc
	movl	%edi, %eax
	cmpl	$15, %edi
	ja	.L125
	movslq	%edi, %rdx
	imulq	$1748, %rdx, %rdx
	leaq	cbt_ranks(%rip), %rcx
	cmpl	$0, (%rcx,%rdx)
	je	.L126
	cmpl	$6, %esi
	jbe	.L129
	subl	$7, %esi
	cmpl	$8, %esi
	ja	.L127
	movl	%esi, %esi
	leaq	.L116(%rip), %rcx
	movslq	(%rcx,%rsi,4), %rdx
	addq	%rcx, %rdx
	jmp	*%rdx
	.section	.rodata
	.align 4
	.align 4
.L116:
	.long	.L124-.L116
	.long	.L123-.L116
	.long	.L122-.L116
	.long	.L121-.L116
	.long	.L120-.L116
	.long	.L119-.L116
	.long	.L118-.L116
	.long	.L117-.L116
	.long	.L115-.L116
	.text
.L129:
	movslq	%edi, %rdx
	imulq	$1748, %rdx, %rdx
	cmpl	$0, 240(%rcx,%rdx)
	je	.L114
	movslq	%esi, %rsi
	cltq
	imulq	$437, %rax, %rax
	leaq	60(%rsi,%rax), %rdx
	movl	8(%rcx,%rdx,4), %eax
	ret
.L114:
	movslq	%esi, %rsi
	cltq
	imulq	$437, %rax, %rax
	leaq	28(%rsi,%rax), %rdx
	leaq	cbt_ranks(%rip), %rax
	movl	4(%rax,%rdx,4), %eax
	ret
.L124:
	movslq	%edi, %rdi
	imulq	$1748, %rdi, %rdi
	leaq	cbt_ranks(%rip), %rax
	addq	%rax, %rdi
	call	expected_pattern
	ret
.L123:
	cltq
	imulq	$1748, %rax, %rax
	leaq	cbt_ranks(%rip), %rdx
	movl	144(%rdx,%rax), %eax
	ret
.L122:
	cltq
	imulq	$1748, %rax, %rax
	leaq	cbt_ranks(%rip), %rdx
	movl	104(%rdx,%rax), %eax
	ret
.L121:
	movslq	%edi, %rdx
	imulq	$1748, %rdx, %rdx
	leaq	cbt_ranks(%rip), %rcx
	cmpl	$3, 104(%rcx,%rdx)
	jne	.L128
	movl	1308(%rcx,%rdx), %eax
	ret
.L120:
	cltq
	imulq	$1748, %rax, %rax
	leaq	cbt_ranks(%rip), %rdx
	movl	156(%rdx,%rax), %eax
	ret
.L119:
	cltq
	imulq	$1748, %rax, %rax
	leaq	cbt_ranks(%rip), %rdx
	movl	152(%rdx,%rax), %eax
	ret
.L118:
	cltq
	imulq	$1748, %rax, %rax
	leaq	cbt_ranks(%rip), %rdx
	movl	112(%rdx,%rax), %eax
	ret
.L117:
	cltq
	imulq	$1748, %rax, %rax
	leaq	cbt_ranks(%rip), %rdx
	movl	232(%rdx,%rax), %eax
	ret
.L115:
	cltq
	imulq	$1748