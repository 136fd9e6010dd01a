Micro-op format
===============

Every instruction that leaves the decoders becomes one ``uop_t`` (two for an
AMO other than ``lr`` and ``sc``). The decoders expand a compressed
instruction to its 32-bit form first and then decode every instruction the
same way, so the fields of a compressed instruction are those of its
expansion. This page gives the value of every field for every instruction of
RV64GC (RV64IMAFD, C, Zicsr and Zifencei), for illegal encodings and for
fetch faults. Rename and the back end read the fields as they are. Checks
that need machine state (privilege, ``mstatus.FS``, the CSR address, the
dynamic rounding mode) are left to the back end.

Fields
------

The fields below are set the same way for every micro-op.

================  ============================================================
Field             Value
================  ============================================================
``pc``            address of the instruction, the 48-bit address sign-extended
                  from bit 47 to 64 bits
``ftq``           FTQ entry of the block that owns the instruction
``offset``        parcel offset of the instruction's first parcel in its block
``rvc``           1 for a 16-bit instruction, as predecode marked it
``insn``          the 32-bit instruction. A legal compressed instruction holds
                  its expansion (see below). An illegal compressed one holds
                  its parcel in bits 15:0 and zeros above. A fault micro-op
                  holds zero.
``funct3``        ``insn[14:12]``, for every micro-op
``funct7``        ``insn[31:25]``, for every micro-op
``fault``         ``FaultNone``, except on a fault micro-op
``fault_second``  0, except on a fault micro-op
``crack_idx``     0, except on the second half of a cracked AMO
``crack_last``    1, except on the first half of a cracked AMO
``pred_taken``    copied from the instruction (on the second half of a cracked
                  AMO only, 0 on the first half)
``block_end``     copied from the instruction (on the second half of a cracked
                  AMO only, 0 on the first half)
``from_uc``       1 when the micro-op cache path wrote the micro-op, 0 from the
                  decoders. Every other field is the same on both paths.
================  ============================================================

The remaining fields (``uclass``, ``fn``, ``word``, the register references
and ``imm``) depend on the instruction and are given in the tables that
follow.

Register references
~~~~~~~~~~~~~~~~~~~

Each of ``rd``, ``rs1``, ``rs2`` and ``rs3`` is a ``reg_ref_t`` with ``idx``,
``valid`` and ``fp`` (1 for the floating-point file). A source is valid when
the instruction reads that operand, and ``x0`` as a source is valid with
``idx`` 0. A destination is valid when the instruction writes a register,
except that ``x0`` as an integer destination is given ``valid`` 0, because
nothing is written. ``f0`` is an ordinary register and is valid. A reference
with ``valid`` 0 holds ``idx`` 0 and ``fp`` 0.

The indices come from the usual fields of ``insn``: ``rd`` from bits 11:7,
``rs1`` from 19:15, ``rs2`` from 24:20 and ``rs3`` from 31:27.

Immediates
~~~~~~~~~~

``imm`` is 32 bits. The formats are those of the base ISA, sign-extended to
32 bits.

=========  ============================================================
Format     ``imm``
=========  ============================================================
I          ``sext(insn[31:20])``
S          ``sext({insn[31:25], insn[11:7]})``
B          ``sext({insn[31], insn[7], insn[30:25], insn[11:8], 1'b0})``
U          ``{insn[31:12], 12'b0}``
J          ``sext({insn[31], insn[19:12], insn[20], insn[30:21], 1'b0})``
shift      the shift amount, zero-extended (``insn[25:20]`` for ``OP-IMM``,
           ``insn[24:20]`` for ``OP-IMM-32``)
CSR        the CSR address ``insn[31:20]``, zero-extended
fence      ``insn[31:20]`` (fm, pred, succ), zero-extended
none       0
=========  ============================================================

For example ``addi x5, x6, -1`` carries ``imm`` 0xFFFF_FFFF, ``srai x5, x6,
63`` carries 63 (``fn`` tells it from ``srli``), and ``csrrs x5, mstatus, x0``
carries 0x300.

Instructions
------------

The tables give ``uclass``, ``fn``, the registers and the immediate format.
A register column lists the file (``x`` integer, ``f`` floating point) when
the reference is valid and is blank when it is not. ``fn`` is ``FnAdd``
wherever the table leaves it blank, and ``word`` is 0 except where stated.

Integer
~~~~~~~

=============================  ============  ===========  ==  ===  ===  =====
Instruction                    ``uclass``    ``fn``       rd  rs1  rs2  imm
=============================  ============  ===========  ==  ===  ===  =====
``lui``                        ``UcAlu``     ``FnLui``    x             U
``auipc``                      ``UcAlu``     ``FnAuipc``  x             U
``jal``                        ``UcJal``                  x             J
``jalr``                       ``UcJalr``                 x   x         I
branches                       ``UcBranch``  see below        x    x    B
loads                          ``UcLoad``                 x   x         I
stores                         ``UcStore``                    x    x    S
``addi`` to ``andi``           ``UcAlu``     see below    x   x         I
``slli``, ``srli``, ``srai``   ``UcAlu``     see below    x   x         shift
``OP`` register-register       ``UcAlu``     see below    x   x    x    none
=============================  ============  ===========  ==  ===  ===  =====

The ``OP-IMM-32`` and ``OP-32`` instructions (``addiw``, ``slliw``,
``srliw``, ``sraiw``, ``addw``, ``subw``, ``sllw``, ``srlw``, ``sraw``) are
decoded as their 64-bit counterparts with ``word`` 1. The loads are ``lb``,
``lh``, ``lw``, ``ld``, ``lbu``, ``lhu`` and ``lwu`` and the stores ``sb``,
``sh``, ``sw`` and ``sd``. The access size and signedness are read from
``funct3``.

``fn`` of the ALU and branch instructions:

==========================================  ============
Instructions                                ``fn``
==========================================  ============
``add``, ``addi``, ``addw``, ``addiw``      ``FnAdd``
``sub``, ``subw``                           ``FnSub``
``sll``, ``slli``, ``sllw``, ``slliw``      ``FnSll``
``slt``, ``slti``                           ``FnSlt``
``sltu``, ``sltiu``                         ``FnSltu``
``xor``, ``xori``                           ``FnXor``
``srl``, ``srli``, ``srlw``, ``srliw``      ``FnSrl``
``sra``, ``srai``, ``sraw``, ``sraiw``      ``FnSra``
``or``, ``ori``                             ``FnOr``
``and``, ``andi``                           ``FnAnd``
``beq``                                     ``FnBeq``
``bne``                                     ``FnBne``
``blt``                                     ``FnBlt``
``bge``                                     ``FnBge``
``bltu``                                    ``FnBltu``
``bgeu``                                    ``FnBgeu``
==========================================  ============

Multiply and divide
~~~~~~~~~~~~~~~~~~~

``mul``, ``mulh``, ``mulhsu``, ``mulhu`` and ``mulw`` are ``UcMul``.
``div``, ``divu``, ``rem``, ``remu``, ``divw``, ``divuw``, ``remw`` and
``remuw`` are ``UcDiv``. All read ``rs1`` and ``rs2`` (x), write ``rd`` (x),
carry ``imm`` 0 and ``fn`` ``FnAdd``. The W forms have ``word`` 1. The
operation is read from ``funct3``.

Atomics
~~~~~~~

All atomics are ``UcAmo`` with ``imm`` 0. ``lr.w`` and ``lr.d`` read ``rs1``
and write ``rd``. ``sc.w`` and ``sc.d`` read ``rs1`` and ``rs2`` and write
``rd``. Both are one micro-op.

The other AMOs (``amoswap``, ``amoadd``, ``amoxor``, ``amoand``, ``amoor``,
``amomin``, ``amomax``, ``amominu``, ``amomaxu``, each ``.w`` and ``.d``) are
cracked into two micro-ops. The first performs the memory operation: it reads
the address from ``rs1`` and writes ``rd``. The second supplies the operand
from ``rs2``. Both halves carry the same ``pc``, ``ftq``, ``offset``,
``insn``, ``funct3`` and ``funct7``.

==================  =========  =========
Field               First      Second
==================  =========  =========
``crack_idx``       0          1
``crack_last``      0          1
``rd``              x          invalid
``rs1``             x          invalid
``rs2``             invalid    x
``pred_taken``      0          copied
``block_end``       0          copied
==================  =========  =========

The second half is written into the queue entry after the first (the
instruction's slot plus one). The rule for cracking is exact: an instruction
is two micro-ops when it is a legal 32-bit AMO (opcode ``AMO``, ``funct3`` 2
or 3) whose ``insn[31:27]`` is neither ``00010`` nor ``00011``. Predecode
counts placeholders by the same rule. An illegal encoding in the ``AMO``
opcode, a compressed instruction and a fault micro-op are always one.

Floating point
~~~~~~~~~~~~~~

All instructions below are ``UcFpu`` with ``fn`` ``FnAdd`` and ``imm`` 0,
except the loads and stores. The format (S or D) is ``insn[26:25]`` and the
operation is read from ``funct7``, ``funct3`` and ``insn`` by the FPU.

==============================================  ============  ==  ===  ===  ===  ===
Instruction                                     ``uclass``    rd  rs1  rs2  rs3  imm
==============================================  ============  ==  ===  ===  ===  ===
``flw``, ``fld``                                ``UcFload``   f   x              I
``fsw``, ``fsd``                                ``UcFstore``      x    f         S
``fmadd``, ``fmsub``, ``fnmsub``, ``fnmadd``    ``UcFpu``     f   f    f    f
``fadd``, ``fsub``, ``fmul``, ``fdiv``          ``UcFpu``     f   f    f
``fsgnj``, ``fsgnjn``, ``fsgnjx``               ``UcFpu``     f   f    f
``fmin``, ``fmax``                              ``UcFpu``     f   f    f
``fsqrt``, ``fcvt.s.d``, ``fcvt.d.s``           ``UcFpu``     f   f
``feq``, ``flt``, ``fle``                       ``UcFpu``     x   f    f
``fclass``, ``fmv.x.w``, ``fmv.x.d``            ``UcFpu``     x   f
``fcvt.w.*``, ``.wu.*``, ``.l.*``, ``.lu.*``    ``UcFpu``     x   f
``fcvt.*.w``, ``.*.wu``, ``.*.l``, ``.*.lu``    ``UcFpu``     f   x
``fmv.w.x``, ``fmv.d.x``                        ``UcFpu``     f   x
==============================================  ============  ==  ===  ===  ===  ===

An integer ``rd`` of ``x0`` (``feq`` into ``x0``, for example) is invalid
like any other.

System
~~~~~~

=======================================  ============  ============  ==  ===  ===  =====
Instruction                              ``uclass``    ``fn``        rd  rs1  rs2  imm
=======================================  ============  ============  ==  ===  ===  =====
``csrrw``, ``csrrs``, ``csrrc``          ``UcCsr``                   x   x         CSR
``csrrwi``, ``csrrsi``, ``csrrci``       ``UcCsr``                   x             CSR
``fence``                                ``UcFence``                               fence
``fence.i``                              ``UcFenceI``                              none
``ecall``                                ``UcSystem``  ``FnEcall``                 none
``ebreak``                               ``UcSystem``  ``FnEbreak``                none
``mret``                                 ``UcSystem``  ``FnMret``                  none
``sret``                                 ``UcSystem``  ``FnSret``                  none
``wfi``                                  ``UcSystem``  ``FnWfi``                   none
``sfence.vma``                           ``UcSystem``  ``FnSfence``      x    x    none
=======================================  ============  ============  ==  ===  ===  =====

The immediate CSR forms keep their 5-bit immediate in ``insn[19:15]`` and
read no register. ``fence`` and ``fence.i`` ignore their ``rd`` and ``rs1``
fields, as the base ISA requires, and read and write no register. Every
``fm``, ``pred`` and ``succ`` value of ``fence`` is legal, so ``fence.tso``
and ``pause`` are ordinary ``UcFence`` micro-ops.

Compressed instructions
-----------------------

A compressed instruction is expanded to the 32-bit instruction that the
RISC-V Instruction Set Manual, Volume I, chapter on the C extension, lists as
its equivalent, with the immediate re-encoded in the 32-bit format. Where the
choice of expansion is open it is fixed as below (``r'`` is register
``8 + r``).

==========================================  ============================================
Compressed                                  Expansion
==========================================  ============================================
``c.addi4spn``                              ``addi rd', x2, nzuimm``
``c.nop``                                   ``addi x0, x0, 0``
``c.addi``                                  ``addi rd, rd, nzimm``
``c.li``                                    ``addi rd, x0, imm``
``c.addi16sp``                              ``addi x2, x2, nzimm``
``c.lui``                                   ``lui rd, nzimm``
``c.srli``, ``c.srai``, ``c.andi``          ``srli``, ``srai``, ``andi rd', rd', imm``
``c.sub``, ``c.xor``, ``c.or``, ``c.and``   ``sub``, ``xor``, ``or``, ``and rd', rd', rs2'``
``c.subw``, ``c.addw``                      ``subw``, ``addw rd', rd', rs2'``
``c.addiw``                                 ``addiw rd, rd, imm``
``c.j``                                     ``jal x0, offset``
``c.beqz``, ``c.bnez``                      ``beq``, ``bne rs1', x0, offset``
``c.slli``                                  ``slli rd, rd, shamt``
``c.jr``                                    ``jalr x0, 0(rs1)``
``c.mv``                                    ``add rd, x0, rs2``
``c.ebreak``                                ``ebreak``
``c.jalr``                                  ``jalr x1, 0(rs1)``
``c.add``                                   ``add rd, rd, rs2``
``c.lw``, ``c.ld``, ``c.fld``               ``lw``, ``ld``, ``fld rd', off(rs1')``
``c.sw``, ``c.sd``, ``c.fsd``               ``sw``, ``sd``, ``fsd rs2', off(rs1')``
``c.lwsp``, ``c.ldsp``, ``c.fldsp``         ``lw``, ``ld``, ``fld rd, off(x2)``
``c.swsp``, ``c.sdsp``, ``c.fsdsp``         ``sw``, ``sd``, ``fsd rs2, off(x2)``
==========================================  ============================================

HINT encodings (for example ``c.addi`` with a zero immediate, ``c.li`` or
``c.mv`` into ``x0``, ``c.slli`` by zero) are legal and expand by the same
rules. So ``c.li x0, 5`` becomes ``addi x0, x0, 5``, a ``UcAlu`` micro-op with
``rd`` invalid and ``rs1`` valid (``x0``).

Illegal encodings
-----------------

An illegal instruction becomes one micro-op of class ``UcIllegal``. It
carries ``pc``, ``ftq``, ``offset``, ``rvc``, ``pred_taken`` and
``block_end`` as any micro-op, ``insn`` as given in the field table (the raw
bits, so that the back end can report them as the trap value), and
``funct3`` and ``funct7`` taken from that ``insn``. Every other field is
zero: ``fn`` ``FnAdd``, ``word`` 0, all four register references invalid,
``imm`` 0, ``crack_idx`` 0 and ``crack_last`` 1.

A compressed encoding is illegal when it is one of the following.

==================================================  ===============================
Encoding                                            Illegal when
==================================================  ===============================
``c.addi4spn`` (includes the all-zero parcel)       ``nzuimm`` is zero
quadrant 0, ``funct3`` 100                          always
``c.addiw``                                         ``rd`` is ``x0``
``c.addi16sp``                                      the immediate is zero
``c.lui`` (any ``rd`` other than ``x2``)            the immediate is zero
quadrant 1, ``funct3`` 100, bits 12:10 = 111        bits 6:5 are 10 or 11
``c.lwsp``, ``c.ldsp``                              ``rd`` is ``x0``
``c.jr``                                            ``rs1`` is ``x0``
==================================================  ===============================

A 32-bit encoding is illegal when it is not one of the instructions in the
tables above. In particular:

* every opcode outside RV64GC, including the custom opcodes and the opcodes
  of 48-bit and longer instructions;
* ``funct7`` values other than those of the listed ``OP`` and ``OP-32``
  instructions, shifts in ``OP-IMM`` other than ``insn[31:26]`` = ``000000``
  (``slli``, ``srli``) or ``010000`` (``srai``), and shifts in ``OP-IMM-32``
  other than ``insn[31:25]`` = ``0000000`` or ``0100000`` (``sraiw``);
* load ``funct3`` 7, store ``funct3`` 4 to 7, branch ``funct3`` 2 and 3,
  ``jalr`` with ``funct3`` not zero, ``flw``/``fld``/``fsw``/``fsd`` with
  ``funct3`` other than 2 and 3;
* ``MISC-MEM`` with ``funct3`` other than 0 and 1;
* ``AMO`` with ``funct3`` other than 2 and 3, with ``insn[31:27]`` not one of
  the eleven listed operations, and ``lr`` with ``rs2`` not ``x0``;
* a floating-point format (``insn[26:25]``) of 10 or 11, a rounding mode
  of 5 or 6 in any instruction that has a rounding-mode field, a ``funct3``
  outside the listed ones for ``fsgnj``, ``fmin``, ``fmax``, the compares,
  ``fclass`` and ``fmv``, an ``rs2`` field other than zero for ``fsqrt``,
  ``fclass`` and ``fmv``, other than 1 for ``fcvt.s.d`` and 0 for
  ``fcvt.d.s``, and above 3 for the integer conversions;
* ``SYSTEM`` with ``funct3`` 4, and with ``funct3`` 0 anything other than
  the exact encodings of ``ecall`` (0x00000073), ``ebreak`` (0x00100073),
  ``sret`` (0x10200073), ``mret`` (0x30200073) and ``wfi`` (0x10500073), or
  ``sfence.vma`` (``insn[31:25]`` = ``0001001``, ``rd`` = ``x0``).

Fetch faults
------------

An instruction that predecode marks with a fault (``fault`` not
``FaultNone``) becomes one micro-op of class ``UcFault`` and its bits are
not decoded. It carries ``pc``, ``ftq``, ``offset``, ``rvc``, ``pred_taken``
and ``block_end``, and ``fault`` and ``fault_second`` as predecode gave
them. Every other field is zero: ``insn``, ``funct3`` and ``funct7`` 0,
``fn`` ``FnAdd``, ``word`` 0, all register references invalid, ``imm`` 0,
``crack_idx`` 0 and ``crack_last`` 1. The trap value is ``pc``, or ``pc + 2``
when ``fault_second`` is set. When the first parcel itself lies in the faulting
part, its bytes are never fetched, so the size of the instruction is unknown
and ``rvc`` is 1.
