Front end
=========

The front end is made of three units. dgf_fetch predicts one fetch block a
cycle into the 16-entry fetch-target queue (FTQ), dgf_icache reads each block
and delivers it as a 32-byte packet, and dgf_decode aligns the packets and
decodes up to four macro-ops a cycle. A fetch block starts at any halfword
and ends at its 32-byte boundary or at its first predicted-taken branch.

Pipeline
--------

The table gives each stage with the cycle in which a branch passes it in the
best case, counted from the cycle its block enters F1. It was traced with
``dv/tests/cases/directed/mispredict_latency.S`` on the core, from the
handshakes at each unit boundary.

.. list-table::
   :header-rows: 1
   :widths: 10 10 16 64

   * - Stage
     - Cycle
     - Unit
     - Work
   * - P0
     - before F1
     - dgf_fetch
     - Select the next block address and history, and address the
       predictor arrays. The address is, in rising priority, the next
       block in order, the target of a micro-BTB hit in P1, and last a
       redirect or P2's override.
   * - P1
     - before F1
     - dgf_fetch
     - Read and compare the BTB, direction and indirect arrays, take the
       FTQ entry, and look up the micro-BTB with the block address
       register. A hit at or above its threshold selects P0's address in
       the same cycle.
   * - P2
     - before F1
     - dgf_fetch
     - Resolve the exit and target, write the prediction into the FTQ,
       compare it with the micro-BTB's, override on a disagreement, and
       train the micro-BTB.
   * - F1
     - 0
     - dgf_icache
     - Take the block from the FTQ, or from P1 when the FTQ is empty, read
       the tag and data arrays, match the address in the ITLB.
   * - F2
     - 1
     - dgf_icache
     - Read the matched ITLB entry, compare tags, select the way, load
       the packet register.
   * - FB
     - 2
     - dgf_decode
     - Take the packet into the three-packet fetch buffer with the block's
       prediction, read from the FTQ by index, and mark its instruction
       starts.
   * - D1
     - 3
     - dgf_decode
     - Pick four by the start marks, join straddlers.
   * - D2
     - 4
     - dgf_decode
     - Expand RVC, decode, fuse, redirect a direct jump.
   * - R1, R2
     - 5, 6
     - dgf_rename
     - Map, take checkpoints.
   * - DS
     - 7
     - dgf_dispatch
     - Write the issue queue.
   * - IS, RF1, RF2
     - 8 to 10
     - dgf_issue
     - Select, allocate read ports, read the register file.
   * - EX
     - 11
     - dgf_intex
     - Resolve the branch.
   * - WB
     - 12
     - dgf_intex
     - Broadcast the outcome. A mispredict redirects fetch in the same
       cycle, and the correct block enters F1 in this cycle.

A block takes its FTQ entry in P1, where its address is a register, and is
offered to the I-cache in that cycle when the FTQ holds nothing older. Its
prediction is written into the entry in P2 and is read by decode two cycles
after F1, so the block and its prediction still meet in decode. After a
redirect the second block of the new path therefore enters F1 two cycles
after the first, not four.

The packet register at the end of F2 and the fetch buffer add one stage to
the front end. The redirect saves it back, because the redirect address goes
from the branch broadcast through the FTQ's output multiplexer straight into
the I-cache's F1 address. The best case from a mispredicted branch's F1 to
the correct path's F1 is therefore 12 cycles. If the redirect is ever
registered to relieve the F1 address path, the figure becomes 13.

``make measure`` reports the best and average figure over every mispredict
of ``mispredict_latency``. The probe (``dv/checkers/dgf_latency_probe.sv``)
takes the branch's F1 from the FTQ handshake of its block, and the correct
path's F1 from the redirect handshake, which can fall in the cycle of the
branch broadcast.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Figure (``make measure``)
     - Result
     - Limit
   * - Mispredicted branch's F1 to correct-path F1, best case
     - 12 cycles
     - 13 cycles
   * - The same, average over the program's mispredicts
     - 14 cycles
     -

Predictor
---------

The predictor looks up one block a cycle. In P0 it forms the array addresses
from the block address and the speculative global history, in P1 the arrays
are read and compared, and in P2 the exit and target are chosen and the block
is written into the FTQ. A predicted-taken exit that the micro-BTB
launched from P1 costs no cycle. Any other predicted-taken exit sends its
target to P0 in P2, which leaves one bubble.

A 32-bit branch whose first halfword is the last of a block straddles into
the next block. It is kept in the BTB of its first block at offset 15, with
the straddle flag of its way set, and its direction is read from slot 15 of
that block's rows. When P2 predicts it taken, the target goes to P0 as for
any taken exit, and the block in P1, which is the next block in order, is
kept and becomes a stub: its FTQ entry is predicted taken at halfword 0 with
the branch's target, and it takes the history and return-stack state of the
block before it, which itself is written as not taken. The stub fills the
bubble, so a loop closed by a straddling branch runs at the rate of any
other taken loop. When P1 is empty the stub is made from the next block
address alone, and one FTQ entry is kept free for this case. P0 counts a stub
that takes its entry in the current cycle as it counts a block in P1, so a
block launched beside the stub still finds an entry free if it straddles in
turn.

Micro-BTB
---------

The micro-BTB lets a predicted-taken exit launch its target in the cycle
after its own block, with no bubble. It is a fully associative table of 32
entries, each holding the fields below. It holds direct exits only
(conditional branches, jumps and calls whose target is in the BTB) that end
inside their block. Returns, indirect jumps and branches that straddle into
the next block are never allocated.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Content
   * - valid
     - 1
     - Entry in use. Cleared by reset.
   * - tag
     - 16
     - Block address bits ``b[15:0]``. Blocks 2 MiB apart share a tag.
   * - exit
     - 4
     - Halfword offset of the exit's last halfword in the block.
   * - target
     - 47
     - Halfword address of the exit's target.
   * - counter
     - 2
     - Confidence. The entry redirects only at 2 or 3.

An entry hits in P1 when it is valid, its tag equals the block's
``b[15:0]``, and its exit is at or after the block's start offset, so a
block entered past the exit does not hit. A hit whose counter is 2 or 3
redirects. P0 then takes the entry's target as the next block address in
the same cycle, and its history is the P1 block's history with the exit's
two bits shifted in, exactly as P2 would shift them for that exit and
target. A redirect from the back end or decode and P2's override enter
only the last level of P0's multiplexer, so they take priority over a hit
in the same cycle. The hit is then dropped and the P1 block with it.

P2 resolves the block with the full predictor and compares the result with
what the micro-BTB did. P2 agrees when the micro-BTB redirected and P2
predicts a taken conditional branch, jump or call, not straddling, at the
same exit and with the same target. Every other case in which P2 predicts
a taken exit, or in which the micro-BTB redirected, is an override:

* the micro-BTB redirected and P2 predicts a different exit;
* the micro-BTB redirected to a different target than P2's;
* the micro-BTB did not redirect and P2 predicts a taken exit;
* the micro-BTB redirected and P2 predicts no taken exit.

An override squashes the block in P1 and sends P0 P2's target, or the next
block in order when P2 predicts no taken exit, with the history P2
computes for that block. This is the same one bubble that a taken exit
costs without a micro-BTB. When P2 predicts a branch that straddles into
the next block and the micro-BTB redirected, the block in P1 is not the
one in order, so it is squashed and the stub is made from the next block
address alone, as when P1 is empty. The return stack is pushed and popped
in P2 for every taken exit, whether the micro-BTB redirected or not, so a
hit implies no return-stack state of its own.

P2 also trains the micro-BTB, from its own compare of the block address
with the entries as they are in P2, which includes a write made in the
cycle before. An entry matches for training when its valid bit and tag
match the block. The rules are applied in this order:

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Case in P2
     - Action
   * - A matching entry's exit is before the block's start offset, or the
       entry that matches is not the one that hit in P1 (it was written in
       between)
     - None.
   * - A matching entry, P2 predicts a taken exit with the same exit and
       target
     - Counter incremented, saturating at 3.
   * - A matching entry, P2 predicts no taken exit
     - Counter decremented, saturating at 0 (a direction override).
   * - A matching entry, P2 predicts a taken exit with another exit or
       target, or of a kind the micro-BTB does not hold
     - Entry invalidated.
   * - No matching entry, P2 predicts a taken conditional branch, jump or
       call that does not straddle
     - Entry allocated with counter 2.

An allocation takes the lowest-numbered invalid entry, or when all are
valid the entry named by a round-robin pointer, which then advances. A
block address therefore never has two matching entries, because an entry
is only allocated after a compare that sees every earlier write. Stub
blocks and blocks whose prediction is squashed by a redirect in P2 train
nothing.

The micro-BTB keeps its entries across a flush from commit, a back-end or
decode redirect, ``fence.i``, a ``satp`` write and ``sfence.vma``. Its
entries are virtually addressed predictions, like those of the BTB, which
these events do not clear either. Every hit is checked by P2 against the
BTB and the direction predictor one cycle later, so a stale entry costs at
most the one bubble of an override, and fetch never follows a path that
the full predictor would not. Decode and the branch unit correct the full
prediction as they do without a micro-BTB. A redirect in the cycle of a
hit wins P0 and the hit block never reaches P2, so it trains nothing.

The fetch unit testbench (``tb_fetch``) measures the micro-BTB alone, as the
share of blocks launched two cycles earlier that P2 holds, so a taken exit
that costs a bubble gives 0.5. On the core, ``make measure`` gives the
cycles a round of the loop inside one block in ``straddle_loop`` and of
matmul's warm pass over its 8,000 inner rounds, outer loops included.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Figure
     - Result
     - Target
   * - Loop of one block, blocks a cycle (``tb_fetch``)
     - 1.00
     - 1
   * - Loop of two blocks, blocks a cycle (``tb_fetch``)
     - 1.00
     - 1
   * - Loop of one block on the core, cycles a round (``make measure``,
       ``straddle_loop``)
     - 1.34
     - 1
   * - matmul on the core, cycles an inner round (``make measure``)
     - 2.75
     - 2

The eight integer kernels reach the IPC below with the micro-BTB
(``make measure``), against 1.01 over all eight before it. The best case
from a mispredicted branch's F1 to the correct path's F1 stays at 12
cycles.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Kernel
     - IPC
   * - sort
     - 0.65
   * - hash
     - 0.83
   * - fsm
     - 0.99
   * - strsearch
     - 1.04
   * - crc32
     - 1.13
   * - sieve
     - 1.65
   * - list
     - 1.31
   * - matmul
     - 1.95
   * - All eight (target 1.4)
     - 1.07

Traced on the core, a loop of one block launches a block in every cycle
once its branch is settled, because its records then take no array read
(see Arrays and history). Before that rule each record took a read and
could be read only every other cycle, so a round took two cycles and the
record queue was full in every other cycle. The loop's figure in
``straddle_loop`` is above one because the first rounds after the loop is
entered mispredict in the direction predictor. A
hand-run program that counted event 1 around two runs of the loop saw 6
mispredicts in a run of 400 rounds (465 cycles) and 7 in a run of 1,200
(1,270 cycles), the exit included.
The loop of two blocks in ``ubtb_loop_counts`` takes 2,001 cycles for
1,000 rounds, as the difference of its long and short runs. The same
difference for the loop of one block is 1,008 cycles in ``ubtb_loop_rate``,
within its range of 1,000 to 1,016, but 993 in ``ubtb_loop_counts``, which
runs the loop after the same warm-up and does not check it, so whether the
range is met depends on where the code is placed.

In this build matmul's inner loop of seven instructions lies inside one
fetch block. Its warm pass loses no dispatch slot to the record queue
(``make measure``, slot events), and its inner round stays above two
cycles because the loop's exit mispredicts every 20 rounds.

Arrays and history
------------------

The global history is a 32-bit path history. Every predicted-taken exit
shifts two bits in at the low end, computed from the byte address ``e`` of
the exit's last halfword (its first halfword for a branch that straddles
two blocks) and the target address ``t``:

.. code-block:: none

   h' = {h[29:0], e[2] ^ t[3] ^ t[5], e[1] ^ t[2] ^ t[4]}

The array addresses are functions of the block address ``b`` (pc bits 47:5)
and the history ``h``. ``fold(h, n)`` is the 8-bit value whose bit ``i`` is
the XOR of every ``h[k]`` with ``k < n`` and ``k mod 8 = i``, and ``rotl``
rotates an 8-bit value left by one bit.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Array
     - Entries
     - Index and tag
   * - BTB, 4 ways
     - 128 sets
     - Index ``b[6:0]``, tag ``b[14:7]``. A way holds one long entry,
       valid by its format bit, or two short entries with a valid bit
       each. Payload bit 54 marks the way's entry at offset 15 as a
       straddling branch.
   * - Bimodal base
     - 512
     - Index ``b[8:0]``.
   * - Tagged table ``k`` (0 to 3)
     - 256 each
     - History length ``n`` is 4, 8, 16 and 32. Index
       ``b[7:0] ^ b[15:8] ^ fold(h, n)``, 8 bits. Tag
       ``b[7:0] ^ rotl(fold(h, n)) ^ (37 * k mod 256)``, 8 bits.
   * - Indirect targets
     - 128
     - Index ``b[6:0] ^ b[13:7] ^ fold(h, 16)[6:0]``, tag
       ``b[14:7] ^ h[7:0]``.

Each entry of a tagged table holds an 8-bit tag, a useful bit and a 3-bit
counter for each of the 16 halfwords of the block. The longest table whose
tag matches gives the direction, and the bimodal base gives it when none
does. A BTB fix made after a decode redirect is written with a history of
zero.

The FTQ keeps the history at the start of each block, and every branch
record copies it from the FTQ. On a redirect the history for the first block
of the new path is set in the redirect cycle, so that block is predicted
with the tagged tables like any other.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Redirect
     - History for the first block of the new path
   * - Mispredict from the back end
     - The branch record's history, with the branch's own bits shifted in
       when it was taken.
   * - Flush from commit
     - The history after the youngest branch record that has been read
       for training. A record that has committed but is still queued at
       the flush is left out (see the bound below), and taken jumps that
       carry no record are not counted, so this history can differ from
       the one a sequential run would have.
   * - Decode redirect
     - The block's history from the FTQ, with the jump's bits shifted in
       when it is taken.
   * - Reset
     - Zero.

The records' histories are also kept in flops beside the record RAM,
because the RAM is read a cycle too late for a mispredict.

Training and lookup share one read port of each array. A record waiting to
train takes the read ahead of P0 when P0 has no block to launch, when the
FTQ holds eight blocks or more, or when it has waited three cycles. At
eight blocks fetch is far enough ahead of decode that a lost launch costs
nothing, while a record that waits keeps its place in the record queue and
can stall decode.

Most records would write back what the arrays already hold, and these skip
the array read. In P1 every halfword of the block is marked settled when a
taken training of a conditional branch there would change no array. That
is the case when the provider's counter is 7 and its useful bit is set or
the alternate prediction is taken, or, with no provider, when the bimodal
counter is 3. P2
writes the mark of a taken conditional exit that does not straddle into
the FTQ entry, and the record of that exit copies it when it is allocated.
A mispredict of the record clears it. A settled record is read from the
record RAM like any other, which keeps the flush history and the events,
but it does not enter the training stage and takes no array read, and the
next record can be read in the following cycle. A record leaves the queue
in the cycle after it is read, settled or not, because the training stage
then holds all that it needs.

Records are read in order, from the cycle after their last instruction
commits. A settled record can be read in the cycle after the record ahead
of it and any other record two to five cycles after it, and every cycle of
a redirect in between adds up to two cycles. With n committed records
ahead of it (at most 31), a record is therefore read at most 5n + 5 cycles
after its commit plus twice the redirect cycles, and it writes the arrays
at most four cycles after its read.

The mark is taken at prediction, the length of the pipeline before the
record trains. A record can therefore skip an update that an
older record has made necessary in between, and every record predicted
before its counter saturated still takes its read.

Branch-free filter
------------------

The branch-free filter holds the addresses of fetch blocks in which decode
found no control transfer. P0 looks it up with the next block in order,
whose address sits in a register from the cycle before, and a hit gates the
BTB, direction and indirect reads of that block when it is launched from
its first halfword. P1 then predicts the block as falling through. A block
launched by a redirect, by an override from P2 or by a micro-BTB hit is
never gated. A gated block is counted by event 14.

The filter compares whole block addresses (pc bits 47:5). Two region
registers hold the upper bits of a block address, and each of 16 entries
names a region register and holds the block's position in the 1 KiB
region. An entry matches when it is valid, the region register it names is
valid and holds the upper bits of the address, and its own bits equal the
lower bits.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Register
     - Bits
     - Content
   * - Region, 2
     - 38
     - pc bits 47:10 of the blocks of its entries.
   * - Region valid, 2
     - 1
     - The region register is in use.
   * - Last region
     - 1
     - The region register of the last insertion.
   * - Entry valid, 16
     - 1
     - The entry is in use.
   * - Entry region, 16
     - 1
     - The region register that the entry names.
   * - Entry block, 16
     - 5
     - pc bits 9:5 of the block.
   * - Next entry
     - 4
     - The entry that the next insertion writes, in round-robin order.

Decode reports every block it releases with whether the block holds a
branch (see Decode), and the filter acts on the report a cycle later. A
block with a branch clears every entry that matches it. A block without one
is inserted when it was fetched from its first halfword and predicted not
taken, and no entry matches it yet. The insertion writes the next entry.
When no region register holds the block's upper bits, a free register takes
them, or else the register not named by the last insertion, and every entry
that names the replaced register is cleared in the same cycle.

The upper bits of a released block are read from the FTQ through the port
of the branch records, which is free in every cycle in which no record is
written. In a cycle with a record, a block with a branch clears every entry
whose own bits equal the block's lower bits, whatever region register it
names, and a block without one is not inserted.

Reset clears the filter, and so does every flush from commit, because a
trap, an interrupt, an xret or a CSR write (satp among them) can change
translation without ``sfence.vma``, so that a block address holds other
code. Decode releases no block from the cycle of the flush on, so a clear in
that cycle is enough. ``fence.i`` and ``sfence.vma`` clear the filter from
their requests to the I-cache and the MMU until the back end next redirects
fetch, because decode still releases blocks fetched before the fence up to
that redirect, and none of them may be inserted.

Decode
------

Every conditional branch and jalr gets a branch record, named by the FTQ
entry and offset of its last halfword, except a branch that straddles two
blocks. That one is recorded in its first block at offset 15 with
``record_straddle`` set, so that training finds it where P1 looks it up. A
decode redirect for a straddling jump carries ``redirect_straddle`` for the
same reason.

Fetch names a record's index in the cycle that decode hands the record
over, but writes the record a cycle later, from registers, with the repair
state that it reads from the block's FTQ entry. Decode's ``record_valid``
includes rename's ``ready``, so this register keeps rename's answer out of
the FTQ read, the predictor and the return stack. The index offered to
decode and the full condition both count a record that is taken but not
yet written. A back-end redirect in the cycle of the write drops the
record, because its group is younger than any branch that can resolve by
then, and decode drops the group too. A block that decode releases leaves
the FTQ a cycle later for the same reason, and its entry is still intact
when its group's record is written.

The fetch buffer holds three packets and takes a packet whenever it had a
free place at the start of the cycle. Its ``ready`` therefore does not
depend on the decode group of the same cycle, which would otherwise run from
the pick through the I-cache's hold into its SRAM address and the FTQ read
pointer. The pick reads the two oldest packets. With two places and this
rule, a buffer that starts a cycle full takes nothing even when the group
finishes a packet, so a run of short blocks would get one packet every
other cycle. The third place lets the buffer take a packet in every cycle
in which each group finishes one, so such a run is decoded at the rate of
fetch.

Instruction starts are marked as a packet enters the buffer. Marking begins
at the packet's first fetched halfword, or at the halfword after it when the
packet before it ends in the lower half of a 32-bit instruction. From there
every halfword starts an instruction unless it is the upper half of one, and
the marks are then masked with the live halfwords. A faulting packet has one
start, at its only live halfword. Whether the last packet taken ends in a
lower half is kept in a register, which a clear resets. The packet that ends
in a lower half cannot leave the buffer before the next packet arrives,
because the pick waits for the upper half.

Each place of the buffer keeps the flags below, oldest packet first. The
halfwords, pc, target, FTQ index and fault cause stay in the ring place that
the packet was written to.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Flag
     - Bits
     - Content
   * - start
     - 16
     - First halfword of every instruction that no group has taken yet.
   * - record
     - 16
     - The halfword opens a conditional branch or a jalr, read from its
       own bits.
   * - tail
     - 1
     - The last instruction is 32-bit and begins on the last live halfword.
   * - open
     - 1
     - The packet has a live halfword.
   * - cut
     - 1
     - The block is predicted taken.
   * - fault
     - 1
     - The fetch faulted.

The pick in D1 takes the four lowest start marks of the two oldest packets
in order. Two starts are one or two halfwords apart, so the next start is
found from the marks alone, without the length of the instruction between
them. A group ends after a branch record, a fault or a cut at the lower half
of a 32-bit instruction, and before a 32-bit instruction whose upper half
is not in the two packets read. Whether the group finishes each packet, and which marks it takes from
a packet that stays, is found from the packets' start counts (up to five),
their record flags and their tail bits, not from the four slots. The update
of the flags, the present bits and the head pointer therefore waits for no
slot, and a packet that stays loses the marks of the starts that the group
took.

A block is reported to the branch-free filter as holding a branch when any
of its fetched halfwords could open a control transfer, wherever the
instruction boundaries fall. The filter can thus miss a branch-free block,
but it never gates a block with a branch.

Decode raises an illegal-instruction exception for every encoding that the
ISA does not define, and for LR with a nonzero rs2 field. FENCE and FENCE.I
ignore their rs1 and rd fields and write no register. A FENCE whose fm field
is reserved, or whose fm selects TSO with sets other than RW and RW, acts as
an ordinary fence with its predecessor and successor sets.

Flow control between decode and rename
--------------------------------------

Rename takes the group in decode's output register whole, in the cycle in
which every macro-op of it can enter R2. That needs R2 to be empty, or its
group to leave for rename's output stage, which in turn needs dispatch to
take everything left in that stage in the same cycle. Dispatch's taken count
therefore reaches rename's ``ready`` late in the cycle, although rename
compares it with the registered count of its valid output entries and puts
that compare into ``ready`` last. Only the output
register, the D2 register and the valid bit of a skid place between D1 and
D2 wait for it, together with the branch-record and block-release hand-over
that follow rename's take. D1 and the fetch buffer do not.

D1 moves on whenever the skid place was empty at the start of the cycle.
Its group goes into D2 when D2 is empty or its group leaves for the output
register, and otherwise into the skid place. A free D2 takes the group in
the skid place ahead of D1's, and D1 waits while the skid place is full. The
skid place is written whenever it was empty at the start of the cycle and is
kept only when D2 did not take the group. A stall of rename for k cycles
fills it and costs exactly those k cycles, and while groups wait decode
offers one in every cycle in which rename takes one. A group that finds D2
free passes the skid place in the same cycle, so the mispredict loop keeps
its 12 cycles.

A redirect found in D2 clears the fetch buffer and the skid place in every
cycle in which its group waits in D2, because all they hold is younger.
From the second such cycle the fetch buffer takes no packet. The redirect
is sent to fetch in the cycle after its group leaves D2.

The paths inside D1 and D2 are kept short as follows:

* The fetch buffer writes each packet's halfwords, pc, target, FTQ index
  and fault cause once, into the ring place behind the packets present at
  the start of the cycle, and a head pointer names the place of the oldest
  packet. Only the present bits, the head pointer and the per-place flags
  of the table under Decode, kept oldest first, follow the group.
* Instruction starts are marked when the packet arrives, so the pick of four
  instructions in D1 walks one-hot start marks and decodes no halfword, and
  the buffer update is a mask of the marks taken.
* D2 adds a jump offset to the pc bits below bit 21 (bit 32 for a fused
  auipc and jalr, bit 6 for the next pc) and takes the bits above from the
  packet pc, as is or plus or minus one, by the low carry and the offset
  sign.
* D2 fuses lui and addi, or auipc and jalr, when their two immediates fit in
  32 bits. An upper immediate plus a sign-extended 12-bit one leaves that
  range only when the upper immediate is 0x80000 and the addend negative, so
  D2 tests these bits and does not wait for the sum.

None of these bullets changes what decode and rename deliver in any cycle. The
aligner was compared with its earlier form in lockstep over 1.2 million
random cycles of packets, stalls, holds and clears, and the split sums with
the full 49-bit sums over 2 million random pcs and offsets, with no
difference. The aligner with start marks and the fit test of D2 were
compared with the decode unit before them, two copies side by side with
every output compared in every cycle, over 2 million random cycles with
straddles into faulting and one-halfword packets, cuts, faults, redirects,
stalls and clears, with no difference. The fit test also gives the same
answer as the 33-bit sum for every pair of a 20-bit upper and a 12-bit
immediate.

The table gives the setup slack at the slow corner from ``make synth``,
before and after these changes, for the whole core (ideal wires, and by
the layout estimate that synthesis reports) and for the two units alone.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build (``make synth``)
     - Before (ps)
     - After (ps)
     - Cells after
   * - dgf_core, worst path
     - -1,033.4
     - -374.3
     - 512,454
   * - dgf_core, worst decode path
     - -1,033.4
     - -319.9
     -
   * - dgf_core, by the synthesis tool's layout estimate
     - -526
     - 54
     -
   * - dgf_decode alone
     - -15.8
     - 24.1
     - 20,257
   * - dgf_rename alone
     - 198.3
     - 187.4
     - 27,654

Before the change the worst decode paths of the core started and ended in
the fetch buffer, through the pick of four. After it the failing decode
paths still start inside decode, at the fetch buffer's flags (the pick,
ending in the flags, D2 and the present bits) and at the D2 register
(decode, fusion and compaction into the output register, and the redirect
link). None starts in rename. The failing paths that start in rename's
output stage run through dispatch into the issue queues (-150 ps at worst)
and through the branch-record handshake into fetch (-89 ps at worst).

With the buffer flags of that change, the loop from the oldest packet's live
flags through the pick back into the flags still failed in the whole core.
Marking the starts on arrival takes it out, as the table shows for
``make synth`` at the slow corner with ideal wires. The figures before are
those of the last runs with the earlier aligner.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Build (``make synth``)
     - Before
     - After
   * - dgf_core, fetch buffer flags (ps)
     - -206.8 (148 end points)
     - none failing
   * - dgf_core, redirect link (ps)
     - -188.8
     - -103.6 (46 end points)
   * - dgf_core, D2 register from the pick (ps)
     - not in the ten worst
     - -72.5 (23 end points)
   * - dgf_decode alone, worst slack (ps)
     - 78.2
     - 26.8
   * - dgf_decode alone, cells
     - 22,195
     - 22,112

Alone, synthesis spends the time that the shorter loop frees on area, so the
unit's worst slack stays in D2 and changes little. In the whole core the
decode paths that fail start at the D2 register (decode, the redirect
priority and compaction) and, for the fourth slot's upper halfword, at the
flags through the pick of four.

With the skid place, no path of the whole core from rename reaches decode
(``make synth``). The decode end points that fail start at the fetch
buffer's flags, into D2 and the skid place, and at the D2 register, into
the output register, with -194.1 ps at worst.

Fetch timing
------------

The fetch paths were shortened as follows, none of which changes a
prediction or the cycle in which it is made:

* Branch records and block releases from decode end in registers in
  dgf_fetch, as described under Decode, and the FTQ has its own read port
  for a decode redirect, a record and a release.
* The indirect target replaces the BTB target in P2, not in P1, so the
  first-taken select of P1 ends in the P2 target register.
* A short BTB target adds 12 bits and takes the bits above from the block
  address as is or plus or minus one, which are formed before the BTB is
  read.
* The next block in order and the upper bits of a return link come from a
  P2 register loaded with the P1 block address plus one.

The table gives the figures of ``make synth SYNTH_UNITS=dgf_fetch`` at the
slow corner before the micro-BTB, after it with these changes, and after
settled branch records skip their training read.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - dgf_fetch alone (``make synth``)
     - Cells
     - Macros
     - Worst slack (ps)
   * - Before
     - 22,981
     - 20
     - -15.5
   * - After
     - 29,191
     - 20
     - 57.3
   * - With settled branch records
     - 29,630
     - 20
     - 79.1

Events
------

dgf_fetch drives the front-end events of the performance counters (events 9
to 14, 25, 28 and 29 of the CSR chapter). Events 28 and 29 count in P1 and
P2, also for blocks on a wrong path. Event 28 counts a micro-BTB hit in a
cycle in which it selects P0's address, whether or not P0 launches a block
in that cycle. Event 29 counts an override by P2 of any of the four kinds
above. A loop of one block that runs from the micro-BTB counts event 28
once a round and event 29 never. A committed jalr or return is counted in
the cycle after its branch record is read for training, at most 5n + 6
cycles after its commit with n records ahead of it plus twice the redirect
cycles (see `Arrays and history`_), and it counts as a hit when it was not
mispredicted at resolution. A gated block is counted when it passes from P1
to P2. The redirect stall is counted from the cycle of a back-end redirect up to the
cycle in which decode takes the first packet of the new path, which decode
signals to fetch with ``read_valid`` on the prediction interface.

Measured throughput and prediction
----------------------------------

The figures below come from the warm pass of each program, read from the
core's own counters by ``make measure``.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Program
     - Figure
     - Result
   * - ``straight_line``
     - Macro-ops a cycle on independent ALU instructions, half of them
       16-bit, none fused (target 4)
     - 2.97 (10,324 in 3,480 cycles)
   * - ``interp``
     - jalr targets, other than returns, given by the indirect predictor in
       a switch-dispatched bytecode interpreter
     - 72.2% (7,297 of 10,100)
   * - ``calls``
     - Return targets given by the return stack in recursive tree and
       Fibonacci sums no deeper than 15 calls
     - 96.9% (4,347 of 4,485)
   * - ``straddle_loop``
     - Cycles a round of a two-instruction loop closed by a taken bnez
       that straddles two blocks, against the same loop inside one block
       (400 rounds each; limit 2.5 cycles a round, and no more than the
       loop inside one block)
     - 2.17 against 1.34

A straddling branch is never held in the micro-BTB, so its loop still
needs two blocks a round, while the loop inside one block runs from the
micro-BTB. The straddling loop is therefore now slower than the other.

Straight-line ALU code falls short of four macro-ops a cycle because only
three pipes execute plain ALU micro-ops (ALU0, ALU1 and ALU-BR), each one a
cycle. Decode offers four macro-ops in nearly every cycle and rename passes
them on, but the ALU queues fill, so dispatch takes four, four, three and
one in a repeating pattern. Four a cycle needs a mix in which at least one
macro-op in four goes to another pipe (a load, a store or a multiply) or is
a zero idiom.

Front-end loss on the integer kernels
-------------------------------------

Sort, hash and fsm lose most of their cycles while the front end delivers
nothing (events 9 and 25). The counters of ``make measure`` split that loss
into three parts. The mispredict itself is the count of event 1 times the
probe's average from a mispredicted branch's F1 to the correct path's F1,
which includes the wait for the branch's operands. The refill after a
redirect is event 25, the cycles from the redirect until decode takes the
first packet of the new path, which the F1 and F2 stages fix at about two.
What remains is mostly fetch bandwidth between redirects, that is the
bubble after every predicted-taken exit and the refill of the FTQ, since
these kernels lose few cycles to dispatch (event 8).

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 18 18 20

   * - Kernel
     - Cycles
     - Mispredicts
     - Mispredict loop (cycles)
     - Refill, event 25 (cycles)
     - Between redirects (cycles)
   * - sort
     - 55,573
     - 2,964
     - 44,460 (15 each)
     - 6,462
     - 4,651
   * - hash
     - 91,947
     - 2,882
     - 54,758 (19 each)
     - 5,945
     - 31,244
   * - fsm
     - 54,489
     - 1,652
     - 33,040 (20 each)
     - 4,268
     - 17,181

Sort takes a data-dependent mispredict every 12 instructions, so even a
front end without loss would hold it near 0.8, and the eight kernels stay
well short of 1.4. Sending each block from P1
took about one cycle off the refill of every redirect. The table gives each
kernel's IPC before and after the front-end changes of this chapter, from
``make measure``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Kernel
     - Before
     - After
   * - sort
     - 0.62
     - 0.65
   * - hash
     - 0.77
     - 0.81
   * - fsm
     - 0.87
     - 0.90
   * - strsearch
     - 1.01
     - 1.03
   * - crc32
     - 1.13
     - 1.13
   * - sieve
     - 1.14
     - 1.53
   * - list
     - 1.31
     - 1.28
   * - matmul
     - 1.49
     - 1.51
   * - All eight (target 1.4)
     - 0.96
     - 1.01
