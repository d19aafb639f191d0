	.file	"pgw_ref_trk.c"
	.text
	.globl	pgw_ref_trk_offset
	.type	pgw_ref_trk_offset, @function
pgw_ref_trk_offset:
.LFB5:
	.cfi_startproc
	subl	%esi, %edi
	movslq	%edi, %rdi
	movslq	%edx, %rdx
	imulq	%rdx, %rdi
	leaq	383(%rdi), %rdx
	subq	$-128, %rdi
	cmovns	%rdi, %rdx
	sarq	$8, %rdx
	movq	%rdx, %rax
	testb	%dil, %dil
	je	.L2
	subq	$1, %rdx
	testq	%rdi, %rdi
	cmovs	%rdx, %rax
.L2:
	ret
	.cfi_endproc
.LFE5:
	.size	pgw_ref_trk_offset, .-pgw_ref_trk_offset
	.globl	pgw_ref_trk_config
	.type	pgw_ref_trk_config, @function
pgw_ref_trk_config:
.LFB6:
	.cfi_startproc
	cmpl	$3, %edi
	ja	.L8
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %r10d
	movl	%esi, %ebx
	movl	%edx, %esi
	movl	%ecx, %r11d
	leal	-1(%rbx), %eax
	cmpl	$1, %eax
	ja	.L9
	movslq	%edi, %rdx
	imulq	$736, %rdx, %rdx
	leaq	channels(%rip), %rax
	addq	%rax, %rdx
	movl	$92, %ecx
	movl	$0, %eax
	movq	%rdx, %rdi
	rep stosq
	movl	%ebx, (%rdx)
	testl	%esi, %esi
	movl	$1, %eax
	cmove	%eax, %esi
	movslq	%r10d, %rax
	imulq	$736, %rax, %rax
	leaq	channels(%rip), %rdx
	movl	%esi, 4(%rdx,%rax)
	movzwl	%r11w, %eax
	subl	$65536, %eax
	movzwl	%r11w, %edx
	testl	$32768, %r11d
	cmovne	%eax, %edx
	movslq	%r10d, %r10
	imulq	$736, %r10, %r10
	leaq	channels(%rip), %rax
	addq	%r10, %rax
	movl	%edx, 8(%rax)
	movl	%r8d, 12(%rax)
	movl	%r9d, 16(%rax)
	movl	16(%rsp), %edx
	movl	%edx, 20(%rax)
	movl	24(%rsp), %edx
	movl	%edx, 24(%rax)
	movl	$0, %eax
.L3:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
.L8:
	.cfi_restore 3
	movl	$-1, %eax
	ret
.L9:
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	$-1, %eax
	jmp	.L3
	.cfi_endproc
.LFE6:
	.size	pgw_ref_trk_config, .-pgw_ref_trk_config
	.globl	pgw_ref_trk_fields
	.type	pgw_ref_trk_fields, @function
pgw_ref_trk_fields:
.LFB7:
	.cfi_startproc
	movl	%edi, fields(%rip)
	movl	%esi, 12+fields(%rip)
	movl	%edx, 4+fields(%rip)
	movl	%ecx, 16+fields(%rip)
	movl	%r8d, 8+fields(%rip)
	movl	%r9d, 20+fields(%rip)
	movl	$0, %eax
	ret
	.cfi_endproc
.LFE7:
	.size	pgw_ref_trk_fields, .-pgw_ref_trk_fields
	.globl	pgw_ref_trk_set_code
	.type	pgw_ref_trk_set_code, @function
pgw_ref_trk_set_code:
.LFB8:
	.cfi_startproc
	movl	%esi, %eax
	movl	$-1, %esi
	cmpl	$3, %edi
	ja	.L16
	cmpl	$1, %eax
	ja	.L26
	cmpl	$4, %edx
	je	.L18
	jg	.L19
	testl	%edx, %edx
	je	.L20
	leal	-1(%rdx), %r9d
	cmpl	$2, %r9d
	ja	.L16
	cmpl	$1, %ecx
	ja	.L33
	cmpl	$1, %edx
	je	.L34
	cmpl	$2, %edx
	je	.L35
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	68(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	%r8d, 8(%rax,%rdx,4)
	movl	$0, %esi
	jmp	.L16
.L19:
	movl	$-1, %esi
	cmpl	$5, %edx
	jne	.L16
	cmpl	$17, %ecx
	ja	.L30
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	28(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	%r8d, 8(%rax,%rdx,4)
	movl	$0, %esi
	jmp	.L16
.L20:
	cmpl	$17, %ecx
	ja	.L29
	leaq	channels(%rip), %rsi
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	addq	%rcx, %rax
	movl	%r8d, 48(%rsi,%rax,4)
	movl	%r8d, 120(%rsi,%rax,4)
	movl	%edx, %esi
.L16:
	movl	%esi, %eax
	ret
.L18:
	cmpl	$17, %ecx
	ja	.L31
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	48(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	%r8d, (%rax,%rdx,4)
	movl	$0, %esi
	jmp	.L16
.L34:
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	64(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	%r8d, 8(%rax,%rdx,4)
	movl	$0, %esi
	jmp	.L16
.L35:
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	68(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	%r8d, (%rax,%rdx,4)
	movl	$0, %esi
	jmp	.L16
.L26:
	movl	$-1, %esi
	jmp	.L16
.L33:
	movl	$-1, %esi
	jmp	.L16
.L29:
	movl	$-1, %esi
	jmp	.L16
.L30:
	movl	$-1, %esi
	jmp	.L16
.L31:
	movl	$-1, %esi
	jmp	.L16
	.cfi_endproc
.LFE8:
	.size	pgw_ref_trk_set_code, .-pgw_ref_trk_set_code
	.globl	pgw_ref_trk_code
	.type	pgw_ref_trk_code, @function
pgw_ref_trk_code:
.LFB9:
	.cfi_startproc
	movl	%esi, %eax
	movl	$-1, %esi
	cmpl	$3, %edi
	ja	.L36
	cmpl	$1, %eax
	ja	.L46
	cmpl	$5, %edx
	ja	.L47
	movl	%edx, %edx
	leaq	.L39(%rip), %rsi
	movslq	(%rsi,%rdx,4), %rdx
	addq	%rsi, %rdx
	jmp	*%rdx
	.section	.rodata
	.align 4
	.align 4
.L39:
	.long	.L44-.L39
	.long	.L43-.L39
	.long	.L42-.L39
	.long	.L41-.L39
	.long	.L40-.L39
	.long	.L38-.L39
	.text
.L44:
	cmpl	$17, %ecx
	ja	.L48
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	12(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	(%rax,%rdx,4), %esi
.L36:
	movl	%esi, %eax
	ret
.L38:
	cmpl	$17, %ecx
	ja	.L49
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	28(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	8(%rax,%rdx,4), %esi
	jmp	.L36
.L40:
	cmpl	$17, %ecx
	ja	.L50
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	48(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	(%rax,%rdx,4), %esi
	jmp	.L36
.L43:
	cmpl	$1, %ecx
	ja	.L51
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	64(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	8(%rax,%rdx,4), %esi
	jmp	.L36
.L42:
	cmpl	$1, %ecx
	ja	.L52
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	68(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	(%rax,%rdx,4), %esi
	jmp	.L36
.L41:
	cmpl	$1, %ecx
	ja	.L53
	movslq	%ecx, %rcx
	cltq
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	leaq	68(%rcx,%rax), %rdx
	leaq	channels(%rip), %rax
	movl	8(%rax,%rdx,4), %esi
	jmp	.L36
.L46:
	movl	$-1, %esi
	jmp	.L36
.L47:
	movl	$-1, %esi
	jmp	.L36
.L48:
	movl	$-1, %esi
	jmp	.L36
.L49:
	movl	$-1, %esi
	jmp	.L36
.L50:
	movl	$-1, %esi
	jmp	.L36
.L51:
	movl	$-1, %esi
	jmp	.L36
.L52:
	movl	$-1, %esi
	jmp	.L36
.L53:
	movl	$-1, %esi
	jmp	.L36
	.cfi_endproc
.LFE9:
	.size	pgw_ref_trk_code, .-pgw_ref_trk_code
	.globl	pgw_ref_trk_set_baseline
	.type	pgw_ref_trk_set_baseline, @function
pgw_ref_trk_set_baseline:
.LFB10:
	.cfi_startproc
	movl	$-1, %eax
	cmpl	$3, %edi
	ja	.L54
	cmpl	$1, %esi
	ja	.L57
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	imulq	$344, %rsi, %rsi
	imulq	$736, %rdi, %rdi
	addq	%rdi, %rsi
	leaq	channels(%rip), %rax
	movl	%edx, 288(%rax,%rsi)
	movl	$0, %eax
	ret
.L57:
	movl	$-1, %eax
.L54:
	ret
	.cfi_endproc
.LFE10:
	.size	pgw_ref_trk_set_baseline, .-pgw_ref_trk_set_baseline
	.globl	pgw_ref_trk_baseline
	.type	pgw_ref_trk_baseline, @function
pgw_ref_trk_baseline:
.LFB11:
	.cfi_startproc
	movl	$-1, %eax
	cmpl	$3, %edi
	ja	.L58
	cmpl	$1, %esi
	ja	.L61
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	imulq	$344, %rsi, %rsi
	imulq	$736, %rdi, %rdi
	addq	%rdi, %rsi
	leaq	channels(%rip), %rax
	movl	288(%rax,%rsi), %eax
	ret
.L61:
	movl	$-1, %eax
.L58:
	ret
	.cfi_endproc
.LFE11:
	.size	pgw_ref_trk_baseline, .-pgw_ref_trk_baseline
	.globl	pgw_ref_trk_count_read
	.type	pgw_ref_trk_count_read, @function
pgw_ref_trk_count_read:
.LFB12:
	.cfi_startproc
	movl	%ecx, %eax
	movl	$-1, %ecx
	cmpl	$3, %edi
	ja	.L62
	cmpl	$1, %esi
	ja	.L66
	testl	%edx, %edx
	je	.L64
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	imulq	$344, %rsi, %rsi
	imulq	$736, %rdi, %rdi
	addq	%rdi, %rsi
	leaq	channels(%rip), %rdx
	addq	%rdx, %rsi
	movl	16+fields(%rip), %ecx
	movl	$1, %edx
	sall	%cl, %edx
	subl	$1, %edx
	movl	4+fields(%rip), %ecx
	sarl	%cl, %eax
	andl	%eax, %edx
	movl	%edx, 296(%rsi)
	movl	$1, 304(%rsi)
	movl	$0, %ecx
.L62:
	movl	%ecx, %eax
	ret
.L64:
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	imulq	$344, %rsi, %rsi
	imulq	$736, %rdi, %rdi
	addq	%rdi, %rsi
	leaq	channels(%rip), %rdi
	addq	%rsi, %rdi
	movl	12+fields(%rip), %ecx
	movl	$1, %esi
	sall	%cl, %esi
	subl	$1, %esi
	movl	fields(%rip), %ecx
	sarl	%cl, %eax
	andl	%eax, %esi
	movl	%esi, 292(%rdi)
	movl	$1, 300(%rdi)
	movl	%edx, %ecx
	jmp	.L62
.L66:
	movl	$-1, %ecx
	jmp	.L62
	.cfi_endproc
.LFE12:
	.size	pgw_ref_trk_count_read, .-pgw_ref_trk_count_read
	.globl	pgw_ref_trk_temp_read
	.type	pgw_ref_trk_temp_read, @function
pgw_ref_trk_temp_read:
.LFB13:
	.cfi_startproc
	cmpl	$3, %edi
	ja	.L69
	movslq	%edi, %rdi
	imulq	$736, %rdi, %rdi
	leaq	channels(%rip), %rdx
	addq	%rdi, %rdx
	movl	20+fields(%rip), %ecx
	movl	$1, %eax
	sall	%cl, %eax
	subl	$1, %eax
	movl	8+fields(%rip), %ecx
	sarl	%cl, %esi
	andl	%esi, %eax
	movl	%eax, 28(%rdx)
	movl	$1, 32(%rdx)
	movl	$0, %eax
	ret
.L69:
	movl	$-1, %eax
	ret
	.cfi_endproc
.LFE13:
	.size	pgw_ref_trk_temp_read, .-pgw_ref_trk_temp_read
	.globl	pgw_ref_trk_sample
	.type	pgw_ref_trk_sample, @function
pgw_ref_trk_sample:
.LFB14:
	.cfi_startproc
	movl	%edi, %ecx
	movl	%esi, %eax
	movl	%edx, %esi
	movl	$-1, %edx
	cmpl	$3, %edi
	ja	.L70
	cmpl	$1, %eax
	ja	.L73
	movslq	%eax, %rdx
	movslq	%edi, %rdi
	imulq	$344, %rdx, %rdx
	imulq	$736, %rdi, %rdi
	addq	%rdi, %rdx
	leaq	channels(%rip), %rdi
	movl	372(%rdi,%rdx), %edx
	cmpl	$15, %edx
	jg	.L74
	movq	%rdi, %r8
	cltq
	movslq	%ecx, %rcx
	imulq	$344, %rax, %rdi
	imulq	$736, %rcx, %r9
	addq	%r9, %rdi
	leal	1(%rdx), %r9d
	movl	%r9d, 372(%r8,%rdi)
	movslq	%edx, %rdx
	imulq	$86, %rax, %rax
	imulq	$184, %rcx, %rcx
	addq	%rcx, %rax
	leaq	76(%rdx,%rax), %rax
	andl	$3, %esi
	movl	%esi, 4(%r8,%rax,4)
	movl	$0, %edx
.L70:
	movl	%edx, %eax
	ret
.L73:
	movl	$-1, %edx
	jmp	.L70
.L74:
	movl	$-1, %edx
	jmp	.L70
	.cfi_endproc
.LFE14:
	.size	pgw_ref_trk_sample, .-pgw_ref_trk_sample
	.globl	pgw_ref_trk_move
	.type	pgw_ref_trk_move, @function
pgw_ref_trk_move:
.LFB15:
	.cfi_startproc
	movl	%esi, %r8d
	movl	%edx, %esi
	movl	$-1, %edx
	cmpl	$3, %edi
	ja	.L84
	movl	%ecx, %eax
	movl	%r8d, %edx
	orl	%esi, %edx
	cmpl	$1, %edx
	ja	.L81
	movl	%ecx, %edx
	testl	%ecx, %ecx
	je	.L84
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	leaq	channels(%rip), %rcx
	movslq	%edi, %r9
	imulq	$736, %r9, %rdx
	movl	16(%rcx,%rdx), %r11d
	movslq	%esi, %r10
	movslq	%r8d, %rdx
	imulq	$86, %rdx, %rdx
	imulq	$184, %r9, %r9
	addq	%r9, %rdx
	addq	%r10, %rdx
	leaq	68(%rdx), %rbx
	movl	(%rcx,%rbx,4), %r10d
	movl	%eax, %r9d
	addl	264(%rcx,%rdx,4), %r9d
	addl	8(%rcx,%rbx,4), %eax
	movl	%r9d, %edx
	orl	%eax, %edx
	cmpl	$127, %edx
	jbe	.L87
	cmpl	$127, %r9d
	setg	%cl
	cmpl	$127, %eax
	setg	%bl
	orb	%bl, %cl
	je	.L78
	cmpl	$14, %r10d
	jle	.L88
.L78:
	testl	%edx, %edx
	jns	.L79
	testl	%r10d, %r10d
	jg	.L89
.L79:
	movslq	%edi, %rax
	imulq	$736, %rax, %rax
	leaq	channels(%rip), %rdx
	movl	$1, 36(%rdx,%rax)
	movl	$1, %edx
.L75:
	movl	%edx, %eax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L87:
	.cfi_restore_state
	movq	%rcx, %r10
	movslq	%esi, %rdx
	movslq	%r8d, %rcx
	movslq	%edi, %rdi
	imulq	$86, %rcx, %rcx
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rcx
	addq	%rcx, %rdx
	movl	%r9d, 264(%r10,%rdx,4)
	movl	%eax, 280(%r10,%rdx,4)
	movl	$0, %edx
	jmp	.L75
.L88:
	movl	%r9d, %ecx
	subl	%r11d, %ecx
	cmpl	$127, %ecx
	ja	.L78
	movl	%eax, %ebx
	subl	%r11d, %ebx
	cmpl	$127, %ebx
	ja	.L78
	leaq	channels(%rip), %r9
	movslq	%esi, %rdx
	movslq	%r8d, %rax
	movslq	%edi, %rdi
	imulq	$86, %rax, %rax
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rax
	addq	%rdx, %rax
	leaq	68(%rax), %rdx
	addl	$1, %r10d
	movl	%r10d, (%r9,%rdx,4)
	movl	%ecx, 264(%r9,%rax,4)
	movl	%ebx, 8(%r9,%rdx,4)
	movl	$0, %edx
	jmp	.L75
.L89:
	addl	%r11d, %r9d
	cmpl	$127, %r9d
	ja	.L79
	addl	%r11d, %eax
	cmpl	$127, %eax
	ja	.L79
	leaq	channels(%rip), %rcx
	movslq	%esi, %rsi
	movslq	%r8d, %rdx
	movslq	%edi, %rdi
	imulq	$86, %rdx, %rdx
	imulq	$184, %rdi, %rdi
	addq	%rdi, %rdx
	addq	%rsi, %rdx
	leaq	68(%rdx), %rsi
	subl	$1, %r10d
	movl	%r10d, (%rcx,%rsi,4)
	movl	%r9d, 264(%rcx,%rdx,4)
	movl	%eax, 8(%rcx,%rsi,4)
	movl	$0, %edx
	jmp	.L75
.L81:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	movl	$-1, %edx
.L84:
	movl	%edx, %eax
	ret
	.cfi_endproc
.LFE15:
	.size	pgw_ref_trk_move, .-pgw_ref_trk_move
	.globl	pgw_ref_trk_window
	.type	pgw_ref_trk_window, @function
pgw_ref_trk_window:
.LFB18:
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
	cmpl	$3, %edi
	ja	.L113
	movl	%edi, %r12d
	movslq	%edi, %rax
	imulq	$736, %rax, %rax
	leaq	channels(%rip), %rdx
	movl	$0, 36(%rdx,%rax)
	movl	%esi, 4(%rsp)
	testl	%esi, %esi
	je	.L92
	movslq	%edi, %rax
	imulq	$736, %rax, %rax
	movl	$0, 4(%rsp)
	cmpl	$0, (%rdx,%rax)
	jle	.L93
	movslq	%edi, %rax
	imulq	$736, %rax, %rax
	movq	%rdx, %r15
	addq	%rax, %r15
	leaq	192(%rdx), %rbp
	addq	%rax, %rbp
	movl	$0, (%rsp)
	movq	%r15, 8(%rsp)
	movl	$1, %r14d
	jmp	.L106
.L116:
	movl	%r14d, %edi
	movl	$-128, %eax
.L97:
	movl	%eax, 376(%rbx)
	leaq	120(%r15), %rdx
	movl	$0, %r8d
	movl	$127, %r9d
	jmp	.L99
.L118:
	movl	%r14d, %edi
	movl	%r8d, %ecx
.L98:
	movl	%ecx, (%rsi)
	addq	$4, %rdx
	cmpq	%rbp, %rdx
	je	.L129
.L99:
	movq	%rdx, %rsi
	movl	%eax, %ecx
	addl	72(%rdx), %ecx
	js	.L118
	cmpl	$127, %ecx
	jle	.L98
	movl	%r14d, %edi
	movl	%r9d, %ecx
	jmp	.L98
.L129:
	testl	%edi, %edi
	je	.L100
	movq	8(%rsp), %rax
	movl	$1, 36(%rax)
.L100:
	movl	$0, %r13d
	jmp	.L104
.L120:
	movl	$0, %esi
.L102:
	testl	%esi, %esi
	sete	%r8b
	movzbl	%r8b, %r8d
.L101:
	movl	%r8d, 384(%rbx,%r13,4)
	movl	%r8d, %ecx
	movl	%edi, %edx
	movl	(%rsp), %esi
	movl	%r12d, %edi
	call	pgw_ref_trk_move@PLT
	addq	$1, %r13
	cmpq	$2, %r13
	je	.L130
.L104:
	movl	%r13d, %edi
	movl	372(%rbx), %r8d
	testl	%r8d, %r8d
	je	.L101
	jle	.L120
	movslq	%r8d, %r9
	movl	$0, %edx
	movl	$0, %esi
.L103:
	movl	308(%rbx,%rdx,4), %eax
	movl	%edi, %ecx
	sarl	%cl, %eax
	andl	$1, %eax
	addl	%eax, %esi
	addq	$1, %rdx
	cmpq	%r9, %rdx
	jne	.L103
	cmpl	%esi, %r8d
	jne	.L102
	movl	$-1, %r8d
	jmp	.L101
.L130:
	addl	$1, (%rsp)
	movl	(%rsp), %eax
	addq	$344, %r15
	addq	$344, %rbp
	movq	8(%rsp), %rbx
	cmpl	%eax, (%rbx)
	jle	.L93
.L106:
	movq	%r15, %rbx
	cmpl	$0, 300(%r15)
	je	.L94
	cmpl	$0, 304(%r15)
	jne	.L95
.L94:
	addl	$1, 4(%rsp)
.L95:
	movq	8(%rsp), %rsi
	movl	4(%rsi), %eax
	cmpl	%eax, 372(%rbx)
	setne	%al
	movzbl	%al, %eax
	addl	%eax, 4(%rsp)
	movl	296(%rbx), %edi
	sall	$8, %edi
	addl	292(%rbx), %edi
	movl	%edi, 380(%rbx)
	movl	8(%rsi), %edx
	movl	288(%rbx), %esi
	call	pgw_ref_trk_offset@PLT
	cmpl	$-128, %eax
	jl	.L116
	movl	$0, %edi
	cmpl	$127, %eax
	jle	.L97
	movl	$1, %edi
	movl	$127, %eax
	jmp	.L97
.L93:
	movslq	%r12d, %rax
	imulq	$736, %rax, %rax
	leaq	channels(%rip), %rdx
	cmpl	$0, 32(%rdx,%rax)
	jne	.L107
	addl	$1, 4(%rsp)
.L92:
	movslq	%r12d, %rdx
	imulq	$736, %rdx, %rdx
	leaq	channels(%rip), %rax
	addq	%rdx, %rax
	movl	$0, 40(%rax)
	movl	(%rax), %ebx
	testl	%ebx, %ebx
	jle	.L109
	movq	%rdx, %r9
	leaq	channels(%rip), %rax
	movl	12(%rax,%rdx), %edi
	movl	%edi, %r8d
	negl	%r8d
	leaq	120(%rax), %rax
	addq	%rax, %r9
	movl	$0, %r11d
	leaq	channels(%rip), %r10
	addq	%rdx, %r10
	jmp	.L110
.L107:
	movslq	%r12d, %rdx
	imulq	$736, %rdx, %rdx
	leaq	channels(%rip), %rax
	addq	%rdx, %rax
	movl	28(%rax), %edx
	cmpl	24(%rax), %edx
	jg	.L108
	movslq	%r12d, %rax
	imulq	$736, %rax, %rax
	leaq	channels(%rip), %rcx
	cmpl	20(%rcx,%rax), %edx
	jge	.L92
.L108:
	movslq	%r12d, %rax
	imulq	$736, %rax, %rax
	leaq	channels(%rip), %rdx
	movl	$1, 44(%rdx,%rax)
	jmp	.L92
.L132:
	movl	$1, 40(%r10)
.L111:
	addq	$4, %rdx
	cmpq	%rdx, %r9
	je	.L131
.L112:
	movl	72(%rdx), %ecx
	movl	(%rdx), %esi
	movl	%ecx, %eax
	subl	%esi, %eax
	cmpl	%edi, %eax
	cmovg	%edi, %eax
	cmpl	%r8d, %eax
	cmovl	%r8d, %eax
	addl	%esi, %eax
	movl	%eax, (%rdx)
	cmpl	%eax, %ecx
	jne	.L132
	jmp	.L111
.L131:
	addl	$1, %r11d
	addq	$344, %r9
	cmpl	%r11d, %ebx
	je	.L109
.L110:
	leaq	-72(%r9), %rdx
	jmp	.L112
.L109:
	movslq	%r12d, %r12
	imulq	$736, %r12, %r12
	leaq	channels(%rip), %rax
	addq	%r12, %rax
	movl	$0, 300(%rax)
	movl	$0, 304(%rax)
	movl	$0, 372(%rax)
	movl	$0, 644(%rax)
	movl	$0, 648(%rax)
	movl	$0, 716(%rax)
	movl	$0, 32(%rax)
.L90:
	movl	4(%rsp), %eax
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
.L113:
	.cfi_restore_state
	movl	$-1, 4(%rsp)
	jmp	.L90
	.cfi_endproc
.LFE18:
	.size	pgw_ref_trk_window, .-pgw_ref_trk_window
	.globl	pgw_ref_trk_result
	.type	pgw_ref_trk_result, @function
pgw_ref_trk_result:
.LFB19:
	.cfi_startproc
	movl	%edi, %eax
	movl	$-1, %edi
	cmpl	$3, %eax
	ja	.L133
	cmpl	$1, %esi
	ja	.L144
	cmpl	$6, %edx
	ja	.L145
	movl	%edx, %edx
	leaq	.L136(%rip), %rdi
	movslq	(%rdi,%rdx,4), %rdx
	addq	%rdi, %rdx
	jmp	*%rdx
	.section	.rodata
	.align 4
	.align 4
.L136:
	.long	.L142-.L136
	.long	.L141-.L136
	.long	.L140-.L136
	.long	.L139-.L136
	.long	.L138-.L136
	.long	.L137-.L136
	.long	.L135-.L136
	.text
.L142:
	movslq	%esi, %rsi
	cltq
	imulq	$344, %rsi, %rsi
	imulq	$736, %rax, %rax
	addq	%rax, %rsi
	leaq	channels(%rip), %rax
	movl	376(%rax,%rsi), %edi
.L133:
	movl	%edi, %eax
	ret
.L141:
	cltq
	imulq	$736, %rax, %rax
	leaq	channels(%rip), %rdx
	movl	36(%rdx,%rax), %edi
	jmp	.L133
.L140:
	cltq
	imulq	$736, %rax, %rax
	leaq	channels(%rip), %rdx
	movl	40(%rdx,%rax), %edi
	jmp	.L133
.L139:
	cltq
	imulq	$736, %rax, %rax
	leaq	channels(%rip), %rdx
	movl	28(%rdx,%rax), %edi
	jmp	.L133
.L138:
	cltq
	imulq	$736, %rax, %rax
	leaq	channels(%rip), %rdx
	movl	44(%rdx,%rax), %edi
	jmp	.L133
.L137:
	movslq	%esi, %rsi
	cltq
	imulq	$344, %rsi, %rsi
	imulq	$736, %rax, %rax
	addq	%rax, %rsi
	leaq	channels(%rip), %rax
	movl	380(%rax,%rsi), %edi
	jmp	.L133
.L135:
	cmpl	$1, %ecx
	ja	.L146
	movslq	%ecx, %rcx
	movslq	%esi, %rsi
	cltq
	imulq	$86, %rsi, %rsi
	imulq	$184, %rax, %rax
	addq	%rax, %rsi
	leaq	96(%rcx,%rsi), %rdx
	leaq	channels(%rip), %rax
	movl	(%rax,%rdx,4), %edi
	jmp	.L133
.L144:
	movl	$-1, %edi
	jmp	.L133
.L145:
	movl	$-1, %edi
	jmp	.L133
.L146:
	movl	$-1, %edi
	jmp	.L133
	.cfi_endproc
.LFE19:
	.size	pgw_ref_trk_result, .-pgw_ref_trk_result
	.data
	.align 16
	.type	fields, @object
	.size	fields, 24
fields:
	.long	0
	.long	0
	.long	0
	.long	8
	.long	8
	.long	3
	.local	channels
	.comm	channels,2944,32
	.ident	"GCC: (Debian 12.4.0-5) 12.4.0"
	.section	.note.GNU-stack,"",@progbits
