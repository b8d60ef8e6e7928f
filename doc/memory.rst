Memory system and ordering
==========================

Loads and stores pass through the LSU (48-entry load queue, 32-entry store
queue), the 32 KiB D-cache with 10 MSHRs and a write-back buffer, and the
512 KiB L2 with 16 MSHRs, which is the only AXI master. The core keeps a
stronger order than RVWMO requires. Loads may run ahead of older stores
and of each other, but every load returns what a program-order execution
would return, and I/O accesses reach AXI in program order. This chapter
gives the rules the RTL must keep, the address translation and the
prefetcher, then the Murphi models that checked them before the RTL was
written, what those models decided and found, and the tests that follow
from their counterexamples. What is seen at the ports is specified in the
interface chapter.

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
store-queue ID that is reused cannot be waited on.

After a mispredict, a set whose entry was killed is pointed back at the
youngest surviving store of the set whose address is still unknown, so a
refetched load waits for that store. Each store-queue entry keeps the set
ID it was dispatched with. In the cycle of the kill, every killed store
whose predecessor in its set survives is marked, and in each following
cycle one marked store writes its predecessor into the LFST entry of its
set. The write is skipped when the entry has been written again since the
kill, when the predecessor has written its address, or when a flush or
another kill comes first (a second kill replaces the marks).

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
includes the STA of SC and of AMOs, and the pass that makes the address
of a split store known, which searches both doublewords. A load matches when any byte it read,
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
The two SSIT reads of a training use the read port of a dispatch slot that
has no lookup in that cycle and wait while all four slots have one, so a
lookup is never lost to a training. This matters because the load that
trains is refetched first and dispatches in slot 0 while its own training
reads the table.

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
     - a load commits that was held in DC2 at least once because its named
       store's address was unknown.
   * - 17
     - a load commits that was held in DC2 at least once because an older
       store that writes one of its bytes had no data yet.

A load that is squashed or flushed is not counted, so a loop counts each
held load once however often it was refetched. Each load-queue entry keeps
one bit for each of the two holds. When more than one held load commits in
a cycle, the event is pulsed in the following cycles, once a cycle.

Misaligned accesses
~~~~~~~~~~~~~~~~~~~

A load or store to main memory that crosses a doubleword is split into two
halves, the lower doubleword (LO) and the upper one (HI). Both halves run in
the LD or ST pipe as soon as they are ready, whether the access crosses a
line or a page, and neither waits for the ROB head except to set a D bit.
An access inside one doubleword is not split. A misaligned load or store to
an I/O region takes an access fault, and so does a split access with either
half in an I/O region.

Address of the upper half
^^^^^^^^^^^^^^^^^^^^^^^^^

The address of the HI half is the access address rounded down to its
doubleword plus 8, and the first byte of the upper page is the access
address rounded down to its page plus 4,096. Both sums are 64 bits wide.
When the access crosses a page, the first byte of the upper page is
checked against the range of the translation mode in the same way as the
access address:

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Mode
     - Upper page out of range when
     - Fault
   * - Sv39
     - bits 63:38 are not all equal
     - page fault of the access type
   * - Sv48
     - bits 63:47 are not all equal
     - page fault of the access type
   * - Bare or M-mode
     - the address is 2\ :sup:`40` or more
     - access fault of the access type

The access address is checked first, and the upper page only after the
lower half has been translated and checked without a fault, so a fault of
the lower half is always taken first and this check applies only to an
access whose lower half is in range. The only in-range access whose
upper page is out of range is one that crosses the top of the lower
canonical half (or, without translation, the top of the physical range).
For example, under Sv48 an ``sd`` at ``0x0000_7FFF_FFFF_FFFC`` takes a store
page fault with ``xtval`` = ``0x0000_8000_0000_0000``, and under Sv39 an
``ld`` at ``0x0000_003F_FFFF_FFFC`` takes a load page fault with ``xtval`` =
``0x0000_0040_0000_0000``. The upper page is not looked up, and no byte of
either half is read or written.

An access that runs from the top of the address space into page 0 (for
example an ``lw`` at ``0xFFFF_FFFF_FFFF_FFFE`` under Sv39 or Sv48) does not
fault on that account. Its upper half reads bytes 0 and 1 of virtual page
0, which is translated and checked as any other upper page.

A half that has finished keeps its result until the access completes or is
killed. A split load keeps the doubleword of its first half in a split
buffer, and a store that crosses a page keeps the translation or fault of
its upper page in an upper-page register. A half that stops is repeated
alone, and the other half is never repeated because of it.

.. list-table:: State of split accesses
   :header-rows: 1
   :widths: 26 14 60

   * - State
     - Bits
     - Contents
   * - ``phase``, ``upper_half``, each load-queue entry
     - 2
     - One half of the load is held in a split buffer, and which one.
   * - Split buffer, four in the LD pipe
     - 1 + 7 + 64
     - Valid bit, owner's load-queue ID with its wrap bit, and the
       doubleword of the half that finished first, with the forwarded
       bytes merged in.
   * - ``page_held``, ``page_slot``, each store-queue entry
     - 2
     - The store owns an upper-page register, and which one.
   * - ``half_landed``, each store-queue entry
     - 1
     - The drain has landed the LO write of a split store.
   * - Upper-page register, two in the store queue
     - 1 + 5 + 28 + 3
     - Valid bit, owner's store-queue index, physical page number of the
       upper page, and its fault, page-fault and I/O flags.

Split loads
^^^^^^^^^^^

A split load makes two passes through the LD pipe, one for each half. Each
pass translates its own page, searches the store queue with its own lanes,
forwards per byte and reads the cache as an aligned load does. The first
pass to finish keeps its merged doubleword (cache bytes and forwarded
bytes) in a split buffer, and the other pass merges its own doubleword with
the buffer, writes the register and completes.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Entry bits
     - Next pass
   * - ``phase`` clear, ``upper_half`` clear
     - LO, as the issued pass or as a replay. It waits for a named store as
       any load does. The wakeup that issue sent is cancelled in DC2.
   * - ``phase`` clear, ``upper_half`` set
     - HI, set when a LO pass with no half kept misses in the D-cache. The
       entry is then ready at once instead of waiting for the refill, so
       the misses of the two lines overlap.
   * - ``phase`` set, ``upper_half`` clear
     - HI, with the LO doubleword in a buffer. The replay announces the
       wakeup of the load's dependents.
   * - ``phase`` set, ``upper_half`` set
     - LO, with the HI doubleword in a buffer. The replay announces the
       wakeup.

A first pass that reaches DC3 without a fault takes a free buffer, sets
``phase`` and leaves the entry ready at once. It takes the buffer when two
are free, or when one is free and its load is the oldest load not yet
complete, or when that oldest load already holds a buffer. Otherwise it
keeps nothing, the entry is ready again with ``phase`` clear, and the
replay select passes over it until a buffer is free for it. A pass that
stops while the other half is kept sleeps with ``phase`` set, and only that
pass is repeated. A buffer is freed when its load completes, with or
without a fault, and when its load is killed or flushed.

A fault of the LO half completes the load with ``xtval`` holding the
access address, and a fault of the HI half with ``xtval`` holding the first
byte of the upper page. A HI pass runs only after the LO pass has found its
translation without a fault, so a LO fault is always taken first. The two
halves of an access that does not cross a page share their translation, so
only a LO fault occurs there.

A STA searches a split load in both doublewords. Each half matches from the
DC1 cycle of its own pass on and while it is kept in a buffer. A mark set
while a half is kept survives a stop of the other pass and is reported when
the load completes. A pass that finds no buffer clears the mark, because
its half is read again.

Split stores
^^^^^^^^^^^^

A split store whose halves lie in one page makes one address pass. One
DTLB lookup translates and checks both halves, because translation and PMP
work on 4 KiB pages. The pass writes the physical address of the LO half,
and the HI half is the next doubleword of the page.

A split store that crosses a page makes its address passes in this order:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Pass
     - Action
   * - first
     - The issued pass computes the address, keeps the store-set order and
       waits with ``STA_SPLIT`` without a DTLB lookup.
   * - HI
     - A retry translates the upper page. Its page number, any fault or
       I/O flag, and whether its D bit is clear are written into an
       upper-page register in SA2, and the entry waits with ``STA_SPLIT``
       again. Nothing becomes visible to loads, and no D bit is set.
   * - LO
     - A retry translates the lower page and decides the fault of the
       whole store. Without a fault, and with the D bits of both pages
       set, it writes the lower physical address, the address becomes
       known, and from then on the store-queue search, forwarding, wakes
       and the load-queue search all see both halves. A store that needs
       either D bit waits with ``STA_DIRTY`` instead.

The HI pass takes a register in SA2 when both registers are free, or when
one is free and its store is the oldest store whose address is unknown
(the frontier). Otherwise it keeps nothing and repeats the HI pass. The
retry select offers the HI pass of an entry only while a register is free
for it, the LO pass at once, and a pass after a DTLB miss once no walk is
pending. A register is freed when the HI write of its store lands and
when its store is killed or flushed.

The faults of a split store are checked in this order, and the first one
found is taken: the range of the access address, a page or access fault
of the LO half, an I/O LO half, the range of the upper page, a fault of
the HI half, an I/O HI half. ``xtval`` holds the access address for the
first three, and the first byte of the upper page (64 bits, as computed)
for the last three. A
faulting store never makes its address known, so no byte of it is
forwarded or drained, and it sets no D bit.

D bits of a store across a page
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Both pages are checked, and both leaf PTEs read, before the D bit of
either page is written. A store whose LO pass finds either D bit clear
waits with ``STA_DIRTY`` until it is at the ROB head and every older store
has drained, so that the page tables in the D-cache are final. Its retries
then run these steps in order, each through the DTLB and a page walk that
reads the leaf PTE from memory:

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Step
     - Action
     - Taken when
   * - 1
     - Read and check the upper page's leaf PTE again, setting no D bit.
       The answer rewrites the upper-page register.
     - the lower page's D bit is clear
   * - 2
     - The LO pass checks the lower page and the upper-page register, and
       then sets the lower page's D bit by an atomic update of its PTE.
     - the lower page's D bit is clear
   * - 3
     - Set the upper page's D bit by an atomic update of its PTE.
     - the upper page's D bit is clear
   * - 4
     - The LO pass writes the lower physical address.
     - always

A fault found in any step faults the store, with ``xtval`` as above, and
no later step runs. A fault found in step 1, such as a PTE that lost W in
memory without ``sfence.vma``, therefore leaves both D bits clear. Between
step 1 and step 3 nothing of this hart writes memory, and page walks only
set A and D bits, so step 3 cannot find a permission that step 1 did not.
When only the upper page's D bit is clear, step 3 reads and checks that
PTE in its own atomic update, and the lower page is not written.

A split store drains as two writes, LO first, and is never merged with its
neighbours. Its LO bytes stay matched by the store-queue search until the
LO write has landed, and its HI bytes until the HI write has landed. The
HI write is sent only after the LO write has landed, because writes to
two lines can land in either order. A younger store to the LO line can
still land before the HI write. A STA searches the load queue in both of
its doublewords.

Forward progress
^^^^^^^^^^^^^^^^

Because a finished half keeps its result, each half of the oldest access
is served by the rules for aligned accesses. The DTLB keeps the answer to
the oldest access's miss until that access uses it, and the D-cache serves
the load at the ROB head in the end. A DTLB miss, a nack or a miss of the
half still to run therefore repeats that half alone. A split load turns to
its HI half first at most once, and it never turns back.

The oldest load not yet complete always finds a buffer, because it either
holds one or one is free. Another load takes the last free buffer only
while the oldest load holds one of its own, which it frees when it
completes. When the oldest load completes, the next one becomes the oldest
and finds either its own buffer or a free one. The loads that the oldest
load may wait for are older stores and their producers, none of which
needs a buffer.

The frontier store always finds an upper-page register in the same way.
Stores younger than the frontier took their registers while both were
free, so they hold at most one, and a register held by an older store is
freed when that store drains, which needs no younger instruction.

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

Queue storage
~~~~~~~~~~~~~

The queues keep in flops the fields that are searched or compared in
every entry, and the fields read in the same cycle as a pick. The rest of
a load-queue entry is needed only from AG on, so it is held in a payload
array of 48 words of 75 bits, which the RAM wrapper maps to two
``fakeregfile_64x64`` macros although the array is below its flop limit.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Load-queue field
     - Flops
     - Payload array
   * - Address bits 11:0, size, rob ID, store-queue ID
     - yes (search, split and head checks)
     - yes (read for a replay)
   * - Address bits 47:12, unsigned, lr, PC hash
     - no
     - yes
   * - Destination register, its valid and FP bits
     - yes (announced in the cycle of the pick)
     - no

* A load's first pass writes its payload word in AG. The load cannot be
  picked for a replay before that pass has updated its state, so a pick
  never reads its own entry in the cycle it is written.
* The array is read at the index of the replay pick in every cycle, and
  the word arrives in the next cycle, when the pass enters AG. The macro's
  output is valid 218 ps after the clock at the slow corner.
* An atomic pass takes its fields from the head unit and only
  its store-queue ID from the array.
* The forwarding pick in DC2 uses a mask of the store entries below the
  load's own. The mask is formed from the load's store-queue ID in DC1 and
  registered with the DC1 match.
* The store queue keeps the rob ID of its head entry in a register of its
  own, written with the entry, for the compares with the rob head (the D
  request and the atomic at the head).
* The store retry pick is made among entries that a kill or flush in the
  same cycle may take, and a pick of such an entry is dropped, so a
  surviving retry waits one cycle. An atomic at the head waits while any
  retry is picked.

D-cache, L2 and AXI
~~~~~~~~~~~~~~~~~~~

The D-cache tags are one single-port RAM of 64 rows, one row a set. A row
holds the eight ways, each a valid bit and the 28-bit physical tag
(address bits 39:12), 232 bits in all, so the array fits one macro.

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
  fault, unless it is flushed first. A committed store waiting on it is dropped and recorded in
  ``mbuserr`` with kind 3, and this also holds when a load shares the
  MSHR. The store-queue head then moves on.
* A failed write-back loses the line, and ``mbuserr`` records kind 1. A
  failed uncached write is dropped and recorded with kind 2.
* An L2 fill is held in the L2 fill buffer until it has been answered and
  written into the banks, in either order, and its L2 MSHR holds the line
  until then. A request for the line waits for the MSHR, and a D-cache
  write-back of the line replaces the buffered data (see L2 fill buffer).

Page-table port
~~~~~~~~~~~~~~~

The D-cache holds one PTE read or A/D update for each of the two walkers,
so both can have a read out at once. A read that misses allocates or joins
an MSHR as a load does and waits outside the pipe for the refill. The other
walker's reads meanwhile go on through the pipe, and a read of another
line that misses takes an MSHR of its own. One walker read is in the pipe
at a time, the walkers alternate when both can go, and both wait behind an
atomic or LR/SC at the ROB head.

The port is ready while either walker has no read out, and a walker sends
no read before the answer to its previous one. Answers carry the walker's
number (``resp_id``) and leave in the order the reads complete. A read that
completes in the same cycle as the other walker's failed refill is
answered first, and the failure (``resp_error``, data zero) in the next
cycle.

Crowded sets
~~~~~~~~~~~~

More lines of one set can be in flight than the set has ways, and two rules
keep every load moving. A demand fill keeps its way for up to 16 cycles
after the install, until the first load hit to it, so the next miss in the
set cannot evict the line before the loads that waited for it replay. The
way may hit during that time but is no victim. Prefetch fills and failed
fills keep nothing.

The first load that finds no victim way or no free MSHR is recorded with
its line. Until that line allocates an MSHR, no other line allocates one,
and loads, drains, walker reads and prefetches of other lines that miss
are nacked or replayed. The record is dropped after 255 cycles, which only
matters when the recorded load has been flushed. The number of loads in
flight is bounded, and a load that has its data does not compete again,
so the load at the ROB head is served in the end.

Address translation
-------------------

Each L1 TLB (32 entries, fully associative) sends its misses to dgf_mmu.
There a request probes the unified L2 TLB and the page-walk cache
together. A hit answers the L1 TLB, and a miss takes one of two page
walkers, which both L1 TLBs share. A walk reads PTEs through the D-cache,
fills the L2 TLB and the page-walk cache, and answers the L1 TLB that
asked. PMP permissions are evaluated during the walk and kept in every
entry, at every level of the hierarchy.

Requests
~~~~~~~~

The DTLB holds up to two misses outstanding and the ITLB one. A DTLB miss
whose page already has a miss outstanding in the DTLB launches nothing and
waits for that answer. dgf_mmu keeps one request slot for each possible
outstanding miss, three in all, so a request is taken in the cycle it is
presented unless a flush is asserted or ``rst_n`` is low. The request ID
names the miss register of the DTLB and is 0 for the ITLB. An answer
carries the ID of its request, and at most one answer goes to each L1 TLB
per cycle. When answers for both DTLB IDs are ready, ID 0 is answered
first.

After every answer the DTLB lets its waiting loads and stores retry, even
while its other miss is still out, and a retry that misses again on a
page already out waits for the next answer.

An L1 TLB fills a free entry first. Otherwise it replaces a pseudo-random
entry that has been hit since its own fill, and it keeps an entry that has
not, so that the fills for younger accesses rarely evict the page of an
older access before it replays. When every entry is waiting for its first
hit, a fill replaces a pseudo-random one and all entries count as hit
again. The entry kept for the oldest access (below) is never replaced.

A store whose page has D clear waits in the store queue with
``STA_DIRTY`` until it is at the ROB head and every older store has
drained, so that the walk reads page tables that no store in the queue
will still change. Its retry then looks up with ``lookup_dirty``. A store
across a page follows the order of its own section.

Forward progress
~~~~~~~~~~~~~~~~

The DTLB marks a lookup as the oldest (``lookup_oldest``) when its load or
store is at the ROB head. A miss becomes the oldest miss when such a lookup
launches it, or when such a lookup misses on its page while it is
outstanding. The answer to the oldest miss is kept for the oldest access
until that access has used it:

* The entry that it fills is not chosen as a victim until a lookup marked
  as the oldest hits it.
* The fault record that it writes is dropped only by a flush, by
  ``clear_fault``, or when a lookup marked as the oldest takes the fault.

One answer is kept at a time, and the next oldest answer replaces it. A
flush drops it. The access at the ROB head therefore finds its own
translation when it replays, whatever the number of pages in flight, and
once it completes the next access becomes the oldest. Because the load
queue replays its oldest ready load first, the head load is also the first
to retry after each answer.

Fault records
~~~~~~~~~~~~~

A walk that faults fills no entry. Its answer is written into a fault
record, which holds the page, the access kind and the regime. The DTLB has
one record for each of its two miss registers and the ITLB has one. An
answer is written into the record of its own miss register, or into the
other record when that one is kept for the oldest access. A lookup that
matches a valid record in page, access kind and regime hits and reports
the recorded fault, ahead of any entry.

A DTLB port that takes the fault (``fault_taken``) drops the record that it
hit. Two outstanding DTLB misses that both fault therefore leave two
records, and each access sees its own fault without walking again.

The walker checks permissions under the privilege, SUM and MXR of its start,
and a trap, an xRET or a CSR write can change them without an
``sfence.vma``. Each of these flushes the pipeline, so the DTLB drops every
record, and the answer kept for the oldest access, on every pipeline flush
from the ROB (``clear_fault``). The ITLB does the same on every front-end
redirect. A walk that is out at ``clear_fault`` writes no record if it
faults, and its access walks again. An ``sfence.vma`` drops all records.

Lookup timing
~~~~~~~~~~~~~

The DTLB answers a lookup in the cycle of the lookup. The ITLB lookup spans
F1 and F2. In F1 the fetch address is compared with every entry and with
the fault record, and the one-hot match and the address are registered. In
F2 the matched entry is read, the physical page number is formed and the
permissions are checked, and a miss is launched from F2. A fill, fault
write or flush in the F1 cycle may have changed the matched entry, so such
a lookup reads as a miss in F2 and launches nothing. The block then retries
from the I-cache replay queue.

.. list-table:: L1 TLB lookup signals (``dgf_tlb``)
   :header-rows: 1
   :widths: 24 12 64

   * - Signal
     - Direction
     - Meaning
   * - ``lookup_valid``, ``lookup_vpn``, ``lookup_access``
     - in
     - One lookup a port and cycle.
   * - ``lookup_dirty``
     - in
     - A store at the ROB head that may set D.
   * - ``lookup_reread``
     - in
     - Treat a usable entry of a translated page as a miss, so that the
       page is walked again (step 1 of a store across a page).
   * - ``lookup_oldest``
     - in
     - The access is at the ROB head (DTLB only, 0 in the ITLB).
   * - ``hit``, ``ppn``, ``io``
     - out
     - Result, in the lookup cycle (DTLB) or the next cycle (ITLB).
   * - ``page_fault``, ``access_fault``, ``dirty_needed``
     - out
     - Outcome of a hit, from the entry or a fault record.
   * - ``fault_taken``
     - in
     - The port's access takes its fault, so the record that it hit is
       dropped.
   * - ``clear_fault``
     - in
     - Drop every fault record and the kept answer. A walk out at this
       point writes no record.
   * - ``miss_launch``, ``miss_busy``
     - out
     - A miss is launched this cycle, and a miss is outstanding.

.. list-table:: L1 TLB to dgf_mmu (``dgf_tlb_if``)
   :header-rows: 1
   :widths: 24 12 64

   * - Signal
     - Direction
     - Meaning
   * - ``req_valid``, ``req_ready``
     - to MMU, from MMU
     - Miss request handshake. The request holds still until taken.
   * - ``req_id``
     - to MMU
     - Miss register of the L1 TLB (0 or 1 for the DTLB, 0 for the ITLB).
   * - ``req_vpn``, ``req_access``, ``req_priv``
     - to MMU
     - Page, access kind (fetch, load, store) and effective privilege.
   * - ``req_dirty``
     - to MMU
     - A store at the ROB head that needs the D bit set.
   * - ``req_reread``
     - to MMU
     - Walk the page even when the L2 TLB holds it. The walk sets A if it
       is clear and never sets D.
   * - ``resp_valid``, ``resp_id``, ``resp_vpn``, ``resp_access``
     - from MMU
     - One-cycle answer to the request with that ID.
   * - ``resp_entry``
     - from MMU
     - The translation to fill, when neither fault is set.
   * - ``resp_page_fault``, ``resp_access_fault``
     - from MMU
     - The translation failed. Nothing is filled.
   * - ``flush_all``, ``flush_vpn_valid``, ``flush_vpn``
     - from MMU
     - Flush of every entry, or of one page and every split entry.

L2 TLB
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Array
     - Organization
   * - 4 KiB pages
     - 1,024 entries in 4 ways of 256 sets, indexed by VPN bits 7:0. Tags
       and translations are in one single-port RAM per way, and the valid
       bits are flops.
   * - Superpages
     - 8 entries, fully associative, in flops. They hold 2 MiB, 1 GiB and
       512 GiB pages and the 4 KiB pieces split from superpages.
   * - Page-walk cache
     - 8 entries, fully associative, in flops.

Every entry is tagged with its VPN and its translation regime: translated
(S- or U-mode with Sv39 or Sv48), bare (S- or U-mode without translation)
or M-mode. Bare and M-mode entries are identity mappings that carry the
PMP permissions, and they are cached like translated ones. An entry is
used only by a request of its own regime. Both arrays can match only
after page tables change without ``sfence.vma``, and the small-page entry
is then used.

A request taken in cycle *t* probes in cycle *t* + 1 and, on a hit, is
answered in cycle *t* + 3. The L1 TLB fills in that cycle, so an L1 miss
that hits in the L2 TLB is answered four cycles after the L1 lookup that
missed. A fill of the L2 TLB takes the RAM port and delays a probe by one
cycle. When more than one request waits to probe, the oldest probes
first.

A hit checks the page permissions against the request as a walk would, so
the answer is the same as from a walk of the same page tables. A store
with ``req_dirty`` set that hits an entry with D clear is not answered
from the entry but walks, so that the walk sets D. With ``menvcfg.ADUE``
clear the same store takes a page fault. A request with ``req_reread``
set is never answered from the L2 TLB, and its walk refills the way in
which the page was found. A PMP denial is never reported
by dgf_mmu. The entry is filled with its PMP bits, and the L1 TLB reports
the access fault.

A walk that ends without a fault fills the L2 TLB as it ends, and its
requester is answered in the next cycle. A 4 KiB page goes to the way of its set whose valid bit is clear,
else to a pseudo-randomly chosen way. A store that walks only to set D
refills the way in which its entry was found. Superpages and split pieces
go to the superpage array, in the entry that already holds the same page
if there is one, else in a free entry, else in a pseudo-random one.

Page-walk cache
~~~~~~~~~~~~~~~

An entry holds a non-leaf PTE's target: the PPN of a page table at level
2, 1 or 0, tagged with that level and the VPN bits above the level's
index. It is probed with the L2 TLB, and a walk starts at the deepest
table that hits instead of at the root. The walk still checks PMP for
every table that it reads. A pointer PTE is cached when a walk reads it
without a fault and its PPN lies below 2^40. A fill replaces the entry of
the same level and prefix, else a free entry, else entries in turn.
Identity regimes do not use the page-walk cache.

Walkers
~~~~~~~

A request that misses in the L2 TLB takes a free walker in the cycle
after its probe, and the walk starts in the next cycle. A request whose
page (the 4 KiB VPN and the regime) is being walked for another request
waits for that walk and probes again when any walk ends, so one page is
never walked twice at once and never filled twice. A request that finds
both walkers busy waits until a walker is free, which includes a walker
that has drained the read of an aborted walk, and then probes again.
Because the oldest waiting request probes first, the next free walker
goes to it, and neither TLB can starve the other.

A walk that faults answers its requester and fills nothing. A request
that waited for it then probes, misses and walks for itself, because the
fault may depend on the access. When both walkers end in one cycle,
walker 0 answers first and walker 1 in the next cycle. Walkers share the
one page-table port to the D-cache, alternating when both ask.

Flushes
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cause
     - Flushed in the cycle after the cause is seen
   * - Write to ``satp``, a PMP CSR or ``menvcfg`` (``tlb_flush`` pulse)
     - Every entry of both L1 TLBs, both L2 TLB arrays and the page-walk
       cache.
   * - ``sfence.vma`` with rs1 = x0
     - The same.
   * - ``sfence.vma`` with an address
     - In the L1 TLBs, the entries that hold the address and every split
       entry. In the L2 TLB, all four ways of the address's set and the
       whole superpage array, which holds the split entries. The whole
       page-walk cache.

Every flush clears valid bits held in flops, all in that one cycle, and
never reads a RAM. In the same cycle every walk is aborted, every request
slot and probe is dropped and no answer is given. A walk waiting for a
D-cache response finishes its read but fills nothing. ``sfence_done`` is
asserted two cycles after ``sfence_request`` is first seen, and a new
request needs ``sfence_request`` low for a cycle first.

Address-space identifiers
~~~~~~~~~~~~~~~~~~~~~~~~~

The TLBs hold no ASID, although all 16 bits of ``satp.ASID`` are
writable. Every write to ``satp`` flushes all
translations, and ``sfence.vma`` ignores rs2 and flushes every address
space. The G bit of a PTE is therefore not stored.

Events
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Event
     - Pulsed by dgf_mmu, at most once per cycle
   * - 18
     - The first probe of a request finds no entry that it can use, so the
       request walks or waits for a walk. This includes a store that walks
       to set D.
   * - 19
     - A walker starts a walk. A walk that restarts because its PTE
       changed under an A/D update is not counted again.
   * - 20
     - A walk starts below the root from a page-walk cache entry.

Events 3 and 5 count the misses that the ITLB and the DTLB launch.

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
(``load_pc_hash``). A load that replays from the load queue carries the
same bits, which its entry keeps. A load with a hash of zero trains the
stream table only, as a store does, because stores have no pc. The page tags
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
accepts it unless its answer would leave in the cycle of an answer job's,
and answers at once with a response of the same kind and no data. It
allocates an L2 MSHR and fills the L2 alone only when the line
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

L2 fill buffer
--------------

A line miss takes one two-cycle lookup in the L2 pipe. The lookup writes
the new line's tag as valid at once and evicts the victim then, because
the MSHR keeps every request for the line out of the pipe until the line
is in the banks, so the fill needs no lookup of its own.

Each beat of a line fill is written, as it arrives, into the fill
buffer's store, which has one place for every beat of every L2 MSHR (64
beats of 16 bytes in a two-port register file). The store never runs out
of room, so RREADY depends only on the L2's tag walk and on the holding
register of an uncached beat, and read data may interleave across IDs
without limit. An error on any beat marks the fill as failed. A failed
fill goes through the pipe, which clears its tag and answers the
requester with the error. Beats of it that already reached the banks are
harmless, because the tag is cleared.

Every arriving beat also enters a one-beat write stage. Its bank write is
granted as it enters, unless the pipe takes the banks in the next cycle,
and it is written into its bank in that next cycle (see L2 data banks).

One demand fill at a time is assembled from the R channel as its beats
arrive. The decision to answer it is taken from registers in the cycle
after its last beat, and the line leaves in the cycle after that. It is
answered when its requester had no line answer in the four cycles
before, no pipe answer to that requester is due in that cycle, and no
answer job of the same requester is running. Any other demand fill, and
an assembled one that could not be answered, joins a queue of lines owed
an answer, oldest first, in the cycle after its last beat. An answer job reads the line's four beats from
the store in four consecutive cycles, and the line leaves for the
requester in the cycle after the last read. A job starts when the
requester's last line answer is at least four cycles older than the
answer the job will give and no pipe lookup in progress answers that
requester with a line. While a job runs, the pipe gives no line answer
to its requester. A lookup whose response to that requester would leave
in the cycle of the job's answer is refused, and the request is looked up
again. A far prefetch's fill owes no answer.

A beat that missed its bank is written again from the store. A job's
reads pass through the write stage when no beat arrives in that cycle,
and otherwise one beat is read at a time in a cycle without a job. When
every L2 MSHR is busy, or a request waits for a line that has an MSHR,
and a line has been answered but not written, no new job starts, and the
pipe does not start in the cycle of such a read, so the banks are free
when the beat reaches them. The banks are therefore written from the
fill buffer only in cycles the pipe leaves free, and a bank write never
delays an answer.

The MSHR of a buffered fill stays busy until the line has been answered
and every beat is in its bank. Until then the following rules hold:

* A read or prefetch of the line waits, as for any line with an MSHR, and
  is answered from the banks once the MSHR is free.
* A D-cache write-back of the line, which can only arrive after the
  answer, hits the tag written at the miss, writes all four banks and
  sets the dirty bit as any write-back hit does. The beats still owed to
  the banks are dropped, so the buffer's old data never lands over the
  written line.
* A beat in the write stage is granted its bank write only if it is still
  owed in the cycle of the grant, the cycle before it lands, which covers
  a beat read just before the write-back dropped it.

The L2 keeps up to six AXI write-backs outstanding (write IDs 0 to 5),
each until its write response, behind one write-back buffer that holds a
victim from its bank read until its last beat is sent.

L2 data banks
-------------

The L2's data are held in four banks, one for each 16-byte beat of a
line. Each bank holds 8,192 words of 128 bits on sixteen 2048x39 macros,
in four rows of four columns. A lookup reads or writes all four banks in
the cycle after it decides, and a fill-buffer beat writes its own bank in
a cycle that the pipe leaves free.

The address, write enable and chip enable of each bank come from
registers of that bank, which are loaded in the cycle before the access.
The pipe loads them from its lookup decision, and the fill buffer from
the beat that enters its write stage in that cycle. Outside the pipe's
accesses, only the bank of the beat's number is loaded with the fill
buffer's address, whether or not its write is granted, and the other
banks with the pipe's. The four banks' registers therefore never hold the
same function of their inputs, and synthesis cannot merge them into one
driver of the 64 macros' pins. The
write data is not registered again, because the D-cache holds a
write-back's data until its ready, which comes in the access cycle, and
the write stage holds the beat.

The registers add no cycle to any access. A lookup's hit is answered two
cycles after the lookup, an eviction reads its victim in the cycle after
the lookup, and a beat is written into its bank in the cycle after it
arrives or is read from the store.

L2 bandwidth
------------

The L2 is specified to sustain at least 15.5 bytes a cycle on the AXI
read channel with 40 cycles of memory latency, with reads alone and with
write-backs mixed in. The L2's own testbench measures the AXI data
channels with 40 cycles of memory latency, no back-pressure and no errors
(test ``l2_bandwidth``). The I-cache port keeps both of its misses open
and the D-cache port all ten of its MSHRs, every request to a line never
seen before, with far prefetches whenever every D-cache MSHR is busy. In
the mixed phase every other D-cache request is a write-back of a new
line, which later leaves the L2 dirty. Each phase is measured over its
last 5,000 cycles. Test ``l2_bandwidth`` checks the bounds below, and
test ``l2_bandwidth_target`` checks the specified figure.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Phase
     - AXI reads (bytes a cycle)
     - AXI writes (bytes a cycle)
     - Line fills open, most
     - Bound checked (bytes a cycle)
   * - Reads only
     - 14.71
     - 0
     - 14
     - 13.5 of reads
   * - Reads and write-backs
     - 8.41
     - 6.79
     - 11
     - 14.0 of reads and writes

Neither phase reaches the specified 15.5 bytes a cycle. The testbench
also prints where each phase's cycles go, and the causes below come from
that profile of ``l2_bandwidth``.

With reads alone, 12.83 of the 16 L2 MSHRs are busy on average, 10.80 of
them waiting for data and 1.79 holding a fill in the fill buffer, so each
line holds its MSHR for about 56 cycles. At that occupancy, 15.5 bytes a
cycle needs about 13.5 MSHRs busy. The twelve demand misses of the two
caches and the far prefetches, which allocate only while 4 MSHRs are free,
cannot keep more than about 13 busy, and 584 far prefetches were dropped
for want of an MSHR. The fill buffer's share comes from answers: 915 of
the 1,043 demand fills were answered by jobs, on average 8.41 cycles after
their last beat, against 2 cycles for the assembled fill. Beats of
several fills interleave on the R channel, and the D-cache, which has ten
of the twelve demand misses, accepts one line answer every four cycles,
so jobs queue for its answer gap. A job used to hold the
D-cache's pipe starts for two of its four cycles, and reads alone reached
14.42 bytes a cycle then.

With write-backs mixed in, 580 write-back lookups were refused, nearly
all because the write-back buffer was busy or all six write IDs were
waiting for their responses. The D-cache port offers its requests in
order, so a refused write-back also holds back the reads behind it.

Protocol models
---------------

The models are in ``model/`` and ``make model`` runs them. ``make
model-variants`` switches off each rule of the design that the models
depend on, one at a time, and fails unless the checker reports an error
for every such copy. Each model compiles with rumur and ``-O2 -mcx16``, and
fields that are idle are undefined so that idle states collapse.

Message model
~~~~~~~~~~~~~

``dgf_mem_msg.m`` holds one D-cache way and one L2 way shared by two
cacheable lines, so every fill evicts, with two D-cache MSHRs, one D-cache
write-back buffer, two L2 MSHRs with their fill-buffer places, two L2
write-back buffers, one uncached read and two uncached writes outstanding.
A good L2 fill enters the fill buffer, and its forward to the D-cache and
its write into the L2 way are two separate events that may come in either
order. The core side issues loads, committed stores, I/O stores and I/O
loads in any order the pipeline allows. The AXI slave answers reads and writes in any order and may
return an error on any response. Each store writes the complement of the
line's current value, so a stale copy anywhere is caught.

The model checks that:

* every load and uncached read returns the last value written,
* a message that its receiver's state does not expect (a write-back of a
  line the L2 is still fetching, a second fill request for a line, a fill
  of a line already present, a response for an MSHR that does not wait
  for one) is an error,
* a read of a line whose write-back met its still-buffered fill returns
  the written data (review row DR-15),
* no two MSHRs of one cache hold the same line and no two AXI write-backs
  of one line are outstanding,
* from every reachable state all requests can complete (a liveness
  property), which also rules out deadlock.

Store-set ordering model
~~~~~~~~~~~~~~~~~~~~~~~~

``dgf_lsu_order.m`` runs a loop of four static instructions, two loads and
two stores in either order up to rotation, so the predictor trained in one
pass steers the next. Each rule firing is one event of any unit in any
order: dispatch with the store-set lookup, a STA (which searches the load
queue and wakes the loads and stores that wait on its store-queue index),
a STD, a load issue, commit, the drain of one store, a mispredict of a
branch before any in-flight entry, and the periodic clear of the store-set
ID table. Loads issue past every older store of unknown address that the
predictor does not name. A marked load flushes itself and everything
younger at the head, and its pc and the marking store's pc join one set
(the lower ID when both have one). Sizes are a four-entry ROB, a two-entry
circular store queue, two addresses and two sets, and a store's set ID is
its pc modulo two, so the two stores can alias.

The model checks that:

* every committed load returns the architectural value of its address
  (the youngest older store),
* in every state the in-flight instructions can finish without a new
  dispatch or a mispredict, so no load or store waits on a store-queue
  index that will never broadcast a STA,
* a load never violates against an older store of the set it looked up at
  dispatch, which would mean the predictor failed on a pair it holds.

Split-store model
~~~~~~~~~~~~~~~~~

``dgf_lsu_split.m`` checks the split of misaligned accesses in the LD and
ST pipes, which wait for the ROB head only to set D bits. It runs a loop of three static
instructions: a plain store to either of two doublewords (LO and HI) and a
split store that writes both, in either order, then a load that reads LO,
HI or both as a split load. The two doublewords lie in two pages, so each
half of a split access is translated on its own. As in the ordering model,
each rule firing is one event in any order. The predictor is left free: at
dispatch a load may name any older store whose address is unknown, and a
store may name an older one. A mispredict may squash any instruction but
the oldest, with everything younger, and an interrupt may flush the whole
window. Sizes are a three-entry ROB and a two-entry store queue.

Two further programs make split accesses compete for their resources. In
the first, a load, a plain store and a load run in a loop, both loads are
split, and the store's data may come from the older load. In the second,
two split stores and a load run in a loop, and the load reads one
doubleword. The model holds one split buffer and one upper-page register,
which stand for the last free one of each. A first pass that finds no
buffer for its load keeps nothing and is offered again only when a buffer
is free for it, and a HI pass that finds no register keeps nothing. The
upper-page register is modelled in every program, and it is held from the
HI pass until the HI write lands or the store is killed.

The passes follow the rules above. Each half has its own state in the
queue entry (pending, done or faulted), which a stop of the other half
leaves alone. A split load makes its LO pass and then its HI pass, and a
LO fault completes it at once. A LO pass that the D-cache stops (a nack or
a miss) while no half is kept may turn the load to its HI half first, once.
A split store makes its HI pass and then its
LO pass. Its address becomes known, with the search of younger loads and
the wake of waiting ones, only when both halves are done without a fault,
and a store with a faulting half traps at the head and is skipped. At
dispatch either page of a split access may be chosen to fault, but not
both, and either D bit, or both, may be chosen to be clear. The HI pass
never waits for the head. A LO pass that finds no fault but a clear D bit
waits until its store is at the head with the store queue drained, and
then runs the steps of the D-bit table above, one retry each. Every step
but the last reads its PTE through a walk that it launches itself after
the drain, and the reread of the upper PTE may find that it no longer
allows the store, which faults the store. The drain writes LO and then
HI.

The model runs twice. The data run lets every DTLB lookup hit, and its
stores write marked values. Its D-bit steps run as one event, and a clear
lower D bit always comes with a clear upper one there, because only the
progress run looks at the steps. The progress run is cut down to finish within
five minutes: it writes no marked value, places the
split store before the plain one, and lets the predictor name nothing, so
waits on named stores are checked in the data run alone. An interrupt may
flush the window in both runs. The competing loads run as a progress run,
and the competing stores as a data run and a progress run. It models a DTLB
of one entry with one miss register. The two pages of a
split access then evict each other, and other traffic may evict the entry
at any time unless it holds the answer kept for the oldest access. A half
pass that misses launches a walk, or waits for the walk out. The oldest
access sleeps after a DTLB miss until the next answer, and it retries
before any younger access launches a walk, as the load queue's
oldest-first replay gives. The D-cache forward-progress rules are
represented by a single D-cache stop of the oldest access, while the passes
of other loads may be stopped at will in both runs.

The model checks that:

* every committed load returns the youngest older store of each
  doubleword it reads, and a load is never marked by the store it waited
  on,
* a split store with a faulting half never makes its address known, so
  none of its bytes can be forwarded, committed or drained,
* no D bit is set before both pages have been checked without a fault,
  and a fault found by the reread of the upper PTE faults the store,
* the oldest access makes at most nine DTLB lookups before it completes
  (three for each half and three more after its D-cache stop), so neither half
  can keep the other from finishing. A store at the head counts again from
  zero at each D-bit step,
* in every state the in-flight instructions can finish without a new
  dispatch, a mispredict or an interrupt, so no load waits for ever (a
  load named on a faulting store is released by the trap). A pass that
  would keep nothing for want of a buffer or a register does not count,
  and a committed store can always drain.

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
   * - Message, cacheable
     - as above, uncached path off
     - 623,949
     - 236
     - no error
   * - Message, uncached
     - one line, one MSHR and one write-back buffer in each cache, two
       uncached writes
     - 9,300
     - 1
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
   * - Store-set ordering
     - 2 loads, 2 stores, 2 addresses, 2 sets
     - 482,969
     - 26
     - no error
   * - Split accesses, data
     - 1 load, 1 store, 1 split store, 2 doublewords, 1 buffer, 1
       register
     - 1,348,058
     - 168
     - no error
   * - Split accesses, progress
     - the same, cut down as stated, with a DTLB of one entry
     - 2,012,610
     - 166
     - no error
   * - Split loads, progress
     - 2 split loads, 1 store, otherwise as the progress run
     - 600,778
     - 196
     - no error
   * - Split stores, data
     - 2 split stores, 1 load of one doubleword
     - 305,284
     - 42
     - no error
   * - Split stores, progress
     - the same, as the progress run
     - 522,852
     - 310
     - no error

Times are from one run on eight threads of a shared machine, liveness
included, and on two threads for the ordering and split-store models. The
split-store runs, with the D-bit steps at the head, come from ``make model``
on a machine with a load average between 25 and 75, so their times are
several times those of an idle machine. ``make model`` limits each run to
five minutes of CPU time on each of its threads, not to five minutes of
wall time, so that a loaded machine does not stop it.
Each of the ordering model's five rules, removed alone, gives an error
after at most 136,373 states (16 s). With the D-bit steps at the head, each of the split-store model's five
data rules, removed alone, gives an error in the data run after at most
114,049 states (28 s), and each of its two progress rules in the progress
run after at most 452,200 states (41 s) (``make model-variants``). Without
``SPLIT_BUFFER_FOR_OLDEST`` the split-load run fails after 286 states,
and without ``PAGE_REGISTER_FOR_FRONTIER`` the split-store data run after
5,591 states.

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

The ordering model works on whole words and leaves byte merges, the
cache and the drain pipeline to the LSU pipeline model. It folds a load's
search and result into one event, so a STA that meets a load in flight is
covered only by that model. It has no address dependences between
instructions, because the progress check already refuses a wait that
needs a later instruction to end. It does not check that a trained pair
stops violating after a clear of the ID table, nor any interval.

The split-store model holds one split buffer and one upper-page register,
which stand for the last free one of each. A younger access therefore
never takes one while two are free, and a load never takes the last
buffer while the oldest load holds another. Its competing loads are
always split and never fault, and the load beside the competing stores
is never split. It leaves out a split store inside one page (one pass),
the range check of the upper page, an access whose two pages both fault
and the order in which their faults are reported, the values of the PTEs
(a D bit is one flag of the store, and a PTE that changes is the one
reread that faults), the second miss register of the DTLB, byte masks
within a doubleword, and the drain pipeline and merging. The range check
and the PTE values are checked by the reference model and the programs
below.

The message model leaves out the I-cache, the prefetcher and page walks as
requesters, more than one outstanding load, partial-line data, and the
four-beat structure of a burst (a fill is one message). With the fill
buffer added, the whole model ran past five minutes, so it runs twice:
once with cacheable traffic alone at the sizes above, and once with the
uncached path at one line, one MSHR in each cache and one L2 write-back
buffer. No run therefore has uncached accesses beside two cacheable lines
or two MSHRs, and the top-level ordering tests cover that mix. The fill
buffer's bank write is one event, so a bank write that misses its cycle
and is repeated, and the drop of owed beats racing a beat already in the
write stage, are covered only by the L2 testbench's data checks.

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
   * - How long does an L2 MSHR keep a buffered fill's line?
     - Until the fill is both answered and in the banks. Freed at the
       answer, a write-back of the line lands in the banks and the
       buffered fill overwrites it (``KEEP_FILL_MSHR``, review row
       DR-15).
   * - Where does a write-back of a buffered line go?
     - Into the banks, and the beats still owed to them are dropped.
       Written beside the buffer, the old beats land over it
       (``WB_REPLACES_BUFFER``).
   * - Is a read of a buffered line answered from the buffer?
     - No, it waits for the MSHR like any request for a line being
       filled. Such a read needs the line to have been answered and
       evicted from the L1 first, which is rare, and the model shows no
       hang from the wait. The store has one place per MSHR, so it never
       fills and RREADY is never held low for it.
   * - When is a last-fetched-store entry cleared?
     - When the STA of its store executes. Cleared at the drain, a load
       dispatched between that STA and the drain waits for a broadcast
       that has already happened and hangs (``CLEAR_LFST_AT_STA``).
   * - What does a squash do to the last-fetched-store table?
     - It clears every entry that names a killed store, or a load fetched
       after the squash waits on an empty store-queue index for ever
       (``CLEAR_LFST_ON_SQUASH``). Cleared to nothing, the entry lets a
       refetched load pass an older store of the set that still waits for
       its address, and violate again against a pair the predictor holds
       (``RESTORE_LFST_ON_SQUASH``). The model therefore points the entry
       at the youngest surviving store of the set without an address. The
       predictor described above clears the entry instead, which costs a
       flush in that case but never a wrong value or a hang.
   * - Must stores of one set execute in order?
     - Yes. A load waits only for the youngest store of its set, so an
       older store of the set whose STA comes later still catches it
       (``STORE_SET_ORDER``).
   * - Which load does a STA mark when several have read its bytes?
     - The oldest. The younger ones are flushed with it.
   * - Which doublewords does the LO pass of a split store search?
     - Both. Searching only its own, it misses a load of the upper bytes
       that ran before the store's address was known, and the load
       commits the old bytes (``SPLIT_SEARCH_BOTH``).
   * - Which pass of a split store wakes its waiters?
     - The LO pass. Woken by the HI pass, a named load searches while the
       address is still unknown, passes the store, and is then marked by
       the store it waited on (``SPLIT_WAKE_AT_LO``).
   * - How long does a split store stay matched by the search?
     - Its LO bytes until the LO write has landed, and its HI bytes until
       the HI write has landed. With the HI bytes released when the LO
       write lands, a load of the upper bytes reads them from the cache
       before the upper write, and returns the old bytes
       (``SPLIT_KEEP_UNTIL_HI_LANDS``).
   * - When has a split load read the half that it keeps?
     - From the pass of that half on. Counted only once the other pass
       completes, a STA to the kept bytes between the two passes marks
       nothing, and the load commits the old bytes
       (``SPLIT_LOAD_READ_AT_LO``).
   * - Is a finished half repeated when the other half stops?
     - No. Repeated, the oldest split load whose pages evict each other
       in the DTLB loses its LO translation to the walk of its HI page and
       the reverse, and never completes (``SPLIT_KEEP_HALF_RESULT``).
   * - Must the fault of the HI pass be kept until the LO pass?
     - Yes. A split store whose HI fault is dropped makes its address known
       after the LO pass, commits, and drains bytes into the page that
       faulted (``SPLIT_KEEP_HI_FAULT``).
   * - Does the DTLB need to keep the oldest access's answer for split
       halves as well?
     - Yes. Without it, other traffic evicts the translation of the oldest
       access's half before its retry, as often as it likes
       (``DTLB_KEEP_OLDEST``).
   * - May a younger split load take the last free split buffer?
     - Only while the oldest load not yet complete holds a buffer. The
       model found a younger split load that keeps its LO half in the
       last buffer and waits for the data of a store, which comes from
       the oldest load. The oldest load's first pass then finds no buffer
       and nothing completes (``SPLIT_BUFFER_FOR_OLDEST``).
   * - May a younger split store take the last free upper-page register?
     - Only when it is the frontier. The model found a younger split store
       that takes the last register in its HI pass and holds it until its
       HI write lands, which needs the older store to commit first. The
       older store then never makes its HI pass
       (``PAGE_REGISTER_FOR_FRONTIER``).
   * - Can a store at the head wait for the drain alone?
     - Yes. A register held by a committed store is freed only when its HI
       write lands, so the progress check counts a committed store that
       can drain as progress.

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
       and the load returns the old data.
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
   * - ``tb_l2`` (``l2``), directed write-back to a buffered fill
     - ``KEEP_FILL_MSHR``
     - The D-cache reads line A and writes it back at once with new data
       while I-cache traffic keeps the L2 banks busy, so A's fill is still
       in the fill buffer. A later read of A returns the new data. The
       case repeats until the L2 has dropped buffered beats for a
       write-back at least once. Without the rule the MSHR is freed at
       the answer, the write-back lands in the banks and the buffered fill
       overwrites it, as in review row DR-15.
   * - ``tb_l2`` (``l2``), the same case
     - ``WB_REPLACES_BUFFER``
     - As above. Without the rule the write-back lands in the banks while
       the buffer keeps the old data, which is written over it.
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
   * - ``dv/tests/cases/directed/lsu_set_executed.S``
     - ``CLEAR_LFST_AT_STA``
     - A store and a load of one trained set, first with slow divides
       for the store's address, then with divides that exit early so the
       STA executes before the load is dispatched. The next round's store
       address depends on the load. The program ends, and event 15 does
       not count in the second half.
   * - ``dv/tests/cases/directed/lsu_set_squash.S``
     - ``CLEAR_LFST_ON_SQUASH``, ``RESTORE_LFST_ON_SQUASH``
     - Two stores and a load of one set with a late, pseudo-random branch
       between the stores, so the second store is often fetched on the
       wrong path and squashed while the load waits on it. The program
       ends, every load returns the right store's data, and violations
       stop after training (at most 6 in 96 rounds).
   * - ``dv/tests/cases/directed/lsu_set_loop.S``
     - ``STORE_SET_ORDER``
     - A store with a late address and a younger load of its bytes, in a
       loop of 32 rounds: between 1 and 4 violations, and at least 28
       store-set waits. A second loop has two stores of the set to the
       same bytes, the younger with its address first, with the same
       limits.
   * - ``dv/tests/cases/directed/lsu_split_store_violation.S``,
       ``tb_lsu`` (``lsu_misaligned``)
     - ``SPLIT_SEARCH_BOTH``
     - A split store with a late address, then loads of the bytes of
       either half only, at every offset across a doubleword, a line and
       a page. Each load returns the store's bytes after a flush, and
       event 15 counts.
   * - ``dv/tests/cases/directed/lsu_split_set.S``
     - ``SPLIT_WAKE_AT_LO``
     - A split store with a late address and a load of the bytes of one
       half, in a loop of 32 rounds, once for each half: between 1 and 4
       violations and at least 28 store-set waits.
   * - ``tb_lsu`` (``lsu_misaligned``)
     - ``SPLIT_KEEP_UNTIL_HI_LANDS``
     - A split store across the page, then loads of its upper bytes
       issued from 4 to 23 cycles after it, so one meets each cycle of
       its two drain writes. Every load returns the stored bytes.
   * - ``tb_lsu`` (``lsu_misaligned``)
     - ``SPLIT_LOAD_READ_AT_LO``
     - A split load across a line and one across the page, each behind a
       store to its lower bytes whose address comes 4 to 19 cycles late,
       so the address meets every cycle around the load's passes. Every
       load returns the stored bytes.
   * - ``tb_lsu`` (``lsu_misaligned``, ``lsu_split_random``)
     - ``SPLIT_KEEP_HALF_RESULT``
     - Split loads across the page at 0x80000ffe, issued 4 to 23 cycles
       after a split store to the same bytes, and random streams of split
       accesses across the page with DTLB flushes and nacks. Every access
       completes, and no run goes 3,000 cycles without a commit.
   * - ``core_lsu_split_perm_s_sv39``, ``core_lsu_split_perm_s_sv48``,
       ``core_lsu_split_perm_u_sv39``, ``core_lsu_split_perm_u_sv48``,
       ``tb_lsu`` (``lsu_split_random``)
     - ``SPLIT_KEEP_HI_FAULT``
     - Split stores behind two divides from a writable page into a
       read-only, invalid or other-privilege page. Each takes a store page
       fault with ``mtval`` at the first byte of the upper page, and no
       byte changes on either page. In the testbench, split stores into a
       faulting upper page fault and leave memory unchanged.
   * - ``tb_lsu`` (``lsu_split_random``)
     - ``DTLB_KEEP_OLDEST``
     - Random streams of split accesses across the page, whose two pages
       share the DTLB with the other accesses of the stream, under DTLB
       flushes and walks of 1 to 6 cycles. No run goes 3,000 cycles
       without a commit.
   * - ``dv/tests/cases/directed/lsu_split_buffers.S``
     - ``SPLIT_BUFFER_FOR_OLDEST``
     - The oldest load is split with its address behind two divides, a
       store of its result follows, and then five split loads whose upper
       doubleword is the stored one. Each keeps its LO half and waits for
       the store's data. Every load completes with the right bytes.
   * - ``dv/tests/cases/directed/lsu_split_pages.S``
     - ``PAGE_REGISTER_FOR_FRONTIER``
     - A store across a page with its address behind two divides, then
       three stores across other pages with their addresses ready, in 7
       rounds at each offset. Every store completes and the bytes around
       each boundary are right.
   * - ``dv/tests/cases/directed/lsu_miss_evicted_before_replay.S``
     - refill wake
     - A load miss to line A while nine other lines of A's set are loaded
       in a loop, so A can be evicted between its refill and the load's
       reissue. The load completes with the right data and the program
       does not hang.

Further programs check ordering cases that no model covers:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Program and expected result
   * - ``dv/tests/cases/directed/lsu_set_partial.S``
     - A word store with a late address into the upper half of the
       dword that the next load reads, then two word stores that fill the
       dword, the second late, then a store whose data is late. The loads
       merge store and cache bytes, and two stores, and the limits of
       ``lsu_set_loop.S`` hold, with at least 28 store-data waits (event
       17) in the last loop.
   * - ``dv/tests/cases/directed/lsu_split_store_violation.S``
     - A misaligned doubleword store with a late address, then a load of
       only its second half's bytes, at every offset in a line, across a
       line and across a page. The second half's search marks the load,
       which returns the merged bytes, and event 15 counts.
   * - ``dv/tests/cases/directed/lsu_atomic_violation.S``
     - ``amoadd.d``, ``amoswap.w`` and ``sc.d`` with late addresses, each
       followed by a load of its bytes. The loads return the atomic's
       result, and event 15 counts at least twice.
   * - ``dv/tests/cases/directed/lsu_split_store_fault.S``
     - Misaligned stores in S-mode from a writable page into a read-only
       one and the reverse, at the head and, for every size, behind two
       divides that it does not use, so that it issues long before it
       reaches the head. No byte is
       written on either page, the cause is a store page fault, and
       ``mtval`` holds the first byte of the second page, or the store's
       address when the first half faults.
   * - ``dv/tests/cases/directed/lsu_split_canon_s_sv39.S``,
       ``lsu_split_canon_s_sv48.S``, ``lsu_split_canon_u_sv39.S``,
       ``lsu_split_canon_u_sv48.S``
     - Loads and stores of 2, 4 and 8 bytes (also ``fsd`` and ``fld``) in
       S-mode and U-mode under Sv39 and Sv48 across the top of the lower
       half, into the bottom of the upper half and from the top of the
       address space to page 0, each behind two divides. The pages on
       both sides of each boundary are mapped, and each is the other's
       image when an address is cut to the width of the mode. A crossing
       out of the lower half takes a page fault with ``mtval`` at the
       first byte past it, a crossing into the upper half one with its own
       address, and no byte changes. The wrap to page 0 completes, and no
       faulting access sets the A bit of the top page or of page 0.
   * - ``dv/tests/cases/directed/lsu_split_dirty.S``
     - Doubleword stores across a page in S-mode under Sv39, with the D
       bit of both pages clear: both pages writable, the lower page
       read-only, the upper page read-only or invalid, and both pages
       loaded first so that the TLB holds them writable before W of the
       upper or the lower leaf PTE is cleared in memory without
       ``sfence.vma``. A store that faults leaves both D bits clear and
       every byte unchanged, and one that completes sets both.
   * - ``dv/tests/cases/directed/lsu_split_cross.S``
     - Every size and offset of integer and FP loads and stores across a
       doubleword, a line and a page, each behind two divides.
   * - ``dv/tests/cases/directed/lsu_split_forward.S``
     - Forwarding from a split store to loads of each doubleword, from
       two stores into a split load, between split accesses that overlap
       in part, and from a split store whose data is late.
   * - ``dv/tests/cases/directed/lsu_split_load_tlb.S``
     - Split loads in S-mode whose upper page misses the DTLB, whose upper
       or lower page faults (``mtval`` as for stores, the destination
       unchanged), and one on the wrong path into an invalid page, which
       must not trap.
   * - ``dv/tests/cases/directed/lsu_split_rate.S``
     - Four split loads, then four split stores, behind two dependent
       divides in a loop of 16 rounds. A round may take at most 9/8 of the
       cycles of the same round with aligned accesses, since the split
       halves run under the divides instead of at the head. Split loads
       and split stores each take 792 cycles, as aligned ones do.
   * - ``tb_lsu`` (``lsu_split_pipe``)
     - Split loads and stores across a doubleword, a line and the page,
       behind a store that holds the head for 80 cycles waiting for its
       data. Each completes before that store commits, loads take bytes
       forwarded from split stores, and a split load takes forwarded
       bytes.
   * - ``dv/tests/cases/directed/lrsc_evict.S``
     - LR, a wait of 512 cycles (four times the 128-cycle hold), then
       loads of 16 lines of the reserved line's D-cache set. The SC fails
       and writes nothing. The same wait without the loads leaves the
       reservation in place.

