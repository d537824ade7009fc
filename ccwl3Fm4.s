	.file	"lq_ref_psfp.c"
	.text
	.type	sched_window, @function
sched_window:
.LFB27:
	.cfi_startproc
	movq	%rdi, %rax
	movq	%rsi, %rcx
	movq	%rdx, %rsi
	movl	time_known(%rip), %edx
	testl	%edx, %edx
	je	.L1
	movzbl	time_regs(%rip), %edx
	pxor	%xmm2, %xmm2
	cvtsi2sdq	%rdx, %xmm2
	movl	4+time_regs(%rip), %edx
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rdx, %xmm0
	mulsd	.LC0(%rip), %xmm0
	addsd	%xmm0, %xmm2
	mulsd	.LC1(%rip), %xmm2
	movsd	.LC2(%rip), %xmm3
	divsd	%xmm3, %xmm2
	movq	%rdi, %rdx
	subq	time_set_lo_ps(%rip), %rdx
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rdx, %xmm0
	divsd	%xmm3, %xmm0
	mulsd	%xmm2, %xmm0
	mulsd	.LC3(%rip), %xmm0
	movsd	.LC4(%rip), %xmm4
	addsd	%xmm4, %xmm0
	movq	time_set_ns(%rip), %rdx
	subq	time_set_hi_ps(%rip), %rax
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rax, %xmm1
	divsd	%xmm3, %xmm1
	mulsd	%xmm2, %xmm1
	mulsd	.LC5(%rip), %xmm1
	subsd	%xmm4, %xmm1
	cvttsd2siq	%xmm1, %rax
	leaq	-1(%rdx,%rax), %rax
	movq	%rax, (%rcx)
	cvttsd2siq	%xmm0, %rax
	leaq	1(%rdx,%rax), %rax
	movq	%rax, (%rsi)
	movl	$1, %edx
.L1:
	movl	%edx, %eax
	ret
	.cfi_endproc
.LFE27:
	.size	sched_window, .-sched_window
	.type	lq_psfp_units, @function
lq_psfp_units:
.LFB28:
	.cfi_startproc
	subq	mono_base_ps(%rip), %rdi
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rdi, %xmm0
	mulsd	mono_rate(%rip), %xmm0
	addsd	mono_base_u(%rip), %xmm0
	cvttsd2siq	%xmm0, %rax
	ret
	.cfi_endproc
.LFE28:
	.size	lq_psfp_units, .-lq_psfp_units
	.type	commit_window, @function
commit_window:
.LFB52:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	movq	%rdi, %rbp
	movq	%rdx, %r13
	movq	%rcx, %r12
	movq	24(%rdi), %rdi
	leaq	300000(%rdi), %rax
	subq	24(%rsi), %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	mulsd	.LC6(%rip), %xmm0
	cvttsd2siq	%xmm0, %rbx
	addq	$1000, %rbx
	subq	%rbx, %rdi
	call	lq_psfp_units
	movq	%rax, 0(%r13)
	movq	24(%rbp), %rax
	leaq	300000(%rbx,%rax), %rdi
	call	lq_psfp_units
	movq	%rax, (%r12)
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE52:
	.size	commit_window, .-commit_window
	.type	floor_div, @function
floor_div:
.LFB61:
	.cfi_startproc
	movq	%rdi, %rax
	testq	%rdi, %rdi
	js	.L11
	cqto
	idivq	%rsi
	ret
.L11:
	movq	%rsi, %rdx
	subq	%rdi, %rdx
	leaq	-1(%rdx), %rax
	cqto
	idivq	%rsi
	negq	%rax
	ret
	.cfi_endproc
.LFE61:
	.size	floor_div, .-floor_div
	.type	cycle_at_or_after, @function
cycle_at_or_after:
.LFB62:
	.cfi_startproc
	movq	%rdi, %rax
	cmpq	%rdi, %rdx
	jle	.L17
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	movq	%rdi, %rbp
	movl	%esi, %ebx
	subq	%rdi, %rdx
	leaq	-1(%rbx,%rdx), %rdi
	movq	%rbx, %rsi
	call	floor_div
	imulq	%rax, %rbx
	leaq	(%rbx,%rbp), %rax
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L17:
	.cfi_restore 3
	.cfi_restore 6
	ret
	.cfi_endproc
.LFE62:
	.size	cycle_at_or_after, .-cycle_at_or_after
	.type	list_entry, @function
list_entry:
.LFB63:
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
	movq	%rdi, %rbp
	movq	%rsi, %r14
	movq	%rdx, %r12
	movq	%rcx, %r13
	movl	40(%rdi), %ebx
	movq	32(%rdi), %r15
	movq	%rsi, %rdi
	subq	%r15, %rdi
	movq	%rbx, %rsi
	call	floor_div
	imulq	%rbx, %rax
	leaq	(%rax,%r15), %r10
	movq	%r14, %rdi
	subq	%r10, %rdi
	movl	52(%rbp), %esi
	testl	%esi, %esi
	jle	.L21
	movl	48(%rbp), %edx
	addl	%edx, %esi
	leal	-1(%rsi), %r9d
	movl	$0, %ecx
	leaq	pool_data1(%rip), %r8
	jmp	.L29
.L24:
	addq	%r10, %rcx
	movq	%rcx, (%r12)
	cmpq	%rax, %rbx
	jg	.L26
	jmp	.L30
.L23:
	addl	$1, %edx
	cmpl	%esi, %edx
	je	.L21
.L29:
	movl	%edx, %r11d
	sarl	$31, %r11d
	shrl	$22, %r11d
	leal	(%rdx,%r11), %eax
	andl	$1023, %eax
	subl	%r11d, %eax
	movl	%eax, %r11d
	cltq
	movl	(%r8,%rax,4), %r14d
	cmpl	%r9d, %edx
	je	.L22
	movl	%r14d, %eax
	addq	%rcx, %rax
	cmpq	%rax, %rbx
	setle	%r15b
	movzbl	%r15b, %r15d
	orl	%r14d, %r15d
	je	.L23
	cmpq	%rax, %rbx
	jle	.L24
	cmpq	%rdi, %rax
	jg	.L25
	movq	%rax, %rcx
	jmp	.L23
.L21:
	movq	%r10, (%r12)
	movl	40(%rbp), %eax
	addq	%r10, %rax
	movq	%rax, 0(%r13)
	movl	48(%rbp), %r11d
	jmp	.L20
.L22:
	addq	%r10, %rcx
	movq	%rcx, (%r12)
.L30:
	movl	40(%rbp), %r14d
	addq	%r10, %r14
.L27:
	movq	%r14, 0(%r13)
.L20:
	movl	%r11d, %eax
	popq	%rbx
	.cfi_remember_state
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
.L25:
	.cfi_restore_state
	addq	%r10, %rcx
	movq	%rcx, (%r12)
.L26:
	movl	%r14d, %r14d
	addq	%rcx, %r14
	jmp	.L27
	.cfi_endproc
.LFE63:
	.size	list_entry, .-list_entry
	.type	entry_state, @function
entry_state:
.LFB64:
	.cfi_startproc
	movslq	%edi, %rdi
	leaq	pool_data0(%rip), %rax
	movl	(%rax,%rdi,4), %ecx
	movl	$-1, %edx
	movl	%ecx, %eax
	andl	$1, %eax
	je	.L34
	movl	%ecx, %edx
	shrl	%edx
	andl	$7, %edx
	testb	$16, %cl
	movl	$-1, %ecx
	cmove	%ecx, %edx
.L34:
	salq	$32, %rdx
	andl	$1, %eax
	orq	%rdx, %rax
	ret
	.cfi_endproc
.LFE64:
	.size	entry_state, .-entry_state
	.type	sched_at, @function
sched_at:
.LFB69:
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
	movq	%rdi, %rbx
	movq	%rsi, %r12
	movq	%rdx, %rbp
	call	sched_window
	testl	%eax, %eax
	je	.L37
	cmpq	%rbx, step_hi_ps(%rip)
	jge	.L39
	movq	step_delta(%rip), %rax
	addq	%rax, (%r12)
	addq	%rax, 0(%rbp)
	movl	$1, %eax
.L37:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L39:
	.cfi_restore_state
	movq	step_lo_ps(%rip), %rax
	subq	$2000000, %rax
	cmpq	%rbx, %rax
	setg	%al
	movzbl	%al, %eax
	jmp	.L37
	.cfi_endproc
.LFE69:
	.size	sched_at, .-sched_at
	.type	all_states, @function
all_states:
.LFB70:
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
	movq	%rdi, 8(%rsp)
	movq	%rsi, 16(%rsp)
	movl	%edx, (%rsp)
	movl	$0, (%rsi)
	movl	$-1, 4(%rsi)
	movl	496(%rdi), %eax
	movl	%eax, %r15d
	subl	$1, %r15d
	js	.L48
	cltq
	leaq	0(,%rax,8), %rdx
	subq	%rax, %rdx
	leaq	(%rdi,%rdx,8), %r14
	movl	$1, %ebp
	jmp	.L43
.L44:
	subl	$1, %r15d
	subq	$56, %r14
	cmpl	$-1, %r15d
	je	.L41
.L43:
	movq	8(%rsp), %rax
	movl	496(%rax), %eax
	movl	%eax, 4(%rsp)
	subl	$2, %eax
	cmpl	%r15d, %eax
	jg	.L41
	movq	%r14, %r13
	cmpl	$1, -8(%r14)
	jne	.L44
	cmpl	$0, 44(%r14)
	jle	.L44
	cmpl	%ebp, (%rsp)
	jle	.L44
	movslq	%ebp, %rax
	movq	16(%rsp), %rcx
	leaq	(%rcx,%rax,8), %r12
	movl	$0, %ebx
.L45:
	addl	$1, %ebp
	movl	%ebx, %edi
	addl	40(%r13), %edi
	movl	%edi, %eax
	sarl	$31, %eax
	shrl	$22, %eax
	addl	%eax, %edi
	andl	$1023, %edi
	subl	%eax, %edi
	call	entry_state
	movq	%rax, (%r12)
	addl	$1, %ebx
	addq	$8, %r12
	cmpl	%ebx, 44(%r13)
	jle	.L44
	cmpl	%ebp, (%rsp)
	jg	.L45
	jmp	.L44
.L48:
	movl	$1, %ebp
.L41:
	movl	%ebp, %eax
	addq	$24, %rsp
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
.LFE70:
	.size	all_states, .-all_states
	.type	unmodelled, @function
unmodelled:
.LFB23:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$720, %rsp
	.cfi_def_cfa_offset 736
	movq	%rsi, 552(%rsp)
	movq	%rdx, 560(%rsp)
	movq	%rcx, 568(%rsp)
	movq	%r8, 576(%rsp)
	movq	%r9, 584(%rsp)
	testb	%al, %al
	je	.L53
	movaps	%xmm0, 592(%rsp)
	movaps	%xmm1, 608(%rsp)
	movaps	%xmm2, 624(%rsp)
	movaps	%xmm3, 640(%rsp)
	movaps	%xmm4, 656(%rsp)
	movaps	%xmm5, 672(%rsp)
	movaps	%xmm6, 688(%rsp)
	movaps	%xmm7, 704(%rsp)
.L53:
	movl	$8, 8(%rsp)
	movl	$48, 12(%rsp)
	leaq	736(%rsp), %rax
	movq	%rax, 16(%rsp)
	leaq	544(%rsp), %rax
	movq	%rax, 24(%rsp)
	leaq	8(%rsp), %rcx
	leaq	32(%rsp), %rbx
	movq	%rdi, %rdx
	movl	$512, %esi
	movq	%rbx, %rdi
	call	vsnprintf@PLT
	movq	%rbx, %rdi
	call	lq_ref_unmodelled@PLT
	addq	$720, %rsp
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE23:
	.size	unmodelled, .-unmodelled
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC7:
	.string	"frame %d reaches a running stream gate before the time base was set"
	.text
	.type	states_under, @function
states_under:
.LFB72:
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
	subq	$72, %rsp
	.cfi_def_cfa_offset 128
	movl	%edx, %eax
	movq	%r8, 8(%rsp)
	movl	%r9d, 24(%rsp)
	testb	$1, %al
	jne	.L56
	shrl	%edx
	andl	$1, %edx
	movl	%edx, (%r8)
	movl	$-1, %ecx
	je	.L57
	movl	%eax, %ecx
	shrl	$2, %ecx
	andl	$7, %ecx
	testb	$32, %al
	movl	$-1, %eax
	cmove	%eax, %ecx
.L57:
	movq	8(%rsp), %rax
	movl	%ecx, 4(%rax)
	movl	$1, %r9d
.L55:
	movl	%r9d, %eax
	addq	$72, %rsp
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
.L56:
	.cfi_restore_state
	movq	%rsi, %r12
	movq	%rcx, %rbx
	leaq	48(%rsp), %rdx
	leaq	56(%rsp), %rsi
	movq	16(%rcx), %rdi
	call	sched_at
	testl	%eax, %eax
	jne	.L59
	cmpl	$0, time_known(%rip)
	je	.L93
.L60:
	movl	24(%rsp), %edx
	movq	8(%rsp), %rsi
	movq	%r12, %rdi
	call	all_states
	movl	%eax, %r9d
	jmp	.L55
.L93:
	movl	(%rbx), %esi
	leaq	.LC7(%rip), %rdi
	call	unmodelled
	jmp	.L60
.L59:
	movq	48(%rsp), %r13
	movq	56(%rsp), %r11
	leaq	-2000(%r11), %rbp
	leaq	2000(%r13), %r15
	cmpq	%r15, %rbp
	jg	.L83
	movl	$0, %r9d
	movq	%r11, 16(%rsp)
	movl	%r9d, 28(%rsp)
	jmp	.L80
.L62:
	subl	$1, %ebx
	subq	$56, %rax
	cmpl	$-1, %ebx
	je	.L61
.L65:
	cmpq	%rbp, (%rax)
	jg	.L62
	cmpq	%rbp, 8(%rax)
	jle	.L62
	movslq	%ebx, %rdx
	leaq	0(,%rdx,8), %rax
	subq	%rdx, %rax
	movl	48(%r12,%rax,8), %edi
	testl	%edi, %edi
	je	.L94
	movslq	%ebx, %rdx
	leaq	0(,%rdx,8), %rax
	movq	%rax, %rcx
	subq	%rdx, %rcx
	leaq	48(%r12,%rcx,8), %rdi
	movq	72(%r12,%rcx,8), %r14
	cmpq	%rbp, %r14
	jle	.L95
	leaq	40(%rsp), %rcx
	leaq	32(%rsp), %rdx
	movq	%rbp, %rsi
	call	list_entry
	movl	%eax, %edi
	movslq	%ebx, %rbx
	leaq	0(,%rbx,8), %rax
	subq	%rbx, %rax
	movq	56(%r12,%rax,8), %rax
	cmpq	%rax, 32(%rsp)
	jge	.L73
	movq	%rax, 32(%rsp)
.L73:
	cmpq	40(%rsp), %r14
	jge	.L74
	movq	%r14, 40(%rsp)
.L74:
	call	entry_state
	movl	%eax, %edi
	shrq	$32, %rax
.L70:
	movq	40(%rsp), %rcx
	movq	%rcx, %rdx
	subq	32(%rsp), %rdx
	cmpq	$999, %rdx
	jg	.L66
	movabsq	$4611686018427387903, %rsi
	cmpq	%rsi, %rcx
	jle	.L96
.L66:
	cmpq	%rbp, %r13
	jl	.L75
	cmpq	%rcx, 16(%rsp)
	jl	.L97
.L75:
	cmpq	%rcx, %rbp
	jl	.L79
	addq	$1, %rbp
	movq	%rbp, 40(%rsp)
.L79:
	movq	40(%rsp), %rbp
	cmpq	%r15, %rbp
	jg	.L98
.L80:
	movl	496(%r12), %edx
	movl	%edx, %ebx
	subl	$1, %ebx
	js	.L61
	movslq	%edx, %rcx
	leaq	0(,%rcx,8), %rax
	subq	%rcx, %rax
	leaq	(%r12,%rax,8), %rax
	jmp	.L65
.L61:
	movq	%rbp, 32(%rsp)
	movabsq	$4611686018427387904, %rax
	movq	%rax, 40(%rsp)
	testl	%edx, %edx
	jle	.L84
	leaq	56(%r12), %rax
	movslq	%edx, %rdx
	leaq	0(,%rdx,8), %rcx
	subq	%rdx, %rcx
	leaq	(%rax,%rcx,8), %rcx
	movl	$0, %edi
	movabsq	$4611686018427387904, %rsi
	jmp	.L68
.L67:
	addq	$56, %rax
	cmpq	%rcx, %rax
	je	.L99
.L68:
	movq	(%rax), %rdx
	cmpq	%rbp, %rdx
	jle	.L67
	cmpq	%rsi, %rdx
	jge	.L67
	movq	%rdx, %rsi
	movl	$1, %edi
	jmp	.L67
.L99:
	testb	%dil, %dil
	je	.L69
	movq	%rsi, 40(%rsp)
	movl	$-1, %eax
	movl	$0, %edi
	jmp	.L70
.L94:
	movslq	%ebx, %rbx
	leaq	0(,%rbx,8), %rax
	movq	%rax, %rdx
	subq	%rbx, %rdx
	movq	56(%r12,%rdx,8), %rdx
	movq	%rdx, 32(%rsp)
	subq	%rbx, %rax
	movq	64(%r12,%rax,8), %rax
	movq	%rax, 40(%rsp)
	movl	$-1, %eax
	jmp	.L70
.L95:
	leaq	40(%rsp), %rcx
	leaq	32(%rsp), %rdx
	leaq	-1(%r14), %rsi
	call	list_entry
	movl	%eax, %edi
	movslq	%ebx, %rbx
	leaq	0(,%rbx,8), %rax
	subq	%rbx, %rax
	movq	64(%r12,%rax,8), %rax
	movq	%rax, 40(%rsp)
	call	entry_state
	movl	%eax, %edi
	shrq	$32, %rax
	jmp	.L70
.L96:
	movl	24(%rsp), %edx
	movq	8(%rsp), %rsi
	movq	%r12, %rdi
	call	all_states
	movl	%eax, %r9d
	jmp	.L55
.L84:
	movl	$-1, %eax
	movl	$0, %edi
	movabsq	$4611686018427387904, %rcx
	jmp	.L66
.L97:
	movl	28(%rsp), %esi
	testl	%esi, %esi
	jle	.L85
	movq	8(%rsp), %rbx
	movq	%rbx, %rdx
	movslq	%esi, %rsi
	leaq	(%rbx,%rsi,8), %r10
	movl	$0, %r8d
	movl	$0, %r9d
	jmp	.L78
.L100:
	cmpl	%eax, 4(%rdx)
	sete	%sil
	movzbl	%sil, %esi
.L77:
	orl	%esi, %r8d
	addq	$8, %rdx
	cmpq	%r10, %rdx
	je	.L76
.L78:
	movl	%r9d, %esi
	cmpl	%edi, (%rdx)
	jne	.L77
	jmp	.L100
.L85:
	movl	$0, %r8d
.L76:
	testl	%r8d, %r8d
	jne	.L75
	movl	28(%rsp), %esi
	cmpl	%esi, 24(%rsp)
	jle	.L75
	movslq	%esi, %rdx
	movq	8(%rsp), %rbx
	leaq	(%rbx,%rdx,8), %rdx
	movl	%edi, (%rdx)
	movl	%eax, 4(%rdx)
	leal	1(%rsi), %eax
	movl	%eax, 28(%rsp)
	jmp	.L75
.L98:
	movl	28(%rsp), %r9d
	jmp	.L55
.L83:
	movl	$0, %r9d
	jmp	.L55
.L69:
	movq	40(%rsp), %rcx
	movl	$-1, %eax
	movl	$0, %edi
	jmp	.L66
	.cfi_endproc
.LFE72:
	.size	states_under, .-states_under
	.section	.rodata.str1.8
	.align 8
.LC8:
	.string	"frame %d: the class its stream gate %d gives is free"
	.text
	.type	sgate_frame, @function
sgate_frame:
.LFB73:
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
	subq	$536, %rsp
	.cfi_def_cfa_offset 592
	movq	%rdi, %r15
	movl	%esi, %r12d
	movq	%rdx, 8(%rsp)
	movslq	%esi, %rdx
	movq	%rdx, %rax
	salq	$5, %rax
	addq	%rdx, %rax
	salq	$4, %rax
	leaq	sgates(%rip), %r13
	addq	%rax, %r13
	movq	16(%rdi), %r14
	movq	step_lo_ps(%rip), %rdi
	leaq	-2000000(%rdi), %rdx
	movq	%r13, (%rsp)
	cmpq	%rdx, %r14
	jge	.L102
	leaq	sgates_before_step(%rip), %rdx
	addq	%rdx, %rax
	movq	%rax, (%rsp)
.L102:
	leaq	1000000(%r14), %rdi
	leaq	sgates(%rip), %rsi
	movslq	%r12d, %rdx
	movq	%rdx, %rax
	salq	$5, %rax
	leaq	(%rax,%rdx), %rcx
	salq	$4, %rcx
	movq	8(%rsi,%rcx), %rbx
	leaq	-144144(%rbx), %rcx
	addq	$24024, %rbx
	addq	%rdx, %rax
	salq	$4, %rax
	movl	512(%rsi,%rax), %ebp
	cmpl	$1, %ebp
	je	.L122
.L103:
	movl	$0, %ebp
	cmpq	%rcx, %rdi
	jge	.L123
.L105:
	cmpq	%rbx, %r14
	jle	.L124
.L106:
	movslq	%r12d, %rdx
	movq	%rdx, %rax
	salq	$5, %rax
	addq	%rdx, %rax
	salq	$4, %rax
	leaq	sgates(%rip), %rdx
	cmpl	$0, 512(%rdx,%rax)
	je	.L107
	cmpl	$63, %ebp
	jle	.L125
.L107:
	testl	%ebp, %ebp
	jle	.L108
.L104:
	leaq	16(%rsp), %rbx
	movslq	%ebp, %rbp
	leaq	(%rbx,%rbp,8), %r13
	movl	$-2, %ebp
	movl	$0, %r14d
	movl	$0, %edx
	jmp	.L111
.L122:
	movq	%rdx, %rax
	salq	$5, %rax
	addq	%rdx, %rax
	salq	$4, %rax
	movq	520(%rsi,%rax), %rax
	addq	$1000000, %rax
	cmpq	%rax, %r14
	jle	.L103
	movl	$0, 16(%rsp)
	movl	$-1, 20(%rsp)
	jmp	.L104
.L123:
	movslq	%r12d, %rdx
	movq	%rdx, %rax
	salq	$5, %rax
	addq	%rdx, %rax
	salq	$4, %rax
	leaq	sgates(%rip), %rdx
	movl	(%rdx,%rax), %edx
	movl	$32, %r9d
	leaq	16(%rsp), %r8
	movq	%r15, %rcx
	movq	(%rsp), %rsi
	movq	%r13, %rdi
	call	states_under
	movl	%eax, %ebp
	jmp	.L105
.L124:
	movslq	%ebp, %rcx
	movslq	%r12d, %rdx
	movq	%rdx, %rax
	salq	$5, %rax
	addq	%rdx, %rax
	salq	$4, %rax
	leaq	sgates(%rip), %rdx
	movl	4(%rdx,%rax), %edx
	movl	$32, %r9d
	leaq	16(%rsp,%rcx,8), %r8
	movq	%r15, %rcx
	movq	(%rsp), %rsi
	movq	%r13, %rdi
	call	states_under
	addl	%eax, %ebp
	jmp	.L106
.L125:
	movslq	%ebp, %rax
	movl	$0, 16(%rsp,%rax,8)
	movl	$-1, 20(%rsp,%rax,8)
	leal	1(%rbp), %ebp
	jmp	.L107
.L127:
	movl	4(%rbx), %ebp
	movl	$1, %edx
	jmp	.L109
.L118:
	movl	$1, %r14d
.L109:
	addq	$8, %rbx
	cmpq	%rbx, %r13
	je	.L126
.L111:
	cmpl	$0, (%rbx)
	je	.L118
	cmpl	$-2, %ebp
	je	.L127
	movl	$1, %edx
	cmpl	%ebp, 4(%rbx)
	je	.L109
	movl	(%r15), %esi
	movl	%r12d, %edx
	leaq	.LC8(%rip), %rdi
	movl	$0, %eax
	call	unmodelled
	movl	$1, %edx
	jmp	.L109
.L126:
	testl	%edx, %edx
	je	.L112
	testl	%ebp, %ebp
	js	.L112
	movq	8(%rsp), %rax
	movl	%ebp, (%rax)
.L113:
	addl	$1, 8+tally(%rip)
	addl	%r14d, 12+tally(%rip)
	addl	%r14d, %r14d
	jne	.L115
.L101:
	movl	%r14d, %eax
	addq	$536, %rsp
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
.L112:
	.cfi_restore_state
	testl	%edx, %edx
	jne	.L113
.L108:
	addl	$1, 8+tally(%rip)
	movl	$1, %r14d
.L115:
	movslq	%r12d, %rdx
	movq	%rdx, %rax
	salq	$5, %rax
	addq	%rdx, %rax
	salq	$4, %rax
	leaq	sgates(%rip), %rdx
	testb	$64, (%rdx,%rax)
	je	.L101
	movslq	%r12d, %rdx
	movq	%rdx, %rax
	salq	$5, %rax
	addq	%rdx, %rax
	salq	$4, %rax
	leaq	sgates(%rip), %rdx
	cmpl	$1, 512(%rdx,%rax)
	je	.L101
	movq	%rdx, %rcx
	movslq	%r12d, %r12
	movq	%r12, %rax
	salq	$5, %rax
	leaq	(%rax,%r12), %rdx
	salq	$4, %rdx
	movl	%r14d, 512(%rcx,%rdx)
	movq	16(%r15), %rdx
	addq	%r12, %rax
	salq	$4, %rax
	movq	%rdx, 520(%rcx,%rax)
	jmp	.L101
	.cfi_endproc
.LFE73:
	.size	sgate_frame, .-sgate_frame
	.type	epoch_push, @function
epoch_push:
.LFB67:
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
	movq	%rsi, %rbp
	cmpl	$8, 496(%rdi)
	je	.L131
.L129:
	movl	496(%rbx), %eax
	leal	1(%rax), %edx
	movl	%edx, 496(%rbx)
	cltq
	leaq	0(,%rax,8), %rdx
	subq	%rax, %rdx
	leaq	(%rbx,%rdx,8), %rdx
	leaq	48(%rdx), %rax
	movdqu	0(%rbp), %xmm0
	movups	%xmm0, 48(%rdx)
	movdqu	16(%rbp), %xmm1
	movups	%xmm1, 64(%rdx)
	movdqu	32(%rbp), %xmm2
	movups	%xmm2, 80(%rdx)
	movq	48(%rbp), %rdx
	movq	%rdx, 48(%rax)
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L131:
	.cfi_restore_state
	leaq	104(%rdi), %rsi
	leaq	48(%rdi), %rdi
	movl	$392, %edx
	call	memmove@PLT
	movl	$7, 496(%rbx)
	jmp	.L129
	.cfi_endproc
.LFE67:
	.size	epoch_push, .-epoch_push
	.type	record_of, @function
record_of:
.LFB24:
	.cfi_startproc
	testl	%edi, %edi
	js	.L140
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
	movl	%edi, %ebp
	movl	record_capacity(%rip), %r12d
	cmpl	%edi, %r12d
	jg	.L134
	testl	%r12d, %r12d
	jne	.L141
	movl	$1024, %ebx
	cmpl	$1023, %edi
	jg	.L137
	jmp	.L136
.L141:
	movl	%r12d, %ebx
.L137:
	addl	%ebx, %ebx
	cmpl	%ebx, %ebp
	jge	.L137
.L136:
	movslq	%ebx, %rax
	leaq	(%rax,%rax,8), %rsi
	salq	$2, %rsi
	movq	records(%rip), %rdi
	call	realloc@PLT
	movq	%rax, %r13
	movq	%rax, records(%rip)
	movslq	%r12d, %r14
	leaq	(%r14,%r14,8), %rax
	leaq	0(%r13,%rax,4), %r15
	movl	%ebx, %eax
	subl	%r12d, %eax
	cltq
	leaq	(%rax,%rax,8), %rdx
	salq	$2, %rdx
	movl	$0, %esi
	movq	%r15, %rdi
	call	memset@PLT
	cmpl	%ebx, %r12d
	jge	.L138
	movl	%ebx, %edx
	subl	%r12d, %edx
	addq	%r14, %rdx
	leaq	(%rdx,%rdx,8), %rdx
	leaq	0(%r13,%rdx,4), %rdx
.L139:
	movl	$-1, (%rax)
	addq	$36, %rax
	cmpq	%rdx, %rax
	jne	.L139
.L138:
	movl	%ebx, record_capacity(%rip)
.L134:
	movslq	%ebp, %rbp
	leaq	0(%rbp,%rbp,8), %rdx
	movq	records(%rip), %rax
	leaq	(%rax,%rdx,4), %rax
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
.L140:
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	.cfi_restore 15
	movl	$0, %eax
	ret
	.cfi_endproc
.LFE24:
	.size	record_of, .-record_of
	.type	state_union, @function
state_union:
.LFB42:
	.cfi_startproc
	movq	%rdi, %rax
	movl	40(%rsp), %r8d
	movq	8(%rsp), %rdx
	movq	48(%rsp), %rcx
	cmpq	%rcx, %rdx
	movq	%rcx, %rdi
	cmovle	%rdx, %rdi
	movq	16(%rsp), %rdx
	movq	56(%rsp), %rcx
	cmpq	%rcx, %rdx
	movq	%rcx, %rsi
	cmovge	%rdx, %rsi
	movq	24(%rsp), %rdx
	movq	64(%rsp), %rcx
	cmpq	%rcx, %rdx
	cmovle	%rdx, %rcx
	movq	32(%rsp), %rdx
	movq	72(%rsp), %r9
	cmpq	%r9, %rdx
	cmovl	%r9, %rdx
	cmpl	%r8d, 80(%rsp)
	je	.L150
	movl	$2, %r8d
.L150:
	movq	%rdi, (%rax)
	movq	%rsi, 8(%rax)
	movq	%rcx, 16(%rax)
	movq	%rdx, 24(%rax)
	movl	%r8d, 32(%rax)
	ret
	.cfi_endproc
.LFE42:
	.size	state_union, .-state_union
	.type	coupling_credit, @function
coupling_credit:
.LFB47:
	.cfi_startproc
	testl	%esi, %esi
	je	.L153
	testq	%rdi, %rdi
	jle	.L153
	movabsq	$70368744177664, %rax
	movabsq	$70368744177663, %rdx
	cmpq	%rdx, %rdi
	jg	.L151
	sarq	$16, %rdi
	movl	%esi, %eax
	imulq	%rdi, %rax
	leaq	1(%rdx), %rdx
	cmpq	%rdx, %rax
	cmovg	%rdx, %rax
	ret
.L153:
	movl	$0, %eax
.L151:
	ret
	.cfi_endproc
.LFE47:
	.size	coupling_credit, .-coupling_credit
	.type	mono_rate_update, @function
mono_rate_update:
.LFB29:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	call	lq_psfp_units
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	movsd	%xmm0, mono_base_u(%rip)
	movq	%rbx, mono_base_ps(%rip)
	movzbl	time_regs(%rip), %eax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	movl	4+time_regs(%rip), %eax
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rax, %xmm1
	mulsd	.LC0(%rip), %xmm1
	addsd	%xmm1, %xmm0
	mulsd	.LC1(%rip), %xmm0
	movsd	.LC2(%rip), %xmm1
	divsd	%xmm1, %xmm0
	mulsd	.LC9(%rip), %xmm0
	divsd	%xmm1, %xmm0
	movsd	%xmm0, mono_rate(%rip)
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE29:
	.size	mono_rate_update, .-mono_rate_update
	.globl	lq_psfp_reg_kind
	.type	lq_psfp_reg_kind, @function
lq_psfp_reg_kind:
.LFB31:
	.cfi_startproc
	movq	%rsi, %rax
	movl	$0, (%rdx)
	movl	%edi, %ecx
	andl	$61440, %ecx
	cmpl	$16384, %ecx
	jne	.L197
	movl	has_psfp(%rip), %ecx
	testl	%ecx, %ecx
	je	.L161
	andl	$4095, %edi
	cmpl	$540, %edi
	je	.L163
	jbe	.L200
	cmpl	$808, %edi
	ja	.L192
	cmpl	$767, %edi
	ja	.L193
	cmpl	$544, %edi
	je	.L194
	cmpl	$548, %edi
	jne	.L167
	movl	$-1, (%rsi)
	movl	$4, %ecx
	jmp	.L161
.L200:
	cmpl	$384, %edi
	je	.L165
	jbe	.L201
	cmpl	$536, %edi
	ja	.L167
	cmpl	$515, %edi
	jbe	.L202
	leal	-516(%rdi), %ecx
	movl	$1, %edx
	salq	%cl, %rdx
	testl	$4369, %edx
	jne	.L180
	cmpl	$536, %edi
	je	.L181
	cmpl	$532, %edi
	je	.L203
.L167:
	movl	$0, (%rax)
	movl	$0, %ecx
	jmp	.L161
.L201:
	leal	-256(%rdi), %edx
	cmpl	$16, %edx
	ja	.L167
	subl	$256, %edi
	cmpl	$16, %edi
	ja	.L167
	movl	%edi, %edi
	leaq	.L184(%rip), %rcx
	movslq	(%rcx,%rdi,4), %rdx
	addq	%rcx, %rdx
	jmp	*%rdx
	.section	.rodata
	.align 4
	.align 4
.L184:
	.long	.L188-.L184
	.long	.L167-.L184
	.long	.L167-.L184
	.long	.L167-.L184
	.long	.L187-.L184
	.long	.L167-.L184
	.long	.L167-.L184
	.long	.L167-.L184
	.long	.L186-.L184
	.long	.L167-.L184
	.long	.L167-.L184
	.long	.L167-.L184
	.long	.L185-.L184
	.long	.L167-.L184
	.long	.L167-.L184
	.long	.L167-.L184
	.long	.L183-.L184
	.text
.L193:
	subl	$768, %edi
	cmpl	$40, %edi
	ja	.L167
	movl	%edi, %edi
	leaq	.L175(%rip), %rsi
	movslq	(%rsi,%rdi,4), %rcx
	addq	%rsi, %rcx
	jmp	*%rcx
	.section	.rodata
	.align 4
	.align 4
.L175:
	.long	.L179-.L175
	.long	.L167-.L175
	.long	.L167-.L175
	.long	.L167-.L175
	.long	.L178-.L175
	.long	.L167-.L175
	.long	.L167-.L175
	.long	.L167-.L175
	.long	.L172-.L175
	.long	.L167-.L175
	.long	.L167-.L175
	.long	.L167-.L175
	.long	.L172-.L175
	.long	.L167-.L175
	.long	.L167-.L175
	.long	.L167-.L175
	.long	.L172-.L175
	.long	.L167-.L175
	.long	.L167-.L175
	.long	.L167-.L175
	.long	.L177-.L175
	.long	