Memory system and ordering
==========================

Loads and stores pass through the LSU (48-entry load queue, 32-entry store
queue), the 32 KiB D-cache with 10 MSHRs and a write-back buffer, and the
512 KiB L2 with 16 MSHRs, which is the only AXI master. The core keeps a
stronger order than RVWMO requires. Loads may run ahead of older stores
and of each other, but every load returns what a program-order execution
would return, and I/O accesses reach AXI in program order. This chapter
gives the rules the RTL must keep, then the two Murphi models that checked
them before the RTL was written, what those models decided and found, and
the tests that follow from their counterexamples. What is seen at the
ports is specified in the interface chapter.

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
  DC1, DC2 and DC3 in that cycle. It marks them, and a marked load flushes
  itself and everything younger when it reaches the ROB head.
* A load writes its address into the load queue in AG, the cycle before
  its DC1 search. A STA in the same cycle as the load's DC1 therefore
  finds the load, although the load's search does not see the STA.
* Store-queue entries of SC and AMO never forward. A younger load that
  overlaps one waits until the atomic has completed and then reads the
  cache.
* An I/O load waits until it is the oldest instruction and no older store
  remains in the store queue, and never forwards.

Store-set predictor
~~~~~~~~~~~~~~~~~~~

A load issues ahead of every older store whose address is unknown, except
the one store that the store-set predictor names for it. The predictor has
two tables.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Table
     - Contents
   * - Store-set ID table (SSIT)
     - 1,024 entries, each a valid bit and a 5-bit set ID, indexed by
       ``pc[10:1] ^ pc[20:11]`` of the load or store. Eight entries share a
       64-bit row, and four copies serve the four dispatch slots.
   * - Last-fetched-store table (LFST)
     - 32 entries, one per set ID, each a valid bit and the store-queue ID
       of the youngest store of the set that has been dispatched and whose
       address is not yet known.

The SSIT is read with the pcs of the loads and stores that dispatch
accepts in DS. In the next cycle the LFST is read and written in program
order across the group:

* A load in a valid set takes the set's LFST entry, or the store-queue ID
  of an older store of the same set in its own group, as its named store.
* A store in a valid set takes the set's entry in the same way as its
  predecessor, and then becomes the set's entry.
* A load or store without a valid SSIT entry names nothing.

An LFST entry is cleared when its store's address pass writes the store
queue, when a mispredict kills its store, and on every flush. An entry
therefore never names a store that has drained or been squashed, and a
store-queue ID that is reused cannot be waited on. A killed entry is not
pointed back at an older store of the same set, so a load refetched after
the mispredict can pass that store and violate once more.

In DC1 a load whose named store is still in the store queue with its
address unknown goes to sleep. It wakes when that store's address pass
writes the store queue, and it then searches the store queue again, so it
also waits for the store's data when their bytes overlap. No other older
store holds it back. The address pass of a store whose predecessor's
address is still unknown waits in the same way, so the stores of one set
write their addresses in program order and a load that waits for the
youngest of them never passes an older one.

Violations
~~~~~~~~~~

Every STA that completes searches the load queue as stated above. This
includes the STA of SC and of AMOs, and the second pass of a split store,
which searches both doublewords. A load matches when any byte it read,
from the cache or forwarded, is written by the store. The page number is
not compared, so a match in another page costs a refetch but is never
missed. The oldest matching load is marked and completes with the replay
flag. When it reaches the ROB head, it and every younger macro-op are
flushed and fetch restarts at its pc. This is not a trap: no CSR is
written and the load does not retire.

The flush trains the predictor with the load's pc and the pc of the first
store whose STA marked the load:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - SSIT entries before training
     - Result
   * - Neither valid
     - Both take the next set ID of a 5-bit round-robin counter.
   * - One valid
     - The other takes its set ID.
   * - Both valid
     - Both take the lower of the two set IDs, which merges the sets.

The SSIT is cleared every 65,536 committed macro-ops (a fused pair counts
once) and after reset. A clear writes one row a cycle for 128 cycles, and
during a clear every lookup names nothing and a training is dropped. A
training that arrives while another one is in progress is also dropped.

Events
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Event
     - Pulsed when
   * - 15
     - a load marked by a STA is flushed at the ROB head (once a flush).
   * - 16
     - a load is held in DC2 because its named store's address is unknown
       (once each time).
   * - 17
     - a load is held in DC2 because an older store that writes one of its
       bytes has no data yet (once each time).

Misaligned accesses
~~~~~~~~~~~~~~~~~~~

A load or store to main memory that crosses a doubleword waits until it
is the oldest macro-op and then runs as two passes, the lower doubleword
first. Each half is translated and checked on its own. A fault in either
half of a store faults the whole store before any byte becomes drainable,
and ``xtval`` holds the lowest address of the half that failed. A
misaligned access to an I/O region takes an access fault.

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
