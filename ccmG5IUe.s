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
	leaq	(%rdx,%rdx,8), %rcx
	leaq	g_cmd(%rip), %rdx
	cmpb	$0, 4(%rdx,%rcx,8)
	je	.L17
	movq	%rcx, %rsi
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
	je	.L19
	cmpl	$0, 12(%rsp)
	setne	%al
	movzbl	%al, %eax
.L19:
	addq	$16, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE38:
	.size	tag_ever_programmed, .-tag_ever_programmed
	.type	wa_take_free, @function
wa_take_free:
.LFB62:
	.cfi_startproc
	movl	8+wa(%rip), %edi
	testl	%edi, %edi
	je	.L27
	movq	40+wa(%rip), %r9
	movq	%r9, %rax
	movl	$0, %edx
	movl	$-1, %ecx
	jmp	.L26
.L25:
	movl	%edx, %ecx
.L24:
	addl	$1, %edx
	addq	$48, %rax
	cmpl	%edi, %edx
	je	.L29
.L26:
	cmpb	$0, (%rax)
	jne	.L24
	cmpl	$0, 4(%rax)
	je	.L24
	testl	%ecx, %ecx
	js	.L25
	movslq	%ecx, %r8
	leaq	(%r8,%r8,2), %r8
	salq	$4, %r8
	movl	16(%r9,%r8), %r10d
	cmpl	%r10d, 16(%rax)
	jnb	.L24
	jmp	.L25
.L29:
	testl	%ecx, %ecx
	js	.L22
	movslq	%ecx, %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	movb	$1, (%r9,%rax)
	movq	40+wa(%rip), %rdx
	movl	$0, 8(%rdx,%rax)
	movq	40+wa(%rip), %rdx
	movl	$0, 12(%rdx,%rax)
	movl	80+wa(%rip), %eax
	subl	$1, %eax
	movl	%eax, 80+wa(%rip)
	cmpl	84+wa(%rip), %eax
	jnb	.L22
	movl	%eax, 84+wa(%rip)
.L22:
	movl	%ecx, %eax
	ret
.L27:
	movl	$-1, %ecx
	jmp	.L22
	.cfi_endproc
.LFE62:
	.size	wa_take_free, .-wa_take_free
	.type	wa_invalidate, @function
wa_invalidate:
.LFB63:
	.cfi_startproc
	movl	%edi, %edi
	movq	48+wa(%rip), %rax
	movq	(%rax,%rdi,8), %rdx
	testq	%rdx, %rdx
	js	.L30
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
.L30:
	ret
	.cfi_endproc
.LFE63:
	.size	wa_invalidate, .-wa_invalidate
	.type	wa_place, @function
wa_place:
.LFB64:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	movl	%edi, %ebx
	movl	%esi, %ebp
	movslq	%edi, %rdx
	leaq	wa(%rip), %rax
	cmpl	$0, 56(%rax,%rdx,8)
	js	.L39
.L33:
	leaq	wa(%rip), %rdx
	movslq	%ebx, %rsi
	movslq	56(%rdx,%rsi,8), %rax
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	movl	8(%rax), %edi
	movq	32(%rax), %rcx
	movl	%ebp, (%rcx,%rdi,4)
	movl	%ebp, %ecx
	movslq	56(%rdx,%rsi,8), %rdx
	salq	$20, %rdx
	movl	8(%rax), %esi
	orq	%rsi, %rdx
	movq	48+wa(%rip), %rsi
	movq	%rdx, (%rsi,%rcx,8)
	movl	8(%rax), %edi
	leal	1(%rdi), %edx
	movl	%edx, 8(%rax)
	addl	$1, 12(%rax)
	movl	$1, %ecx
	cmpl	4(%rax), %edx
	je	.L40
.L32:
	movl	%ecx, %eax
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L39:
	.cfi_restore_state
	call	wa_take_free
	movslq	%ebx, %rdx
	leaq	wa(%rip), %rcx
	movl	%eax, 56(%rcx,%rdx,8)
	movl	$0, %ecx
	testl	%eax, %eax
	js	.L32
	cltq
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	movb	%bl, 1(%rax)
	call	wa_take_free
	movl	%eax, %ecx
	movslq	%ebx, %rax
	leaq	wa(%rip), %rdx
	movl	%ecx, 60(%rdx,%rax,8)
	jmp	.L33
.L40:
	movb	$2, (%rax)
	leaq	wa(%rip), %rcx
	movq	96+wa(%rip), %rdi
	leaq	1(%rdi), %rdx
	movq	%rdx, 96+wa(%rip)
	movq	%rdx, 24(%rax)
	movslq	%ebx, %rdx
	addq	$6, %rdx
	movl	12(%rcx,%rdx,8), %eax
	movl	%eax, 8(%rcx,%rdx,8)
	testl	%eax, %eax
	js	.L35
	cltq
	leaq	(%rax,%rax,2), %rax
	salq	$4, %rax
	addq	40+wa(%rip), %rax
	movb	%bl, 1(%rax)
.L35:
	call	wa_take_free
	movl	%eax, %edx
	movslq	%ebx, %rbx
	leaq	wa(%rip), %rax
	movl	%edx, 60(%rax,%rbx,8)
	movl	$1, %ecx
	jmp	.L32
	.cfi_endproc
.LFE64:
	.size	wa_place, .-wa_place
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
	jb	.L53
.L44:
	movq	(%rsp), %r14
	movq	%r14, %rsi
	movq	%rbx, %rdi
	call	hmap_slot
	movq	%rax, %rdx
	addq	16(%rbx), %rdx
	cmpb	$0, (%rdx)
	jne	.L48
	movb	$1, (%rdx)
	movq	(%rbx), %rdx
	movq	%r14, (%rdx,%rax,8)
	addq	$1, 32(%rbx)
.L48:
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
.L53:
	.cfi_restore_state
	movq	(%rdi), %r14
	movq	8(%rdi), %r15
	movq	16(%rdi), %r13
	testq	%r12, %r12
	je	.L45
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
	jmp	.L47
.L54:
	movq	(%r15,%rbp,8), %rdx
	movq	(%r14,%rbp,8), %rsi
	movq	%rbx, %rdi
	call	hmap_put
.L46:
	addq	$1, %rbp
	cmpq	%rbp, %r12
	je	.L49
.L47:
	cmpb	$0, 0(%r13,%rbp)
	je	.L46
	jmp	.L54
.L45:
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
.L49:
	movq	%r14, %rdi
	call	free@PLT
	movq	%r15, %rdi
	call	free@PLT
	movq	%r13, %rdi
	call	free@PLT
	jmp	.L44
	.cfi_endproc
.LFE26:
	.size	hmap_put, .-hmap_put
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
	je	.L57
	movaps	%xmm0, 80(%rsp)
	movaps	%xmm1, 96(%rsp)
	movaps	%xmm2, 112(%rsp)
	movaps	%xmm3, 128(%rsp)