Design review
=============

The architecture was reviewed before design work by reviewers given only
the requirements and the architecture. Each finding below was shown with
a concrete failing case, and the architecture was changed before any RTL
was written. Tests under ``dv/tests/cases/`` are top-level programs, and
``tb_<unit>`` names a unit testbench.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A load misses after its speculative wakeup has set the rename
       scoreboard. A consumer dispatched much later sees the register
       ready, issues outside the load shadow and reads an unwritten
       value. A consumer in dispatch in the very cycle of the wakeup
       misses it and never issues.
     - high
     - A cancel clears the ready bit in every queue entry and in the
       scoreboard. Every stage between the scoreboard read and the queue
       write applies the wakeups and cancels of its cycle.
     - ``dv/tests/cases/directed/dr1_load_miss_late_consumer.S``, ``tb_rename``
   * - DR-2
     - ALU op A is denied a read port and replays, but B, woken by A one
       cycle earlier, takes A's value from an empty bypass and commits a
       wrong result.
     - high
     - A port denial cancels A's destination like a load miss. A queue
       entry is freed only when every producer it took from the bypass
       has won its ports.
     - ``dv/tests/cases/directed/dr2_port_pressure.S`` and the random programs, with the assertion
       that every bypassed operand's producer reached EX
   * - DR-3
     - A rename group in R1 reads x5 while the group ahead of it in R2,
       which writes x5, has not yet written the map, so it gets the old
       mapping.
     - high
     - R1 compares its sources with the destinations of the group in R2
       and takes their new registers.
     - ``tb_rename``, dependences across consecutive groups
   * - DR-4
     - ``sw t0,0(a0)`` and ``sw t1,4(a0)`` drain back to back. The second
       read-modify-write reads the word before the first has written it
       and restores the old bytes.
     - high
     - Committed stores to one word are merged. A drain in flight
       forwards its word to the next drain of that word, and a store
       stays visible to loads until its write lands.
     - ``dv/tests/cases/directed/subword.c``, LSU pipeline model
   * - DR-5
     - A committed device store waits in the store queue while a younger
       device load becomes oldest and reaches AXI first. A device load to
       a stored address takes forwarded data.
     - medium
     - An I/O load waits until no older store remains and never
       forwards. The L2 issues an uncached read only after the responses
       of older uncached writes.
     - ``dv/tests/cases/directed/io_order.S`` with the ordering-checking device, message model
   * - DR-6
     - An AMO writes memory, then ``mtip`` rises before it commits. The
       trap is taken before the AMO, which runs again after ``mret`` and
       adds twice. SC and the D-bit update fail the same way.
     - high
     - Once a head macro-op with a side effect has been sent, interrupts
       wait until it commits.
     - ``dv/tests/cases/directed/amo_sc_irq_sweep.S``, sweeping ``mtip`` across every cycle of an
       AMO and an SC
   * - DR-7
     - A speculative I-cache miss to a line that JIT code has just
       written is in flight when ``fence.i`` invalidates. The stale
       refill is installed and old code runs.
     - high
     - ``fence.i`` holds fetch until both miss registers and the prefetch
       are idle, then invalidates.
     - ``dv/tests/cases/directed/fencei.S``, with the refill delayed by the memory model
   * - DR-8
     - A committed store misses and its fill returns SLVERR. No
       instruction can take the fault, the store-queue head is stuck and
       the next fence hangs.
     - high
     - The store is dropped, the error is recorded in ``mbuserr`` and the
       bus-error interrupt is raised.
     - ``dv/tests/cases/directed/dr8_store_fill_error.S``, message model
   * - DR-9
     - In Sv48, ``ld a0,0(a1)`` with a1 = ``0x0001_0000_0000_0000`` must
       fault, but a 48-bit address cannot carry the value for ``stval``.
       Bare mode loses the check above 2\ :sup:`40`.
     - medium
     - Addresses carry an invalid flag computed from the full 64-bit sum
       or target. ``xtval`` and, for fetch faults, ``xepc`` hold the full
       64-bit value from one exception-value register.
     - ``dv/tests/cases/directed/noncanonical.S``, loads, stores and jumps in bare, Sv39 and
       Sv48
   * - DR-10
     - The RF stage must find bypasses, rank nine requests onto six
       ports, read a 144-entry file and select bypasses, about 3.1 ns
       against 2.5 ns.
     - high
     - RF is split into RF1 (port allocation) and RF2 (read). The
       mispredict path becomes 12 cycles and the load shadow 3.
     - Synthesis timing of the issue unit, mispredict and load-to-use
       latency tests
   * - DR-11
     - The register files with their ports come to about 100k cells and
       rename to about 26k, against shares of 85k and 25k, and the total
       passes 500k.
     - high
     - Shares reset from these counts. A branch ends its rename group, so
       checkpoints take the group-end map. Other shares cut. Each unit is
       synthesized alone early.
     - Synthesis run per unit and for the core
   * - DR-12
     - The D-cache tags are a one-port macro read by every load, so a
       drain cannot read them beside a load. A row holding all eight ways
       with no write mask makes every store two full-row accesses.
     - medium
     - Tags then data, serially, with the data banked by way. Drains read
       tags in cycles without a load, and stores to one word are merged.
     - ``dv/tests/cases/directed/dr12_store_load_mix.c``, synthesis run of the D-cache
   * - DR-13
     - The branch-free filter is read in P1 together with the arrays it
       should gate, so it gates nothing. Moving it to P0 breaks the
       timing of the taken-branch loop.
     - medium
     - The filter is looked up in P1 for the next sequential block and
       gates that block's array reads.
     - Array-enable check in the front-end test, synthesis timing of the
       fetch unit

Lesser points were fixed in the architecture without a row: ``rst_n`` also resets
the AXI interconnect, a back-end redirect starts P0 and F1 together, the
compare and branch fusion rule names the branch's source, and the
dividers announce completion early so the shared write port can be
reserved.

Review of the closure changes
-----------------------------

The changes made in closure for the front end's throughput, branch
priority, slot events, L2 fill forwarding and the checks of split accesses
were reviewed in the same way before they were built. A loop-exit
predictor was proposed too and dropped after its finding (DR-17). The L2
message model was extended with the fill buffer before that RTL was
written.

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - A micro-BTB looked up in P0 puts P2's redirect, the first-taken
       pick, the compare with the micro-BTB's guess, P0's multiplexer and
       a 32-entry compare and select in one cycle, about 3.5 to 4 ns. A
       loop of one block also allocates its block twice.
     - high
     - The micro-BTB is looked up in P1 from the block address register,
       and its hit selects P0's address in that cycle. Redirects and P2's
       override enter only the last level of P0's multiplexer. P2 trains
       from its own compare with the current entries, so an allocation
       never makes a second entry for one block address.
     - ``make synth`` of the fetch unit and of the core; loops of one and
       two blocks in ``tb_fetch``; ``dgf_fetch_chk`` (no two valid
       entries match); ``ubtb_loop_rate.S``, ``ubtb_loop_counts.S``,
       ``ubtb_redirect_hit.S``, ``ubtb_disagree.S``, ``ubtb_smc.S`` and
       ``ubtb_wrong_path_fault.S``
   * - DR-15
     - A store's line is filled through the L2 fill buffer, which waits
       for a free bank cycle. The D-cache dirties the line, evicts it and
       writes it back, the write-back lands in the L2 banks, and the
       buffered fill then overwrites it with the old data, so a later
       read returns stale bytes.
     - high
     - The L2 MSHR keeps the line until its buffered fill is in the
       banks, and requests for the line wait for it. A write-back of the
       line writes the banks and drops the beats still owed to them.
     - Message model (``make model``, and ``make model-variants`` with
       ``KEEP_FILL_MSHR`` and ``WB_REPLACES_BUFFER`` removed); ``tb_l2``
       (``l2``, which fails unless a write-back met a buffered fill);
       ``dr15_fill_writeback.S`` and ``dr15_fill_error.S``
   * - DR-16
     - Under Sv48, ``sd`` to ``0x0000_7FFF_FFFF_FFFC``. The upper half's
       address formed in 48 bits reads as ``0xFFFF_8000_0000_0000``,
       which is canonical, so four bytes land in a kernel page.
     - high
     - The upper page's address is formed in 64 bits and range-checked.
       Out of range, it is a fault of the upper half. The wrap from the
       top of the address space to page 0 is legal.
     - ``dv/tests/cases/directed/lsu_split_range.S``, loads and stores
       across the top of the lower half under Sv39 and Sv48, and across
       the top of the address space;
       ``dv/tests/cases/directed/lsu_split_canon_s_sv39.S``,
       ``lsu_split_canon_s_sv48.S``, ``lsu_split_canon_u_sv39.S`` and
       ``lsu_split_canon_u_sv48.S``, loads and stores across each
       canonical boundary and from the top of the address space to page
       0; ``dv/model/dgf_split_test.c`` (``make splitcheck``)
   * - DR-17
     - A loop-exit predictor that counts only at commit predicts the exit
       of a short loop while P2 runs trips ahead of commit. One that
       counts speculatively has no repair on a redirect.
     - medium
     - Dropped. The requirements do not ask for a loop-exit predictor.
     - none needed
   * - DR-18
     - The fetch buffer takes a packet whenever the pick of the same cycle
       leaves room. That path runs from D1's pick through the I-cache's
       hold into its SRAM address and the FTQ read pointer, about 2.5 ns.
     - medium
     - The buffer holds three packets and takes one when it had a free
       place at the start of the cycle. It sits in dgf_decode.
     - ``make synth`` of dgf_decode alone and of the core;
       ``dv/tests/cases/directed/straight_mix.S`` under ``make measure``;
       ``tb_decode``
   * - DR-19
     - With branches selected first on ALU-BR, a ``csrr`` at the ROB head,
       or a plain ALU micro-op steered to ALU-BR, waits while a loop
       supplies a ready branch every cycle.
     - medium
     - The micro-op at the ROB head, or one passed over four times, wins
       over branches.
     - ``alubr_priority.S``; ``dgf_issue_queue_chk`` (no entry passed
       over more than four times)
   * - DR-20
     - A mispredict kills the group in dispatch, whose four slots fall in
       no class. A flush that kills 150 macro-ops cannot be counted at
       four a cycle.
     - low
     - A group killed in dispatch counts as filled. Squashed slots are
       filled slots less committed macro-ops, which have an event of
       their own.
     - ``make measure``, which fails when a kernel's slot classes do not
       add up to four times its cycles; the slot-count assertions of the
       dispatch checker; ``tb_dispatch``; ``hpm_events.c``
   * - DR-21
     - A crossing ``sd`` with both TLB entries writable and D clear,
       where the upper page's PTE lost W in memory without
       ``sfence.vma``. The D update succeeds on the lower page and fails
       on the upper one, and the store faults with the lower D bit set.
     - medium
     - Both pages are checked before either D bit is written, with the
       store queue drained. The upper PTE is read again before the lower
       D bit is set.
     - ``tb_lsu`` (``lsu_misaligned``), crossing stores with both pages
       clean, or with either page faulting, which must set no D bit;
       ``dv/tests/cases/directed/lsu_split_dirty.S``, crossing stores
       whose lower or upper half faults and whose upper or lower PTE lost
       W without ``sfence.vma``, which must leave both D bits clear;
       ``dv/model/dgf_split_test.c`` (``make splitcheck``)
   * - DR-22
     - An alternating branch held in the micro-BTB is overridden and
       invalidated on every not-taken trip, so its counter never acts and
       every trip pays a bubble.
     - low
     - A direction override decrements the entry's counter, and only a
       wrong exit or target invalidates it.
     - Events 28 and 29 on the alternating branch of ``tb_fetch``;
       ``ubtb_alternating.S`` and ``ubtb_false_taken.S``

Second review
-------------

A second pass over the revised architecture found four more cases. Each was fixed
with the rule below.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Failing case
     - Rule
     - Covered by
   * - A load younger than an SC or AMO takes the atomic's operand from
       the store queue as if it were memory data.
     - Store-queue entries of SC and AMO never forward. A younger load
       that overlaps one waits until the atomic has completed and then
       reads the cache.
     - ``dv/tests/cases/directed/amo_sc_forward.S``,
       ``amo_sc_forward_irq.S`` and ``lsu_amo_then_load.S``; LSU pipeline
       model
   * - A wrong-path fetch reads a device register and changes its state.
     - I/O regions are not executable. A fetch there sends no request and
       carries an instruction access fault, taken only if the instruction
       commits. ``reset_vector`` must lie in a main-memory range.
     - ``dv/tests/cases/directed/io_fetch.S``; I-cache unit testbench
   * - ``sfence.vma`` by address misses 4 KiB entries that were split from
       a superpage, so a stale translation survives.
     - Entries split from a superpage are marked in the L1 and L2 TLBs,
       and an address-specific ``sfence.vma`` also flushes every marked
       entry.
     - ``dv/tests/cases/directed/sfence_split.S``; MMU and TLB unit
       testbenches.
   * - A divider finishes in the cycle a fixed-latency operation writes
       the shared integer write port, and one result is lost.
     - The dividers reserve their write slot in the same reservation
       table at least six cycles before writing, and hold the result and
       its wakeup until a slot is free.
     - ``dv/tests/cases/directed/div_wb_collision.S``; the intex
       checker's assertion that a granted divide writes in its slot

Store-set ordering
------------------

The Murphi model of store-set ordering, written before the predictor,
found four cases. Each is a counterexample of the model with the rule
below removed.

.. list-table::
   :header-rows: 1
   :widths: 30 10 34 26

   * - Failing case
     - Severity
     - Rule
     - Covered by
   * - A load is dispatched after the STA of the store that its set's
       last-fetched-store entry names, waits for that STA's broadcast and
       hangs.
     - high
     - The entry is cleared when the STA of its store executes.
     - ``dv/tests/cases/directed/lsu_set_executed.S``; ordering model
   * - A mispredict squashes the store that a set's entry names. A load
       fetched after the squash waits on the empty store-queue index for
       ever.
     - high
     - A squash clears every entry that names a killed store.
     - ``dv/tests/cases/directed/lsu_set_squash.S``; ordering model
   * - A squash clears the entry while an older store of the set still
       waits for its address. The refetched load passes that store and
       violates again.
     - low
     - Open. The model points the entry at the youngest surviving store
       of the set without an address. The predictor clears it, which
       costs a flush but no wrong value.
     - ``dv/tests/cases/directed/lsu_set_squash.S``; ordering model
   * - A load waits for the youngest store of its set, whose address comes
       first. An older store of the set then marks it.
     - low
     - Stores of one set execute their STAs in program order.
     - ``dv/tests/cases/directed/lsu_set_loop.S``; ordering model


Split stores
------------

The Murphi model of split stores (``model/dgf_lsu_split.m``) checks a
split of misaligned accesses in the LD and ST pipes and found six
cases. Each is a counterexample of the model
with the rule below removed.

.. list-table::
   :header-rows: 1
   :widths: 30 10 34 26

   * - Failing case
     - Severity
     - Rule
     - Covered by
   * - A load of a split store's upper bytes runs before the store's
       address is known. The LO pass searches only the lower doubleword,
       so the load is not marked and commits the old bytes.
     - high
     - The LO pass searches the load queue in both doublewords.
     - ``dv/tests/cases/directed/lsu_split_store_violation.S``,
       ``tb_lsu`` (``lsu_misaligned``); split-store model
   * - A load that names a split store is woken by the HI pass, searches
       while the address is still unknown and passes the store. The LO
       pass then marks it, a violation against the store it waited on.
     - low
     - Waiters wake at the LO pass, which makes the address known.
     - ``dv/tests/cases/directed/lsu_split_set.S``; split-store model
   * - A split store stops matching when its lower write lands. A load of
       its upper bytes then reads the cache before the upper write and
       returns the old bytes.
     - high
     - The entry stays matched until its upper write has landed.
     - ``tb_lsu`` (``lsu_misaligned``); split-store model
   * - A split load reads its lower doubleword, and the address of an
       older store to those bytes arrives before its HI pass. The load is
       not counted as having read them, is not marked and commits the old
       lower bytes.
     - high
     - A split load has read its lower doubleword from its LO pass on.
     - ``tb_lsu`` (``lsu_misaligned``); split-store model
   * - A younger split load keeps its LO half in the last free split
       buffer and waits for a store's data, which comes from the oldest
       load. The oldest load finds no buffer, and nothing completes.
     - high
     - A load takes the last free buffer only when it is the oldest load
       not yet complete or that load holds a buffer.
     - ``dv/tests/cases/directed/lsu_split_buffers.S``; split-store model
       (two split loads)
   * - A younger split store takes the last free upper-page register and
       holds it until its HI write lands, after the older store commits.
       The older store never makes its HI pass.
     - high
     - A store takes the last free register only when it is the oldest
       store whose address is unknown.
     - ``dv/tests/cases/directed/lsu_split_pages.S``; split-store model
       (two split stores)

Branch-free filter
------------------

The filter compares whole block addresses through two region registers,
reads a released block's upper address bits through the branch-record
port, and is cleared by ``fence.i``, by ``sfence.vma`` and by the commit
flush (Branch-free filter, front-end chapter). This design was reviewed in
the same way, from the requirements, the architecture and the filter's
section of the front-end chapter.

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-23
     - A 32-bit branch starts in the last halfword of block X and ends in
       X+1. If decode counted it with X+1, X would be inserted and every
       later sequential launch of X gated.
     - high
     - None needed. Decode reports a block as holding a branch when any
       of its fetched halfwords could open a control transfer, so X is
       reported with the branch.
     - ``filter_last_halfword.S``, ``fetch_straddle.S``;
       ``a_filter_hides_no_branch`` in every run
   * - DR-24
     - A block whose fetch faults shows decode no branch and is inserted.
       Once the fault is gone (a fill error that succeeds on retry), the
       block is entered in order and gated although it holds a branch.
     - medium
     - None needed. A packet with a fault is reported as holding a branch,
       so it is never inserted.
     - ``filter_fetch_fault.S``
   * - DR-25
     - Decode releases a block fetched before ``fence.i`` just before the
       refetch redirects fetch. The redirect ends the hold, and the stale
       block is inserted into the emptied filter.
     - medium
     - None needed. Decode drops every release from the cycle of the
       back-end redirect on, and a clear wins over an insertion in the
       same cycle.
     - ``tb_fetch`` (filter empty from each fence to the next
       redirect); ``filter_fencei_alias.S``
   * - DR-26
     - A branch-free M-mode block at X is inserted. An ``mret`` then
       enters S-mode, where Sv39 maps X to other code with a branch, and
       X is reached in order and gated. A ``satp`` write needs no
       ``sfence.vma`` here either.
     - medium
     - The commit flush, which every trap, interrupt, xret and CSR write
       that can change translation sends to fetch, clears the filter.
     - ``filter_mode_switch.S``
   * - DR-27
     - A loop whose blocks are released in the cycles in which branch
       records are written never has its branch-free block inserted,
       because the record port is busy, and a removal in such a cycle
       clears the entries of both regions with the same low bits.
     - medium
     - None. This costs gating only, never correctness (sieve's gated
       blocks fall from 108 to 36), and is listed in the README's known
       issues.
     - Event 14 (``filter_gated``)
   * - DR-28
     - ``sfence.vma`` without a refetch leaves the filter empty until the
       next mispredict or trap.
     - low
     - None needed. ``sfence.vma`` ends in a commit flush, which redirects
       fetch and ends the hold.
     - ``tb_fetch`` (sfence.vma check); ``sfence_fetch_other_page.S``

CSR read-to-write window
------------------------

A CSR instruction reads its CSR at the ROB head four cycles before its
write takes effect (CSR chapter). Two cases in which hardware changed the
CSR inside that window were found on the core after the window's first
mend for ``mbuserr``. Both are fixed in the ROB's CSR file and counters.

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-29
     - With a record held in ``mbuserr``, a second bus error arrives
       between a swap's read and its write. The write cleared VALID and
       kept OVERFLOW alone, so the second error was neither read nor
       pending as the bus-error interrupt.
     - medium
     - The errors since the last read of ``mbuserr`` are kept apart from
       the record. A write leaves the first of them as the record, with
       VALID, and sets OVERFLOW for a second one, in its own cycle too.
     - ``mbuserr_window_second.S``, ``mbuserr_double_race.S``;
       ``tb_rob`` (window cases with VALID clear and set at the read)
   * - DR-30
     - A CSRRS or CSRRC of ``mcycle`` or a programmable counter wrote
       back the value it had read, so the counts of the cycles between
       its read and its write were lost (five clocks a write).
     - low
     - The counters keep the counts of the counter read last from the
       read's cycle on, and add them with the next cycle's own after a
       write that sets or clears bits. CSRRW still writes its value as it
       is.
     - ``counter_keep.S``; ``tb_rob`` (counter write forms)

Decode hand-over and the divider digit table
--------------------------------------------

Decode's D1 stage and the fetch buffer used to advance on rename's ready of
the same cycle, which depends on dispatch's take count, so one chain of
logic crossed dispatch, rename and decode in a cycle. A skid place between
D1 and D2 now ends that chain (Flow control between decode and rename,
front-end chapter). The change was reviewed against the hand-over rule and
the redirect rules of that chapter. The divider finding came from new
divide vectors against SoftFloat and Python integer arithmetic.

.. list-table::
   :header-rows: 1
   :widths: 7 33 8 28 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-31
     - D1, the fetch buffer and the clear on a redirect found in D2 waited
       on rename's ready, which arrives late from dispatch's take count.
       A register in that chain must not cost a group in any cycle in
       which rename takes one.
     - medium
     - D1 moves whenever the skid place was empty at the start of the
       cycle, and D2 takes the skid's group ahead of D1's. A redirect
       found in D2 clears the fetch buffer and the skid in every cycle
       it waits there, and from its second cycle the fetch buffer takes
       no packet.
     - ``handover_stall.S``, ``handover_alu.S`` (slot events against the
       group width); ``tb_decode`` (random rename stalls and kills);
       ``make measure`` (straight_line, straddle_loop,
       mispredict_latency)
   * - DR-32
     - The radix-4 digit table that both dividers share chose digit -2
       in the divisor interval 1.0010 where it was not safe, at the top
       of the interval against the estimate's truncation, so divides by
       divisors whose bits after the leading one read 00101 then ones
       gave wrong quotients (FP and integer, about 0.1 to 0.3% of such
       divides).
     - high
     - Every threshold is placed midway between its bounds for
       division, square root and the speculative second digit; the
       least margin is 0.889/32. ``rtl/common/dgf_srt_digit_table.py``
       prints and checks the table.
     - ``tb_fpu`` tests fpu_div and fpu_div_kill (SoftFloat);
       ``tb_intex`` divide vectors at the edges of every interval
