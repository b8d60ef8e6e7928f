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
   * - P0 to P2
     - before F1
     - dgf_fetch
     - Select the block address, read the predictor arrays, resolve the
       exit and write the FTQ.
   * - F1
     - 0
     - dgf_icache
     - Take the block from the FTQ, read the tag and data arrays, look up
       the ITLB.
   * - F2
     - 1
     - dgf_icache
     - Compare tags, select the way, load the packet register.
   * - FB
     - 2
     - dgf_decode
     - Take the packet into the two-packet fetch buffer with the block's
       prediction, read from the FTQ by index.
   * - D1
     - 3
     - dgf_decode
     - Find instruction boundaries, join straddlers, pick four.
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
     - 13 cycles
     -

Decode
------

Decode raises an illegal-instruction exception for every encoding that the
ISA does not define, and for LR with a nonzero rs2 field. FENCE and FENCE.I
ignore their rs1 and rd fields and write no register. A FENCE whose fm field
is reserved, or whose fm selects TSO with sets other than RW and RW, acts as
an ordinary fence with its predecessor and successor sets.
