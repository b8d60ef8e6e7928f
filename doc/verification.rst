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

A failed SC is checked against the reservation rule of the interface
chapter. The D-cache evicts into the L2 inside the core, so the testbench
cannot see an eviction of the reserved line. The monitor keeps the commit
cycle of the latest LR and drops the model's reservation only for an SC
that fails 128 or more cycles after it. A trap, an interrupt, an SC or a
reset ends the reservation in the model as in the core. Any other failed SC
that the model completes is a mismatch, also two that the rule allows: the
core's hold starts when the LR reads the line in the D-cache, before the LR
commits, so it ends before the monitor's 128 cycles do, and a refill that
evicts the line in the cycle the LR reads it ends the reservation at once.
Both are listed in the README's known issues.

The model itself is compared with Spike's commit log on every program that
Spike can run, and its floating-point routines with SoftFloat on vectors over
every rounding mode. Spike traps misaligned accesses, so the model's split
accesses are checked on their own (``splitcheck``, ``dv/model/dgf_split_test.c``):
loads and stores across the canonical boundaries of Sv39 and Sv48 in S and
U-mode, the wrap to page 0, and crossing stores that must leave both D bits
clear when either page faults. Their expected results are written from the
privileged specification. All three checks run in ``make test``.

The model reads the page tables in memory on every access, as if no TLB
held a translation. A program that changes a PTE without ``sfence.vma`` is
therefore checked only where the core must also read the PTE again, which
is the case for a store to a page whose D bit is clear.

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
     - ``dv/scripts/randgen.py`` with seeds 1 to 8, integer and with FP,
       seeds 1 to 4 in the recovery mode (``randrec_<seed>``), and seeds 1
       and 2 with misaligned loads and stores (``randmis_<seed>``). Spike
       traps misaligned accesses, so the ``randmis`` programs run only on
       the core. Their accesses cross doublewords and lines but stay inside
       the 4 KiB data window. ``dv/scripts/randsys.py`` with seeds 1 to 8
       (``randsys_<seed>``), privileged programs described below.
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
     - 31 one-line faults (``dv/mutants/table.tsv``), 30 drawn once
       across the units and one in the D-cache's prefetch mark at MSHR
       allocation, each applied to a copy of the tree and run against the
       test named in its row. Survivors and their reasons
       are in ``dv/mutants/waivers.txt``.
   * - ``make model``
     - The Murphi models of the cache messages, the LSU pipeline,
       store-set ordering and split accesses; see the memory chapter.
   * - ``make measure``
     - The performance figures of the README, from the core's counters, the
       memory model and a bound probe that times mispredicted branches.
       Each integer kernel runs once a turn for a table of its dispatch
       slots by class (see below).
   * - ``make equiv``
     - Each unit's synthesized netlist, or a routed one, proved equal to
       its RTL (see Netlist checks). Not run in CI.
   * - ``make gls``
     - The whole core's synthesized netlist run from unknown values beside
       the RTL core on one program (see Netlist checks). Not run in CI.

Cover points
------------

``make coverage`` runs the programs of ``dv/coverage/coverage.mk`` on a
Verilator build with line and user coverage, and counts the cover
properties of the protocol checker and the bound checkers as well as lines
and branches. Exclusions and their reasons are in
``dv/coverage/exclusions.txt``. An excluded point that is reached stops the
report.

The write-response stall is counted on the slave side. The memory model
reports in ``b_held`` each cycle in which it holds back a response that is
due, which it does with ``+stall_b`` or ``+backpressure``, and
``cover_b_stall`` counts such a cycle while a write is open on the bus. The
checker also fails a response with no write open. The master side
(``axi_bvalid`` high with ``axi_bready`` low) is excluded, because the L2
holds ``axi_bready`` high whenever a response can arrive.

The point of the L2 answering both caches in one cycle is aimed at by
``l2_both_caches``. Its code spans 1,024 lines, twice the I-cache, and
each line loads the two code lines after it, so in the first pass, when
every line misses in the L2, fetches and loads ask for the same lines.
Each line also loads the next line of a buffer twice the D-cache, and in
the later passes both caches miss on every line and hit in the L2 while
the loads train the prefetcher. The point has not been hit by it, with
memory latencies of 10 to 40, 60 and 100 cycles, and is reached only in
the L2's own testbench.

Counter turns
-------------

With ``+perf_turn=N`` the testbench places N + 1 in ``fromhost``, and a
kernel's first ``dgf_mark`` then programs the six counters for turn N.
Without it ``fromhost`` reads 0 and the selectors are left alone, so the
program's commits still match Spike's. ``dgf_perf_since`` reports the six
counts after the cycles and instructions (``perf 2`` to ``perf 7``). In a
measurement, ``dgf_mark`` and ``dgf_perf_since`` stop every counter with one
write of ``mcountinhibit`` while they read them and start them again with
another, so the events cover exactly the cycles of ``mcycle``. Without this,
the reads of the counters at either end of the window fall in different
cycles, and the slot events of crc32 came to at least 268 more than four
times its cycles.
``make measure`` runs each integer kernel once a turn, four times in all,
and ``dv/scripts/slot_breakdown.py`` prints each kernel's slots by class as
a share of four times its cycles, the squashed share (filled slots less
committed macro-ops) and the mispredicts a thousand instructions, then the
three largest lost classes of each kernel. It fails a kernel whose turns
ran different cycles or instructions, whose logs lack a count, or whose
slot classes do not add up to four times its cycles.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Turn
     - Events, in report order
   * - 0
     - 30 (filled), 31 (empty after a redirect), 32 (empty), 33 (ROB),
       47 (committed macro-ops), 1 (mispredicts)
   * - 1
     - 34 to 39 (the ALU0, ALU1, ALU-BR, MUL-DIV, LD and ST queues)
   * - 2
     - 40 and 41 (the FP0 and FP1 queues), 42 (LQ), 43 (SQ), 44 (free
       registers), 45 (checkpoints)
   * - 3
     - 46 (branch records), 25 (cycles in which decode receives nothing
       after a back-end redirect), 16 (store-set waits), 17 (store-data
       waits), 7 (load replays), 4 (D-cache misses)

The dispatch checker asserts in every test on the core that the slot
events of each cycle add up to four and that the filled slots are the
macro-ops taken or killed.

MMU testbench
-------------

``dv/unit/mmu/tb_mmu.sv`` drives dgf_mmu from three request slots (the
DTLB's two miss registers and the ITLB's one) and answers the PTE port from
page tables that grow as they are read. Its reference walk follows the
privileged specification and the address translation section of the memory
chapter, and every answer is compared with it: faults, page, level and
split, PTE and PMP permissions, and the A and D bits written to memory. The
stimulus mixes misses to one page from two slots, ``sfence.vma`` at random
points and while both walkers wait for a PTE, PTE changes followed by an
``sfence.vma``, CSR writes, superpages that PMP or a main-memory edge
divides, tables whose reads return a bus error, phases in which the PTE port
takes one read at a time, and resets in the middle of walks with a changed
PTE that no TLB may keep. After each reset a request is presented in the
first cycle. A request dropped by a flush must get no answer, and a request
taken after a flush must match the page tables as they are after it.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Test
     - Seed
     - Difference
   * - ``mmu``, ``mmu_seed2``, ``mmu_seed3``
     - 1, 2, 3
     - none
   * - ``mmu_random_start``
     - 4
     - dgf_mmu starts from a random state
   * - ``mmu_duplicate_walks``
     - 5
     - Fails when both walkers read the leaf PTE of one page for two
       requests before either is answered, where the page needs no fault
       and no D update and no other request out shares that PTE.
   * - ``mmu_request_in_reset``
     - 6
     - The request after each reset is presented in the last reset cycle
       already, and must not be taken until reset has ended.
   * - ``mmu_fence_slow_walks``
     - 7
     - First, four rounds in which a fetch and a load walk on PTE reads
       that take 400 cycles, one walker's read out and the other's waiting
       for the port, when ``sfence.vma`` drops them. The same pages are
       asked for again at once and must be answered within 4,000 cycles.

Every run must show each kind of stimulus (fills, faults, A/D updates,
split superpages, bus errors, ``sfence.vma`` with both walkers busy, resets
during a walk, shared misses, walk and page-walk-cache events), or it fails.

LSU testbench
-------------

``dv/unit/lsu/tb_lsu.sv`` drives dgf_lsu through its dispatch, issue,
commit and flush ports, and models the D-cache, the store drain, the
atomic port and the walks behind the DTLB. Each committed load is compared
byte for byte with a reference memory written in program order, and each
committed store with its address, size and data. Memory behind the cache
must equal the reference whenever the store queue is empty. The cache
model nacks loads, misses with random refill times, evicts lines and
answers drains out of order. The walk model answers after 1 to 6 cycles,
flushes the DTLB now and then, and in translated runs maps every page to
itself with one page that faults. Branch kills and flushes fall between
random operations.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Stimulus and checks
   * - ``lsu``
     - 1
     - Directed ordering cases, random streams with a reset in mid-traffic,
       heavy back-pressure with fill errors, and an S-mode run under Sv39.
   * - ``lsu_order``
     - 2
     - A loop of eight operations over one window. Violation events,
       ordering flushes, store-set waits, store-data waits and loads that
       merge two stores must all be counted.
   * - ``lsu_misaligned``
     - 3
     - Accesses of every size across a doubleword, a line and the page,
       bare and with either page faulting, then the split-store cases of
       the memory chapter. Split loads and split stores must be checked.
   * - ``lsu_split_pipe``
     - 4
     - Split loads and stores behind a store that holds the head for 80
       cycles. All nine must complete before it commits, and split accesses
       must forward in both directions.
   * - ``lsu_split_random``
     - 5
     - Random streams in which about half of the accesses cross a
       doubleword, a line or the page: 1,440 operations bare, 720 in S-mode
       under Sv39 with the upper page faulting, and 720 in U-mode under
       Sv48 with the lower page faulting, with loads nacked one time in
       ten.

``lsu_split_random`` fails unless each of these counts is above zero:
split loads and split stores checked at commit, split loads and split
stores that completed before reaching the ROB head, loads flushed for
ordering that a split store marked, split accesses that faulted in their
lower page and in their upper page, DTLB misses (event 5) and nacks. The
ports do not name the store that marked a load, so the testbench counts a
flushed load as marked by a split store when a split store to its bytes
completed its address pass after the load issued.

L1 TLB testbenches
------------------

``dv/unit/tlb/`` holds two testbenches of dgf_tlb. Both run with the TLB
checker bound, and neither uses the split lookup, which the I-cache
testbench and the programs on the core exercise.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``tlb``
     - Two ports and one miss register against a model of the entries and
       the fault record, with random lookups over eight pages, walker
       answers, faults, flushes and context changes. Each lookup's hit,
       page number and outcome are compared in its own cycle.
   * - ``tlb_progress``
     - Two ports and two miss registers, as in the DTLB, with directed
       steps. Two misses out at once that both fault must each report
       their own fault, and taking one must leave the other. An entry
       filled for the oldest access must still hit after 120 further fills
       that no lookup uses. A fault record kept for the oldest access must
       survive a younger access that takes it and a later fault answer,
       and must be dropped when the oldest access takes it.

Recovery programs
-----------------

With ``--recovery N`` the generator writes one body of 150 blocks and runs
it N times (40 in the tests ``core_randrec_1`` to ``core_randrec_4``). Three
blocks in four are short forward branches on a bit of a xorshift state
that advances every block, so their outcomes cannot be learned. The bit is taken from the state itself, from a load of the data
window, from a product or from a quotient, so the branch resolves from a
few cycles after dispatch to after a divide. Its shadow holds one to four
instructions (ALU operations, multiplies, loads, stores, AMOs, calls and
branches of the same kind two deep), and the registers it writes are read
right after the join. A micro-op that a mispredict kills wrongly, or that
survives one wrongly, shows as a mismatch with the reference model at
commit or as a hang. The state lives in x29 and the round count in x30,
which no other block writes. Each program retires 78,000 to 81,000
instructions.

Privileged random programs
--------------------------

``dv/scripts/randsys.py`` writes programs that move between M-mode and
S-mode under Sv39 (odd seeds) or Sv48 (even seeds) and mix privileged
operations into the blocks of ``randgen.py``. Main memory is mapped to
itself with 4 KiB pages over its first 2 MiB, and a window at 1 GiB holds
pages with every kind of permission: read-write, read-only,
execute-only, user, unmapped, without A or D, an alias of a code slot,
and a page of code whose next page is unmapped. The program installs its
own M-mode and S-mode vectors. Each skips the instruction that faulted,
resumes a failed fetch at ``ra``, and clears the interrupt it took. An
``ecall`` from S-mode returns to M-mode. Each seed delegates its own set
of exceptions, and perhaps the supervisor software interrupt, to S-mode.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operation
     - Forms
   * - Traps
     - Illegal instructions, ``ebreak``, ``ecall`` in M-mode, misaligned
       LR, SC and AMOs, jumps into unmapped pages, into a 32-bit
       instruction that crosses into an unmapped page and into I/O, and
       loads, stores and atomics to the window pages. Each also appears
       in the shadow of a branch on a xorshift bit that resolves early or
       after a load or divide, so it is reached both on the taken and on
       the wrong path.
   * - Translation and protection
     - PTE changes with a full or address ``sfence.vma``, ``satp``
       switched between the Sv39 and Sv48 roots (one table tree serves
       both), SUM and MXR, MPRV sections with MPP at S, PMP entry 0 over a
       window page with any permission, and ``menvcfg.ADUE``.
   * - Code
     - Code written to a slot, then ``fence.i``, called through its own
       address or its window alias, and 32-bit instructions, taken
       branches and jumps that cross a page boundary.
   * - Interrupts
     - ``+irq_lines=7 +irq_gap=3000`` pulses, the timer armed 5 to 600
       cycles ahead, ``wfi`` after arming it, ``mip`` software bits, the
       interrupt-control register, and MIE, SIE and ``mie`` changes.
   * - Others
     - LR/SC loops and AMOs, recursion 12 to 40 calls deep, reserved
       rounding modes and ``fflags``, and counter checks that the program
       makes itself with interrupts off (an inhibited ``minstret`` and
       ``mcycle`` hold the written value, and ``minstret`` counts exactly
       the instructions after its own write).

Each of the suite's programs retires 21,500 to 25,200 instructions and
takes 66 to 104 traps and interrupts in M-mode and up to 11 in S-mode.
Beyond the suite, these runs have been made, all with no mismatch:

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Seeds
     - Testbench arguments
     - Result
   * - 1 to 8 (the suite)
     - ``+irq_lines=7 +irq_gap=3000``
     - pass
   * - 9 to 16
     - ``+irq_lines=7 +irq_gap=800 +backpressure=20``
     - pass
   * - 21, 22 (``--blocks 600``)
     - ``+irq_lines=7 +irq_gap=400 +mem_latency_max=100``
     - pass
   * - 23 (``--blocks 600``)
     - ``+irq_lines=5 +irq_gap=1500 +backpressure=30``
     - pass
   * - 24 (``--blocks 600``)
     - ``+irq_lines=3 +irq_gap=1500 +mem_latency=5``
     - pass
   * - 25, 26
     - ``+irq_lines=7 +irq_gap=300 +mem_latency_min=1 +mem_latency_max=200``
     - pass
   * - 27, 28
     - ``+irq_lines=6 +irq_gap=1000 +stall_r=40``
     - pass
   * - 29, 30
     - ``+irq_gap=200 +irq_pulse_min=1 +irq_pulse_max=5``, with meip
       (29) or msip (30) alone
     - pass
   * - 31, 32
     - ``+irq_lines=7 +irq_gap=3000 +mem_latency=60``
     - pass

Translation progress
--------------------

These programs map the first 2 MiB of main memory to themselves with
4 KiB pages, so every page of code and data needs its own L1 TLB entry,
and run four passes in S-mode. They are built from
``dv/tests/cases/directed/vm_progress.h``. A data sweep loads one line of
each of 48 pages with no dependence between the loads, then loads and
stores another line of each page. A code sweep runs a chain of 40 code
pages, one short chunk a page. In the combined programs each chunk also
loads from two data pages and stores to one, and the data sweep follows
the chain in every pass. Every sum is checked at the
end, and each L1 TLB must have launched at least as many misses as a
32-entry TLB must take for the pages of a pass (events 3 and 5), so a run
that does not thrash fails. A program that stops retiring fails after the
testbench's 20,000-cycle limit.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Test
     - Translation
     - Sweeps
   * - ``core_vm_data_sv39``, ``core_vm_data_sv48``
     - Sv39, Sv48
     - data, 48 pages
   * - ``core_vm_code_sv39``, ``core_vm_code_sv48``
     - Sv39, Sv48
     - code, 41 pages with the loop's page
   * - ``core_vm_both_sv39``, ``core_vm_both_sv48``
     - Sv39, Sv48
     - code and data together

Fetch blocks
------------

``core_fetch_straddle`` places a 32-bit branch, a compressed branch, a
32-bit jump and a compressed jump at every halfword of a 32-byte block,
with the target at another halfword, so that each kind of branch, the
instruction after it and its target all fall at byte 30 somewhere. A
32-bit instruction there straddles two blocks. Half of the conditional
sites follow a period of 2 to 16 rounds, which the predictor learns, and
half a xorshift bit. The number of taken and not-taken paths is checked
against a count kept without branches, and every instruction against the
reference model.

The fetch unit testbench (``tb_fetch``) runs a loop of one block and a loop
of two blocks, and fails when either predicts fewer than 0.95 blocks a
cycle while the FTQ has room, or when the loop of one block counts fewer
micro-BTB redirects (event 28) than nine in ten of its blocks or more than
two overrides (event 29). A block whose last branch alternates is run 60
times, and the test fails when an override of that block invalidates its
micro-BTB entry or the entry never redirects. The bound checker
``dgf_fetch_chk`` asserts in every cycle that no two valid micro-BTB
entries hold the same tag.

The filter programs run with ``dgf_fetch_chk``'s ``a_filter_hides_no_branch``,
which fails a run when a block that decode finds a branch in was predicted
with its arrays gated. ``core_filter_alias`` returns from a routine whose
block agrees in its low address bits with a branch-free block learned after
reset, ``core_filter_pages`` calls three code pages 128 KiB apart in turn,
``core_filter_fencei_alias`` rewrites code and calls it after ``fence.i``,
``core_filter_fetch_fault`` calls after a bus-error fetch fault, and
``core_filter_last_halfword`` runs a 32-bit instruction in the last halfword
of main memory. ``core_filter_mode_switch`` and ``core_filter_satp_switch``
reach a learned block in order after an ``mret`` into Sv39 or a ``satp``
write has mapped its address to other code.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Case
     - Test
     - What it checks
   * - A wrong-path load whose page walk faults
     - ``core_wrong_path_walk_fault``
     - A trained branch that waits for a cold line is mispredicted, and the
       load on its wrong path reads an unmapped page. No trap may be taken,
       the walk counter (event 19) must count the wrong-path walk, and the
       correct path's sum must be right. The page is then mapped with an
       ``sfence.vma`` for another page only, and a load from it must return
       the new data, so the faulting walk filled no TLB.
   * - ``sfence.vma`` while both walkers are busy
     - ``core_sfence_busy_walkers``
     - A store miss holds ``sfence.vma`` at the head while a younger load
       and a fetch walk through a level-1 pointer whose new value is still
       in the store queue. The old tables answer 400 cycles late, and the
       MMU checker must count an ``sfence.vma`` with both walkers busy. The
       load and the fetch must take no fault and see the new pages, also
       after the dropped walks have returned.
   * - A fused pair whose second half faults
     - ``core_fusion``
     - Each fusable pair is split across a page boundary in Sv39 with the
       second page unmapped. The first half retires, and the fetch fault
       reports the pc of the second instruction in ``mepc``, or for an
       instruction that straddles the boundary its own pc with the address
       of the faulting half in ``mtval``.
   * - A misaligned store crossing into a page without permission
     - ``core_misaligned_perm``,
       ``core_lsu_split_perm_s_sv39``,
       ``core_lsu_split_perm_s_sv48``,
       ``core_lsu_split_perm_u_sv39``,
       ``core_lsu_split_perm_u_sv48``
     - Stores of 2, 4 and 8 bytes (also ``fsd``) cross from a writable page
       into a read-only or invalid one, and the other way. Each takes a
       store page fault with the instruction's pc, and no byte changes on
       either page. ``core_lsu_split_store_fault`` does the same in S-mode
       under Sv39 and also checks ``mtval``: the first byte of the second
       page when only the second half faults, else the store's own address.
       It repeats each store behind two divides that it does not use, so it
       issues long before it reaches the head, and a younger load of the
       stored bytes follows it. The ``core_lsu_split_perm`` programs run in S-mode and
       U-mode under Sv39 and Sv48. Every store and load there waits behind
       two divides, and crosses into or out of a read-only page (stores), an
       invalid page, or a page of the other privilege (a supervisor page in
       U-mode, a user page in S-mode with SUM clear). Each takes a page
       fault with its own pc and the ``mtval`` above, no byte changes on
       either page, and a load leaves its destination alone.
   * - An LR/SC reservation broken by an interrupt
     - ``core_lrsc_irq``
     - The timer interrupt sweeps across an LR/SC loop one cycle later each
       round. An SC after an interrupt taken after its LR must fail.
   * - An LR/SC reservation broken by an eviction
     - ``core_lrsc_evict``
     - An LR, a wait longer than the time the reserved line is held, then
       loads of sixteen more lines of the same D-cache set. The SC must fail
       and write nothing. A second round without the evicting loads shows
       that the wait alone does not clear the reservation.

Every corner-case test also compares each retired instruction with the
reference model.

``core_io_atomic`` runs LR, SC and AMOs to I/O addresses in M-mode with
bare translation, and ``core_io_atomic_sv39`` and ``core_io_atomic_sv48``
in S-mode through leaves that map I/O. Each aligned access must take its
access fault and each misaligned one its address-misaligned exception,
with ``mtval`` the address and ``mepc`` its own pc, leave its destination
register and the device unchanged, and send no request on AXI. An LR/SC
pair to main memory must still succeed in the same mode.

Privilege and CSR changes
-------------------------

These programs check that an access or an FP operation uses the privilege,
SUM, MXR, translation, protection and rounding mode of its own time, also
right after a trap, an ``xRET`` or a CSR write. Every one of them except
``core_counters`` also passes on Spike.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``core_xret_previous_mode``
     - ``mret`` leaves MPP at U and keeps MPRV when it returns to M-mode.
       MPRV loads of a user page with MPP written as U or at S with SUM, on
       a cold and a warm DTLB, after a trap returned by a vector with or
       without an ``mstatus`` write, and with PMP giving the page read and
       execute only.
   * - ``core_fault_record_stale``
     - A load faults in translation with a younger load of its page in
       flight, then SUM or MXR is set, or the load runs at U-level through
       MPRV, and a new load of the page must succeed.
   * - ``core_mprv_privilege``
     - MPRV is set and cleared while MPP holds U, and then a load, an
       LR/SC pair and a store in S-mode must translate at S-level.
   * - ``core_csr_then_access``
     - Each access follows its CSR write at once: S-mode loads alternate
       between two ``satp`` trees that map one page differently, a user
       page is loaded with SUM set and then cleared, an execute-only page
       with MXR set and then cleared, and an MPRV load follows a PMP write
       that removes read permission.
   * - ``core_fetch_after_remap``
     - Under Sv48, one virtual code page is backed by either of two
       physical pages, by the choice of ``satp`` or by its PTE rewritten in
       place and followed by ``sfence.vma``. Every jump to it follows the
       change at once and must run the code behind the new mapping.
   * - ``core_sfence_fetch_other_page``
     - Under Sv39, M-mode rewrites the PTE of a code page and S-mode
       flushes it by ``sfence.vma`` with its address, in the cycle after
       the ITLB has looked up the calling page. The next call must run the
       new code. A data page is remapped and flushed the same way, and a
       load of another page follows it at once.
   * - ``core_fflags_speculative``
     - 400 rounds of FP operations that each raise one flag, skipped on
       unpredictable branches, so that many run on wrong paths. The flags
       expected are kept without FP and compared every round, with
       ``fflags`` cleared now and then. Each round also sets ``frm`` and
       compares a divide in the dynamic mode with the same divide in the
       static mode.
   * - ``core_counters``
     - An inhibited ``minstret`` and ``mcycle`` hold their written values,
       ``minstret`` does not count its own write, a fused pair counts two,
       and ``cycle`` and ``instret`` read the machine counters. Spike keeps
       ``mcountinhibit`` at zero, so it runs on the core only.

CSR writes
----------

A ``csrrs`` or ``csrrc`` whose source register is not ``x0`` writes its CSR
even when the register holds zero, and every CSR instruction reads and
writes its CSR in one atomic step. These programs check both.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``core_csr_zero_idiom``
     - The source register is zeroed by ``li`` or by ``xor`` with itself,
       which rename maps to the zero register, right before a ``csrrs`` or
       ``csrrc`` of ``cycle``, ``instret``, ``time`` or ``mhartid``. Each
       must raise an illegal-instruction exception with its own pc in
       ``mepc`` and its encoding in ``mtval``. The trap handler resumes
       after the instruction and the trap count is checked, so every case
       runs. A ``csrrs`` of ``fflags`` with a register zeroed by ``li``
       must then turn FS from Clean to Dirty. It also passes on Spike.
   * - ``core_csr_zero_loaded``
     - The ``cycle`` case with the register zeroed by a load, which is no
       idiom.
   * - ``core_mbuserr_write_race``
     - In 120 rounds an uncached store to 0x240 fails, 0 to 59 dependent
       adds follow (one more every two rounds), and ``csrrw`` swaps
       ``mbuserr`` with zero, then again 150 loop iterations later. The
       memory model accepts the failed write's response 1 cycle after its
       data beat in even rounds and 12 cycles after it in odd rounds
       (``+axi_error_b_delays=1:12``), so the error reaches the core around
       the first swap. Exactly one of the two reads must hold the record
       (VALID, kind 2, address 0x240, OVERFLOW clear). Spike has no
       ``mbuserr``, so it runs on the core only.
   * - ``core_csr_zero_forms``
     - The source register is zeroed by each form that rename may take as
       a zero idiom or a move of ``x0`` (``addi``, ``c.li``, ``add``,
       ``c.mv``, ``xor``, ``sub``, ``subw``, ``and``, ``or``, ``andi``,
       ``c.andi``, ``c.sub``, ``c.xor``, ``addiw``, ``sltiu``, ``add.uw``,
       ``sh2add`` and the ``lui``/``addi`` and shift/add pairs) before a
       ``csrrs`` or ``csrrc`` of a read-only CSR, which must trap with
       ``mcause`` 2 and the encoding in ``mtval``. The same forms before
       ``fflags``, ``frm`` and ``fcsr`` must make FS Dirty from Clean and
       keep the values, and before ``mip`` and ``sip`` must keep SSIP and
       STIP. ``csrrsi`` and ``csrrci`` with uimm 0 and the ``x0`` forms must
       leave FS Clean and read-only CSRs untrapped, and a nonzero uimm on a
       read-only CSR must trap. S-mode and U-mode cases are decided by
       privilege or by ``mcounteren`` and ``scounteren``. It also passes on
       Spike.
   * - ``core_mbuserr_rmw_race``
     - The sweep of ``core_mbuserr_write_race`` with ``csrrs`` (mask bit
       45, which reads 0), ``csrrc`` of all bits and of VALID alone,
       ``csrrci`` with 31, ``csrrwi`` with 5, and the forms that do not
       write (``csrrs`` and ``csrrc`` with ``x0``, ``csrrsi`` with 0). A
       writing form that read the record must leave its fields with VALID
       clear, one that did not must leave the record, and a form that does
       not write must leave the record in place. A record that arrived
       long before is read once and cleared by a swap.
   * - ``core_mbuserr_double_race``
     - Two failed stores (0x240, then 0x248) sweep across the swap. The
       first is kept with OVERFLOW for the second when both reach one
       record. When the first was read and the second arrived in the
       window or after the write, the second is recorded afresh.
   * - ``core_mbuserr_window_second``
     - In 120 rounds a failed store to 0x240 is recorded first, and then
       the error of a failed store to 0x248 sweeps across the swap as in
       ``core_mbuserr_write_race`` (``+axi_error_b_delays=1:1:1:12``).
       Either the swap reads the first record with OVERFLOW and the second
       swap reads 0, or the swap reads the first record alone and the
       second swap reads the second (VALID, kind 2, address 0x248). A
       failing round is printed with both values. The number of rounds of
       each outcome is printed, and the test fails unless both occur.
   * - ``core_mbuserr_irq_race``
     - The sweep with the bus-error interrupt enabled. Each record must be
       found once, by the swap or by the handler, whose ``mcause`` must be
       8000_0000_0000_0010, and nothing may be left pending. A record shows
       in ``mip`` bit 16 until it is swapped out.
   * - ``core_counter_keep``
     - 32 ``csrrs`` and then 32 ``csrrc`` of ``mcycle``, with a mask of 0
       loaded from memory, must leave its advance within 2 cycles of the
       advance of ``time``. The same writes to ``mhpmcounter3`` must leave
       its advance equal to that of ``mhpmcounter4``, which counts the same
       event (filled dispatch slots) and is stopped and started with it by
       ``mcountinhibit``. Bit 62 of ``mcycle`` set by ``csrrs`` and cleared
       by ``csrrc`` must leave the count going on. A ``csrr`` behind
       ``csrw mcycle`` must read the written value plus a count 3 to 6
       cycles smaller than a ``csrr`` behind a ``csrrs`` reads on top of
       the value that ``csrrs`` read, because ``csrw`` drops the four cycles
       from its read to its write (one more with the write's own cycle, and
       one cycle of jitter either way). Each case runs on a cold and a warm
       I-cache and logs its figures as perf lines. Spike's ``mcycle``
       counts instructions, so it runs on the core only.

Interrupts at the head
----------------------

These programs check when an interrupt is taken against an atomic, an
uncached access or a CSR write at the head. They run on the core only:
three need the timer or the interrupt control register, and in
``core_irq_after_csr_write`` Spike's own timer, whose compare register
resets to 0, holds MTIP pending in ``mip``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``core_irq_atomic_spin``
     - Loops that spin on ``amoor.w``, on ``lr.w``, on ``lr.w`` with
       ``sc.w`` and on an ``amoswap.w.aq`` lock until the timer handler
       releases them, in M-mode and, through SSIP raised by the timer
       handler, in S-mode. Each trap must land inside the loop within 2,000
       cycles of the compare time.
   * - ``core_irq_after_csr_write``
     - A write of ``mstatus``, ``mip`` or ``mie`` in M-mode, or of
       ``sstatus``, ``sie`` or ``sip`` in S-mode with SSIP delegated, makes
       SSIP pending and enabled. The next macro-op (``addi``, a load, a
       store, ``amoadd.d``, ``sc.d`` with and without a reservation,
       ``lr.d``, an I/O load or a fused ``lui``/``addi`` pair) must trap
       with its own pc in ``xepc``, leave memory alone until the return and
       then take effect once. WFI is not tested, because it may retire
       first.
   * - ``core_irq_side_effect_sweep``
     - The timer sweeps across an ``amoadd.d`` to a line in a slow memory
       range, so the interrupt is pending before the AMO commits, and
       ``mepc`` must be the AMO (not yet written) or the next instruction
       (written once). It then sweeps across an LR/SC, where the word at
       the trap must agree with ``mepc`` and an interrupt between the two
       must fail the SC.
   * - ``core_seip_rmw``
     - With ``seip`` high and SEIE clear, ``csrrs``, ``csrrc`` and
       ``csrrw`` on ``mip`` read SEIP as the input ORed with the software
       bit, and once the input drops SEIP reads only what software wrote.

Hand-over, dividers and load flows
----------------------------------

These tests cover decode's skid place, the dividers' digit table, the load
queue and load issue queue under load, and the D-cache's record of which
MSHRs hold prefetches. The hand-over programs read the slot events of the
CSR chapter over the difference of a long and a short run of one loop,
which cancels the edges of the windows, and run on the core only, because
Spike's programmable counters count nothing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``core_handover_stall``
     - Groups of a ``divu``, ALU ops and FP ops, so that the MUL-DIV queue
       blocks dispatch for most cycles. Over 128 extra divides the filled
       slots must equal the macro-ops run (1,024, within 16 slots of edge),
       the slots that decode left empty or held for a branch record must
       stay within one group a trip and 16 slots, and the cycles must be at
       least the divider's latency times the divides. A decode that lost a
       group after each stall would leave about 512 empty slots.
   * - ``core_handover_alu``
     - A loop of 256 independent ALU ops at the bound of the three ALU
       pipes. Over 20 extra trips the filled slots must be 5,120, the empty
       and record-wait slots within 96, and the cycles between 1,702 and
       1,744.
   * - ``fpu_div``, ``fpu_div_kill``
     - About 64,000 divide and square-root vectors in both formats and all
       rounding modes against SoftFloat: exact results, one unit off
       exact, near midpoints, subnormal operands and results, underflow,
       overflow, specials, every 5-bit leading pattern of divisor and
       radicand, runs of extreme digits and random operands, issued back to
       back. ``fpu_div_kill`` also kills the divide in flight by a flush or
       a mispredict of its own branch tag and checks that the next divide
       starts.
   * - ``intex`` (divide vectors)
     - 30,016 integer divides and remainders, signed and unsigned, 32- and
       64-bit, with divisors at both edges of every digit-table interval
       and quotients made of runs of one digit, against Python integer
       arithmetic with RISC-V's rules for division by zero and overflow.
   * - ``core_lsu_forward_lq_full``
     - 135 forwarding cases of every store and load size and overlap, with
       store data ready, behind divides or behind a slow head load, while
       36 to 47 warm loads hold the load queue at 41 or more of 48 entries.
   * - ``core_lsu_forward_miss_chain``
     - A pointer chain stored and walked at once, so that each address comes
       from forwarded data, beside cold-line misses, and a load that takes
       one byte from a store and the rest from a missing line.
   * - ``core_lsu_fill_error_forward``
     - Two failed load fills among older loads that forward from stores
       with late data and younger loads and stores that the fault flushes.
       The fault must be precise, no younger store may land, ``mbuserr``
       must stay 0 and the lines must fill again afterwards.
   * - ``core_lsu_fill_error_sweep``
     - Eight failed fills, with the older forwarding loads waiting on 0 to
       7 chained divides, so that their data arrives at a different time
       around the error in each case. Every failing load must trap, unless
       event 15 counted in its case (a memory-ordering refetch flushed it):
       then it may retry its fill, and must return the line's data with
       the younger loads and store completing as written.
   * - ``core_lsu_issue_queue_flow``
     - 24 loads wait on one late base register, so the LD issue queue fills
       and dispatch stalls, then issue one a cycle while dispatch refills
       the queue, with forwarded, late and cached bytes.
   * - ``core_lsu_split_buffer_flow``
     - The same with 12 split loads against the four split buffers, with
       line crossings, cold lines and a store with late data.
   * - ``core_prefetch_mark``
     - A chain of dependent loads reads every line of four cold pages in
       order, one line at a time. Every near prefetch (event 21) must be
       used exactly once, as a first demand hit or a joined demand miss
       (events 23 and 24). At least two epochs must pass before the last
       page, and that page must still send far prefetches (event 22). Ten
       demand misses to untouched pages and sets then take every MSHR, and
       events 21 to 24 must not count.

Netlist checks
--------------

``make equiv`` synthesizes each unit of ``EQ_UNITS`` (every unit but the
whole core by default) again, keeping the inner stages of synthesis. These
guide the proof and leave the netlist as ``make synth`` writes it. The
unit's RTL is then written as a reference and the netlist is proved equal
to it, with the RAM macros and the clock-gate cell compared at their pins
and registers free to be merged or copied. Only a proof passes. A run that
ends without an answer, or that reaches the wall budget (``EQUIV_WALL_S``,
1,800 s by default), fails. Where the reference holds unknown values, such
as a read past the end of an array or of a RAM wrapper's rows, synthesis
may give them any value, so the proof takes them as don't-care.

``make equiv EQ_ROUTED=1`` proves the routed netlists of ``make pnr``
instead, with the parameters of the layout (dgf_l2 at 256 sets), and
``make pnr`` runs that proof for each unit it lays out. Another netlist of a unit is named by ``EQ_NETLIST_<unit>``
and the stages of the synthesis it came from by ``EQ_STAGES_<unit>``. A
block that is not a unit takes its top, file list and parameters from
``EQ_TOP_<name>``, ``EQ_LIST_<name>`` and ``EQ_PARAMS_<name>``::

  make equiv EQ_UNITS='dgf_tlb dgf_mmu' NPROC=2
  make equiv EQ_ROUTED=1 EQ_UNITS='dgf_l2 dgf_lsu' NPROC=2
  make equiv EQ_UNITS=dgf_l2 EQ_PARAMS_dgf_l2=SETS=256 EQ_NETLIST_dgf_l2=PATH

``make gls`` runs the whole core's synthesized netlist
(``build/synth/dgf_core/netlist.v``, written by
``make synth SYNTH_UNITS=dgf_core``) in the top-level testbench beside the
RTL core, on the same inputs. The RTL core drives the memory model and is
compared with the reference model as in ``make test``. The netlist runs on
the PDK's cell models with timing checks off, from unknown values in every
register. From the first cycle after reset, and in every cycle after it:

- the netlist's valid and ready outputs must be 0 or 1 and equal to the
  RTL core's;
- the payload of each AXI channel whose valid the RTL core asserts must
  equal the RTL core's in every bit that the RTL core drives to 0 or 1.

Outputs are sampled on the falling clock edge, because the cell models
update their flip-flops in the same time step as the rising edge. The RAM
macros run on the models in ``dv/gls/``. They start with random contents,
hold the read data while the macro is idle, and make unknown every word
that an edge with unknown controls may have written. Such an edge is
expected in reset only and fails the test after it. ``GLS_PROGRAM``
(``ecall`` by default) names the program and ``GLS_NETLIST`` another
netlist of the core.

The table gives the last proofs. The synthesized netlists of dgf_decode,
dgf_fpu, dgf_lsu and dgf_issue were proved on the RTL that ships with four
threads, and those of the other units on the RTL that ships in earlier runs
of one to eight threads on a shared machine. The routed netlists are those
of the plain ``make pnr`` run in the implementation chapter, on the RTL that
ships, each proved with eight threads inside that run (dgf_l2 at 256 sets).
Both checks were also run once on a netlist with a planted fault, and both
failed: the proof of dgf_dispatch's routed netlist with two output buffers
swapped ended not equivalent, and ``make gls`` with two bits of
``axi_araddr`` swapped reported the difference at cycle 1,031 of ``ecall``.
On the netlist of the RTL that ships, ``make gls`` passed with ``ecall``
(3,606 cycles compared, the netlist out of reset after 16 cycles, unknown
macro controls at 194 edges in reset and none after it).

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Unit
     - Netlist
     - Proof (s)
     - Result
   * - dgf_fetch
     - synthesized
     - 44
     - equivalent
   * - dgf_icache
     - synthesized
     - 30
     - equivalent
   * - dgf_decode
     - synthesized
     - 21
     - equivalent
   * - dgf_rename
     - synthesized
     - 47
     - equivalent
   * - dgf_dispatch
     - synthesized
     - 24
     - equivalent
   * - dgf_issue
     - synthesized
     - 368
     - equivalent
   * - dgf_intex
     - synthesized
     - 32
     - equivalent
   * - dgf_fpu
     - synthesized
     - 31
     - equivalent
   * - dgf_lsu
     - synthesized
     - 61
     - equivalent
   * - dgf_dcache
     - synthesized
     - 32
     - equivalent
   * - dgf_mmu
     - synthesized
     - 43
     - equivalent
   * - dgf_tlb
     - synthesized
     - 7
     - equivalent
   * - dgf_l2
     - synthesized
     - 47
     - equivalent
   * - dgf_rob
     - synthesized
     - 33
     - equivalent
   * - dgf_fetch
     - routed
     - 23
     - equivalent
   * - dgf_icache
     - routed
     - 5
     - equivalent
   * - dgf_decode
     - routed
     - 14
     - equivalent
   * - dgf_rename
     - routed
     - 12
     - equivalent
   * - dgf_dispatch
     - routed
     - 4
     - equivalent
   * - dgf_issue
     - routed
     - 309
     - equivalent
   * - dgf_intex
     - routed
     - 23
     - equivalent
   * - dgf_fpu
     - routed
     - 30
     - equivalent
   * - dgf_lsu
     - routed
     - 52
     - equivalent
   * - dgf_dcache
     - routed
     - 6
     - equivalent
   * - dgf_mmu
     - routed
     - 8
     - equivalent
   * - dgf_l2 (256 sets)
     - routed
     - 13
     - equivalent
   * - dgf_rob
     - routed
     - 22
     - equivalent
