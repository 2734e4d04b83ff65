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
hma