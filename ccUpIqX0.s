	.file	"hsw_ref.c"
	.text
	.type	hmap_slot, @function
hmap_slot:
.LFB25:
	.cfi_startproc
	movq	%rsi, %rdx
	movq	%rsi, %rax
	shrq	$33, %rax
	xorq	%rsi, %rax
	movabsq	$-49064778989728563, %rcx
	imulq	%rcx, %rax
	movq	%rax, %rcx
	shrq	$33, %rcx
	xorq	%rcx, %rax
	movabsq	$-4265267296055464877, %rcx
	imulq	%rcx, %rax
	movq	%rax, %rsi
	shrq	$33, %rsi
	movq	24(%rdi), %rcx
	subq	$1, %rcx
	xorq	%rsi, %rax
	andq	%rcx, %rax
	movq	16(%rdi), %rsi
	cmpb	$0, (%rsi,%rax)
	je	.L1
	movq	(%rdi), %rdi
.L3:
	cmpq	%rdx, (%rdi,%rax,8)
	je	.L1
	addq	$1, %rax
	andq	%rcx, %rax
	cmpb	$0, (%rsi,%rax)
	jne	.L3
.L1:
	ret
	.cfi_endproc
.LFE25:
	.size	hmap_slot, .-hmap_slot
	.type	hmap_get, @function
hmap_get:
.LFB27:
	.cfi_startproc
	movl	$0, %eax
	cmpq	$0, 24(%rdi)
	jne	.L14
	ret
.L14:
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	movq	%rdi, %rbx
	movq	%rdx, %rbp
	call	hmap_slot
	movq	%rax, %rdx
	movq	16(%rbx), %rcx
	movl	$0, %eax
	cmpb	$0, (%rcx,%rdx)
	je	.L5
	movl	$1, %eax
	testq	%rbp, %rbp
	je	.L5
	movq	8(%rbx), %rax
	movq	(%rax,%rdx,8), %rax
	movq	%rax, 0(%rbp)
	movl	$1, %eax
.L5:
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE27:
	.size	hmap_get, .-hmap_get
	.type	cmd_of, @function
cmd_of:
.LFB33:
	.cfi_startproc
	movzwl	%di, %eax
	movl	%eax, %edx
	leaq	(%rdx,%rdx,4), %rcx
	leaq	(%rdx,%rcx,2), %rcx
	leaq	g_cmd(%rip), %rdx
	cmpb	$0, 4(%rdx,%rcx,8)
	je	.L17
	movl	%eax, %edx
	leaq	(%rdx,%rdx,4), %rcx
	leaq	(%rdx,%rcx,2), %rsi
	movl	$0, %edx
	leaq	g_cmd(%rip), %rcx
	cmpl	%edi, (%rcx,%rsi,8)
	jne	.L15
	leaq	(%rcx,%rsi,8), %rdx
.L15:
	movq	%rdx, %rax
	ret
.L17:
	movl	$0, %edx
	jmp	.L15
	.cfi_endproc
.LFE33:
	.size	cmd_of, .-cmd_of
	.type	trim_in_range, @function
trim_in_range:
.LFB34:
	.cfi_startproc
	movl	$0, %eax
	testl	%esi, %esi
	je	.L19
	movl	g_lba_count(%rip), %edx
	cmpl	%edx, %edi
	jnb	.L19
	movl	%edi, %edi
	movl	%esi, %esi
	addq	%rsi, %rdi
	movl	%edx, %edx
	cmpq	%rdi, %rdx
	setnb	%al
	movzbl	%al, %eax
.L19:
	ret
	.cfi_endproc
.LFE34:
	.size	trim_in_range, .-trim_in_range
	.type	tag_ever_programmed, @function
tag_ever_programmed:
.LFB38:
	.cfi_startproc
	subq	$16, %rsp
	.cfi_def_cfa_offset 24
	movq	%rdi, %rsi
	leaq	8(%rsp), %rdx
	leaq	g_copies(%rip), %rdi
	call	hmap_get
	testl	%eax, %eax
	je	.L23
	cmpl	$0, 12(%rsp)
	setne	%al
	movzbl	%al, %eax
.L23:
	addq	$16, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE38:
	.size	tag_ever_programmed, .-tag_ever_programmed
	.type	hist_find, @function
hist_find:
.LFB61:
	.cfi_startproc
	movl	%edi, %edi
	salq	$4, %rdi
	addq	g_hist(%rip), %rdi
	movl	8(%rdi), %eax
	leal	-1(%rax), %edx
.L27:
	cmpl	$-1, %edx
	je	.L30
	movl	%edx, %eax
	salq	$5, %rax
	addq	(%rdi), %rax
	subl	$1, %edx
	cmpq	%rsi, 8(%rax)
	jne	.L27
	jmp	.L26
.L30:
	movl	$0, %eax
.L26:
	ret
	.cfi_endproc
.LFE61:
	.size	hist_find, .-hist_find
	.type	cut_allowed, @function
cut_allowed:
.LFB67:
	.cfi_startproc
	movl	%edi, %edi
	salq	$4, %rdi
	addq	g_hist(%rip), %rdi
	movl	8(%rdi), %ecx
	testl	%ecx, %ecx
	je	.L35
	movq	(%rdi), %rax
	movl	%ecx, %ecx
	salq	$5, %rcx
	addq	%rax, %rcx
	jmp	.L34
.L33:
	addq	$32, %rax
	cmpq	%rcx, %rax
	je	.L39
.L34:
	cmpb	%sil, 24(%rax)
	jne	.L33
	testb	%sil, %sil
	je	.L36
	cmpq	%rdx, (%rax)
	jne	.L33
	movl	$1, %eax
	ret
.L39:
	movl	$0, %eax
	ret
.L35:
	movl	$0, %eax
	ret
.L36:
	movl	$1, %eax
	ret
	.cfi_endproc
.LFE67:
	.size	cut_allowed, .-cut_allowed
	.type	good_planes, @function
good_planes:
.LFB77:
	.cfi_startproc
	leal	0(,%rsi,4), %ecx
	leal	4(%rcx), %esi
	movl	$0, %edx
.L42:
	movq	%rdi, %rax
	shrq	%cl, %rax
	andl	$1, %eax
	cmpq	$1, %rax
	adcl	$0, %edx
	addl	$1, %ecx
	cmpl	%esi, %ecx
	jne	.L42
	movl	%edx, %eax
	ret
	.cfi_endproc
.LFE77:
	.size	good_planes, .-good_planes
	.type	wa_take_free, @function
wa_take_free:
.LFB81:
	.cfi_startproc
	movl	8+wa(%rip), %edi
	testl	%edi, %edi
	je	.L49
	movq	40+wa(%rip), %r9
	movq	%r9, %rax
	movl	$0, %edx
	movl	$-1, %ecx
	jmp	.L48
.L47:
	movl	%edx, %ecx
.L46:
	addl	$1, %edx
	addq	$48, %rax
	cmpl	%edi, %edx
	je	.L51
.L48:
	cmpb	$0, (%rax)
	jne	.L46
	cmpl	$0, 4(%rax)
	je	.L46
	testl	%ecx, %ecx
	js	.L47
	movslq	%ecx, %r8
	leaq	(%r8,%r8,2), %r8
	salq	$4, %r8
	movl	16(%r9,%r8), %r10d
	cmpl	%r10d, 16(%rax)
	jnb	.L46
	jmp	.L47
.L51:
	testl	%ecx, %ecx
	js	.L44
	movslq	%ecx, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	movb	$1, (%r9,%rax)
	movq	40+wa(%rip), %rdx
	movl	$0, 8(%rdx,%rax)
	movq	40+wa(%rip), %rdx
	movl	$0, 12(%rdx,%rax)
	movl	88+wa(%rip), %eax
	subl	$1, %eax
	movl	%eax, 88+wa(%rip)
	cmpl	92+wa(%rip), %eax
	jnb	.L44
	movl	%eax, 92+wa(%rip)
.L44:
	movl	%ecx, %eax
	ret
.L49:
	movl	$-1, %ecx
	jmp	.L44
	.cfi_endproc
.LFE81:
	.size	wa_take_free, .-wa_take_free
	.type	wa_invalidate, @function
wa_invalidate:
.LFB82:
	.cfi_startproc
	movl	%edi, %edi
	movq	48+wa(%rip), %rax
	movq	(%rax,%rdi,8), %rdx
	testq	%rdx, %rdx
	js	.L52
	movq	%rdx, %rax
	sarq	$20, %rax
	movl	%eax, %eax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	andl	$1048575, %edx
	movq	40+wa(%rip), %rcx
	movq	32(%rcx,%rax), %rcx
	movl	$-1, (%rcx,%rdx,4)
	addq	40+wa(%rip), %rax
	subl	$1, 12(%rax)
	movq	48+wa(%rip), %rax
	movq	$-1, (%rax,%rdi,8)
	subq	$1, 208+wa(%rip)
.L52:
	ret
	.cfi_endproc
.LFE82:
	.size	wa_invalidate, .-wa_invalidate
	.type	wa_close, @function
wa_close:
.LFB84:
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
	subq	$16, %rsp
	.cfi_def_cfa_offset 72
	movl	%edi, 4(%rsp)
	leaq	wa(%rip), %rcx
	movslq	%edi, %rsi
	movslq	56(%rcx,%rsi,8), %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	movb	$2, (%rax)
	movq	104+wa(%rip), %rdx
	addq	$1, %rdx
	movq	%rdx, 104+wa(%rip)
	movq	%rdx, 24(%rax)
	movq	40+wa(%rip), %rdx
	movq	%rdx, 8(%rsp)
	movl	56(%rcx,%rsi,8), %eax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	movq	40(%rdx,%rax), %r13
	movl	4+wa(%rip), %eax
	movl	%eax, (%rsp)
	testl	%eax, %eax
	je	.L61
	movl	wa(%rip), %r15d
	movl	%r15d, %r12d
	movl	$0, %ebp
	movl	$0, %r14d
.L56:
	leal	0(,%r14,8), %ebx
	testl	%r15d, %r15d
	je	.L59
.L57:
	movl	%ebx, %esi
	movq	%r13, %rdi
	call	good_planes
	leal	0(%rbp,%rax,4), %ebp
	addl	$1, %ebx
	cmpl	%r12d, %ebx
	jne	.L57
.L59:
	addl	$1, %r14d
	addl	$8, %r12d
	cmpl	%r14d, (%rsp)
	jne	.L56
.L55:
	leaq	wa(%rip), %rcx
	imull	12+wa(%rip), %ebp
	leal	255(%rbp), %eax
	shrl	$8, %eax
	addl	$3, %eax
	andl	$33554428, %eax
	addq	%rax, 288+wa(%rip)
	movl	4(%rsp), %esi
	movslq	%esi, %rdx
	addq	$6, %rdx
	movl	12(%rcx,%rdx,8), %eax
	movl	%eax, 8(%rcx,%rdx,8)
	testl	%eax, %eax
	js	.L60
	cltq
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	movq	8(%rsp), %rcx
	movb	%sil, 1(%rcx,%rax)
.L60:
	call	wa_take_free
	movl	%eax, %ecx
	movslq	4(%rsp), %rax
	leaq	wa(%rip), %rdx
	movl	%ecx, 60(%rdx,%rax,8)
	addq	$16, %rsp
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
.L61:
	.cfi_restore_state
	movl	(%rsp), %ebp
	jmp	.L55
	.cfi_endproc
.LFE84:
	.size	wa_close, .-wa_close
	.type	wa_place, @function
wa_place:
.LFB85:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	movl	%edi, %ebp
	movl	%esi, %ebx
	movslq	%edi, %rdx
	leaq	wa(%rip), %rax
	cmpl	$0, 56(%rax,%rdx,8)
	js	.L71
.L66:
	leaq	wa(%rip), %rdx
	movslq	%ebp, %rcx
	movslq	56(%rdx,%rcx,8), %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	movl	8(%rax), %edi
	movq	32(%rax), %rsi
	movl	%ebx, (%rsi,%rdi,4)
	movl	%ebx, %ebx
	movslq	56(%rdx,%rcx,8), %rdx
	salq	$20, %rdx
	movl	8(%rax), %ecx
	orq	%rcx, %rdx
	movq	48+wa(%rip), %rcx
	movq	%rdx, (%rcx,%rbx,8)
	addl	$1, 8(%rax)
	addl	$1, 12(%rax)
	addq	$1, 208+wa(%rip)
	movl	$1, %edx
	movl	4(%rax), %ebx
	cmpl	%ebx, 8(%rax)
	je	.L72
.L65:
	movl	%edx, %eax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L71:
	.cfi_restore_state
	call	wa_take_free
	movslq	%ebp, %rdx
	leaq	wa(%rip), %rcx
	movl	%eax, 56(%rcx,%rdx,8)
	movl	$0, %edx
	testl	%eax, %eax
	js	.L65
	cltq
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	movb	%bpl, 1(%rax)
	call	wa_take_free
	movl	%eax, %ecx
	movslq	%ebp, %rax
	leaq	wa(%rip), %rdx
	movl	%ecx, 60(%rdx,%rax,8)
	jmp	.L66
.L72:
	movl	%ebp, %edi
	call	wa_close
	movl	$1, %edx
	jmp	.L65
	.cfi_endproc
.LFE85:
	.size	wa_place, .-wa_place
	.type	wa_sys_unit, @function
wa_sys_unit:
.LFB87:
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
	movl	%edi, %ebp
	movq	%rsi, %rbx
	cmpl	$0, 80+wa(%rip)
	js	.L96
.L74:
	movslq	80+wa(%rip), %rax
	leaq	(%rax,%rax,2), %r15
	salq	$4, %r15
	addq	40+wa(%rip), %r15
	addl	$1, 8(%r15)
	addq	$1, (%rbx)
	testl	%ebp, %ebp
	jne	.L97
.L76:
	movl	4(%r15), %eax
	cmpl	%eax, 8(%r15)
	jnb	.L98
.L73:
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
.L96:
	.cfi_restore_state
	call	wa_take_free
	movl	%eax, 80+wa(%rip)
	testl	%eax, %eax
	js	.L73
	cltq
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	movb	$3, 1(%rax)
	call	wa_take_free
	movl	%eax, 84+wa(%rip)
	jmp	.L74
.L97:
	movl	8(%r15), %eax
	movl	%eax, 16(%rsp)
	movl	80+wa(%rip), %eax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	movq	40(%rax), %r13
	movl	4+wa(%rip), %eax
	movl	%eax, 8(%rsp)
	testl	%eax, %eax
	je	.L89
	movl	wa(%rip), %eax
	movl	%eax, 4(%rsp)
	movl	%eax, %r12d
	movl	$0, %ebp
	movl	$0, %r14d
.L78:
	leal	0(,%r14,8), %ebx
	cmpl	$0, 4(%rsp)
	je	.L82
.L79:
	movl	%ebx, %esi
	movq	%r13, %rdi
	call	good_planes
	leal	0(%rbp,%rax,4), %ebp
	addl	$1, %ebx
	cmpl	%r12d, %ebx
	jne	.L79
.L82:
	addl	$1, %r14d
	addl	$8, %r12d
	movl	8(%rsp), %eax
	cmpl	%eax, %r14d
	jne	.L78
	movl	16(%rsp), %ecx
	movl	%ecx, %eax
	testl	%ebp, %ebp
	je	.L77
	leal	-1(%rcx), %eax
	movl	$0, %edx
	divl	%ebp
	movl	%edx, (%rsp)
	imull	%ebp, %eax
	movl	%eax, 20(%rsp)
	movl	4(%rsp), %r14d
	movl	$0, %r12d
	movl	$0, 12(%rsp)
.L83:
	movl	12(%rsp), %eax
	leal	0(,%rax,8), %ebx
	cmpl	$0, 4(%rsp)
	je	.L88
.L85:
	movl	%ebx, %esi
	movq	%r13, %rdi
	call	good_planes
	leal	(%r12,%rax,4), %r12d
	cmpl	%r12d, (%rsp)
	jb	.L99
	addl	$1, %ebx
	cmpl	%ebx, %r14d
	jne	.L85
.L88:
	addl	$1, 12(%rsp)
	movl	12(%rsp), %eax
	addl	$8, %r14d
	movl	8(%rsp), %edx
	cmpl	%edx, %eax
	jne	.L83
	movl	20(%rsp), %eax
	addl	%ebp, %eax
	jmp	.L77
.L99:
	movl	20(%rsp), %eax
	addl	%r12d, %eax
.L77:
	movl	4(%r15), %edx
	cmpl	%edx, %eax
	cmova	%edx, %eax
	movl	16(%rsp), %ecx
	cmpl	%eax, %ecx
	jnb	.L76
	movl	%eax, %edx
	subl	%ecx, %edx
	addq	%rdx, 320+wa(%rip)
	movl	%eax, 8(%r15)
	jmp	.L76
.L89:
	movl	16(%rsp), %eax
	jmp	.L77
.L98:
	movl	$3, %edi
	call	wa_close
	jmp	.L73
	.cfi_endproc
.LFE87:
	.size	wa_sys_unit, .-wa_sys_unit
	.type	wa_journal_wait, @function
wa_journal_wait:
.LFB89:
	.cfi_startproc
	cmpl	$0, 276+wa(%rip)
	je	.L100
	cmpl	$0, 284+wa(%rip)
	jne	.L102
.L100:
	ret
.L102:
	movl	$0, 284+wa(%rip)
	leaq	296+wa(%rip), %rsi
	movl	$1, %edi
	call	wa_sys_unit
	jmp	.L100
	.cfi_endproc
.LFE89:
	.size	wa_journal_wait, .-wa_journal_wait
	.type	hmap_clear, @function
hmap_clear:
.LFB23:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	movq	(%rdi), %rdi
	call	free@PLT
	movq	8(%rbx), %rdi
	call	free@PLT
	movq	16(%rbx), %rdi
	call	free@PLT
	pxor	%xmm0, %xmm0
	movups	%xmm0, (%rbx)
	movups	%xmm0, 16(%rbx)
	movq	$0, 32(%rbx)
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE23:
	.size	hmap_clear, .-hmap_clear
	.type	hmap_put, @function
hmap_put:
.LFB26:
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
	movq	%rdi, %rbx
	movq	%rsi, (%rsp)
	movq	%rdx, 8(%rsp)
	movq	24(%rdi), %r12
	movq	32(%rdi), %rax
	leaq	2(%rax,%rax), %rax
	cmpq	%rax, %r12
	jb	.L115
.L106:
	movq	(%rsp), %r14
	movq	%r14, %rsi
	movq	%rbx, %rdi
	call	hmap_slot
	movq	%rax, %rdx
	addq	16(%rbx), %rdx
	cmpb	$0, (%rdx)
	jne	.L110
	movb	$1, (%rdx)
	movq	(%rbx), %rdx
	movq	%r14, (%rdx,%rax,8)
	addq	$1, 32(%rbx)
.L110:
	movq	8(%rbx), %rdx
	movq	8(%rsp), %rcx
	movq	%rcx, (%rdx,%rax,8)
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
.L115:
	.cfi_restore_state
	movq	(%rdi), %r14
	movq	8(%rdi), %r15
	movq	16(%rdi), %r13
	testq	%r12, %r12
	je	.L107
	leaq	(%r12,%r12), %rbp
	movl	$8, %esi
	movq	%rbp, %rdi
	call	calloc@PLT
	movq	%rax, (%rbx)
	movl	$8, %esi
	movq	%rbp, %rdi
	call	calloc@PLT
	movq	%rax, 8(%rbx)
	movl	$1, %esi
	movq	%rbp, %rdi
	call	calloc@PLT
	movq	%rax, 16(%rbx)
	movq	%rbp, 24(%rbx)
	movq	$0, 32(%rbx)
	movl	$0, %ebp
	jmp	.L109
.L116:
	movq	(%r15,%rbp,8), %rdx
	movq	(%r14,%rbp,8), %rsi
	movq	%rbx, %rdi
	call	hmap_put
.L108:
	addq	$1, %rbp
	cmpq	%rbp, %r12
	je	.L111
.L109:
	cmpb	$0, 0(%r13,%rbp)
	je	.L108
	jmp	.L116
.L107:
	movl	$8, %esi
	movl	$1024, %edi
	call	calloc@PLT
	movq	%rax, (%rbx)
	movl	$8, %esi
	movl	$1024, %edi
	call	calloc@PLT
	movq	%rax, 8(%rbx)
	movl	$1, %esi
	movl	$1024, %edi
	call	calloc@PLT
	movq	%rax, 16(%rbx)
	movq	$1024, 24(%rbx)
	movq	$0, 32(%rbx)
.L111:
	movq	%r14, %rdi
	call	free@PLT
	movq	%r15, %rdi
	call	free@PLT
	movq	%r13, %rdi
	call	free@PLT
	jmp	.L106
	.cfi_endproc
.LFE26:
	.size	hmap_put, .-hmap_put
	.type	hist_push, @function
hist_push:
.LFB56:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	salq	$4, %rbx
	addq	g_hist(%rip), %rbx
	movl	12(%rbx), %eax
	cmpl	%eax, 8(%rbx)
	je	.L122
.L118:
	movl	8(%rbx), %eax
	leal	1(%rax), %edx
	movl	%edx, 8(%rbx)
	movl	%eax, %eax
	salq	$5, %rax
	addq	(%rbx), %rax
	movdqu	16(%rsp), %xmm0
	movups	%xmm0, (%rax)
	movdqu	32(%rsp), %xmm1
	movups	%xmm1, 16(%rax)
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L122:
	.cfi_restore_state
	leal	(%rax,%rax), %esi
	testl	%eax, %eax
	movl	$4, %eax
	cmove	%eax, %esi
	movl	%esi, 12(%rbx)
	movl	%esi, %esi
	salq	$5, %rsi
	movq	(%rbx), %rdi
	call	realloc@PLT
	movq	%rax, (%rbx)
	jmp	.L118
	.cfi_endproc
.LFE56:
	.size	hist_push, .-hist_push
	.type	hist_set_base, @function
hist_set_base:
.LFB57:
	.cfi_startproc
	subq	$72, %rsp
	.cfi_def_cfa_offset 80
	movq	%rdx, 32(%rsp)
	movq	$0, 40(%rsp)
	movq	$0, 48(%rsp)
	movb	%sil, 56(%rsp)
	movb	$0, 57(%rsp)
	movb	$1, 58(%rsp)
	movl	%edi, %eax
	salq	$4, %rax
	addq	g_hist(%rip), %rax
	movl	$0, 8(%rax)
	movdqa	32(%rsp), %xmm0
	movups	%xmm0, (%rsp)
	movdqa	48(%rsp), %xmm1
	movups	%xmm1, 16(%rsp)
	call	hist_push
	addq	$72, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE57:
	.size	hist_set_base, .-hist_set_base
	.type	cut_adopt, @function
cut_adopt:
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
	movl	%edi, %ebx
	movl	%esi, %ebp
	movq	%rdx, %r12
	movzbl	%sil, %esi
	call	hist_set_base
	movl	%ebx, %edi
	leaq	(%rdi,%rdi,2), %rax
	salq	$3, %rax
	movq	%rax, %rdx
	addq	g_sent(%rip), %rdx
	movq	%r12, (%rdx)
	movb	%bpl, 16(%rdx)
	movq	g_order(%rip), %rcx
	movq	%rcx, 8(%rdx)
	movq	g_acked(%rip), %rcx
	movdqu	(%rdx), %xmm0
	movups	%xmm0, (%rcx,%rax)
	movq	16(%rdx), %rdx
	movq	%rdx, 16(%rcx,%rax)
	movq	g_pending(%rip), %rax
	movl	$0, (%rax,%rdi,4)
	addq	g_checked(%rip), %rdi
	cmpb	$0, (%rdi)
	jne	.L126
	addl	$1, g_checked_count(%rip)
.L126:
	movb	$1, (%rdi)
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE69:
	.size	cut_adopt, .-cut_adopt
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC0:
	.string	" "
.LC1:
	.string	""
.LC2:
	.string	"%s0x%016llx"
.LC3:
	.string	"%sUNMAPPED"
	.text
	.type	cut_versions, @function
cut_versions:
.LFB68:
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
	movl	%edi, %r12d
	salq	$4, %r12
	addq	g_hist(%rip), %r12
	movb	$0, buf.0(%rip)
	cmpl	$0, 8(%r12)
	je	.L129
	movl	$0, %ebx
	movl	$0, %ebp
	leaq	.LC1(%rip), %r15
	leaq	.LC0(%rip), %r14
	leaq	buf.0(%rip), %r13
	jmp	.L134
.L130:
	testl	%ebx, %ebx
	movq	%r14, %rcx
	cmove	%r15, %rcx
	movl	$256, %esi
	subq	%rbp, %rsi
	leaq	0(%rbp,%r13), %rdi
	leaq	.LC3(%rip), %rdx
	movl	$0, %eax
	call	snprintf@PLT
	cltq
	addq	%rax, %rbp
.L132:
	addl	$1, %ebx
	cmpl	8(%r12), %ebx
	jnb	.L129
	leaq	24(%rbp), %rax
	cmpq	$255, %rax
	ja	.L129
.L134:
	movl	%ebx, %eax
	salq	$5, %rax
	addq	(%r12), %rax
	cmpb	$0, 24(%rax)
	je	.L130
	testl	%ebx, %ebx
	movq	%r14, %rcx
	cmove	%r15, %rcx
	movl	$256, %esi
	subq	%rbp, %rsi
	leaq	0(%rbp,%r13), %rdi
	movq	(%rax), %r8
	leaq	.LC2(%rip), %rdx
	movl	$0, %eax
	call	snprintf@PLT
	cltq
	addq	%rax, %rbp
	jmp	.L132
.L129:
	leaq	buf.0(%rip), %rax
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
.LFE68:
	.size	cut_versions, .-cut_versions
	.type	hist_drop, @function
hist_drop:
.LFB63:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	salq	$4, %rbx
	addq	g_hist(%rip), %rbx
	movl	8(%rbx), %eax
	testl	%eax, %eax
	je	.L139
	leal	-1(%rax), %edx
	movq	(%rbx), %r8
	movl	%edx, %ecx
	movq	%rcx, %rax
	salq	$5, %rax
	addq	%r8, %rax
	jmp	.L142
.L141:
	subq	$32, %rax
	subq	$1, %rcx
	cmpq	$-1, %rcx
	je	.L139
.L142:
	movq	%rax, %rdi
	cmpq	%rsi, 8(%rax)
	jne	.L141
	cmpb	$0, 26(%rax)
	jne	.L141
	subl	%ecx, %edx
	salq	$5, %rdx
	addq	$1, %rcx
	salq	$5, %rcx
	leaq	(%r8,%rcx), %rsi
	call	memmove@PLT
	subl	$1, 8(%rbx)
.L139:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE63:
	.size	hist_drop, .-hist_drop
	.type	hist_prune, @function
hist_prune:
.LFB60:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebp
	salq	$4, %rbp
	addq	g_hist(%rip), %rbp
	movl	8(%rbp), %edx
	testl	%edx, %edx
	je	.L145
	movq	0(%rbp), %r9
	movq	g_flush_arrival(%rip), %r8
	leaq	16(%r9), %rax
	movl	$0, %ebx
	movl	$0, %ecx
	jmp	.L148
.L149:
	movl	%ecx, %ebx
.L147:
	addl	$1, %ecx
	addq	$32, %rax
	cmpl	%ecx, %edx
	je	.L154
.L148:
	cmpb	$0, 10(%rax)
	jne	.L149
	movq	(%rax), %rsi
	testq	%rsi, %rsi
	je	.L147
	cmpq	%r8, %rsi
	jb	.L150
	cmpb	$0, 9(%rax)
	cmovne	%ecx, %ebx
	jmp	.L147
.L150:
	movl	%ecx, %ebx
	jmp	.L147
.L154:
	testl	%ebx, %ebx
	je	.L145
	subl	%ebx, %edx
	salq	$5, %rdx
	movl	%ebx, %esi
	salq	$5, %rsi
	addq	%r9, %rsi
	movq	%r9, %rdi
	call	memmove@PLT
	subl	%ebx, 8(%rbp)
.L145:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE60:
	.size	hist_prune, .-hist_prune
	.type	fail, @function
fail:
.LFB29:
	.cfi_startproc
	subq	$216, %rsp
	.cfi_def_cfa_offset 224
	movq	%rsi, 40(%rsp)
	movq	%rdx, 48(%rsp)
	movq	%rcx, 56(%rsp)
	movq	%r8, 64(%rsp)
	movq	%r9, 72(%rsp)
	testb	%al, %al
	je	.L157
	movaps	%xmm0, 80(%rsp)
	movaps	%xmm1, 96(%rsp)
	movaps	%xmm2, 112(%rsp)
	movaps	%xmm3, 128(%rsp)
	movaps	%xmm4, 144(%rsp)
	movaps	%xmm5, 160(%rsp)
	movaps	%xmm6, 176(%rsp)
	movaps	%xmm7, 192(%rsp)
.L157:
	movl	$8, 8(%rsp)
	movl	$48, 12(%rsp)
	leaq	224(%rsp), %rax
	movq	%rax, 16(%rsp)
	leaq	32(%rsp), %rax
	movq	%rax, 24(%rsp)
	leaq	8(%rsp), %rcx
	movq	%rdi, %rdx
	movl	$512, %esi
	leaq	g_msg(%rip), %rdi
	call	vsnprintf@PLT
	movl	$1, %eax
	addq	$216, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE29:
	.size	fail, .-fail
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC4:
	.string	"%s tag %u completed while LBA 0x%x (write tag 0x%016llx, acknowledged before it) is not programmed"
	.text
	.type	check_durable, @function
check_durable:
.LFB40:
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
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movq	%rdi, 16(%rsp)
	movq	%rsi, 24(%rsp)
	movq	64(%rdi), %r12
	testq	%r12, %r12
	je	.L163
	movq	56(%rdi), %r13
	movl	g_lba_count(%rip), %r14d
	movq	g_acked(%rip), %r15
	movq	g_programmed_order(%rip), %rax
	movq	%rax, 8(%rsp)
	movl	$0, %ebx
	jmp	.L162
.L161:
	addq	$1, %rbx
	cmpq	%r12, %rbx
	je	.L166
.L162:
	movq	0(%r13,%rbx,8), %rbp
	movq	%rbp, %rdi
	call	tag_ever_programmed
	testl	%eax, %eax
	jne	.L161
	movq	%rbp, %rax
	shrq	$32, %rax
	movl	%eax, %ecx
	cmpl	%r14d, %eax
	jnb	.L161
	leaq	(%rax,%rax,2), %rdx
	leaq	(%r15,%rdx,8), %rdx
	cmpb	$0, 16(%rdx)
	je	.L161
	cmpq	%rbp, (%rdx)
	jne	.L161
	movq	8(%rdx), %rdx
	movq	8(%rsp), %rsi
	cmpq	(%rsi,%rax,8), %rdx
	jb	.L161
	movq	g_journaled_order(%rip), %rsi
	cmpq	(%rsi,%rax,8), %rdx
	jb	.L161
	movq	16(%rsp), %rax
	movl	(%rax), %edx
	movq	%rbp, %r8
	movq	24(%rsp), %rsi
	leaq	.LC4(%rip), %rdi
	movl	$0, %eax
	call	fail
	jmp	.L159
.L166:
	movl	$0, %eax
.L159:
	addq	$40, %rsp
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
.L163:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L159
	.cfi_endproc
.LFE40:
	.size	check_durable, .-check_durable
	.type	wa_checkpoint, @function
wa_checkpoint:
.LFB90:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movl	8+wa(%rip), %ebx
	testl	%ebx, %ebx
	je	.L168
	movl	%ebx, %edi
	salq	$2, %rdi
	call	malloc@PLT
	movq	%rax, %rbp
	movq	40+wa(%rip), %rdx
	movl	$0, %eax
	movl	$0, %r12d
	jmp	.L170
.L169:
	addl	$1, %eax
	addq	$48, %rdx
	cmpl	%eax, %ebx
	je	.L174
.L170:
	cmpw	$770, (%rdx)
	jne	.L169
	movl	%r12d, %ecx
	movl	%eax, 0(%rbp,%rcx,4)
	leal	1(%r12), %r12d
	jmp	.L169
.L168:
	movl	$4, %edi
	call	malloc@PLT
	movq	%rax, %rbp
	movl	%ebx, %r12d
.L174:
	call	wa_journal_wait
	movl	16+wa(%rip), %eax
	leaq	4095(,%rax,4), %r13
	shrq	$12, %r13
	addl	$64, %r13d
	movl	$0, %ebx
	leaq	304+wa(%rip), %r14
.L171:
	addl	$1, %ebx
	cmpl	%r13d, %ebx
	sete	%dil
	movzbl	%dil, %edi
	movq	%r14, %rsi
	call	wa_sys_unit
	cmpl	%r13d, %ebx
	jb	.L171
	leaq	304+wa(%rip), %rsi
	movl	$1, %edi
	call	wa_sys_unit
	addq	$1, 312+wa(%rip)
	addq	$1, 328+wa(%rip)
	testl	%r12d, %r12d
	je	.L172
	movq	%rbp, %rdx
	movl	%r12d, %r12d
	leaq	0(%rbp,%r12,4), %rcx
.L173:
	movslq	(%rdx), %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	movb	$0, (%rax)
	addl	$1, 16(%rax)
	addl	$1, 88+wa(%rip)
	addq	$4, %rdx
	cmpq	%rdx, %rcx
	jne	.L173
.L172:
	movq	%rbp, %rdi
	call	free@PLT
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE90:
	.size	wa_checkpoint, .-wa_checkpoint
	.type	wa_watermarks, @function
wa_watermarks:
.LFB93:
	.cfi_startproc
	cmpl	$0, 168+wa(%rip)
	je	.L190
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	movl	172+wa(%rip), %eax
	movq	208+wa(%rip), %rcx
	movq	%rax, %rdx
	subq	%rcx, %rdx
	cmpq	%rax, %rcx
	movl	$0, %eax
	cmovnb	%rax, %rdx
	movl	176+wa(%rip), %eax
	mulq	%rdx
	movl	180+wa(%rip), %ecx
	shrdq	%rdx, %rax
	shrq	%cl, %rdx
	testb	$64, %cl
	je	.L191
	movq	%rdx, %rax
	xorl	%edx, %edx
.L191:
	movq	%rax, %rdi
	movl	$65535, %eax
	cmpq	%rax, %rdi
	cmova	%rax, %rdi
	movl	184+wa(%rip), %ebx
	movl	%ebx, %edx
	shrl	$16, %edx
	andl	$15, %edx
	movl	%ebx, %r10d
	shrl	$28, %r10d
	movl	188+wa(%rip), %r11d
	movl	%r11d, %r9d
	shrl	$16, %r9d
	movl	192+wa(%rip), %eax
	movl	%ebx, %r8d
	shrl	$24, %r8d
	andl	$15, %r8d
	movl	$2, %ecx
	cmpl	%ecx, %r8d
	cmovb	%ecx, %r8d
	movl	204+wa(%rip), %esi
	movl	196+wa(%rip), %ecx
	leal	1(%r10,%rcx), %ecx
	movl	%eax, %ebp
	shrl	$16, %ebp
	andl	$31, %ebp
	addl	%ebp, %ecx
	addl	%r8d, %ecx
	movl	%esi, %ebp
	andl	$8191, %ebp
	cmpl	%ebp, %ecx
	cmovb	%ebp, %ecx
	movl	%ebx, %ebp
	shrl	$20, %ebp
	andl	$15, %ebp
	movl	$1, %r12d
	cmove	%r12d, %ebp
	addl	%ebp, %ecx
	shrl	$16, %esi
	andl	$8191, %esi
	cmpl	%esi, %ecx
	cmovb	%esi, %ecx
	movzwl	%r11w, %r11d
	imulq	%rdi, %r11
	shrq	$16, %r11
	movzbl	%bl, %esi
	addl	%r11d, %esi
	movl	$1, %r11d
	cmove	%r11d, %esi
	movzbl	%bh, %ebx
	cmpl	%ebx, %esi
	cmova	%ebx, %esi
	andl	$8191, %eax
	imulq	%rdi, %rax
	shrq	$16, %rax
	leal	2(%r10,%r8,2), %r8d
	movl	%eax, %edi
	subl	%r8d, %edi
	shrl	%edi
	cmpl	%eax, %r8d
	movl	$0, %eax
	cmovnb	%eax, %edi
	movl	200+wa(%rip), %r8d
	addl	%ecx, %esi
	movl	%r8d, %eax
	andl	$8191, %eax
	cmpl	%eax, %esi
	cmovb	%eax, %esi
	movl	$65535, %eax
	subl	216+wa(%rip), %eax
	movl	%r9d, %r9d
	imulq	%rax, %r9
	shrq	$16, %r9
	testl	%edx, %edx
	movl	$1, %eax
	cmovne	%edx, %eax
	addl	%r9d, %eax
	addl	%esi, %eax
	movl	%r8d, %edx
	shrl	$16, %edx
	andl	$8191, %edx
	cmpl	%edx, %eax
	cmovb	%edx, %eax
	addl	$2, %ecx
	cmpl	%edi, %ecx
	cmovb	%edi, %ecx
	cmpl	%ecx, %eax
	cmova	%ecx, %eax
	movl	%eax, 224+wa(%rip)
	subl	$1, %eax
	cmpl	%esi, %eax
	cmova	%esi, %eax
	movl	%eax, 220+wa(%rip)
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L190:
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	movl	20+wa(%rip), %eax
	movl	%eax, 220+wa(%rip)
	movl	24+wa(%rip), %eax
	movl	%eax, 224+wa(%rip)
	ret
	.cfi_endproc
.LFE93:
	.size	wa_watermarks, .-wa_watermarks
	.globl	ref_message
	.type	ref_message, @function
ref_message:
.LFB30:
	.cfi_startproc
	leaq	g_msg(%rip), %rax
	ret
	.cfi_endproc
.LFE30:
	.size	ref_message, .-ref_message
	.globl	ref_reset
	.type	ref_reset, @function
ref_reset:
.LFB31:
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
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %r12d
	movq	g_sent(%rip), %rdi
	call	free@PLT
	movq	g_acked(%rip), %rdi
	call	free@PLT
	movq	g_pending(%rip), %rdi
	call	free@PLT
	movq	g_uncorrectable(%rip), %rdi
	call	free@PLT
	movq	g_programmed_order(%rip), %rdi
	call	free@PLT
	movq	g_journaled_order(%rip), %rdi
	call	free@PLT
	leaq	56+g_cmd(%rip), %rbx
	leaq	5767168(%rbx), %rbp
.L194:
	movq	(%rbx), %rdi
	call	free@PLT
	addq	$88, %rbx
	cmpq	%rbx, %rbp
	jne	.L194
	movl	$5767168, %edx
	movl	$0, %esi
	leaq	g_cmd(%rip), %rdi
	call	memset@PLT
	movl	%r12d, g_lba_count(%rip)
	testl	%r12d, %r12d
	movl	$1, %r13d
	cmovne	%r12d, %r13d
	movl	%r13d, %r13d
	movl	$24, %esi
	movq	%r13, %rdi
	call	calloc@PLT
	movq	%rax, g_sent(%rip)
	movl	$24, %esi
	movq	%r13, %rdi
	call	calloc@PLT
	movq	%rax, g_acked(%rip)
	movl	$4, %esi
	movq	%r13, %rdi
	call	calloc@PLT
	movq	%rax, g_pending(%rip)
	movl	$1, %esi
	movq	%r13, %rdi
	call	calloc@PLT
	movq	%rax, g_uncorrectable(%rip)
	movl	$8, %esi
	movq	%r13, %rdi
	call	calloc@PLT
	movq	%rax, g_programmed_order(%rip)
	movl	$8, %esi
	movq	%r13, %rdi
	call	calloc@PLT
	movq	%rax, g_journaled_order(%rip)
	movq	$0, g_unjournaled_n(%rip)
	movq	$0, g_order(%rip)
	movl	$0, g_trims(%rip)
	leaq	g_copies(%rip), %rdi
	call	hmap_clear
	leaq	g_unprogrammed(%rip), %rdi
	call	hmap_clear
	leaq	g_readback(%rip), %rdi
	call	hmap_clear
	leaq	g_write_order(%rip), %rdi
	call	hmap_clear
	movl	g_hist_lbas(%rip), %eax
	testl	%eax, %eax
	je	.L195
	movl	%eax, %ebp
	salq	$4, %rbp
	movl	$0, %ebx
.L196:
	movq	g_hist(%rip), %rax
	movq	(%rax,%rbx), %rdi
	call	free@PLT
	addq	$16, %rbx
	cmpq	%rbp, %rbx
	jne	.L196
.L195:
	movq	g_hist(%rip), %rdi
	call	free@PLT
	movq	g_checked(%rip), %rdi
	call	free@PLT
	movl	%r12d, g_hist_lbas(%rip)
	movl	$16, %esi
	movq	%r13, %rdi
	call	calloc@PLT
	movq	%rax, g_hist(%rip)
	movl	$1, %esi
	movq	%r13, %rdi
	call	calloc@PLT
	movq	%rax, g_checked(%rip)
	testl	%r12d, %r12d
	je	.L197
	movl	$0, %ebx
.L198:
	movl	$0, %edx
	movl	$0, %esi
	movl	%ebx, %edi
	call	hist_set_base
	addl	$1, %ebx
	cmpl	%ebx, %r12d
	jne	.L198
.L197:
	movq	$0, g_events(%rip)
	movq	$0, g_flush_arrival(%rip)
	movb	$0, g_cut(%rip)
	movl	$0, g_checked_count(%rip)
	movl	$0, g_cut_choices(%rip)
	movl	$0, g_cuts(%rip)
	movb	$0, g_msg(%rip)
	addq	$8, %rsp
	.cfi_def_cfa_offset 40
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
.LFE31:
	.size	ref_reset, .-ref_reset
	.globl	ref_lba_count
	.type	ref_lba_count, @function
ref_lba_count:
.LFB32:
	.cfi_startproc
	movl	g_lba_count(%rip), %eax
	ret
	.cfi_endproc
.LFE32:
	.size	ref_lba_count, .-ref_lba_count
	.globl	ref_tag_programmed
	.type	ref_tag_programmed, @function
ref_tag_programmed:
.LFB39:
	.cfi_startproc
	call	tag_ever_programmed
	ret
	.cfi_endproc
.LFE39:
	.size	ref_tag_programmed, .-ref_tag_programmed
	.section	.rodata.str1.8
	.align 8
.LC5:
	.string	"completion for command %u that is not outstanding"
	.align 8
.LC6:
	.string	"after power loss LBA 0x%x reads UNMAPPED, rebuild may return only: %s"
	.align 8
.LC7:
	.string	"after power loss LBA 0x%x reads UNCORRECTABLE with no failure injected, rebuild may return only: %s"
	.align 8
.LC8:
	.string	"after power loss the read of LBA 0x%x completed with status %d"
	.align 8
.LC9:
	.string	"read of LBA 0x%x beyond LBA_COUNT completed with status %d, expected INVALID"
	.align 8
.LC10:
	.string	"read of LBA 0x%x completed INVALID"
	.align 8
.LC11:
	.string	"read of LBA 0x%x completed UNCORRECTABLE with no failure injected"
	.align 8
.LC12:
	.string	"read of LBA 0x%x completed with unknown status %d"
	.align 8
.LC13:
	.string	"read of LBA 0x%x returned UNMAPPED, expected tag 0x%016llx"
	.align 8
.LC14:
	.string	"write of LBA 0x%x beyond LBA_COUNT completed with status %d, expected INVALID"
	.align 8
.LC15:
	.string	"write of LBA 0x%x completed with status %d"
	.align 8
.LC16:
	.string	"FUA write of LBA 0x%x (tag 0x%016llx) completed before its unit was programmed"
	.section	.rodata.str1.1
.LC17:
	.string	"FUA write"
	.section	.rodata.str1.8
	.align 8
.LC18:
	.string	"trim 0x%x+%u outside the LBA range completed with status %d"
	.align 8
.LC19:
	.string	"trim 0x%x+%u completed with status %d"
	.align 8
.LC20:
	.string	"flush completed with status %d"
	.section	.rodata.str1.1
.LC21:
	.string	"flush"
	.text
	.globl	ref_cmd_done
	.type	ref_cmd_done, @function
ref_cmd_done:
.LFB41:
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
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movl	%edi, 12(%rsp)
	movl	%esi, %ebp
	call	cmd_of
	testq	%rax, %rax
	je	.L273
	movq	%rax, %rbx
	movl	8(%rax), %r14d
	movl	g_lba_count(%rip), %r15d
	movq	g_events(%rip), %rax
	leaq	1(%rax), %r12
	movq	%r12, g_events(%rip)
	cmpb	$0, 80(%rbx)
	jne	.L274
	movzbl	5(%rbx), %eax
	cmpl	%r15d, %r14d
	setb	19(%rsp)
	movzbl	19(%rsp), %ecx
	cmpb	$1, %al
	jne	.L215
	testb	%cl, %cl
	jne	.L275
.L215:
	cmpb	$2, %al
	je	.L276
	testl	%ebp, %ebp
	jne	.L229
	cmpb	$3, %al
	je	.L277
.L229:
	movzbl	5(%rbx), %eax
	cmpb	$1, %al
	je	.L232
	ja	.L278
.L218:
	cmpl	%r15d, %r14d
	jb	.L236
	cmpl	$4, %ebp
	jne	.L279
.L236:
	cmpl	$4, %ebp
	jne	.L238
	cmpb	$0, 19(%rsp)
	jne	.L280
.L238:
	cmpl	$3, %ebp
	je	.L281
	cmpl	$4, %ebp
	jg	.L282
	cmpl	$1, %ebp
	jne	.L243
	movl	$0, %r12d
	cmpb	$0, 48(%rbx)
	je	.L241
	movq	32(%rbx), %rdx
	movl	8(%rbx), %esi
	leaq	.LC13(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	jmp	.L237
.L273:
	movl	12(%rsp), %esi
	leaq	.LC5(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	jmp	.L205
.L274:
	cmpl	$2, %ebp
	je	.L260
	jg	.L209
	movl	%ebp, %r12d
	testl	%ebp, %ebp
	je	.L205
	cmpl	$1, %ebp
	jne	.L211
	movb	$0, 4(%rbx)
	movl	$0, %edx
	movl	$0, %esi
	movl	%r14d, %edi
	call	cut_allowed
	testl	%eax, %eax
	je	.L283
	movl	$0, %edx
	movl	$0, %esi
	movl	%r14d, %edi
	call	cut_adopt
	movl	$0, %r12d
	jmp	.L205
.L209:
	cmpl	$3, %ebp
	jne	.L211
	movb	$0, 4(%rbx)
	movl	%r14d, %eax
	movq	g_uncorrectable(%rip), %rdx
	cmpb	$0, (%rdx,%rax)
	je	.L284
	movq	$-2, %rdx
	movl	$1, %esi
	movl	%r14d, %edi
	call	cut_adopt
	movl	$0, %r12d
	jmp	.L205
.L283:
	movl	%r14d, %edi
	call	cut_versions
	movq	%rax, %rdx
	movl	%r14d, %esi
	leaq	.LC6(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	movl	$0, %edx
	movl	$0, %esi
	movl	%r14d, %edi
	call	cut_adopt
	jmp	.L205
.L284:
	movl	%r14d, %edi
	call	cut_versions
	movq	%rax, %rdx
	movl	%r14d, %esi
	leaq	.LC7(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	movq	$-2, %rdx
	movl	$1, %esi
	movl	%r14d, %edi
	call	cut_adopt
	jmp	.L205
.L211:
	movb	$0, 4(%rbx)
	movl	%ebp, %edx
	movl	%r14d, %esi
	leaq	.LC8(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	jmp	.L205
.L275:
	movq	24(%rbx), %r13
	movq	%r13, %rsi
	movl	%r14d, %edi
	call	hist_find
	testl	%ebp, %ebp
	jne	.L285
	testq	%rax, %rax
	je	.L246
	movq	%r12, 16(%rax)
	movzbl	5(%rbx), %eax
	cmpb	$1, %al
	je	.L246
	jbe	.L218
	cmpb	$2, %al
	je	.L219
	cmpb	$3, %al
	jne	.L221
.L223:
	leaq	.LC21(%rip), %rsi
	movq	%rbx, %rdi
	call	check_durable
	movl	%eax, %r12d
	jmp	.L237
.L285:
	movq	%r13, %rsi
	movl	%r14d, %edi
	call	hist_drop
	movzbl	5(%rbx), %eax
	cmpb	$1, %al
	je	.L217
	jbe	.L218
	cmpb	$2, %al
	je	.L219
	cmpb	$3, %al
	je	.L220
.L221:
	movl	$0, %r12d
	jmp	.L241
.L276:
	movl	12(%rbx), %eax
	movl	%eax, 20(%rsp)
	movl	%eax, %esi
	movl	%r14d, %edi
	call	trim_in_range
	testl	%eax, %eax
	je	.L219
	movl	%r14d, %r13d
	movl	20(%rsp), %eax
	addq	%r13, %rax
	cmpq	%rax, %r13
	jb	.L228
	movl	g_trims(%rip), %esi
	testl	%esi, %esi
	jne	.L234
	movl	12(%rbx), %r13d
	movl	8(%rbx), %r12d
.L253:
	testl	%ebp, %ebp
	jne	.L286
	movl	%r12d, %edx
	movl	%r13d, %r13d
	addq	%rdx, %r13
	cmpq	%r13, %rdx
	jnb	.L255
	leaq	(%rdx,%rdx,2), %rax
	movq	g_acked(%rip), %rcx
	leaq	(%rcx,%rax,8), %rax
	jmp	.L257
.L287:
	movq	24(%rsp), %rsi
	movl	%r13d, %edi
	call	hist_drop
.L227:
	addq	$1, %r13
	movl	8(%rbx), %eax
	movl	12(%rbx), %edx
	addq	%rdx, %rax
	cmpq	%rax, %r13
	jnb	.L229
.L228:
	movq	24(%rbx), %rax
	movq	%rax, 24(%rsp)
	movl	%r13d, %edi
	movl	%r13d, 20(%rsp)
	movq	%rax, %rsi
	call	hist_find
	testl	%ebp, %ebp
	jne	.L287
	testq	%rax, %rax
	je	.L227
	movq	%r12, 16(%rax)
	jmp	.L227
.L277:
	movq	72(%rbx), %rax
	cmpq	%rax, g_flush_arrival(%rip)
	jnb	.L223
	movq	%rax, g_flush_arrival(%rip)
	testl	%r15d, %r15d
	je	.L223
	movl	$0, %r12d
.L231:
	movl	%r12d, %edi
	call	hist_prune
	addl	$1, %r12d
	cmpl	%r12d, %r15d
	jne	.L231
	jmp	.L229
.L278:
	cmpb	$2, %al
	je	.L219
	cmpb	$3, %al
	jne	.L221
	testl	%ebp, %ebp
	je	.L223
.L220:
	movl	%ebp, %esi
	leaq	.LC20(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
.L237:
	testl	%r12d, %r12d
	je	.L258
.L241:
	movq	56(%rbx), %rdi
	call	free@PLT
	movq	$0, 56(%rbx)
	movb	$0, 4(%rbx)
.L205:
	movl	%r12d, %eax
	addq	$40, %rsp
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
.L219:
	.cfi_restore_state
	movl	g_trims(%rip), %esi
	testl	%esi, %esi
	je	.L235
.L234:
	movl	%esi, %ecx
	movl	$0, %eax
	leaq	g_trim_id(%rip), %rdx
.L252:
	movl	12(%rsp), %edi
	cmpl	(%rdx,%rax,4), %edi
	je	.L288
	addq	$1, %rax
	cmpq	%rcx, %rax
	jne	.L252
	jmp	.L235
.L279:
	movl	8(%rbx), %esi
	movl	%ebp, %edx
	leaq	.LC9(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	jmp	.L237
.L280:
	movl	8(%rbx), %esi
	leaq	.LC10(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	jmp	.L237
.L281:
	movl	8(%rbx), %esi
	cmpl	%r15d, %esi
	jnb	.L240
	movl	%esi, %eax
	movq	g_uncorrectable(%rip), %rdx
	cmpb	$0, (%rdx,%rax)
	jne	.L262
.L240:
	leaq	.LC11(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	jmp	.L237
.L282:
	movl	8(%rbx), %esi
	movl	%ebp, %edx
	leaq	.LC12(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	jmp	.L237
.L232:
	cmpl	%r15d, %r14d
	jb	.L244
	cmpl	$4, %ebp
	je	.L245
	movl	8(%rbx), %esi
	movl	%ebp, %edx
	leaq	.LC14(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	jmp	.L237
.L244:
	testl	%ebp, %ebp
	je	.L246
.L217:
	movl	8(%rbx), %esi
	movl	%ebp, %edx
	leaq	.LC15(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	jmp	.L237
.L246:
	movl	8(%rbx), %edx
	movq	g_pending(%rip), %rax
	subl	$1, (%rax,%rdx,4)
	movq	g_acked(%rip), %rdx
	movl	8(%rbx), %eax
	leaq	(%rax,%rax,2), %rax
	leaq	(%rdx,%rax,8), %rax
	movq	24(%rbx), %rsi
	cmpq	%rsi, 8(%rax)
	jnb	.L247
	movq	16(%rbx), %rcx
	movq	%rcx, (%rax)
	movl	8(%rbx), %eax
	leaq	(%rax,%rax,2), %rax
	movb	$1, 16(%rdx,%rax,8)
	movq	24(%rbx), %rcx
	movl	8(%rbx), %eax
	leaq	(%rax,%rax,2), %rax
	movq	%rcx, 8(%rdx,%rax,8)
.L247:
	movq	16(%rbx), %r12
	movq	%r12, %rdi
	call	tag_ever_programmed
	testl	%eax, %eax
	je	.L289
.L248:
	cmpb	$0, 6(%rbx)
	jne	.L290
	movl	$0, %r12d
	cmpb	$0, 5(%rbx)
	je	.L205
	movl	$0, %r12d
	jmp	.L241
.L289:
	movl	8(%rbx), %edx
	movq	%r12, %rsi
	leaq	g_unprogrammed(%rip), %rdi
	call	hmap_put
	jmp	.L248
.L290:
	movq	16(%rbx), %r12
	movq	%r12, %rdi
	call	tag_ever_programmed
	testl	%eax, %eax
	jne	.L250
	movl	8(%rbx), %esi
	movq	%r12, %rdx
	leaq	.LC16(%rip), %rdi
	call	fail
	movl	%eax, %r12d
	jmp	.L237
.L250:
	leaq	.LC17(%rip), %rsi
	movq	%rbx, %rdi
	call	check_durable
	movl	%eax, %r12d
	jmp	.L237
.L288:
	subl	$1, %esi
	movl	%esi, g_trims(%rip)
	leaq	g_trim_id(%rip), %rdx
	movl	%esi, %esi
	movl	(%rdx,%rsi,4), %ecx
	movl	%eax, %eax
	movl	%ecx, (%rdx,%rax,4)
.L235:
	movl	12(%rbx), %r13d
	movl	8(%rbx), %r12d
	movl	%r13d, %esi
	movl	%r12d, %edi
	call	trim_in_range
	testl	%eax, %eax
	jne	.L253
	cmpl	$4, %ebp
	jne	.L291
.L245:
	movl	$0, %r12d
	jmp	.L241
.L291:
	movl	%ebp, %ecx
	movl	%r13d, %edx
	movl	%r12d, %esi
	leaq	.LC18(%rip), %rdi
	call	fail
	movl	%eax, %r12d
	jmp	.L237
.L286:
	movl	%ebp, %ecx
	movl	%r13d, %edx
	movl	%r12d, %esi
	leaq	.LC19(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r12d
	jmp	.L237
.L256:
	addq	$1, %rdx
	addq	$24, %rax
	movl	8(%rbx), %ecx
	movl	12(%rbx), %esi
	addq	%rsi, %rcx
	cmpq	%rcx, %rdx
	jnb	.L258
.L257:
	movq	24(%rbx), %rcx
	cmpq	%rcx, 8(%rax)
	jnb	.L256
	movb	$0, 16(%rax)
	movq	$0, (%rax)
	movq	24(%rbx), %rcx
	movq	%rcx, 8(%rax)
	jmp	.L256
.L258:
	cmpb	$0, 5(%rbx)
	jne	.L264
.L243:
	andl	$-3, %ebp
	movl	%ebp, %r12d
	je	.L205
	movl	$0, %r12d
	jmp	.L241
.L262:
	movl	$0, %r12d
	jmp	.L241
.L264:
	movl	$0, %r12d
	jmp	.L241
.L260:
	movl	$0, %r12d
	jmp	.L205
.L255:
	movl	%ebp, %r12d
	cmpb	$0, 5(%rbx)
	je	.L205
	movl	%ebp, %r12d
	jmp	.L241
	.cfi_endproc
.LFE41:
	.size	ref_cmd_done, .-ref_cmd_done
	.globl	ref_read_expect
	.type	ref_read_expect, @function
ref_read_expect:
.LFB42:
	.cfi_startproc
	call	cmd_of
	movl	$0, %edx
	testq	%rax, %rax
	je	.L292
	movq	32(%rax), %rdx
.L292:
	movq	%rdx, %rax
	ret
	.cfi_endproc
.LFE42:
	.size	ref_read_expect, .-ref_read_expect
	.globl	ref_read_expect_mapped
	.type	ref_read_expect_mapped, @function
ref_read_expect_mapped:
.LFB43:
	.cfi_startproc
	call	cmd_of
	movl	$0, %edx
	testq	%rax, %rax
	je	.L295
	movzbl	48(%rax), %edx
.L295:
	movl	%edx, %eax
	ret
	.cfi_endproc
.LFE43:
	.size	ref_read_expect_mapped, .-ref_read_expect_mapped
	.section	.rodata.str1.8
	.align 8
.LC22:
	.string	"read data for command %u that is not an open read"
	.align 8
.LC23:
	.string	"after power loss LBA 0x%x reads tag 0x%016llx, rebuild may return only: %s"
	.align 8
.LC24:
	.string	"read of LBA 0x%x returned tag 0x%016llx, expected UNMAPPED"
	.align 8
.LC25:
	.string	"read of LBA 0x%x returned tag 0x%016llx, expected 0x%016llx"
	.text
	.globl	ref_read_data
	.type	ref_read_data, @function
ref_read_data:
.LFB44:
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
	movl	%edi, %ebx
	movq	%rsi, %rbp
	call	cmd_of
	testq	%rax, %rax
	je	.L299
	cmpb	$0, 5(%rax)
	jne	.L299
	movb	$0, 4(%rax)
	cmpb	$0, 80(%rax)
	jne	.L307
	cmpb	$0, 48(%rax)
	je	.L308
	movq	32(%rax), %rcx
	movl	$0, %ebx
	cmpq	%rbp, %rcx
	je	.L298
	movl	8(%rax), %esi
	movq	%rbp, %rdx
	leaq	.LC25(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %ebx
	jmp	.L298
.L299:
	movl	%ebx, %esi
	leaq	.LC22(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %ebx
.L298:
	movl	%ebx, %eax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L307:
	.cfi_restore_state
	movl	8(%rax), %r12d
	movq	%rbp, %rdx
	movl	$1, %esi
	movl	%r12d, %edi
	call	cut_allowed
	testl	%eax, %eax
	je	.L309
	movq	%rbp, %rdx
	movl	$1, %esi
	movl	%r12d, %edi
	call	cut_adopt
	movl	$0, %ebx
	jmp	.L298
.L309:
	movl	%r12d, %edi
	call	cut_versions
	movq	%rax, %rcx
	movq	%rbp, %rdx
	movl	%r12d, %esi
	leaq	.LC23(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %ebx
	movq	%rbp, %rdx
	movl	$1, %esi
	movl	%r12d, %edi
	call	cut_adopt
	jmp	.L298
.L308:
	movl	8(%rax), %esi
	movq	%rbp, %rdx
	leaq	.LC24(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %ebx
	jmp	.L298
	.cfi_endproc
.LFE44:
	.size	ref_read_data, .-ref_read_data
	.section	.rodata.str1.8
	.align 8
.LC26:
	.string	"buffer of write tag 0x%016llx released before its unit was programmed, and LBA 0x%x was not written or trimmed since"
	.text
	.globl	ref_buf_release
	.type	ref_buf_release, @function
ref_buf_release:
.LFB45:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rdi, %rbx
	call	tag_ever_programmed
	testl	%eax, %eax
	jne	.L313
	movq	%rbx, %rdx
	shrq	$32, %rdx
	movl	%edx, %ecx
	cmpl	g_lba_count(%rip), %edx
	jnb	.L312
	leaq	(%rdx,%rdx,2), %rsi
	movq	g_sent(%rip), %rdx
	leaq	(%rdx,%rsi,8), %rdx
	cmpb	$0, 16(%rdx)
	je	.L310
	cmpq	%rbx, (%rdx)
	jne	.L310
.L312:
	movl	%ecx, %edx
	movq	%rbx, %rsi
	leaq	.LC26(%rip), %rdi
	movl	$0, %eax
	call	fail
.L310:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L313:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L310
	.cfi_endproc
.LFE45:
	.size	ref_buf_release, .-ref_buf_release
	.globl	ref_trim_journaled
	.type	ref_trim_journaled, @function
ref_trim_journaled:
.LFB46:
	.cfi_startproc
	movq	g_unjournaled_n(%rip), %r11
	testq	%r11, %r11
	je	.L327
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	g_unjournaled(%rip), %rbx
	movq	%rbx, %rax
	movl	$0, %ecx
	jmp	.L319
.L324:
	addq	$1, %rcx
	addq	$16, %rax
	cmpq	%r11, %rcx
	je	.L315
.L319:
	movq	%rax, %r10
	cmpl	%esi, 4(%rax)
	jne	.L324
	cmpl	%edi, (%rax)
	jne	.L324
	movl	%edi, %edi
	movl	%esi, %eax
	addq	%rdi, %rax
	cmpq	%rax, %rdi
	jnb	.L320
	movq	8(%r10), %r8
	movl	g_lba_count(%rip), %r9d
	movq	g_journaled_order(%rip), %rdx
	jmp	.L321
.L322:
	addq	$1, %rdi
	cmpq	%rax, %rdi
	je	.L320
.L321:
	cmpq	%r9, %rdi
	jnb	.L320
	cmpq	%r8, (%rdx,%rdi,8)
	jnb	.L322
	movq	%r8, (%rdx,%rdi,8)
	jmp	.L322
.L320:
	leaq	-1(%r11), %rbp
	movq	%rbp, %rdx
	subq	%rcx, %rdx
	salq	$4, %rdx
	addq	$1, %rcx
	salq	$4, %rcx
	leaq	(%rbx,%rcx), %rsi
	movq	%r10, %rdi
	call	memmove@PLT
	movq	%rbp, g_unjournaled_n(%rip)
.L315:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L327:
	.cfi_restore 3
	.cfi_restore 6
	ret
	.cfi_endproc
.LFE46:
	.size	ref_trim_journaled, .-ref_trim_journaled
	.globl	ref_uncorrectable
	.type	ref_uncorrectable, @function
ref_uncorrectable:
.LFB47:
	.cfi_startproc
	cmpl	g_lba_count(%rip), %edi
	jnb	.L330
	movl	%edi, %edi
	movq	g_uncorrectable(%rip), %rax
	movb	$1, (%rax,%rdi)
.L330:
	ret
	.cfi_endproc
.LFE47:
	.size	ref_uncorrectable, .-ref_uncorrectable
	.globl	ref_unit_programmed
	.type	ref_unit_programmed, @function
ref_unit_programmed:
.LFB48:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$24, %rsp
	.cfi_def_cfa_offset 48
	movq	%rdi, %rbx
	movq	$0, 8(%rsp)
	movq	$0, (%rsp)
	cmpl	g_lba_count(%rip), %esi
	jb	.L340
.L333:
	leaq	8(%rsp), %rdx
	movq	%rbx, %rsi
	leaq	g_copies(%rip), %rbp
	movq	%rbp, %rdi
	call	hmap_get
	movl	8(%rsp), %edx
	addq	$1, %rdx
	btsq	$32, %rdx
	movq	%rbx, %rsi
	movq	%rbp, %rdi
	call	hmap_put
	cmpq	$0, 24+g_unprogrammed(%rip)
	jne	.L341
.L332:
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L340:
	.cfi_restore_state
	movl	%esi, %ebp
	movq	%rsp, %rdx
	movq	%rdi, %rsi
	leaq	g_write_order(%rip), %rdi
	call	hmap_get
	testl	%eax, %eax
	je	.L333
	movl	%ebp, %ebp
	movq	g_programmed_order(%rip), %rax
	leaq	(%rax,%rbp,8), %rax
	movq	(%rsp), %rdx
	cmpq	%rdx, (%rax)
	jnb	.L333
	movq	%rdx, (%rax)
	jmp	.L333
.L341:
	movq	%rbx, %rsi
	leaq	g_unprogrammed(%rip), %rdi
	call	hmap_slot
	movq	%rax, %rsi
	addq	16+g_unprogrammed(%rip), %rax
	cmpb	$0, (%rax)
	je	.L332
	movb	$0, (%rax)
	subq	$1, 32+g_unprogrammed(%rip)
	movq	24+g_unprogrammed(%rip), %rax
	leaq	-1(%rax), %rcx
	leaq	1(%rsi), %rdx
	andq	%rcx, %rdx
	movq	16+g_unprogrammed(%rip), %rax
	movabsq	$-49064778989728563, %r11
	movabsq	$-4265267296055464877, %r10
	cmpb	$0, (%rax,%rdx)
	jne	.L335
	jmp	.L332
.L338:
	addq	$1, %rdx
	movq	24+g_unprogrammed(%rip), %rax
	leaq	-1(%rax), %rcx
	andq	%rcx, %rdx
	movq	16+g_unprogrammed(%rip), %rax
	cmpb	$0, (%rax,%rdx)
	je	.L332
.L335:
	movq	g_unprogrammed(%rip), %r8
	leaq	0(,%rdx,8), %r9
	movq	(%r8,%rdx,8), %rdi
	movq	%rdi, %rax
	shrq	$33, %rax
	xorq	%rdi, %rax
	imulq	%r11, %rax
	movq	%rax, %rbx
	shrq	$33, %rbx
	xorq	%rbx, %rax
	imulq	%r10, %rax
	movq	%rax, %rbx
	shrq	$33, %rbx
	xorq	%rbx, %rax
	andq	%rcx, %rax
	cmpq	%rsi, %rdx
	jb	.L336
	cmpq	%rax, %rsi
	setnb	%cl
	cmpq	%rax, %rdx
	setb	%al
	orl	%ecx, %eax
	movzbl	%al, %eax
.L337:
	testl	%eax, %eax
	je	.L338
	movq	%rdi, (%r8,%rsi,8)
	movq	8+g_unprogrammed(%rip), %rax
	movq	(%rax,%r9), %rcx
	movq	%rcx, (%rax,%rsi,8)
	movq	16+g_unprogrammed(%rip), %rax
	movb	$1, (%rax,%rsi)
	movq	16+g_unprogrammed(%rip), %rax
	movb	$0, (%rax,%rdx)
	movq	%rdx, %rsi
	jmp	.L338
.L336:
	cmpq	%rax, %rsi
	setnb	%cl
	cmpq	%rax, %rdx
	setb	%al
	movzbl	%al, %eax
	andl	%ecx, %eax
	jmp	.L337
	.cfi_endproc
.LFE48:
	.size	ref_unit_programmed, .-ref_unit_programmed
	.section	.rodata.str1.8
	.align 8
.LC27:
	.string	"erase of PPA 0x%08x destroys the only copy of LBA 0x%x (tag 0x%016llx), which is mapped"
	.text
	.globl	ref_unit_erased
	.type	ref_unit_erased, @function
ref_unit_erased:
.LFB49:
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
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movl	%edx, %r13d
	movq	$0, 24(%rsp)
	leaq	24(%rsp), %rdx
	movq	%rdi, %rsi
	leaq	g_copies(%rip), %rdi
	call	hmap_get
	movq	24(%rsp), %r12
	cmpl	g_lba_count(%rip), %ebp
	jnb	.L349
	movl	$0, %r15d
	cmpl	$1, %r12d
	ja	.L344
	movl	%ebp, %r14d
	leaq	(%r14,%r14,2), %rax
	salq	$3, %rax
	movq	%rax, %rdx
	addq	g_acked(%rip), %rdx
	cmpb	$0, 16(%rdx)
	je	.L343
	cmpq	%rbx, (%rdx)
	jne	.L343
	movq	g_pending(%rip), %rcx
	cmpl	$0, (%rcx,%r14,4)
	jne	.L343
	movq	g_sent(%rip), %rcx
	movq	8(%rdx), %rsi
	cmpq	%rsi, 8(%rcx,%rax)
	jne	.L343
	movl	g_trims(%rip), %eax
	testl	%eax, %eax
	je	.L345
	leaq	g_trim_id(%rip), %r15
	movl	%eax, %eax
	leaq	(%r15,%rax,4), %rax
	movq	%rax, 8(%rsp)
	jmp	.L347
.L346:
	addq	$4, %r15
	movq	8(%rsp), %rax
	cmpq	%rax, %r15
	je	.L345
.L347:
	movl	(%r15), %edi
	call	cmd_of
	testq	%rax, %rax
	je	.L346
	movl	8(%rax), %edx
	cmpl	%edx, %ebp
	jb	.L346
	movl	12(%rax), %eax
	movl	%edx, %edx
	addq	%rdx, %rax
	cmpq	%rax, %r14
	jnb	.L346
	movl	$0, %r15d
	jmp	.L343
.L345:
	movq	%rbx, %rcx
	movl	%ebp, %edx
	movl	%r13d, %esi
	leaq	.LC27(%rip), %rdi
	movl	$0, %eax
	call	fail
	movl	%eax, %r15d
	jmp	.L343
.L349:
	movl	$0, %r15d
.L343:
	testl	%r12d, %r12d
	je	.L342
.L344:
	movabsq	$-4294967296, %rdx
	andq	%r12, %rdx
	leal	-1(%r12), %eax
	orq	%rax, %rdx
	movq	%rbx, %rsi
	leaq	g_copies(%rip), %rdi
	call	hmap_put
.L342:
	movl	%r15d, %eax
	addq	$40, %rsp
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
.LFE49:
	.size	ref_unit_erased, .-ref_unit_erased
	.globl	ref_current_tag
	.type	ref_current_tag, @function
ref_current_tag:
.LFB50:
	.cfi_startproc
	cmpl	g_lba_count(%rip), %edi
	jnb	.L361
	movl	%edi, %edi
	leaq	(%rdi,%rdi,2), %rdx
	movq	g_sent(%rip), %rax
	leaq	(%rax,%rdx,8), %rax
	movzbl	16(%rax), %edx
	movl	%edx, (%rsi)
	movq	(%rax), %rax
	ret
.L361:
	movl	$0, (%rsi)
	movl	$0, %eax
	ret
	.cfi_endproc
.LFE50:
	.size	ref_current_tag, .-ref_current_tag
	.globl	ref_current_mapped
	.type	ref_current_mapped, @function
ref_current_mapped:
.LFB51:
	.cfi_startproc
	movl	$0, %eax
	cmpl	g_lba_count(%rip), %edi
	jnb	.L362
	movl	%edi, %edi
	leaq	(%rdi,%rdi,2), %rax
	salq	$3, %rax
	addq	g_sent(%rip), %rax
	movzbl	16(%rax), %eax
.L362:
	ret
	.cfi_endproc
.LFE51:
	.size	ref_current_mapped, .-ref_current_mapped
	.globl	ref_current_value
	.type	ref_current_value, @function
ref_current_value:
.LFB52:
	.cfi_startproc
	movl	$0, %eax
	cmpl	g_lba_count(%rip), %edi
	jnb	.L365
	movl	%edi, %edi
	leaq	(%rdi,%rdi,2), %rax
	salq	$3, %rax
	addq	g_sent(%rip), %rax
	movq	(%rax), %rax
.L365:
	ret
	.cfi_endproc
.LFE52:
	.size	ref_current_value, .-ref_current_value
	.globl	ref_pending
	.type	ref_pending, @function
ref_pending:
.LFB53:
	.cfi_startproc
	movl	$0, %eax
	cmpl	g_lba_count(%rip), %edi
	jnb	.L368
	movl	%edi, %edi
	movq	g_pending(%rip), %rax
	movl	(%rax,%rdi,4), %eax
.L368:
	ret
	.cfi_endproc
.LFE53:
	.size	ref_pending, .-ref_pending
	.globl	ref_readback_reset
	.type	ref_readback_reset, @function
ref_readback_reset:
.LFB54:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	leaq	g_readback(%rip), %rdi
	call	hmap_clear
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE54:
	.size	ref_readback_reset, .-ref_readback_reset
	.section	.rodata.str1.8
	.align 8
.LC28:
	.string	"LBAs 0x%x and 0x%x both read from PPA 0x%08x"
	.text
	.globl	ref_readback_ppa
	.type	ref_readback_ppa, @function
ref_readback_ppa:
.LFB55:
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
	subq	$16, %rsp
	.cfi_def_cfa_offset 48
	movl	%edi, %ebx
	movl	%esi, %ebp
	movl	%esi, %r12d
	leaq	8(%rsp), %rdx
	movq	%r12, %rsi
	leaq	g_readback(%rip), %rdi
	call	hmap_get
	testl	%eax, %eax
	je	.L374
	movq	8(%rsp), %rsi
	movl	%ebx, %eax
	addq	$1, %rax
	cmpq	%rsi, %rax
	jne	.L377
.L374:
	movl	%ebx, %edx
	addq	$1, %rdx
	movq	%r12, %rsi
	leaq	g_readback(%rip), %rdi
	call	hmap_put
	movl	$0, %eax
.L373:
	addq	$16, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 32
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L377:
	.cfi_restore_state
	subl	$1, %esi
	movl	%ebp, %ecx
	movl	%ebx, %edx
	leaq	.LC28(%rip), %rdi
	movl	$0, %eax
	call	fail
	jmp	.L373
	.cfi_endproc
.LFE55:
	.size	ref_readback_ppa, .-ref_readback_ppa
	.globl	ref_power_cut
	.type	ref_power_cut, @function
ref_power_cut:
.LFB65:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	addl	$1, g_cuts(%rip)
	leaq	56+g_cmd(%rip), %rbx
	leaq	5767168(%rbx), %rbp
	movl	g_cut_choices(%rip), %eax
	cmpb	$0, g_cut(%rip)
	jne	.L378
.L381:
	movq	(%rbx), %rdi
	call	free@PLT
	movq	$0, (%rbx)
	movb	$0, -52(%rbx)
	addq	$88, %rbx
	cmpq	%rbp, %rbx
	jne	.L381
	movl	$0, g_trims(%rip)
	movq	$0, g_unjournaled_n(%rip)
	leaq	g_unprogrammed(%rip), %rdi
	call	hmap_clear
	movl	$0, g_cut_choices(%rip)
	movl	g_lba_count(%rip), %ebp
	testl	%ebp, %ebp
	je	.L382
	movl	%ebp, %ebp
	movl	$0, %ebx
	jmp	.L384
.L383:
	movq	g_checked(%rip), %rax
	movb	$0, (%rax,%rbx)
	movq	g_pending(%rip), %rax
	movl	$1, (%rax,%rbx,4)
	addq	$1, %rbx
	cmpq	%rbx, %rbp
	je	.L382
.L384:
	movl	%ebx, %edi
	call	hist_prune
	movq	%rbx, %rax
	salq	$4, %rax
	addq	g_hist(%rip), %rax
	cmpl	$1, 8(%rax)
	jbe	.L383
	addl	$1, g_cut_choices(%rip)
	jmp	.L383
.L382:
	movl	$0, g_checked_count(%rip)
	movb	$1, g_cut(%rip)
	movl	g_cut_choices(%rip), %eax
.L378:
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE65:
	.size	ref_power_cut, .-ref_power_cut
	.globl	ref_cut_pending
	.type	ref_cut_pending, @function
ref_cut_pending:
.LFB66:
	.cfi_startproc
	movzbl	g_cut(%rip), %eax
	ret
	.cfi_endproc
.LFE66:
	.size	ref_cut_pending, .-ref_cut_pending
	.globl	ref_cut_versions
	.type	ref_cut_versions, @function
ref_cut_versions:
.LFB72:
	.cfi_startproc
	movl	$0, %eax
	cmpl	g_lba_count(%rip), %edi
	jnb	.L390
	movl	%edi, %edi
	salq	$4, %rdi
	addq	g_hist(%rip), %rdi
	movl	8(%rdi), %eax
.L390:
	ret
	.cfi_endproc
.LFE72:
	.size	ref_cut_versions, .-ref_cut_versions
	.globl	ref_cut_finish
	.type	ref_cut_finish, @function
ref_cut_finish:
.LFB73:
	.cfi_startproc
	movl	g_lba_count(%rip), %edx
	movl	%edx, %edi
	subl	g_checked_count(%rip), %edi
	cmpb	$0, g_cut(%rip)
	je	.L394
	testl	%edx, %edx
	je	.L394
	movq	g_checked(%rip), %rcx
	movq	g_pending(%rip), %rsi
	movl	%edx, %edx
	movl	$0, %eax
	jmp	.L396
.L395:
	addq	$1, %rax
	cmpq	%rax, %rdx
	je	.L394
.L396:
	cmpb	$0, (%rcx,%rax)
	jne	.L395
	movl	$0, (%rsi,%rax,4)
	jmp	.L395
.L394:
	movb	$0, g_cut(%rip)
	movl	%edi, %eax
	ret
	.cfi_endproc
.LFE73:
	.size	ref_cut_finish, .-ref_cut_finish
	.globl	wa_init
	.type	wa_init, @function
wa_init:
.LFB75:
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
	movl	%edi, %r15d
	movl	%esi, %r14d
	movl	%edx, %r13d
	movl	%ecx, 8(%rsp)
	movl	%r8d, %ebp
	movl	%r9d, 12(%rsp)
	cmpq	$0, 40+wa(%rip)
	je	.L399
	cmpl	$0, 8+wa(%rip)
	je	.L399
	movl	$0, %ebx
	leaq	wa(%rip), %r12
.L400:
	movl	%ebx, %eax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	addq	40(%r12), %rax
	movq	32(%rax), %rdi
	call	free@PLT
	addl	$1, %ebx
	cmpl	8(%r12), %ebx
	jb	.L400
.L399:
	leaq	wa(%rip), %rbx
	movq	40+wa(%rip), %rdi
	call	free@PLT
	movq	48+wa(%rip), %rdi
	call	free@PLT
	movl	$48, %ecx
	movl	$0, %eax
	movq	%rbx, %rdi
	rep stosq
	movl	%r15d, wa(%rip)
	movl	%r14d, 4+wa(%rip)
	movl	%r13d, 8+wa(%rip)
	movl	8(%rsp), %eax
	movl	%eax, 12+wa(%rip)
	movl	%ebp, 16+wa(%rip)
	movl	12(%rsp), %eax
	movl	%eax, 20+wa(%rip)
	movl	80(%rsp), %eax
	movl	%eax, 24+wa(%rip)
	movl	88(%rsp), %eax
	movl	%eax, 28+wa(%rip)
	movl	%r13d, %edi
	movl	$48, %esi
	call	calloc@PLT
	movq	%rax, 40+wa(%rip)
	testl	%ebp, %ebp
	je	.L401
	movl	%ebp, %ebp
	salq	$3, %rbp
	movq	%rbp, %rdi
	call	malloc@PLT
	movq	%rax, 48+wa(%rip)
	movl	$0, %eax
.L402:
	movq	48+wa(%rip), %rdx
	movq	$-1, (%rdx,%rax)
	addq	$8, %rax
	cmpq	%rax, %rbp
	jne	.L402
.L403:
	movl	$-1, 60+wa(%rip)
	movl	$-1, 56+wa(%rip)
	movl	$-1, 68+wa(%rip)
	movl	$-1, 64+wa(%rip)
	movl	$-1, 76+wa(%rip)
	movl	$-1, 72+wa(%rip)
	movl	$-1, 84+wa(%rip)
	movl	$-1, 80+wa(%rip)
	movl	$-1, 144+wa(%rip)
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
.L401:
	.cfi_restore_state
	movl	$8, %edi
	call	malloc@PLT
	movq	%rax, 48+wa(%rip)
	jmp	.L403
	.cfi_endproc
.LFE75:
	.size	wa_init, .-wa_init
	.globl	wa_set_bad
	.type	wa_set_bad, @function
wa_set_bad:
.LFB76:
	.cfi_startproc
	cmpl	8+wa(%rip), %edi
	jnb	.L408
	movl	%edi, %edi
	leaq	(%rdi,%rdi,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	leal	(%rdx,%rsi,4), %ecx
	movl	$1, %edx
	salq	%cl, %rdx
	orq	%rdx, 40(%rax)
.L408:
	ret
	.cfi_endproc
.LFE76:
	.size	wa_set_bad, .-wa_set_bad
	.globl	wa_sb_capacity
	.type	wa_sb_capacity, @function
wa_sb_capacity:
.LFB78:
	.cfi_startproc
	movl	$0, %eax
	cmpl	$1, %edi
	jbe	.L435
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
	movl	%edi, %edi
	leaq	(%rdi,%rdi,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	movq	40(%rax), %r13
	movl	4+wa(%rip), %eax
	movl	%eax, 12(%rsp)
	testl	%eax, %eax
	je	.L427
	movl	wa(%rip), %r15d
	movl	%r15d, %r12d
	movl	$0, %r14d
	movl	$0, %ebp
	jmp	.L413
.L414:
	movl	%ebx, %esi
	movq	%r13, %rdi
	call	good_planes
	leal	0(%rbp,%rax,4), %ebp
	addl	$1, %ebx
	cmpl	%r12d, %ebx
	jne	.L414
.L417:
	addl	$1, %r14d
	addl	$8, %r12d
	movl	12(%rsp), %eax
	cmpl	%eax, %r14d
	je	.L415
.L413:
	leal	0(,%r14,8), %ebx
	testl	%r15d, %r15d
	jne	.L414
	jmp	.L417
.L415:
	movl	12+wa(%rip), %eax
	imull	%eax, %ebp
	movl	%ebp, 20(%rsp)
	leal	255(%rbp), %edx
	movl	%edx, %r12d
	shrl	$8, %r12d
	leal	-1(%rax), %ecx
	movl	%ecx, 16(%rsp)
	negl	%eax
	jns	.L428
	cmpl	$255, %edx
	jbe	.L428
	leal	-1(%r15), %eax
	movl	%eax, 8(%rsp)
	negl	%r15d
	shrl	$31, %r15d
	movl	%r15d, 4(%rsp)
	movl	$0, %ebp
	jmp	.L424
.L419:
	subl	$1, %r15d
	js	.L418
	cmpl	%r12d, %ebp
	jnb	.L418
.L422:
	cmpl	%r12d, %ebp
	jnb	.L419
	cmpb	$0, 4(%rsp)
	je	.L419
	leal	0(,%r15,8), %r14d
	movl	8(%rsp), %ebx
.L420:
	leal	(%rbx,%r14), %esi
	movq	%r13, %rdi
	call	good_planes
	leal	0(%rbp,%rax,4), %ebp
	subl	$1, %ebx
	js	.L419
	cmpl	%r12d, %ebp
	jb	.L420
	jmp	.L419
.L418:
	subl	$1, 16(%rsp)
	js	.L412
	cmpl	%r12d, %ebp
	jnb	.L412
.L424:
	movl	12(%rsp), %eax
	leal	-1(%rax), %r15d
	negl	%eax
	jns	.L418
	cmpl	%r12d, %ebp
	jb	.L422
	jmp	.L418
.L427:
	movl	12(%rsp), %ebp
	movl	%ebp, 20(%rsp)
.L412:
	movl	20(%rsp), %eax
	subl	%ebp, %eax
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
.L428:
	.cfi_restore_state
	movl	$0, %ebp
	jmp	.L412
.L435:
	.cfi_def_cfa_offset 8
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	.cfi_restore 14
	.cfi_restore 15
	ret
	.cfi_endproc
.LFE78:
	.size	wa_sb_capacity, .-wa_sb_capacity
	.type	wa_prepare, @function
wa_prepare:
.LFB80:
	.cfi_startproc
	cmpl	$0, 32+wa(%rip)
	jne	.L447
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
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movl	$1, 32+wa(%rip)
	cmpl	$0, 8+wa(%rip)
	je	.L440
	movl	$0, %ebp
	movl	$4, %r13d
	jmp	.L443
.L442:
	addl	$1, %ebp
	cmpl	8+wa(%rip), %ebp
	jnb	.L440
.L443:
	movl	%ebp, %eax
	leaq	(%rax,%rax,2), %rbx
	salq	$4, %rbx
	movq	%rbx, %r12
	addq	40+wa(%rip), %r12
	movl	%ebp, %edi
	call	wa_sb_capacity@PLT
	movl	%eax, 4(%r12)
	movq	%rbx, %r12
	addq	40+wa(%rip), %r12
	movl	4(%r12), %eax
	movl	%eax, %edi
	salq	$2, %rdi
	testl	%eax, %eax
	cmove	%r13, %rdi
	call	malloc@PLT
	movq	%rax, 32(%r12)
	movq	40+wa(%rip), %rax
	movb	$0, (%rax,%rbx)
	movq	40+wa(%rip), %rax
	cmpl	$0, 4(%rax,%rbx)
	je	.L442
	addl	$1, 88+wa(%rip)
	jmp	.L442
.L440:
	movl	88+wa(%rip), %eax
	movl	%eax, 92+wa(%rip)
	call	wa_checkpoint
	addq	$8, %rsp
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L447:
	.cfi_restore 3
	.cfi_restore 6
	.cfi_restore 12
	.cfi_restore 13
	ret
	.cfi_endproc
.LFE80:
	.size	wa_prepare, .-wa_prepare
	.globl	wa_raw_units
	.type	wa_raw_units, @function
wa_raw_units:
.LFB79:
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
	cmpl	$0, 8+wa(%rip)
	je	.L453
	movl	$0, %ebx
	movl	$0, %ebp
	leaq	wa(%rip), %r12
.L452:
	movl	%ebx, %edi
	call	wa_sb_capacity@PLT
	movl	%eax, %eax
	addq	%rax, %rbp
	addl	$1, %ebx
	cmpl	8(%r12), %ebx
	jb	.L452
.L450:
	movq	%rbp, %rax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L453:
	.cfi_restore_state
	movl	$0, %ebp
	jmp	.L450
	.cfi_endproc
.LFE79:
	.size	wa_raw_units, .-wa_raw_units
	.globl	wa_policy
	.type	wa_policy, @function
wa_policy:
.LFB95:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	$1, 168+wa(%rip)
	movl	%edi, 172+wa(%rip)
	movl	%esi, %eax
	andl	$16777215, %eax
	movl	%eax, 176+wa(%rip)
	shrl	$24, %esi
	andl	$63, %esi
	movl	%esi, 180+wa(%rip)
	movl	%edx, 184+wa(%rip)
	movl	%ecx, 188+wa(%rip)
	movl	%r8d, 192+wa(%rip)
	movl	%r9d, 196+wa(%rip)
	movl	16(%rsp), %eax
	movl	%eax, 200+wa(%rip)
	movl	24(%rsp), %eax
	movl	%eax, 204+wa(%rip)
	call	wa_watermarks
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE95:
	.size	wa_policy, .-wa_policy
	.globl	wa_mean_victim_valid
	.type	wa_mean_victim_valid, @function
wa_mean_victim_valid:
.LFB96:
	.cfi_startproc
	movq	240+wa(%rip), %rax
	pxor	%xmm0, %xmm0
	testq	%rax, %rax
	je	.L458
	movq	248+wa(%rip), %rdx
	testq	%rdx, %rdx
	js	.L460
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rdx, %xmm0
.L461:
	testq	%rax, %rax
	js	.L462
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rax, %xmm1
.L463:
	divsd	%xmm1, %xmm0
.L458:
	ret
.L460:
	movq	%rdx, %rcx
	shrq	%rcx
	andl	$1, %edx
	orq	%rdx, %rcx
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rcx, %xmm0
	addsd	%xmm0, %xmm0
	jmp	.L461
.L462:
	movq	%rax, %rdx
	shrq	%rdx
	andl	$1, %eax
	orq	%rax, %rdx
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rdx, %xmm1
	addsd	%xmm1, %xmm1
	jmp	.L463
	.cfi_endproc
.LFE96:
	.size	wa_mean_victim_valid, .-wa_mean_victim_valid
	.globl	wa_mean_free
	.type	wa_mean_free, @function
wa_mean_free:
.LFB97:
	.cfi_startproc
	movq	264+wa(%rip), %rax
	pxor	%xmm0, %xmm0
	testq	%rax, %rax
	je	.L465
	movq	256+wa(%rip), %rdx
	testq	%rdx, %rdx
	js	.L467
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rdx, %xmm0
.L468:
	testq	%rax, %rax
	js	.L469
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rax, %xmm1
.L470:
	divsd	%xmm1, %xmm0
.L465:
	ret
.L467:
	movq	%rdx, %rcx
	shrq	%rcx
	andl	$1, %edx
	orq	%rdx, %rcx
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rcx, %xmm0
	addsd	%xmm0, %xmm0
	jmp	.L468
.L469:
	movq	%rax, %rdx
	shrq	%rdx
	andl	$1, %eax
	orq	%rax, %rdx
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rdx, %xmm1
	addsd	%xmm1, %xmm1
	jmp	.L470
	.cfi_endproc
.LFE97:
	.size	wa_mean_free, .-wa_mean_free
	.globl	wa_start_on
	.type	wa_start_on, @function
wa_start_on:
.LFB98:
	.cfi_startproc
	movl	220+wa(%rip), %eax
	ret
	.cfi_endproc
.LFE98:
	.size	wa_start_on, .-wa_start_on
	.globl	wa_start_off
	.type	wa_start_off, @function
wa_start_off:
.LFB99:
	.cfi_startproc
	movl	224+wa(%rip), %eax
	ret
	.cfi_endproc
.LFE99:
	.size	wa_start_off, .-wa_start_off
	.globl	wa_host_write
	.type	wa_host_write, @function
wa_host_write:
.LFB104:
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
	movl	%edi, %ebx
	call	wa_prepare
	cmpl	16+wa(%rip), %ebx
	jb	.L515
.L474:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L515:
	.cfi_restore_state
	movl	%ebx, %edi
	call	wa_invalidate
	movl	%ebx, %esi
	movl	$0, %edi
	call	wa_place
	testl	%eax, %eax
	je	.L474
	addq	$1, 112+wa(%rip)
	addq	$1, 264+wa(%rip)
	movl	88+wa(%rip), %eax
	addq	%rax, 256+wa(%rip)
	call	wa_watermarks
	movl	88+wa(%rip), %eax
	cmpl	220+wa(%rip), %eax
	jnb	.L476
	movl	$1, 96+wa(%rip)
.L476:
	cmpl	224+wa(%rip), %eax
	jb	.L477
	cmpl	$0, 144+wa(%rip)
	js	.L516
.L477:
	cmpl	$0, 228+wa(%rip)
	je	.L480
.L478:
	cmpl	232+wa(%rip), %eax
	jnb	.L479
	movl	$0, 228+wa(%rip)
.L480:
	cmpl	$0, 96+wa(%rip)
	jne	.L517
.L479:
	cmpl	$0, 144+wa(%rip)
	js	.L481
.L482:
	movsd	160+wa(%rip), %xmm0
	addsd	152+wa(%rip), %xmm0
	movsd	%xmm0, 160+wa(%rip)
	movl	88+wa(%rip), %ebx
	jmp	.L493
.L516:
	movl	$0, 96+wa(%rip)
	cmpl	$0, 228+wa(%rip)
	je	.L479
	jmp	.L478
.L484:
	movl	%edx, %esi
.L483:
	addl	$1, %edx
	addq	$48, %rax
	cmpl	%edx, %r8d
	je	.L518
.L485:
	cmpb	$2, (%rax)
	jne	.L483
	cmpb	$3, 1(%rax)
	je	.L483
	testl	%esi, %esi
	js	.L484
	movl	12(%rax), %r10d
	movslq	%esi, %rcx
	leaq	(%rcx,%rcx,2), %rcx
	salq	$4, %rcx
	addq	%r11, %rcx
	movl	12(%rcx), %r9d
	cmpl	%r9d, %r10d
	jb	.L484
	jne	.L483
	movq	24(%rcx), %rbx
	cmpq	%rbx, 24(%rax)
	jnb	.L483
	jmp	.L484
.L518:
	testl	%esi, %esi
	js	.L481
	movl	%esi, 144+wa(%rip)
	movl	$0, 148+wa(%rip)
	movslq	%esi, %rsi
	leaq	(%rsi,%rsi,2), %r8
	salq	$4, %r8
	movb	$1, (%r11,%r8)
	addq	40+wa(%rip), %r8
	movl	12(%r8), %esi
	movl	4(%r8), %r9d
	movl	%r9d, %edi
	subl	%esi, %edi
	movl	$65535, %eax
	testl	%r9d, %r9d
	je	.L486
	movl	%esi, %eax
	salq	$16, %rax
	movl	%r9d, %ecx
	movl	$0, %edx
	divq	%rcx
	movl	$65535, %edx
	cmpl	%edx, %eax
	cmova	%edx, %eax
.L486:
	movl	216+wa(%rip), %edx
	movl	192+wa(%rip), %r10d
	subl	%edx, %eax
	movl	%r10d, %ecx
	shrl	$24, %ecx
	andl	$15, %ecx
	sarl	%cl, %eax
	addl	%edx, %eax
	movl	%eax, 216+wa(%rip)
	addq	$1, 240+wa(%rip)
	movl	%esi, %eax
	addq	%rax, 248+wa(%rip)
	cmpl	$0, 168+wa(%rip)
	je	.L487
	movl	4(%r8), %edx
	leal	(%rsi,%rdx), %eax
	subl	%r9d, %eax
	movl	%edx, %ecx
	shrl	$5, %ecx
	addl	%ecx, %eax
	cmpl	%edx, %eax
	jb	.L488
	movl	$1, 228+wa(%rip)
	movl	88+wa(%rip), %eax
	movl	%eax, 232+wa(%rip)
.L488:
	movl	4(%r8), %edx
	movl	88+wa(%rip), %eax
	addl	$1, %eax
	subl	220+wa(%rip), %eax
	movl	$-8, %ecx
	cmpl	%ecx, %eax
	cmovl	%ecx, %eax
	movl	$7, %ecx
	cmpl	%ecx, %eax
	cmovg	%ecx, %eax
	cltq
	movl	%r10d, %ecx
	shrl	$28, %ecx
	movl	%edx, %ebx
	shrl	%cl, %ebx
	movslq	%ebx, %rcx
	imulq	%rcx, %rax
	movl	%edi, %edi
	addq	%rdi, %rax
	movl	%edx, %edx
	negq	%rdx
	cmpq	%rdx, %rax
	cmovl	%rdx, %rax
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rax, %xmm1
	jmp	.L500
.L512:
	movsd	.LC30(%rip), %xmm0
	jmp	.L489
.L495:
	movl	148+wa(%rip), %eax
	cmpl	8(%rdx), %eax
	jnb	.L496
	movq	32(%rdx), %rcx
	leal	1(%rax), %esi
	movl	%esi, 148+wa(%rip)
	movl	%eax, %eax
	movl	(%rcx,%rax,4), %ebp
	testl	%ebp, %ebp
	js	.L495
	movl	%ebp, %edi
	call	wa_invalidate
	movl	%ebp, %esi
	movl	%r12d, %edi
	call	wa_place
	testl	%eax, %eax
	je	.L496
	addq	$1, 120+wa(%rip)
	movsd	160+wa(%rip), %xmm0
	subsd	.LC31(%rip), %xmm0
	movsd	%xmm0, 160+wa(%rip)
.L493:
	movsd	160+wa(%rip), %xmm0
	comisd	.LC31(%rip), %xmm0
	jnb	.L498
	cmpl	$1, %ebx
	ja	.L481
.L498:
	movslq	144+wa(%rip), %rax
	leaq	(%rax,%rax,2), %rdx
	salq	$4, %rdx
	addq	40+wa(%rip), %rdx
	movl	$1, %r12d
	cmpb	$0, 1(%rdx)
	je	.L495
	cmpl	$1, 28+wa(%rip)
	sbbl	%r12d, %r12d
	addl	$2, %r12d
	jmp	.L495
.L499:
	movl	$0, 280+wa(%rip)
	call	wa_checkpoint
	jmp	.L474
.L496:
	movslq	144+wa(%rip), %rax
	leaq	(%rax,%rax,2), %rbx
	salq	$4, %rbx
	addq	40+wa(%rip), %rbx
	call	wa_journal_wait
	movb	$0, (%rbx)
	addl	$1, 16(%rbx)
	addl	$1, 88+wa(%rip)
	movl	$-1, 144+wa(%rip)
	movq	$0x000000000, 160+wa(%rip)
.L481:
	movl	272+wa(%rip), %eax
	testl	%eax, %eax
	je	.L474
	movl	280+wa(%rip), %ebx
	leal	1(%rbx), %edx
	cmpl	%eax, %edx
	jnb	.L499
	movl	%edx, 280+wa(%rip)
	jmp	.L474
.L487:
	movl	%edi, %edi
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rdi, %xmm1
.L500:
	pxor	%xmm0, %xmm0
	comisd	%xmm0, %xmm1
	jbe	.L512
	movl	%esi, %esi
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rsi, %xmm0
	divsd	%xmm1, %xmm0
.L489:
	movsd	%xmm0, 152+wa(%rip)
	movq	$0x000000000, 160+wa(%rip)
	jmp	.L482
.L517:
	cmpl	$0, 144+wa(%rip)
	jns	.L482
	movl	8+wa(%rip), %r8d
	testl	%r8d, %r8d
	je	.L481
	movq	40+wa(%rip), %r11
	movq	%r11, %rax
	movl	$-1, %esi
	movl	$0, %edx
	jmp	.L485
	.cfi_endproc
.LFE104:
	.size	wa_host_write, .-wa_host_write
	.globl	wa_trim
	.type	wa_trim, @function
wa_trim:
.LFB105:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movl	%esi, %ebp
	call	wa_prepare
	testl	%ebp, %ebp
	je	.L519
	movl	%ebx, %ebx
	movl	%ebp, %ebp
	addq	%rbx, %rbp
	movl	16+wa(%rip), %eax
	cmpq	%rbp, %rax
	jb	.L519
	cmpq	%rbp, %rbx
	jnb	.L521
.L522:
	movl	%ebx, %edi
	call	wa_invalidate
	addq	$1, %rbx
	cmpq	%rbx, %rbp
	jne	.L522
.L521:
	cmpl	$0, 276+wa(%rip)
	je	.L519
	movl	284+wa(%rip), %eax
	leal	1(%rax), %edx
	cmpl	$127, %eax
	je	.L523
	movl	%edx, 284+wa(%rip)
.L519:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L523:
	.cfi_restore_state
	movl	$0, 284+wa(%rip)
	leaq	296+wa(%rip), %rsi
	movl	$0, %edi
	call	wa_sys_unit
	jmp	.L519
	.cfi_endproc
.LFE105:
	.size	wa_trim, .-wa_trim
	.globl	wa_flush
	.type	wa_flush, @function
wa_flush:
.LFB106:
	.cfi_startproc
	cmpq	$0, 40+wa(%rip)
	je	.L529
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	wa_prepare
	call	wa_journal_wait
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
.L529:
	ret
	.cfi_endproc
.LFE106:
	.size	wa_flush, .-wa_flush
	.globl	ref_cmd_send
	.type	ref_cmd_send, @function
ref_cmd_send:
.LFB37:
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
	movl	%edi, %r15d
	movl	%esi, %r13d
	movl	%edx, 24(%rsp)
	movl	%ecx, %r14d
	movl	%r8d, 12(%rsp)
	movq	%r9, 16(%rsp)
	movzwl	%di, %eax
	movl	%eax, 28(%rsp)
	leaq	g_cmd(%rip), %r12
	movl	%eax, %ebp
	leaq	0(%rbp,%rbp,4), %rbx
	addq	%rbx, %rbx
	leaq	(%rbx,%rbp), %rax
	movq	56(%r12,%rax,8), %rdi
	call	free@PLT
	leaq	(%rbx,%rbp), %rax
	leaq	(%r12,%rax,8), %rdx
	movl	$11, %ecx
	movl	$0, %eax
	movq	%rdx, %rdi
	rep stosq
	leaq	(%rbx,%rbp), %rax
	movl	%r15d, (%r12,%rax,8)
	movb	$1, 4(%r12,%rax,8)
	movb	%r13b, 5(%r12,%rax,8)
	movzbl	24(%rsp), %edi
	movb	%dil, 6(%r12,%rax,8)
	movl	%r14d, 8(%r12,%rax,8)
	movl	12(%rsp), %esi
	movl	%esi, 12(%r12,%rax,8)
	movq	16(%rsp), %rcx
	movq	%rcx, 16(%r12,%rax,8)
	movq	g_order(%rip), %rax
	addq	$1, %rax
	movq	%rax, g_order(%rip)
	leaq	(%rbx,%rbp), %rdx
	movq	%rax, 24(%r12,%rdx,8)
	movq	g_events(%rip), %rsi
	leaq	1(%rsi), %rdx
	movq	%rdx, g_events(%rip)
	addq	%rbp, %rbx
	movq	%rdx, 72(%r12,%rbx,8)
	cmpb	$1, %r13b
	je	.L564
	cmpb	$2, %r13b
	je	.L565
	testb	%r13b, %r13b
	jne	.L539
	cmpb	$0, g_cut(%rip)
	je	.L539
	cmpl	g_lba_count(%rip), %r14d
	jnb	.L534
	movl	%r14d, %eax
	movq	g_checked(%rip), %rdx
	cmpb	$0, (%rdx,%rax)
	jne	.L535
	movl	28(%rsp), %eax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,2), %rdx
	leaq	g_cmd(%rip), %rax
	movb	$1, 80(%rax,%rdx,8)
	jmp	.L535
.L564:
	cmpl	g_lba_count(%rip), %r14d
	jb	.L566
.L534:
	cmpl	$1, %r13d
	je	.L549
.L557:
	cmpl	$2, %r13d
	je	.L541
	testl	%r13d, %r13d
	je	.L567
.L542:
	cmpl	$3, %r13d
	jne	.L532
.L554:
	call	wa_flush@PLT
	jmp	.L550
.L566:
	movq	%rcx, 32(%rsp)
	movq	%rax, 40(%rsp)
	movq	$0, 48(%rsp)
	movb	$1, 56(%rsp)
	movb	%dil, 57(%rsp)
	movb	$0, 58(%rsp)
	subq	$32, %rsp
	.cfi_def_cfa_offset 160
	movdqa	64(%rsp), %xmm3
	movups	%xmm3, (%rsp)
	movdqa	80(%rsp), %xmm4
	movups	%xmm4, 16(%rsp)
	movl	%r14d, %edi
	call	hist_push
	addq	$32, %rsp
	.cfi_def_cfa_offset 128
.L535:
	cmpl	$1, %r13d
	je	.L555
	cmpl	$2, %r13d
	je	.L541
	testl	%r13d, %r13d
	jne	.L542
.L553:
	movl	28(%rsp), %eax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,2), %rdx
	leaq	32+g_cmd(%rip), %rax
	leaq	(%rax,%rdx,8), %rdx
	movl	%r14d, %r14d
	leaq	(%r14,%r14,2), %rax
	salq	$3, %rax
	addq	g_sent(%rip), %rax
	movdqu	(%rax), %xmm2
	movups	%xmm2, (%rdx)
	movq	16(%rax), %rax
	movq	%rax, 16(%rdx)
.L549:
	cmpl	$1, %r13d
	jne	.L532
	cmpl	$0, 24(%rsp)
	je	.L532
	call	wa_flush@PLT
.L550:
	movq	32+g_unprogrammed(%rip), %rdi
	leaq	g_cmd(%rip), %rbp
	movl	28(%rsp), %r15d
	movl	%r15d, %r12d
	leaq	(%r12,%r12,4), %rbx
	addq	%rbx, %rbx
	leaq	(%rbx,%r12), %rax
	movq	%rdi, 64(%rbp,%rax,8)
	testq	%rdi, %rdi
	movl	$1, %eax
	cmove	%rax, %rdi
	movl	$8, %esi
	call	calloc@PLT
	addq	%r12, %rbx
	movq	%rax, 56(%rbp,%rbx,8)
	cmpq	$0, 24+g_unprogrammed(%rip)
	je	.L532
	movl	$0, %eax
	movl	$0, %ecx
	leaq	0(%rbp,%rbx,8), %rdi
	jmp	.L552
.L565:
	movl	12(%rsp), %ebp
	movl	%ebp, %esi
	movl	%r14d, %edi
	call	trim_in_range
	testl	%eax, %eax
	je	.L557
	movl	%r14d, %ebx
	movl	%ebp, %eax
	addq	%rbx, %rax
	cmpq	%rax, %rbx
	jnb	.L557
	leaq	g_cmd(%rip), %r12
	movl	28(%rsp), %eax
	leaq	(%rax,%rax,4), %rdx
	leaq	(%rax,%rdx,2), %rbp
	salq	$3, %rbp
.L538:
	movq	$0, 32(%rsp)
	movq	24(%r12,%rbp), %rax
	movq	%rax, 40(%rsp)
	movq	$0, 48(%rsp)
	movb	$0, 56(%rsp)
	movb	$0, 57(%rsp)
	movb	$0, 58(%rsp)
	subq	$32, %rsp
	.cfi_def_cfa_offset 160
	movdqa	64(%rsp), %xmm0
	movups	%xmm0, (%rsp)
	movdqa	80(%rsp), %xmm1
	movups	%xmm1, 16(%rsp)
	movl	%ebx, %edi
	call	hist_push
	addq	$1, %rbx
	movl	8(%r12,%rbp), %eax
	movl	12(%r12,%rbp), %edx
	addq	%rdx, %rax
	addq	$32, %rsp
	.cfi_def_cfa_offset 128
	cmpq	%rax, %rbx
	jb	.L538
	jmp	.L557
.L539:
	cmpl	$1, %r13d
	jne	.L557
	cmpl	g_lba_count(%rip), %r14d
	jnb	.L549
.L555:
	movl	%r14d, %r14d
	leaq	(%r14,%r14,2), %rdx
	movq	g_sent(%rip), %rax
	leaq	(%rax,%rdx,8), %rcx
	movq	16(%rsp), %rbx
	movq	%rbx, (%rcx)
	movb	$1, 16(%rcx)
	leaq	g_cmd(%rip), %rsi
	movl	28(%rsp), %edx
	leaq	(%rdx,%rdx,4), %rax
	addq	%rax, %rax
	leaq	(%rax,%rdx), %rdi
	movq	24(%rsi,%rdi,8), %rdi
	movq	%rdi, 8(%rcx)
	movq	g_pending(%rip), %rcx
	addl	$1, (%rcx,%r14,4)
	addq	%rdx, %rax
	movq	24(%rsi,%rax,8), %rdx
	movq	%rbx, %rsi
	leaq	g_write_order(%rip), %rdi
	call	hmap_put
	jmp	.L549
.L567:
	cmpl	g_lba_count(%rip), %r14d
	jb	.L553
.L532:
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
.L541:
	.cfi_restore_state
	movl	g_trims(%rip), %eax
	cmpl	$255, %eax
	ja	.L545
	leal	1(%rax), %edx
	movl	%edx, g_trims(%rip)
	movl	%eax, %eax
	leaq	g_trim_id(%rip), %rdx
	movl	%r15d, (%rdx,%rax,4)
.L545:
	movl	12(%rsp), %esi
	movl	%r14d, %edi
	call	trim_in_range
	testl	%eax, %eax
	je	.L549
	movq	g_unjournaled_n(%rip), %rbx
	movq	g_unjournaled_cap(%rip), %rax
	cmpq	%rax, %rbx
	je	.L568
.L546:
	movq	%rbx, %rax
	salq	$4, %rax
	addq	g_unjournaled(%rip), %rax
	movl	%r14d, (%rax)
	movl	12(%rsp), %esi
	movl	%esi, 4(%rax)
	movl	28(%rsp), %edi
	movl	%edi, %edx
	leaq	(%rdx,%rdx,4), %rcx
	leaq	(%rdx,%rcx,2), %rcx
	leaq	g_cmd(%rip), %rdx
	movq	24(%rdx,%rcx,8), %rdx
	movq	%rdx, 8(%rax)
	addq	$1, %rbx
	movq	%rbx, g_unjournaled_n(%rip)
	movl	%r14d, %r14d
	movl	%esi, %edx
	addq	%r14, %rdx
	cmpq	%rdx, %r14
	jnb	.L549
	movq	g_sent(%rip), %rcx
	leaq	(%r14,%r14,2), %rax
	leaq	(%rcx,%rax,8), %rax
	leaq	(%rdx,%rdx,2), %rdx
	leaq	(%rcx,%rdx,8), %rsi
	movl	%edi, %edx
	leaq	(%rdx,%rdx,4), %rcx
	leaq	(%rdx,%rcx,2), %rcx
	leaq	g_cmd(%rip), %rdx
	leaq	(%rdx,%rcx,8), %rcx
.L548:
	movb	$0, 16(%rax)
	movq	$0, (%rax)
	movq	24(%rcx), %rdx
	movq	%rdx, 8(%rax)
	addq	$24, %rax
	cmpq	%rsi, %rax
	jne	.L548
	cmpl	$3, %r13d
	je	.L554
	jmp	.L549
.L568:
	leaq	(%rax,%rax), %rsi
	testq	%rax, %rax
	movl	$256, %eax
	cmove	%rax, %rsi
	movq	%rsi, g_unjournaled_cap(%rip)
	salq	$4, %rsi
	movq	g_unjournaled(%rip), %rdi
	call	realloc@PLT
	movq	%rax, g_unjournaled(%rip)
	jmp	.L546
.L551:
	addq	$1, %rax
	cmpq	24+g_unprogrammed(%rip), %rax
	jnb	.L532
.L552:
	movq	16+g_unprogrammed(%rip), %rdx
	cmpb	$0, (%rdx,%rax)
	je	.L551
	movq	g_unprogrammed(%rip), %rdx
	movq	(%rdx,%rax,8), %rsi
	movq	56(%rdi), %rdx
	movq	%rsi, (%rd