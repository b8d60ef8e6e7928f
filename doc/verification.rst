Verification
============

The core is checked against an instruction-level reference model of RV64GC
written in C from the RISC-V specifications (``dv/model/``). The top-level
testbench (``dv/tb/``) runs a program on ``dgf_core`` with an AXI4 memory
model, the test devices and an interrupt and timer model. A bound monitor
reads each retired instruction from the core and steps the model through
DPI-C, comparing the pc, the instruction, the register written and its value,
the store address, data and size, the CSR written and every trap with its
cause and value. Interrupts taken by the core, and the values of counter,
time and device reads, are taken from the core and applied to the model.

The model itself is compared with Spike's commit log on every program that
Spike can run, and its floating-point routines with SoftFloat on vectors over
every rounding mode. Both comparisons run in ``make test``.

Test suites
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Suite
     - Contents
   * - Unit testbenches (``dv/unit/``)
     - Every unit and wrapper, each with a model in its testbench. dgf_rename,
       dgf_lsu, dgf_mmu and dgf_fpu have transaction-level reference models
       of their own; the FPU's expected values come from SoftFloat.
   * - Kernels (``dv/tests/cases/kernels/``)
     - Integer and FP kernels, each run twice; the warm pass reports its
       cycles and instructions from the core's counters.
   * - Directed programs (``dv/tests/cases/directed/``)
     - Traps, privilege and translation, interrupts, the review cases, the
       protocol models' counterexamples, fusion, straddles and branch
       recovery.
   * - Random programs
     - ``dv/scripts/randgen.py`` with seeds 1 to 8, integer and with FP.
   * - Reset runs
     - Directed programs run again from the start after a reset that is
       asserted while the memory model holds both reads and writes, as the
       tests ``core_reset_<name>`` (``TB_RESET_PROGRAMS`` in
       ``dv/tb/tb.mk``).
   * - Measurement programs (``dv/tests/cases/measure/``)
     - A read stream and a copy over buffers larger than the L2, run only by
       ``make measure``.
   * - Bound checkers (``dv/checkers/``)
     - Concurrent assertions on every unit's handshakes and invariants,
       bound into every unit and top-level test.

Every program runs on the core as the test ``core_<name>``. A program's
testbench options are given on its first line after ``tb-args:``.

Other checks
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - What it checks
   * - ``make formal``
     - Proofs by PDR or k-induction of the FIFO, the rename free list, the
       L1 TLB, the synchronizer and the 1R1W RAM wrapper at small sizes; see
       ``formal/README.rst``. Each property is also a concurrent assertion
       run in the unit's testbench.
   * - ``make mutants``
     - 30 one-line faults drawn once across the units
       (``dv/mutants/table.tsv``), each applied to a copy of the tree and
       run against the test named in its row. Survivors and their reasons
       are in ``dv/mutants/waivers.txt``.
   * - ``make model``
     - The Murphi models of the cache messages and the LSU pipeline; see
       the memory chapter.
   * - ``make measure``
     - The performance figures of the README, from the core's counters, the
       memory model and a bound probe that times mispredicted branches.
