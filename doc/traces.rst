Retire traces
=============

The testbench drives the retire port from traces. A trace lists the
instructions of one program in retire order, with the privilege level and, for
loads, the virtual address and the value written to the destination register.
Kernel traces are produced by running the team's kernels under
``qemu-riscv64`` and converting its per-instruction log. Synthetic traces are
written by a generator with fixed seeds and cover input that the kernels never
produce. No trace is kept in the repository. ``make traces`` builds every
trace from its source into ``build/traces/<name>.trace``.

Trace format
------------

A trace is a text file with one retired instruction per line. Each line holds
five hexadecimal fields separated by single spaces, written without a ``0x``
prefix. The generators write ``insn`` as exactly eight digits and the other
fields without leading zeros, and a reader must accept any width.

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Field
     - Bits
     - Content
   * - ``pc``
     - 64
     - Address of the instruction.
   * - ``insn``
     - 32
     - Instruction encoding. Compressed instructions never appear.
   * - ``priv``
     - 2
     - Privilege level: 0 (U), 1 (S) or 3 (M).
   * - ``va``
     - 64
     - For a load (opcode ``0000011`` or ``0000111``), the virtual address
       ``rs1 + imm`` with ``rs1`` read before the instruction. 0 for every
       other instruction.
   * - ``value``
     - 64
     - For an integer load, the 64-bit value written to ``rd`` after sign or
       zero extension (0 when ``rd`` is ``x0``). For ``flw`` and ``fld``, the
       loaded bits zero-extended, without the NaN boxing of ``flw``. 0 for
       every other instruction.

Lines that start with ``#`` are comments. Every trace begins with three of
them: the trace name (``# kernel spmv``), the generator with its qemu version
and options or its seed, and the field names.

Kernels
-------

The kernels are freestanding C in ``dv/kernels/``. Each is built with
``riscv64-unknown-elf-gcc -O2 -march=rv64imafd -mabi=lp64d`` and linked
statically with ``crt0.S``, which sets ``gp``, switches to a 16 KiB stack in
``.bss`` and calls ``main``. ``main`` returns 0 only when its own result check
passes, and ``crt0.S`` passes that to the Linux ``exit`` system call (93).
The private stack keeps stack addresses, and so the traces, identical from
run to run, because qemu places its own stack at a host-dependent address.
Every kernel generates its data with a xorshift64 generator from a fixed seed.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Name
     - Walk
     - Main loads
     - Expected links
   * - ``spmv``
     - CSR matrix-vector product, 640 rows, 8 to 16 entries per row, 4096
       columns, two passes of ``y += A x``.
     - ``row_ptr`` (``lw``), ``col_idx`` (``lwu``, stride 4), ``val``
       (``fld``, stride 8), ``x[col]`` (``fld``).
     - ``col_idx`` to ``x[col]`` with alpha 8 on a stride-confident
       producer (run-ahead). ``row_ptr`` to the first ``col_idx`` and
       ``val`` of a row (alpha 4 and 8).
   * - ``list``
     - 4096 nodes of 16 bytes, linked in shuffled order, walked three times to
       the null end.
     - ``next`` (``ld``, offset 0) and ``value`` (``ld``, offset 8) per node.
       The shuffle reads ``order[]``.
     - Self-link ``next`` to ``next`` (alpha 1, beta 0) and ``next`` to
       ``value`` (alpha 1, beta 8). Hop chase, ended by the null pointer.
   * - ``tree``
     - Binary search tree of 512 nodes of 32 bytes, built by 512 inserts,
       then 1200 lookups, half of them misses.
     - ``key`` (offset 0), ``left`` (8), ``right`` (16) and ``payload`` (24),
       all ``ld``. ``keys[]`` at random indices.
     - ``left`` and ``right`` to the next node's ``key`` (beta 0),
       ``left`` (beta 8) and ``right`` (beta 16). The path through the tree
       switches between the two producers at every node.
   * - ``hash``
     - 512 buckets with chains of 24-byte entries (2048 entries), 4000
       lookups, one in three for a missing key.
     - ``query[]`` (``ld``, stride 8), the bucket head, then ``key`` (0),
       ``value`` (8) and ``next`` (16) along the chain.
     - No link from the query key to the bucket head (the hash is not
       linear). Bucket head and ``next`` to ``key`` (beta 0), ``next`` to
       ``next`` (beta 16), ``value`` (beta 8) on a hit.
   * - ``isort``
     - Counting sort of 4096 items with 256 key values through a shuffled
       index array, then an order check.
     - ``indices[i]``, ``key[indices[i]]``, ``count[key]``, ``sorted[i]``,
       ``key[sorted[i]]`` (``lw`` and ``lwu``).
     - ``indices`` to ``key`` (alpha 4), ``key`` to ``count`` (alpha 4),
       ``sorted`` to ``key`` (alpha 4). Producers ``indices`` and ``sorted`` are
       stride-confident.
   * - ``stride``
     - 96 by 128 matrix of doubles walked by rows and by columns, one field
       of 4096 40-byte records.
     - ``fld`` at strides 8 and 1024, ``ld`` at stride 40.
     - None. Stride prefetches only.
   * - ``spmv8``
     - CSR matrix-vector product with the row loop unrolled by 8, 512 rows of
       8, 16 or 24 entries, 4096 columns, two passes of ``y += A x``. The
       entry index runs on from row to row, and ``row_ptr[i + 1]`` only
       bounds it.
     - 26 load PCs: eight ``col_idx`` (``lwu``, stride 32 each), eight
       ``val`` (``fld``, stride 64 each) and eight ``x[col]`` (``fld``) per
       step, ``row_ptr`` (``lw``, stride 4) and ``y`` (``fld``, stride 8)
       per row.
     - Each ``col_idx`` load to its ``x[col]`` load with alpha 8 on a
       stride-confident producer (run-ahead).
   * - ``spmv8_rows``
     - As ``spmv8``, with each row's entries addressed from ``row_ptr[i]``.
     - 27 load PCs, as ``spmv8`` with a second ``row_ptr`` load.
     - As ``spmv8``, and ``row_ptr[i]`` to all sixteen ``col_idx`` and
       ``val`` loads of every step of the row, which keeps up to 24
       observations waiting for their producers.
   * - ``colscan``
     - Column scan of 2048 rows over twelve columns, six of them dictionary
       codes, with a date predicate applied as a mask so that every column
       is read on every row, two passes.
     - 19 load PCs: one per column at strides 1 (``lbu``), 2 (``lhu``), 4
       (``lw``, ``lwu``) and 8 (``ld``, ``fld``), one per dictionary
       (``ld``) and a stack reload of stride 0.
     - Each code column to its dictionary with alpha 8. Producers are
       stride-confident (run-ahead).

The counts below were measured with ``make traces`` (gcc 14.2.0, qemu
10.0.13). The instruction count includes data generation.

.. list-table::
   :header-rows: 1

   * - Trace
     - Instructions
     - Loads
     - User loads
   * - ``spmv``
     - 429,684
     - 51,446
     - 51,446
   * - ``list``
     - 217,111
     - 36,862
     - 36,862
   * - ``tree``
     - 140,233
     - 39,570
     - 39,570
   * - ``hash``
     - 210,820
     - 39,245
     - 39,245
   * - ``isort``
     - 283,925
     - 41,215
     - 41,215
   * - ``stride``
     - 277,686
     - 41,185
     - 41,185
   * - ``spmv8``
     - 407,653
     - 52,806
     - 52,806
   * - ``spmv8_rows``
     - 408,674
     - 53,830
     - 53,830
   * - ``colscan``
     - 637,721
     - 93,479
     - 93,479

qemu-user in place of Spike
---------------------------

Spike with ``--log-commits`` is the intended source of kernel traces, but it
is not packaged in the registries these machines reach. The traces are
therefore produced with ``qemu-riscv64`` from the Debian package
``qemu-user``, which runs a static RV64 ELF in user mode with Linux system
call emulation. It executes the same user-mode instruction stream but has no
privileged state. Every instruction therefore retires with ``priv`` 0, and no
kernel, page table, interrupt or trap is seen. No Spike trace was available to
compare against. Supervisor and machine
mode traffic comes from the synthetic traces only.

``dv/scripts/qemu_trace.py`` runs qemu as::

   qemu-riscv64 -one-insn-per-tb -d in_asm,cpu,fpu,nochain -D /dev/fd/N kernel.elf

With one instruction per translation block and chaining disabled, qemu dumps
the integer and FP registers before every executed instruction, and
``in_asm`` logs the encoding of every instruction when it is first
translated. The state after an instruction is the dump before the next one.
The log (about 1 GB for ``spmv``) is read from a pipe and never written to
disk. The converter stops with an error when:

* the kernel exits with a non-zero status (its result check failed),
* an executed pc has no logged encoding, or an encoding is compressed,
* the next pc does not follow from the instruction (pc + 4, a branch target
  or a ``jal`` target), which would show a lost register dump,
* a load is the last logged instruction, so its value is not known.

``qemu_trace.py --log`` converts a saved log instead, and ``--summary``
prints the counts of existing traces.

The converter is checked by ``make traces-check`` against
``dv/tests/cases/trace_check/``. ``loads.S`` is a short program linked at
fixed addresses by ``loads.ld``, and ``loads.trace`` is its trace written by
hand from the program. The check converts the program and compares every
non-comment line. The program covers every integer load width and sign,
``flw`` (NaN-boxed in the register) and ``fld``, a negative offset, base and
destination registers above ``x15``, a load to ``x0``, a pointer chase with
``rd`` equal to ``rs1`` through code that is already translated, and
``jal``/``ret``.

Synthetic traces
----------------

``dv/scripts/synth_trace.py`` writes each synthetic trace from a small
program that it interprets as it goes. It keeps the register file and a
memory image, so every load address, loaded value and branch outcome is
consistent with the real RV64 encodings in the trace (``ld``, ``lw``,
``add``, ``addi``, ``slli``, ``bne``, ``lui`` and so on), and the dependence
decode sees real register fields. Code sits at ``0x10000`` in user mode, at
``0xffffffff80201000`` in supervisor mode and at ``0x80000000`` in machine
mode.

.. list-table::
   :header-rows: 1
   :widths: 14 6 80

   * - Name
     - Seed
     - Content
   * - ``rand_values``
     - 101
     - An array of 64-bit garbage values read in pairs. The low two bits of
       the first value choose a path. In a quarter of the pairs the first
       value is dereferenced at offset 16, in another quarter the second
       value is scaled by 8 as an index into a table whose word is then
       dereferenced at offset 4, and the rest use neither. Values are
       uniform 64-bit (half), user-range, kernel-range, in the null page,
       next to the canonical boundary, or zero. This is the trace for the
       noise target.
   * - ``null_lists``
     - 102
     - 500 null-terminated lists of 16-byte nodes at shuffled addresses, most
       3 to 24 nodes long, one in ten empty or up to two nodes, walked twice
       from a head array.
   * - ``cyclic_lists``
     - 103
     - Cycles of 1 (a node that points to itself), 2, 3, 64 and 1500 nodes,
       each walked for 2500 steps by one counted loop.
   * - ``noncanonical``
     - 104
     - Two 1500-node lists whose pointers carry a tag in bits 63:48 (one
       tag for the whole list, then a random tag per node), stripped with
       ``slli``/``srli`` before use, so the link beta falls outside the
       48-bit range. 100 lists that end on a sentinel instead of null
       (``0x8000000000000000``, ``0x7fffffffffffffff``,
       ``0xdead000000000000`` and the kernel address
       ``0xfffffffffffffff0``). A 256-node cycle that fills the last user
       page below ``0x800000000000``.
   * - ``index_wrap``
     - 105
     - 8000 64-bit indices with a bounds check, into a table of 8-byte
       elements misaligned by 4, so one element in 512 spans a page. After
       400 in-range indices, three in ten are out of range, so the consumer
       load is skipped while ``8 * v + beta`` lies at 2\ :sup:`43`, wraps past
       2\ :sup:`64`, falls just below the table, reaches 2\ :sup:`47` or is
       random. Then 6000 signed 32-bit indices from -1024 to 1023 around a
       page boundary, so negative ones reach the page below.
   * - ``supervisor``
     - 106
     - A user walk of a 4096-node cycle, eight nodes at a time, followed by
       an ``ecall`` into supervisor code that loads through the user's node
       pointer, indexes a kernel table with a user value and returns a user
       pointer that the user code then loads through. Every sixteenth
       round a machine-mode timer handler loads and stores ``mtimecmp``. The
       interrupt retires no instruction of its own, so the pc jumps to the
       handler without a branch.

The synthetic traces do not model faults. A load of a garbage address in
``rand_values`` retires with that address, although a core would take a
page fault there.

.. list-table::
   :header-rows: 1

   * - Trace
     - Instructions
     - Loads
     - User loads
   * - ``rand_values``
     - 78,644
     - 22,513
     - 22,513
   * - ``null_lists``
     - 51,913
     - 24,952
     - 24,952
   * - ``cyclic_lists``
     - 62,529
     - 25,000
     - 25,000
   * - ``noncanonical``
     - 53,414
     - 19,296
     - 19,296
   * - ``index_wrap``
     - 96,735
     - 25,681
     - 25,681
   * - ``supervisor``
     - 57,312
     - 22,062
     - 17,000

Make targets
------------

``dv/traces.mk`` is included by the top ``Makefile``. ``TRACE_NAMES`` lists
every trace, kernels first.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``traces``
     - Builds every ``build/traces/<name>.trace`` and prints its instruction,
       load and user-load counts.
   * - ``traces-check``
     - Converts ``loads.S`` and compares it with the hand-written trace.
       Fails on any difference.

Both targets need ``riscv64-unknown-elf-gcc`` (Debian package
``gcc-riscv64-unknown-elf``) and ``qemu-riscv64`` (``qemu-user``), and fail
with a message naming the missing package when either is absent. The
synthetic traces need Python 3 only. ``make -j8 traces`` took about 23 seconds, most
of it in qemu logging ``spmv``.
