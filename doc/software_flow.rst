Software reference flow
=======================

The software reference flow runs real RV64GCV code on Spike, the RISC-V ISA
simulator, and uses its results as expected values in two ways. A sweep
program executes ``vfrec7`` and ``vfrsqrt7`` on about a million inputs, and
the results are compared with the estimate functions of the reference model.
Small test programs are run with ``--log-commits``, and their vector
instruction stream is checked against the reference model and then replayed
into ``spw_vpu``. Every program is built with ``riscv64-unknown-elf-gcc``
(``-march=rv64gcv_zvfh_zvbb_zvbc_zvkg_zvkned_zvknhb_zvksed_zvksh_zvkt
-mabi=lp64d -mcmodel=medany``) and runs bare-metal under the linker script
``dv/sw/link.ld``.

Simulator
---------

Spike is taken from the PyPI package ``spike`` (version 0.0.5.dev20), which
carries a complete Spike executable (``riscv/data/bin/spike``) beside its
Python bindings. Program traces run with
``--isa=rv64gcv_zvfh_zvfbfmin_zvfbfwma_zvbb_zvbc_zvkg_zvkned_zvknhb_zvksed_zvksh_zvkt_zvl512b``,
which gives RVV 1.0 with Zvfh, the BF16 conversions, the BF16 widening
multiply-add, the vector bit-manipulation and carry-less multiply
instructions and the vector cryptography extensions at VLEN 512, the
configuration of the block. The estimate sweep runs with
``--isa=rv64gcv_zvfh_zvbb_zvbc_zvkg_zvkned_zvknhb_zvksed_zvksh_zvkt_zvl512b``.
This Spike accepts every one of these extension names and executes every
element-group instruction. Only the executable is used. The wheel is built for CPython 3.11, so
``dv/sw/install_spike.sh`` fetches it with ``pip download`` for that tag and
unpacks the executable into ``build/sw/spike``, which works whatever Python
the host has. You can point the flow at another Spike by setting ``SPIKE``.
A ``spike`` on ``PATH`` is used when neither is present.

``qemu-riscv64`` was the fallback, but it was not needed. Spike logs every
register write of every instruction, which QEMU cannot do without a debugger
attached.

Running the flow
----------------

``make test-sw`` runs ``dv/sw/run_sw.sh``, which builds in ``build/sw``. It
prints one ``PASS``, ``FAIL`` or ``KNOWN FAILURE`` line per test and ends
with ``N passed, M failed``. A missing Spike, cross compiler or Verilator
fails every test. Known failures are read from
``dv/tests/cases/known_failures.txt`` and do not fail the target.

.. list-table::
   :header-rows: 1

   * - Test
     - What it compares
   * - ``sw_estimate_sweep``
     - Spike's ``vfrec7`` and ``vfrsqrt7`` results and flags with
       ``fp_rec7`` and ``fp_rsqrt7`` of ``spw_ref_fp_pkg``
   * - ``sw_ref_<program>``
     - Every vector register write, scalar result and logged vector CSR of
       the program with ``ref_model``, then the final registers and every
       byte the vector stores wrote
   * - ``sw_replay_<program>``
     - The reports, final registers and stored bytes of ``spw_vpu`` with
       Spike's and with ``ref_model``, for the same program

The two reference testbenches are built at the start, and the replay runs on
the top-level testbench that ``make tb-top`` builds once for ``make
test-top``, ``make test-sw`` and ``make coverage`` (``build/tb/obj``). With
``tb_top`` already built and ``JOBS=3`` the whole target took 61 s to 69 s,
and 80 s when the two reference testbenches were built from scratch.

Estimate sweep
--------------

``dv/sw/estimate_sweep.py`` chooses the inputs, ``dv/sw/estimate_sweep.c``
runs each at ``vl`` = 1 with ``fflags`` cleared first, so the flags belong to
one input, and Spike writes the results through its ``+signature`` dump. The
same script then joins inputs and results into the vector file that
``tb_estimate_sweep`` reads.

.. list-table::
   :header-rows: 1

   * - Format
     - Inputs
     - Rounding modes
   * - f16
     - All 65,536 encodings
     - ``vfrec7`` in all five, ``vfrsqrt7`` in RNE and one other
   * - f32
     - Every exponent with every 7-bit table index, low bits zero and
       random, plus all ones at four exponents
     - RNE, and all five for values near either end of the exponent range
   * - f64
     - Every exponent with eleven table indices, and every index at eleven
       exponents around zero, the bias and the top
     - As f32
   * - f32, f64
     - Every subnormal leading-one position with every 7-bit pattern below
       it, both signs
     - All five
   * - all
     - Zeros, infinities, quiet and signaling NaNs of both signs, the
       smallest and largest normals and subnormals
     - All five

``vfrec7`` depends on the rounding mode only where it overflows, which is
for subnormal inputs with two or more leading zeros, so the other modes are
run on the inputs near the ends of the range.

The sweep is part of every ``make test``, through ``test-sw``, with Spike
taken from the ``SPIKE`` variable that ``.ci/run`` sets. Its last run
compared 1,007,532 inputs (458,752 at f16, 324,748 at f32 and 224,032 at
f64) with the model and found no difference in any result or flag.

Program traces
--------------

``dv/sw/spike_trace.py`` runs a program with ``--log-commits`` and follows
the scalar registers through the log. For every vector instruction (major
opcodes OP-V and OP-VE and the vector loads and stores), and every
CSR instruction that names a CSR the core forwards, it writes the instruction
word, the values of ``rs1``, ``rs2`` and ``frs1`` before the instruction,
and what Spike logged for it: the vector registers written, the scalar
result (``x`` or ``f`` register) and the vector CSRs. It adds the memory
image of the ELF file, Spike's final vector registers and the last value of
every byte that a vector store wrote. The program ends with a store to
``tohost``, and a non-zero exit code fails the trace.

The reference testbench (``tb_sw_ref``) steps ``ref_model`` through the
trace with a flat memory initialized from the image and identity
translation.

The replay runs the test ``spike_trace`` of the top-level testbench
(``tb_top``) with ``+trace=FILE``, the same harness that runs the Spike
programs of ``make test-top``. It zeroes every register, writes the image to
memory behind the TLB model's mapping and runs the AXI model with random
latency and cross-ID reordering. The core model issues the trace with its
operands and up to 32 instructions unreported, and four ``vs8r.v``
instructions store every register at the end. Every report is checked
against ``ref_model`` and must be clean, with Spike's scalar result where
Spike wrote one. The testbench then drains the block and compares the
stored registers and every stored byte with Spike. A program whose reports
stop for longer than the testbench's watchdog allows (20,000 cycles plus
1,024 times the sum of the AXI model's longest latency and 8 cycles) fails as a hang. The top-level verification document
describes the testbench itself.

Test programs
-------------

The programs live in ``dv/tests/cases/programs``, one assembly file each,
with a ``main`` that returns 0. Every program first clears all 32 vector
registers, because Spike starts them at zero and the block does not.

.. list-table::
   :header-rows: 1

   * - Program
     - Content
   * - ``saxpy_fp``
     - Strip-mined SAXPY in e32 at LMUL=2 (``vle32``, ``vfmacc.vf``,
       ``vse32``), FP multiply, add, sign injection, min, max, compare and
       merge, then ``vfwmacc`` and ``vfwadd`` from FP16 with subnormal inputs
       in RTZ, and ``vfmv.f.s``, ``vfmv.s.f`` and ``fflags`` reads
   * - ``int_mix``
     - Integer add, subtract, logic, shifts, min and max in all three operand
       forms at LMUL=4, compares into masks, a masked add, ``vmerge``, mask
       logicals, ``vmv.x.s`` and ``vmv.s.x`` at e64 and e8, CSR reads of
       ``vl``, ``vtype`` and ``vlenb``, whole-register loads, stores and
       moves, ``vlm.v``, ``vsm.v`` and a masked unit-stride load
   * - ``ref_mix``
     - Integer multiply, divide and fixed point (``vxsat``, ``vxrm``),
       ``vrgather``, slides, ``vcompress``, ``viota``, ``vcpop.m``,
       ``vfirst.m``, ``vmsbf.m``, integer and FP reductions, narrowing and
       extension, FP divide, square root, estimates, conversions (also
       round-to-odd) and class, a ``vfslide1down.vf`` with a scalar that is
       not NaN-boxed, strided, indexed and segment accesses, and a
       fault-only-first load that does not fault

   * - ``zvb_random``
     - Random streams of every Zvbb and Zvbc instruction and form at every
       legal SEW and LMUL, masked and unmasked, with a tail, ``.vx`` amounts
       at and past SEW and 2*SEW, ``vror.vi`` immediates up to 63, and
       ``vwsll`` with the legal overlap of a source in the upper half of
       ``vd``
   * - ``zvk_random``
     - Random streams of every element-group instruction of Zvkg, Zvkned,
       Zvknhb, Zvksed and Zvksh at every legal SEW and LMUL, with every
       result stored

Every program runs through both testbenches. ``ref_mix`` uses the ordered
FP sum only, because Spike adds ``vfredusum`` in element order while the
model and the block use the tree of the interface document.

BF16 program
------------

``dv/tests/cases/spike/bf16.S`` runs the four BF16 instructions on Spike and
is replayed into ``spw_vpu`` by the top-level test ``spike_bf16`` of ``make
test-top``, in the same harness as ``spike_trace``. It widens BF16 values
with subnormals, infinities and quiet and signaling NaNs, accumulates
``vfwmaccbf16.vv`` and ``.vf`` products into FP32, uses an improperly boxed
scalar (0xFFFFFFFF_3F800000), runs the masked forms and the legal overlap
``vfwmaccbf16.vv v8, v1, v9``, and narrows 32 FP32 boundary values in all
five rounding modes, with ``fflags`` read after each group. An LMUL 2 part
with a tail stores its BF16 and FP32 results.

The cross compiler (gcc 14) does not accept ``zvfbfwma`` in ``-march``, while
its assembler knows the mnemonics. The program therefore enables them with
``.option arch, +zvfbfmin, +zvfbfwma`` and builds with the usual
``-march=rv64gcv_zvfh_zvbb_zvbc``. Stepped through ``tb_sw_ref``, its trace of 49
vector instructions matched the reference model in every register write,
scalar result and stored byte.

Zvbb and Zvbc program
---------------------

``zvb_random.S`` is generated by ``gen_zvb_random.py`` beside it, with a
fixed seed (2027) and 24 instructions for each of the 44 combinations of SEW,
LMUL and masking. The script draws only legal register groups and overlaps,
because Spike has no trap handler in these programs. If you change the
script, run it again and commit both files. The cross compiler (gcc 14)
accepts ``zvbb`` and ``zvbc`` in ``-march``, so the program needs no
``.option arch`` line. Spike raises illegal instruction for arithmetic at a
nonzero ``vstart``, so the program never sets it, and ``vstart`` resumption
is covered by the top-level tests instead.

Vector crypto program
---------------------

``zvk_random.S`` is generated by ``gen_zvk_random.py`` beside it, with a
fixed seed (2028). As with ``zvb_random``, change the script, run it again
and commit both files. The cross compiler accepts the extension names in
``-march`` and every mnemonic, so the program holds no ``.insn`` or
``.word`` encodings.

The program runs in blocks of one ``vtype`` and ``vl``. SEW 32 runs at LMUL
1/2, 1, 2, 4 and 8, and SEW 64, where only the SHA-2 instructions are legal
(SHA-512), at LMUL 1 to 8. Each shape has up to four blocks:

* ``vl`` = VLMAX,
* a multiple of 8 below VLMAX, where VLMAX is at least 24,
* a multiple of 4 that is not a multiple of 8, with ``ta, ma`` at SEW 32, so
  ``vsm3me`` and ``vsm3c`` are left out,
* ``vl`` = 0.

A block first loads all 32 registers from an 8 KiB data block at random
offsets, each group of eight with a whole-register load of a random EEW.
It then runs every element-group instruction legal at its ``vl`` once, each
of ``vaeskf1``, ``vaeskf2``, ``vsm4k`` and ``vsm3c`` three more times, and
random ones up to 30 instructions (10 at SEW 64), in random order. The round
numbers come from a shuffled deck of 0 to 31 per instruction, so every value,
in and out of range, is used. The script stops if an instruction or a round
number was not drawn.

Registers are drawn within the specification's rules, because Spike has no
trap handler in these programs. Every group is aligned to LMUL, ``vm`` is 1,
and ``vd`` never overlaps a source where the specification reserves it (the
key of every ``.vs`` form, ``vs2`` of ``vsm3me`` and ``vsm3c``, and ``vs1``
and ``vs2`` of the SHA-2 instructions). As in ``zvb_random``, ``vstart`` is
never set. The key of a ``.vs`` form is any one
register outside the ``vd`` group, so it is often not aligned to LMUL.
Where an overlap is legal, a third of the instructions read ``vd`` as a
source (``vaesem.vv v6, v6`` or ``vghsh.vv v21, v22, v21``). A third read
the result of the previous element-group instruction, or one register of it
as the key, so the crypto unit's own writes are chained into its reads.

Before a third of the instructions, one source is written again at another
EEW just ahead of the instruction, so dispatch has to reshuffle it. A key or
a ``vd`` source is reloaded with ``vlNreEEW.v``. Other sources are reloaded
that way, loaded by a unit-stride load at another SEW, or rewritten at
another SEW by ``vror.vi``, ``vrev8.v``, ``vbrev8.v`` or ``vclmul.vv``. The
last two blocks load the key with ``vl1re8.v`` directly in front of each
``.vs`` instruction at LMUL 4 and 8. Blocks with ``tu`` and a nonzero ``vl``
also mix in ``vrev8.v``, ``vbrev8.v``, ``vror.vi``, ``vandn.vv`` and
``vrol.vv`` at the block's own SEW. In the ``ta`` blocks Spike, the
reference model and the block all leave the tail undisturbed, which the
specification allows.

Because the replay sees the block's registers only through stores, every
result is stored to its own address before anything overwrites it. Most
stores are whole-register stores of the destination group, which also show
the tail and any register of the group past ``vl``. Where the group was
written at the current ``vtype`` and ``vl`` is not zero, one store in six is
a unit-stride store at ``vl`` instead. Results of ``vl`` = 0 are stored
whole, so a write that should not happen is seen.

.. list-table::
   :header-rows: 1

   * - Item
     - Count
   * - Blocks
     - 32, plus the two key blocks
   * - Element-group instructions
     - 643 (13 to 58 of each of the 21 instructions)
   * - Sources written at another EEW just before
     - 219
   * - Keys not aligned to LMUL
     - 66
   * - ``vd`` equal to a source
     - 100
   * - Sources that are the previous instruction's result
     - 183
   * - Zvbb and Zvbc instructions
     - 72
   * - Vector instructions in the trace
     - 1,903
   * - Bytes stored and compared
     - 158,384

Limits
------

* Scalar stores are not replayed. A program must not let a scalar store feed
  a vector load, because neither testbench would see the stored value.
* Spike logs ``fflags`` as the whole register, so a program must not set
  flags with scalar FP instructions before it reads ``fflags``.
* Traps are not exercised. Spike runs every program without an exception,
  and every report is expected to be done.
* The sweep compares results and flags per input at ``vl`` = 1. Masking,
  LMUL and tails of ``vfrec7`` and ``vfrsqrt7`` are not part of it.
* The replay compares the final registers and memory, not each register
  write, because the block's registers are seen only through stores.
