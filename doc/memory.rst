Memory system and ordering
==========================

Loads and stores pass through the LSU (48-entry load queue, 32-entry store
queue), the 32 KiB D-cache with 10 MSHRs and a write-back buffer, and the
512 KiB L2 with 16 MSHRs, which is the only AXI master. The core keeps a
stronger order than RVWMO requires. Loads may run ahead of older stores
and of each other, but every load returns what a program-order execution
would return, and I/O accesses reach AXI in program order. This chapter
gives the rules the RTL must keep and the prefetcher, then the two Murphi
models that checked them before the RTL was written, what those models
decided and found, and the tests that follow from their counterexamples.
What is seen at the ports is specified in the interface chapter.

Ordering rules
--------------

Load and store queue
~~~~~~~~~~~~~~~~~~~~

* Each byte of a load comes from the youngest older store that writes
  it, or from the cache when there is none. A load can merge bytes from
  several stores and the cache.
* An older store whose address is unknown is passed over unless the
  store-set predictor names it, in which case the load waits for that
  address. A load also waits for the STD of any store whose bytes it
  needs.
* A STA searches the load queue for younger loads that overlap its bytes
  and have already made their own store-queue search, including loads in
  DC1 and DC2 in that cycle. It marks them, and a marked load flushes
  itself and everything younger when it reaches the ROB head.
* A load writes its address into the load queue in AG, the cycle before
  its DC1 search. A STA in the same cycle as the load's DC1 therefore
  finds the load, although the load's search does not see the STA.
* Store-queue entries of SC and AMO never forward. A younger load that
  overlaps one waits until the atomic has completed and then reads the
  cache.
* An I/O load waits until it is the oldest instruction and no older store
  remains in the store queue, and never forwards.

Store drain
~~~~~~~~~~~

* Committed stores are written in order, one drain per cycle. Two
  consecutive committed stores to one 64-bit word are merged.
* The drain reads the tags in a cycle without a load in DC1, reads the
  word of the hit way in the next cycle and writes the merged word in the
  cycle after. A drain that reads a word while the previous drain of the
  same word is writing it takes the word from that drain instead of the
  array.
* A store entry is matched by the store-queue search until its array
  write lands. It is freed one cycle later, so a load that matched it in
  DC1 still reads its data in DC2.
* A load whose DC2 read meets a drain on the same way loses the way's
  single port and replays.
* A load that misses waits until the refill of its line has completed,
  not until the line is present, and then reissues. A miss recorded in
  the cycle its refill completes is woken by that refill.
* A refill never replaces a line that a load in DC1 or DC2, or a drain
  between its tag read and its write, is using.

D-cache, L2 and AXI
~~~~~~~~~~~~~~~~~~~

* One MSHR serves each line. A second miss to a line joins its MSHR.
* A miss to a line that is in the D-cache write-back buffer waits until
  the L2 has taken the write-back.
* A request for a line with an outstanding AXI write-back waits for the
  write response. This applies to a fill request and to a write-back of
  the same line from the D-cache.
* A fill installs only after the victim has a write-back slot. Fill data
  is held in the MSHR meanwhile, so a fill never blocks a write-back
  acknowledgement.
* An uncached read is sent only after the responses of all older uncached
  writes. Uncached writes use one AXI ID and complete in order.
* A failed fill installs nothing. A load waiting on it takes an access
  fault. A committed store waiting on it is dropped and recorded in
  ``mbuserr`` with kind 3, and this also holds when a load shares the
  MSHR. The store-queue head then moves on.
* A failed write-back loses the line, and ``mbuserr`` records kind 1. A
  failed uncached write is dropped and recorded with kind 2.

Prefetcher
----------

One prefetcher in the D-cache trains both cache levels. It watches the
D-cache lookups of loads and of the store drain, and learns from two kinds
of event: a demand miss that allocates an MSHR (or a load miss that joins
an MSHR held by a prefetch), and the first demand hit to a line that a
prefetch installed. From each event it may issue one near prefetch, which
fills the D-cache, and one far prefetch, which fills the L2 alone from
further ahead.

Every prefetch stays in the 4 KiB page of the access that trained it.
Because that access was cacheable and main-memory ranges are multiples of
4 KiB, a prefetch never reaches an I/O region. Prefetches carry physical
addresses, so they are never translated and never fault. A prefetch that
cannot be served at once is dropped, and demand requests never wait for
one.

Tables
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 10 30 38

   * - Table
     - Entries
     - Selected by
     - Contents
   * - Stride table
     - 8
     - load pc bits 4:2, tagged with pc bits 9:5 and page number bits 5:0
     - last line in the page, stride in lines (-64 to 63), confidence
       (0 to 3)
   * - Stream table
     - 4
     - page number bits 9:0, replaced round robin
     - last line in the page, direction, confidence (0 to 3)
   * - Prefetched lines
     - 8
     - set and way, replaced round robin
     - lines installed by a near prefetch and not yet used

The load's pc reaches the D-cache as bits 9:2 with the load in AG
(``load_pc_hash``). A load that replays from the load queue carries zero in
its place. Stores have no pc and train the stream table only. The page tags
are short, so two pages can share an entry. This costs only accuracy,
because targets are always formed in the page of the current access.

Training
~~~~~~~~

Each event is compared with the entry of its pc and with the stream entry
of its page, and both are updated in the cycle after the lookup. The line
index is the line's position in its page (0 to 63), and the delta is the
new index less the entry's last index.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Update
   * - Stride entry of another pc or page
     - Replaced, with stride 0 and confidence 0.
   * - Delta 0, in either table
     - Confidence, stride and direction are kept.
   * - Delta equal to the stride
     - Confidence rises by one, up to 3.
   * - Any other delta
     - The delta becomes the stride, with confidence 0.
   * - No stream entry for the page
     - One is allocated with confidence 0.
   * - Stream delta of +1 or -1
     - Confidence rises by one when the direction matches, or at
       confidence 0, which also sets the direction. Otherwise it
       returns to 0.

A load whose stride entry has confidence 1 or more steps by its stride.
Otherwise an event whose stream entry has confidence 1 or more steps by one
line in the stream's direction. Without either, nothing is issued. The near
target is 4 steps ahead of the event's line and the far target 12 steps
ahead. A target outside the page is dropped.

Near prefetches
~~~~~~~~~~~~~~~

The near target waits in one register, and a newer target replaces it. It
reads the D-cache tags in a cycle in which no load, drain, atomic, walker
access, eviction or fill needs the port. After 4 cycles of waiting it takes
the port from a load, which is nacked and replays. In the next cycle it is
dropped if the line is present, if an MSHR already holds it, if 4 MSHRs
already hold near prefetches, or if no MSHR or victim way is free.
Otherwise it allocates an MSHR exactly as a demand miss does, and the
installed line enters the prefetched-line list. A later install into the
same way, or a demand hit, removes it from the list.

A demand miss that joins a near prefetch's MSHR takes the MSHR over, so the
line is not marked as prefetched when it arrives. A failed prefetch fill
installs nothing, and a demand load that joined it takes the access fault
as for any failed fill.

Far prefetches
~~~~~~~~~~~~~~

The far target also waits in one register. It is sent on the D-cache's
request port to the L2 when no write-back, miss, uncached store or uncached
load is waiting, as a request of kind ``MEM_PREFETCH`` with ID 13. The L2
always accepts it and answers at once with a response of the same kind and
no data. It allocates an L2 MSHR and fills the L2 alone only when the line
misses, no L2 MSHR or write-back holds the line, and at least 4 of the 16
L2 MSHRs are free. In every other case it is dropped. A failed far fill
installs nothing and reports nothing.

Throttle
~~~~~~~~

The prefetcher measures its own accuracy over epochs of 32 near prefetches
that allocated an MSHR. A prefetch counts as useful when a demand access
first hits its line, or when a demand load miss joins its MSHR. At the end
of an epoch the level rises by one if 16 or more were useful, and falls by
one if fewer than 8 were.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Level
     - Prefetches issued
   * - 2
     - Near and far. This is the level after reset.
   * - 1
     - Near only.
   * - 0
     - Near only, for one in 8 events that have a step, so that accuracy
       is still measured.

Events 21 to 24 of the performance counters count near prefetches that
allocated an MSHR, far prefetches sent to the L2, first demand hits to
prefetched lines, and demand misses that joined a prefetch's MSHR.

L2 bandwidth
------------

The L2's own testbench measures the AXI data channels with 40 cycles of
memory latency, no back-pressure and no errors (test ``l2_bandwidth``).
The I-cache port keeps both of its misses open and the D-cache port all ten
of its MSHRs, every request to a line never seen before, with far
prefetches whenever every D-cache MSHR is busy. In the mixed phase every
other D-cache request is a write-back of a new line, which later leaves the
L2 dirty. Each phase is measured over its last 5,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Phase
     - AXI reads (bytes a cycle)
     - AXI writes (bytes a cycle)
     - Line fills open, most
     - Bound checked (bytes a cycle)
   * - Reads only
     - 11.66
     - 0
     - 14
     - 11.0 of reads
   * - Reads and write-backs
     - 5.81
     - 5.18
     - 8
     - 10.5 of reads and writes

The L2 pipe takes two cycles for each lookup, and each line miss takes two
lookups (the request and the fill), so the pipe allows at most one line
every four cycles, which is 16 bytes a cycle only with no idle cycle. Where
the remaining cycles go has not been traced.

Protocol models
---------------

Both models are in ``model/`` and ``make model`` runs them. ``make
model-variants`` switches off each rule of the design that the models
depend on, one at a time, and fails unless the checker reports an error
for every such copy. Each model compiles with rumur and ``-O2 -mcx16``, and
fields that are idle are undefined so that idle states collapse.

Message model
~~~~~~~~~~~~~

``dgf_mem_msg.m`` holds one D-cache way and one L2 way shared by two
cacheable lines, so every fill evicts, with two D-cache MSHRs, one D-cache
write-back buffer, two L2 MSHRs, two L2 write-back buffers, one uncached
read and two uncached writes outstanding. The core side issues loads,
committed stores, I/O stores and I/O loads in any order the pipeline
allows. The AXI slave answers reads and writes in any order and may
return an error on any response. Each store writes the complement of the
line's current value, so a stale copy anywhere is caught.

The model checks that:

* every load and uncached read returns the last value written,
* a message that its receiver's state does not expect (a write-back of a
  line the L2 is filling, a second fill request for a line, a fill of a
  line already present, a response for an MSHR that does not wait for
  one) is an error,
* no two MSHRs of one cache hold the same line and no two AXI write-backs
  of one line are outstanding,
* from every reachable state all requests can complete (a liveness
  property), which also rules out deadlock.

LSU pipeline model
~~~~~~~~~~~~~~~~~~

``dgf_lsu_pipe.m`` advances the LSU by one clock per rule firing. It holds
the load queue, the store queue, the LD pipe (issue with AG, DC1, DC2), the
drain pipe (tag read, data read, data write), the D-cache words with their
refill and eviction, and the architectural memory. In each cycle the LD
pipe may issue any ready load, and one other event may occur: dispatch of
a load, store or atomic, a STA or STD of any entry, completion of the
pending refills, or an eviction. The store-set predictor is modelled as a
free choice for each issue, to name older unknown stores or to pass over
them, which covers the configuration without a predictor, where every
load waits. Commit, the drain and the atomic at the head proceed as soon
as the rules allow.

Every store writes one value to all bytes of its mask. Data never steers
control, so at most one marked value is live at a time, which is enough
to tell every wrong source apart. An AMO writes the complement of its
operand. The model checks that every committed load returns, byte for
byte, the architectural memory at its commit (the youngest older store in
program order), that no load reads a forwarding source after it has left
the store queue, and that the queues can always empty (liveness).

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 34 14 12 14

   * - Model
     - Size
     - States
     - Time (s)
     - Result
   * - Message
     - as above
     - 11,032,116
     - 183
     - no error
   * - LSU pipeline
     - 1 load, 2 stores, 1 word
     - 462,729
     - 76
     - no error
   * - LSU pipeline
     - 2 loads, 1 store, 1 word
     - 253,521
     - 42
     - no error

Times are from one run on eight threads of a shared machine, liveness
included.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The LSU model was cut down to stay within five minutes. Two loads with two
stores, three stores, or two words ran past that limit. It therefore
leaves out:

* more than two queue entries in all, so three-way byte merges and a
  merge of two stores while a third waits are not covered,
* a second word, so there is no load and drain on different ways in one
  cycle and no eviction of one line while another is in use,
* two events of the list above in one cycle, other than a load issue,
* the separate AG and DC3 cycles, which are folded into issue and DC2
  because nothing else acts in them,
* misaligned accesses, LR, fences, I/O accesses, the DTLB and page walks,
* the starvation limit of the drain (loads win the tag port whenever they
  issue).

The message model leaves out the I-cache, the prefetcher and page walks as
requesters, more than one outstanding load, partial-line data, and the
four-beat structure of a burst (a fill is one message).

Decisions made while modelling
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Question
     - Decision and reason
   * - When does a load's address reach the load queue?
     - In AG, a cycle before its DC1 search. Written in DC1, a STA in the
       same cycle misses the load and the load misses the STA, and the
       load commits stale data.
   * - How long does a drained store's data stay?
     - One cycle after its write lands. Freed at the landing, a load that
       matched it in DC1 finds no entry in DC2. The entry is no longer
       matched in that extra cycle, because the cache then holds its bytes.
   * - How does a missed load wake?
     - On completion of its line's refill, as a level the load queue
       re-examines every cycle. An earlier form of the model, which woke a
       missed load when its line became present, deadlocked once the line
       was evicted before the load reissued.
   * - Which loads does a STA mark?
     - Younger overlapping loads that are in DC1 or DC2 or have their
       data. Loads that are waiting will search again and need no mark.
   * - Who wins when a load's DC2 read meets a drain on one way?
     - The drain, which is already past its tag read. The load is
       cancelled as on any bank conflict and replays.
   * - Is a fill error with a committed store and a load on the same MSHR
       a precise fault or a bus error?
     - Both. The load takes an access fault and the store is dropped and
       recorded, so no committed store is lost silently.
   * - Must a D-cache write-back wait for an AXI write-back of the same
       line?
     - Yes, or two write-backs of one line on different IDs could land in
       either order. The rule for requests is applied to write-backs
       too.
   * - Can fill data block the write-back acknowledgement?
     - No. The MSHR holds the fill until the victim has a write-back
       slot, and the acknowledgement travels on its own path.

Clearing ``VISIBLE_UNTIL_LANDING``, which hides a store from the search
once its drain has started, produces no error at the checked sizes. The
load that would miss the store reads the same way in DC2 while the drain
holds it, so the load replays. The rule is kept because it does not depend
on the port arrangement.

Counterexamples as tests
------------------------

Each row is a counterexample of a model with one rule switched off,
written as a top-level test program under ``dv/tests/cases/``. Line
addresses are chosen so that the lines share a D-cache set (a stride of
4 KiB) or a D-cache set and an L2 set (a stride of 64 KiB). Every test passes when the reference
model's comparison passes and the stated AXI order holds.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Test
     - Rule
     - Program and expected result
   * - ``dv/tests/cases/directed/mem_dc_wb_refill.S``
     - ``WAIT_DC_WB``
     - Store to line A. Load eight more lines of A's D-cache set, so A is
       evicted dirty, then load A at once. The load returns the stored
       value. Without the rule the fill request overtakes the write-back
       and the L2 receives a write-back of a line it is filling.
   * - ``dv/tests/cases/directed/mem_axi_wb_refill.S``
     - ``WAIT_AXI_WB``
     - Store to line A, then touch sixteen lines at a 64 KiB stride so A
       leaves the D-cache and the L2, with write responses delayed by 200
       cycles, then load A. The load returns the stored value and no read
       of A is issued before the write response of A's write-back.
   * - ``dv/tests/cases/directed/io_order.S``,
       ``dv/tests/cases/directed/dr5_io_order_delayed.S``
     - ``WAIT_UC_WRITES``
     - Store to a register of the ordering-checking device and load it
       back at once, with write responses delayed. The load returns the
       stored value and its read follows the write response on AXI.
   * - ``dv/tests/cases/directed/dr8_store_fill_error.S``
     - ``DROP_FAILED_STORE``
     - A committed store misses and the memory model answers its fill
       with SLVERR. Then ``fence``. The fence completes, ``mbuserr``
       holds kind 3 and the line address, and the bus-error interrupt is
       taken once enabled. Without the rule the store-queue head never
       moves.
   * - ``dv/tests/cases/directed/lsu_sta_same_cycle.S``
     - ``LQ_ADDR_AT_AG``
     - A store whose address comes from a divide, then a load of the same
       bytes whose address is ready. Sweep the number of independent
       instructions between them from 0 to 16 so the STA meets every
       stage of the load. The load returns the store data after a flush.
   * - ``dv/tests/cases/directed/lsu_forward_landing.S``
     - ``KEEP_LANDED_DATA``
     - A store to A, then a series of loads of A issued one per cycle
       from its commit onward, so one load matches the store in DC1 in the
       cycle its write lands. Every load returns the stored bytes.
   * - ``dv/tests/cases/directed/dr4_drain_sweep.S``
     - ``DRAIN_BYPASS``
     - ``sb`` to byte 0 of a word, then ``sb`` to byte 1 of the same word
       whose data waits on a divide. Sweep the divide's operands so that
       the second store commits in every cycle around the first one's
       drain, including back to back and unmerged. A following load of
       the word sees both new bytes.
   * - ``dv/tests/cases/directed/lsu_amo_then_load.S``
     - ``ATOMIC_NO_FORWARD``
     - ``amoadd.d`` to A, then ``ld`` of A right behind it, also with the
       load's address ready before the AMO's. The load returns the sum,
       never the AMO operand.
   * - ``dv/tests/cases/directed/lsu_store_address_late.S``
     - ``STA_SEARCH``
     - A store whose address is late (after a load miss), then a
       younger load of the same bytes that the predictor does not name.
       The load returns the store data after a flush at the head.
   * - ``dv/tests/cases/directed/lsu_miss_evicted_before_replay.S``
     - refill wake
     - A load miss to line A while nine other lines of A's set are loaded
       in a loop, so A can be evicted between its refill and the load's
       reissue. The load completes with the right data and the program
       does not hang.
