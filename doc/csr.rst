Control and status registers
============================

The core implements the machine and supervisor CSRs of the privileged
architecture for an RV64 hart with M, S and U modes, no hypervisor and no
vector unit, plus one custom machine register for bus errors. Any CSR
number not listed here is unimplemented, and an access to it raises an
illegal-instruction exception, as does an access from too low a privilege
or a write to a read-only CSR. Reset values apply after ``rst_n``. Values
are hexadecimal. WARL fields keep the listed legal values and map every
other written value as stated. A field not mentioned reads as zero and
ignores writes.

The register header ``sw/include/dgf_platform.h`` gives the numbers and
field masks for software.

Machine information
-------------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 18 54

   * - CSR
     - Number
     - Reset
     - Behaviour
   * - ``mvendorid``
     - F11
     - 0
     - Read only.
   * - ``marchid``
     - F12
     - 0
     - Read only.
   * - ``mimpid``
     - F13
     - 0
     - Read only.
   * - ``mhartid``
     - F14
     - ``hart_id``
     - Read only, the ``hart_id`` input.
   * - ``mconfigptr``
     - F15
     - 0
     - Read only.
   * - ``misa``
     - 301
     - 8000_0000_0014_112D
     - Read only. MXL = 2 and the extensions A, C, D, F, I, M, S and U.
       Writes are ignored.

Machine trap setup and handling
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 18 54

   * - CSR
     - Number
     - Reset
     - Behaviour
   * - ``mstatus``
     - 300
     - 0000_000A_0000_0000
     - See `mstatus`_.
   * - ``medeleg``
     - 302
     - 0
     - Bits 0 to 9, 12, 13 and 15 are writable (mask ``B3FF``). Bit 11
       (ecall from M-mode) reads 0.
   * - ``mideleg``
     - 303
     - 0
     - Bits 1, 5 and 9 are writable (mask ``222``). The bus-error
       interrupt cannot be delegated.
   * - ``mie``
     - 304
     - 0
     - Bits 1, 3, 5, 7, 9, 11 and 16 are writable (mask ``1_0AAA``).
   * - ``mtvec``
     - 305
     - 0
     - BASE in bits 63:2 is writable. MODE is bit 0 (0 direct, 1
       vectored) and bit 1 reads 0. In vectored mode an interrupt with
       cause n goes to BASE + 4n, so the bus-error interrupt goes to
       BASE + 64.
   * - ``mcounteren``
     - 306
     - 0
     - Bits 31:0 are writable, and bit n enables reads of counter n
       below M-mode.
   * - ``menvcfg``
     - 30A
     - 2000_0000_0000_0000
     - ADUE (bit 61) and FIOM (bit 0) are writable, and ADUE resets to 1.
       With ADUE set the page walkers set A and D bits in hardware. With
       it clear, a walk that finds A clear, or D clear for a store, takes
       a page fault. FIOM has no effect, because fences already order I/O
       accesses with memory. Every other field reads 0. A write flushes
       the TLBs.
   * - ``mcountinhibit``
     - 320
     - 0
     - Bits 0 and 2 to 8 are writable. Bit 1 reads 0. The writing
       instruction is counted under the new value.
   * - ``mscratch``
     - 340
     - 0
     - Fully writable.
   * - ``mepc``
     - 341
     - 0
     - Bit 0 reads 0. The other 63 bits are writable and hold the full
       64-bit value written by a trap.
   * - ``mcause``
     - 342
     - 0
     - Fully writable. A trap writes bit 63 (interrupt) and the cause
       code in bits 4:0.
   * - ``mtval``
     - 343
     - 0
     - Fully writable. A trap writes the faulting address for an address
       or access fault (see the interface chapter), the instruction for an
       illegal instruction (a compressed one in bits 15:0, zero above), the
       pc for a breakpoint, and 0 for an environment call or an
       interrupt.
   * - ``mip``
     - 344
     - 0
     - See `Interrupts`_.

mstatus
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Behaviour
   * - SIE, MIE
     - 1, 3
     - Writable.
   * - SPIE, MPIE
     - 5, 7
     - Writable.
   * - UBE, SBE, MBE
     - 6, 36, 37
     - Read 0. The core is little-endian only.
   * - SPP
     - 8
     - Writable.
   * - VS
     - 10:9
     - Reads 0.
   * - MPP
     - 12:11
     - Writable with 0, 1 and 3. A write of 2 stores 0.
   * - FS
     - 14:13
     - Writable, reset to 0 (Off). With FS = 0 every FP instruction and
       every access to ``fflags``, ``frm`` or ``fcsr`` raises an
       illegal-instruction exception. FS becomes 3 (Dirty) when an
       instruction writes an FP register, writes ``fflags``, ``frm`` or
       ``fcsr``, or raises an FP exception flag.
   * - XS
     - 16:15
     - Reads 0.
   * - MPRV, SUM, MXR
     - 17, 18, 19
     - Writable. MPRV is cleared by an ``mret`` or ``sret`` that returns to
       a mode below M.
   * - TVM, TW, TSR
     - 20, 21, 22
     - Writable. With TW set, WFI in S-mode raises an illegal-instruction
       exception at once. WFI in U-mode always does.
   * - UXL, SXL
     - 33:32, 35:34
     - Read 2. Writes are ignored.
   * - SD
     - 63
     - Read only, set when FS = 3.

Supervisor registers
--------------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 18 54

   * - CSR
     - Number
     - Reset
     - Behaviour
   * - ``sstatus``
     - 100
     - 0000_0002_0000_0000
     - View of ``mstatus`` fields SIE, SPIE, UBE, SPP, VS, FS, XS, SUM,
       MXR, UXL and SD.
   * - ``sie``
     - 104
     - 0
     - View of ``mie`` bits 1, 5 and 9 where ``mideleg`` is set. Other bits
       read 0.
   * - ``stvec``
     - 105
     - 0
     - As ``mtvec``.
   * - ``scounteren``
     - 106
     - 0
     - As ``mcounteren``.
   * - ``senvcfg``
     - 10A
     - 0
     - FIOM (bit 0) is writable and has no effect. Every other field reads
       0.
   * - ``sscratch``
     - 140
     - 0
     - Fully writable.
   * - ``sepc``
     - 141
     - 0
     - As ``mepc``.
   * - ``scause``
     - 142
     - 0
     - As ``mcause``.
   * - ``stval``
     - 143
     - 0
     - As ``mtval``.
   * - ``sip``
     - 144
     - 0
     - View of ``mip`` bits 1, 5 and 9 where ``mideleg`` is set. Only SSIP
       is writable here.
   * - ``satp``
     - 180
     - 0
     - See `Address translation`_.

Address translation
~~~~~~~~~~~~~~~~~~~

``satp`` holds MODE in bits 63:60 and PPN in bits 43:0. MODE takes 0
(bare), 8 (Sv39) and 9 (Sv48). A write with any other MODE has no effect
on the whole register. The ASID field (bits 59:44) is writable, but the
TLBs hold no address-space identifiers and ignore it. PPN bits 27:0 are
writable and bits 43:28 read 0, matching the 40-bit physical address. In
S-mode with
``mstatus.TVM`` set, an access to ``satp`` and ``sfence.vma`` raise an
illegal-instruction exception. A write to ``satp`` flushes the TLBs and
the page-walk cache.

``sfence.vma`` with rs1 = x0 flushes every translation. With an address it
flushes the entries of that page and every entry split from a superpage.
The rs2 operand is ignored, so every address space is flushed.

Interrupts
----------

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - ``mip`` bit
     - Name
     - Behaviour
   * - 1
     - SSIP
     - Writable in ``mip`` and, when delegated, in ``sip``.
   * - 3
     - MSIP
     - Read only, the synchronized ``msip`` input.
   * - 5
     - STIP
     - Writable in ``mip`` only. There is no supervisor timer compare.
   * - 7
     - MTIP
     - Read only, the synchronized ``mtip`` input.
   * - 9
     - SEIP
     - Writable in ``mip``. A read returns the written bit ORed with the
       synchronized ``seip`` input. CSRRS and CSRRC modify the written bit
       only.
   * - 11
     - MEIP
     - Read only, the synchronized ``meip`` input.
   * - 16
     - Bus error
     - Read only. Pending while ``mbuserr`` bit 63 is set.

Priority, highest first, is MEI, MSI, MTI, SEI, SSI, STI, bus error.

Floating point
--------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 18 54

   * - CSR
     - Number
     - Reset
     - Behaviour
   * - ``fflags``
     - 001
     - 0
     - Accrued exception flags NV, DZ, OF, UF and NX in bits 4:0.
   * - ``frm``
     - 002
     - 0
     - Rounding mode in bits 2:0. Values 5, 6 and 7 are stored, and an
       FP instruction with dynamic rounding then raises an
       illegal-instruction exception, as does a static mode of 5 or 6.
   * - ``fcsr``
     - 003
     - 0
     - ``frm`` in bits 7:5 and ``fflags`` in bits 4:0.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 22 14 12 52

   * - CSR
     - Number
     - Reset
     - Behaviour
   * - ``mcycle``
     - B00
     - 0
     - Counts every clock unless inhibited. Writable.
   * - ``minstret``
     - B02
     - 0
     - Counts retired instructions, two for a fused pair. Writable. An
       instruction that writes ``minstret`` is not counted.
   * - ``mhpmcounter3`` to ``mhpmcounter8``
     - B03 to B08
     - 0
     - Count the event selected in ``mhpmevent3`` to ``mhpmevent8``.
       Writable.
   * - ``mhpmcounter9`` to ``mhpmcounter31``
     - B09 to B1F
     - 0
     - Read 0, writes ignored.
   * - ``mhpmevent3`` to ``mhpmevent8``
     - 323 to 328
     - 0
     - Event selector, fully writable. Values 1 to 29 select the events
       below, as do the slot events 30 to 47, and every other value
       counts nothing.
   * - ``mhpmevent9`` to ``mhpmevent31``
     - 329 to 33F
     - 0
     - Read 0, writes ignored.
   * - ``cycle``, ``time``, ``instret``
     - C00 to C02
     - none
     - Read-only views of ``mcycle``, the ``mtime`` input and
       ``minstret``.
   * - ``hpmcounter3`` to ``hpmcounter31``
     - C03 to C1F
     - none
     - Read-only views of the machine counters.

An instruction that writes a counter reads it four cycles before the write
takes effect. A CSRRS or CSRRC (or its immediate form) of ``mcycle`` or of
``mhpmcounter3`` to ``mhpmcounter8`` adds to the value it writes the counts
that the counter made from that read up to the cycle of the write, so a
write that changes no bit leaves the count as if no write had taken place.
Those counts reach the counter in the cycle after the write, with that
cycle's own. A CSRRW or CSRRWI writes its value as it is.

Below M-mode, a read of counter n raises an illegal-instruction exception
unless bit n is set in ``mcounteren``, and in U-mode also in
``scounteren``. Reads of ``cycle``, ``time``, ``hpmcounter3`` to
``hpmcounter8`` and their machine views are nondeterministic for the
reference model, which takes their values from the core.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Event
     - Counted once per
   * - 0
     - Nothing.
   * - 1
     - Mispredicted branch or jump, at resolution.
   * - 2
     - I-cache miss.
   * - 3
     - ITLB miss.
   * - 4
     - D-cache miss of a load, store or walk.
   * - 5
     - DTLB miss.
   * - 6
     - L2 miss.
   * - 7
     - Load replay (cancel after issue).
   * - 8
     - Cycle in which dispatch stalls on a full ROB, LQ, SQ or issue
       queue.
   * - 9
     - Cycle in which decode receives no instruction.
   * - 10
     - Committed jalr that is not a return, whose target the indirect
       predictor gave correctly.
   * - 11
     - Committed jalr that is not a return.
   * - 12
     - Committed return whose target the return stack gave correctly.
   * - 13
     - Committed return.
   * - 14
     - Fetch block predicted with its predictor arrays gated off by the
       branch-free filter.
   * - 15
     - Load flushed and refetched for a memory-ordering violation.
   * - 16
     - Committed load that was held at least once by the store-set
       predictor for an older store.
   * - 17
     - Committed load that was held at least once for the data of an older
       store that writes its bytes.
   * - 18
     - L2 TLB miss.
   * - 19
     - Page walk started.
   * - 20
     - Page walk that started below the root from the page-walk cache.
   * - 21
     - Prefetch issued into the D-cache.
   * - 22
     - Prefetch issued into the L2 alone.
   * - 23
     - First demand hit to a prefetched line.
   * - 24
     - Demand miss merged into a prefetch's MSHR.
   * - 25
     - Cycle in which decode receives no instruction after a back-end
       redirect, until the first instruction of the new path arrives.
   * - 26
     - Cycle in which dispatch stalls on a full ROB.
   * - 27
     - Cycle in which dispatch stalls on a full LQ or SQ.
   * - 28
     - Micro-BTB hit that selects the next fetch block's address.
   * - 29
     - Override by the full predictor of the micro-BTB's prediction or
       miss.

Dispatch slot events
~~~~~~~~~~~~~~~~~~~~

Events 30 to 46 count dispatch's four macro-op slots. In every cycle each
slot is counted in exactly one of them, so over any window they add up to
four times ``mcycle``. A slot event adds up to four to its counter in a
cycle, and reaches the counter two cycles later than the other events.
Event 47 also adds up to four in a cycle.

A slot is filled when dispatch takes its macro-op, and also when a
mispredict or flush kills the group in that cycle. A slot whose macro-op
does not fit is blocked, and takes the class of the first resource that
stopped the group, checked in this order: ROB, LQ, SQ, then the issue
queues from ALU0 to FP1. A queue stops a group when it lacks free entries
or when the group would write it more than twice. A store takes both
writes of the ST queue, so at most one store is dispatched a cycle.

An empty slot behind a group that dispatch split in the previous cycle
takes the class that stopped that group. Every other empty slot takes the
class that rename gives the gap in its group:

* after a mispredict or flush, until the first group of the new path
  reaches dispatch (31);
* rename ran out of free registers (44) or checkpoints (45);
* a second fused multiply-add in one rename group, whose third source has
  no map port, counts as FP0 (40);
* decode holds its group until the branch record queue has room (46);
* otherwise decode had nothing to send (32).

Squashed slots are not counted on their own. They are the filled slots
less the committed macro-ops of event 47.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Event
     - Counted once per
   * - 30
     - Filled slot.
   * - 31
     - Empty slot after a mispredict or flush.
   * - 32
     - Empty slot for which decode had nothing.
   * - 33
     - Slot blocked by a full ROB.
   * - 34 to 41
     - Slot blocked by the issue queue of ALU0, ALU1, ALU-BR, MUL-DIV,
       LD, ST, FP0 and FP1, in that order.
   * - 42
     - Slot blocked by a full LQ.
   * - 43
     - Slot blocked by a full SQ.
   * - 44
     - Slot left empty by rename for want of free registers.
   * - 45
     - Slot left empty by rename for want of a checkpoint.
   * - 46
     - Slot left empty while decode waits for a branch record.
   * - 47
     - Committed macro-op (a fused pair counts once).

Physical memory protection
--------------------------

There are 16 PMP entries with a granularity of 4 KiB (G = 10).
``pmpcfg0`` (3A0) holds entries 0 to 7 and ``pmpcfg2`` (3A2) entries 8 to
15, one byte each. ``pmpcfg1`` and ``pmpcfg3`` do not exist on RV64.
``pmpaddr0`` to ``pmpaddr15`` (3B0 to 3BF) hold address bits 39:2 in bits
37:0, and bits 63:38 read 0.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - ``pmpcfg`` field
     - Bits
     - Behaviour
   * - R, W, X
     - 0, 1, 2
     - Writable. The combination W = 1, R = 0 is stored as W = 0, R = 0.
   * - A
     - 4:3
     - OFF, TOR and NAPOT are writable. NA4 is not selectable at this
       granularity and is stored as NAPOT.
   * - L
     - 7
     - Locks the entry until reset and applies it to M-mode. A locked TOR
       entry also locks the ``pmpaddr`` below it.
   * - reserved
     - 6:5
     - Read 0.

Every ``pmpcfg`` field and every ``pmpaddr`` resets to 0. In NAPOT mode
``pmpaddr`` bits 8:0 read as ones, and in OFF and TOR mode bits 9:0 read
as zeros. The lowest-numbered matching entry decides. An S-mode or U-mode
access that matches no entry fails, so software must program PMP before
it leaves M-mode. Permissions are evaluated when a TLB entry is filled,
and a write to any PMP CSR flushes the TLBs.

Custom registers
----------------

mbuserr
~~~~~~~

``mbuserr`` (7C0) is an M-mode read-write register that records the first
AXI error that no instruction can take.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Bits
     - Behaviour
   * - VALID
     - 63
     - Set by hardware with the first recorded error.
   * - KIND
     - 62:60
     - 1 line write-back, 2 uncached store, 3 line fill needed only by a
       committed store.
   * - OVERFLOW
     - 59
     - Set by hardware when another such error arrives while VALID is
       set. That error is otherwise dropped.
   * - ADDR
     - 39:0
     - Physical address of the line (kinds 1 and 3) or of the access
       (kind 2).

The register resets to 0. Hardware writes KIND and ADDR only while VALID
is clear. When a D-cache error and an L2 error arrive in the same cycle,
the D-cache error is recorded and OVERFLOW is set. Any software write
clears VALID and stores the written KIND, OVERFLOW and ADDR fields, so
writing 0 clears the whole record. Bits 58:40 read 0.

VALID is set two cycles after the core accepts a failing write response
(kinds 1 and 2). For kind 3 it is set at least 12 cycles after the last
read beat of the fill. The L2 reports that failed fill to the D-cache only
in a cycle that no other fill answer to the D-cache takes, so this delay
grows with the misses in flight and has no fixed bound. An instruction that
writes ``mbuserr`` reads it four cycles before the write takes effect. An
error that arrives from that read up to the cycle of the write is kept, and
the register after the write holds VALID with the first such error's KIND
and ADDR, and OVERFLOW set for a second one.

While VALID is set the bus-error interrupt (``mip`` bit 16) is pending.
It is enabled by ``mie`` bit 16, taken in M-mode with ``mcause`` =
8000_0000_0000_0010, and has the lowest priority of all interrupts. An
error that can be tied to an instruction (a failed fill for a load, fetch
or walk, or a failed uncached read) is not recorded here and becomes an
access fault of that instruction instead.
