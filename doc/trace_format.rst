Program traces
==============

The testbench replays the retired path of six bare-metal RV64GC programs. Each program is compiled with the RISC-V cross compiler, run on Spike
with commit logging, and converted into a trace of retired instructions and an
image of its memory. The back-end model follows the trace on the true path, and
the I-cache model and the wrong-path walker read instructions from the image.

Programs
--------

The sources are in ``dv/tests/cases/programs``.

.. list-table::
   :header-rows: 1

   * - Program
     - Content
   * - ``switch_interp``
     - Bytecode interpreter with a ``switch`` in a loop. One jump table and one
       indirect jump dispatch every bytecode.
   * - ``threaded_interp``
     - The same bytecode machine with computed-goto dispatch. Each handler
       ends in its own indirect jump, and 15 dispatch sites are reached.
   * - ``sort``
     - Quicksort with a median-of-three pivot and insertion sort for ranges of
       12 or fewer, on 600 random values. A pass over the sorted values then
       splits random picks into two sums with an if/else.
   * - ``hash_probe``
     - Open-addressing table of 1,024 slots with linear probing. It inserts 560
       random keys and performs 1,000 lookups, about half of which miss.
   * - ``binary_search``
     - Lower-bound search of 600 keys in 1,024 sorted random values, about half
       of which are absent.
   * - ``large_interp``
     - Bytecode interpreter with 256 large handlers, whose code is about five
       times the 32 KiB I-cache. One indirect call dispatches every bytecode.

Both interpreters run one bytecode program, held in ``vm.h``. It counts the
primes below 100 by trial division in a bytecode subroutine, sums the Collatz
steps of the starts below 20, and accumulates a floating-point blend of the
intermediate results in an f register. The remainder bytecode calls a native
function, which places calls and returns inside the dispatch loop.

The handlers of ``large_interp`` are stamped out by macros in its source.
Each is a straight-line function of 44 arithmetic steps on two 64-bit values,
with its own constants, shifts and step order, so the compiler cannot merge
any two of them. They take 600 to 634 bytes each and 157,296 bytes together,
and the program has 160,160 bytes of text (``riscv64-unknown-elf-size``). The
bytecode program holds every handler once, in an order shuffled by the
fixed-seed generator, and runs twice. Each handler is therefore fetched twice,
and every line of its code is evicted from a 32 KiB cache before its next
visit. The program keeps the value before every bytecode and recomputes 16
bytecodes, picked at random, with a loop that steps the constants and shifts
of the handler at run time.

The data-dependent if/else hammocks that merge-point prediction targets are the
compare-and-halve step of ``binary_search``, and the pivot choice and the final
split of ``sort``. All programs call non-inlined functions.

The random data comes from a fixed-seed xorshift generator in ``runtime.c``,
and a rebuild gives the same trace. Each program checks its own result against a
second computation (a native reference, a sortedness and checksum pass, or the
known number of present keys) and returns a non-zero exit code on a mismatch.

Building the traces
-------------------

You install the tools once with ``make traces-deps``, which needs root for
``apt-get``. It installs the Debian packages ``gcc-riscv64-unknown-elf`` and
``device-tree-compiler`` (Spike calls ``dtc`` at start-up), and the PyPI
package ``spike`` 0.0.5.dev20 into ``build/venv``. That package ships a Spike
binary and is built for CPython 3.11 only. If ``python3`` is another version,
set ``TRACE_PYTHON`` to a Python 3.11 interpreter.

``make traces`` then compiles each program, runs it on Spike and converts the
log. It prints one line per step and a summary at the end. The files are
written to ``build/traces``:

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``<name>.elf``
     - Linked program
   * - ``<name>.log``
     - Spike commit log
   * - ``<name>.trace``
     - Retired instructions, the format below
   * - ``<name>.hex``
     - Program image, the format below
   * - ``<name>.stats``
     - Instruction and branch counts

The target fails if the compiler, Spike or ``dtc`` is missing, if a program
exits with a non-zero code, or if a converter check fails. The traces are
generated files and are never committed. ``make test`` builds them first, and
so does every CI run, from the sources in ``dv/tests/cases/programs``.

Program environment
-------------------

The programs are compiled with ``-march=rv64gc -mabi=lp64d -mcmodel=medany
-O2`` and linked by ``link.ld`` at 0x80000000, the start of Spike's memory.
The start-up code in ``crt0.S`` sets the global and stack pointers, points
``mtvec`` at a trap exit, enables the FPU in ``mstatus``, clears bss and calls
``main``. It then writes ``(code << 1) | 1`` to ``tohost`` and spins at the
symbol ``halt`` until Spike stops. A trap exits with code 255. The stack is 16
KiB above bss.

Spike runs five instructions of its boot ROM at 0x1000 before it jumps to
0x80000000. The converter drops them, and the trace starts at 0x80000000 in
machine mode.

Trace format
------------

A trace is a text file. Lines that begin with ``#`` are a header that gives the
program name, the image base, the instruction count and the field names. Each
other line is one retired instruction, in retire order, with four fields
separated by single spaces:

.. list-table::
   :header-rows: 1

   * - Field
     - Format
     - Content
   * - ``pc``
     - 16 hex digits
     - Address of the instruction
   * - ``insn``
     - 8 hex digits
     - Instruction word. A compressed instruction has its 16-bit parcel in the
       low half and zero in the high half.
   * - ``length``
     - decimal, 2 or 4
     - Instruction length in bytes
   * - ``rd``
     - decimal, -1 to 63
     - Destination register written, 1 to 31 for x1 to x31 and 32 to 63 for f0
       to f31. A write to x0 and an instruction with no destination give -1.

The next PC of an instruction is the ``pc`` of the following line. The last
line is the first retirement of the jump at ``halt``, which jumps to itself.
Loads, stores and CSR writes are not recorded. These three lines of a trace
show a compressed write to x5, a write to f8 and the exit jump:

.. code-block:: text

   000000008000001c 00006289 2 5
   00000000800000ea f2000453 4 40
   0000000080000054 0000a001 2 -1

In the testbench, read each line with ``$fgets``, skip lines that begin with
``#``, and parse the rest with ``$sscanf(line, "%h %h %d %d", ...)``.

Image format
------------

The image is a ``$readmemh`` file of 64-bit words. Its first line is a ``//``
comment with the base address and the word count. Word *i* holds the bytes
from base + 8 *i* to base + 8 *i* + 7, little-endian, with the lowest address
in bits 7:0. The base is 0x80000000 for all programs. The image covers the
loaded sections (code, read-only data including jump tables, ``tohost`` and
initialized data) with gaps filled with zeros. Bss and the stack are not
included. A wrong path that leaves the image finds no instructions there.

Converter checks
----------------

``dv/scripts/trace_convert.py`` reads the ELF file for the segments and the
``tohost`` and ``halt`` symbols. It fails when any of these holds:

* A log line cannot be parsed.
* A PC after the boot ROM lies outside the image, or a retired instruction
  differs from the image at its PC.
* An instruction is followed by a PC that it cannot reach (a non-branch that
  does not fall through, or a direct jump or branch to another target). This
  reveals a gap in the log or a trap.
* The trace never reaches ``halt``, or the last store to ``tohost`` before it
  does not encode exit code 0.
* The instruction count lies outside 20,000 to 150,000.

Spike runs with a limit of 1,000,000 instructions. A program that does not
terminate stops there without reaching ``halt`` and fails the check.

Measured traces
---------------

These counts were measured by ``make traces``. A call is a ``jal`` or ``jalr``
that writes x1 or x5. A return is a ``jalr`` that reads x1 or x5 and is not a
call with the same source and destination. An indirect jump is any other
``jalr``. The ``jal`` column includes direct calls, and the ``jalr`` column
includes returns and indirect jumps. The dispatch of ``large_interp`` is an
indirect call, which writes x1 and is counted as a call (512 of its 1,329
calls).

.. list-table::
   :header-rows: 1

   * - Program
     - Instructions
     - Conditional
     - Taken
     - ``jal``
     - ``jalr``
     - Calls
     - Returns
     - Indirect jumps
   * - ``switch_interp``
     - 90,746
     - 5,358
     - 1,242
     - 6,645
     - 3,695
     - 237
     - 237
     - 3,458
   * - ``threaded_interp``
     - 55,290
     - 1,900
     - 1,072
     - 413
     - 3,695
     - 237
     - 237
     - 3,458
   * - ``sort``
     - 98,381
     - 13,600
     - 7,614
     - 3,510
     - 2,566
     - 2,566
     - 2,566
     - 0
   * - ``hash_probe``
     - 122,032
     - 9,723
     - 4,888
     - 6,779
     - 4,682
     - 4,682
     - 4,682
     - 0
   * - ``binary_search``
     - 121,687
     - 18,252
     - 11,248
     - 7,475
     - 2,226
     - 2,226
     - 2,226
     - 0
   * - ``large_interp``
     - 142,767
     - 4,822
     - 2,257
     - 2,132
     - 1,841
     - 1,329
     - 1,329
     - 0

The programs run in machine mode with one address space. The traces contain
no ASID change, SFENCE.VMA or FENCE.I.
