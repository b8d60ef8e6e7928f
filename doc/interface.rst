Interface specification
=======================

Dogfish-OoO is a single RV64GC hart (RV64IMAFDC with Zicsr, Zifencei,
Zicntr, Zihpm, Zba and Zbb, M, S and U modes, Sv39 and Sv48). It runs from
one clock and one reset and reaches the rest of the system through one AXI4
master, four interrupt wires and a time input. This chapter specifies
everything that can be observed at the ports of ``dgf_core``. The CSRs are
specified in the CSR chapter and the memory ordering rules, with the
results of the protocol models, in the memory chapter.

Ports
-----

All ports are sampled or driven on the rising edge of ``clk``. Widths are
in bits.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 400 MHz target, also the AXI clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low. It is also the reset of the AXI
       interconnect and slave.
   * - ``axi_awid``
     - out
     - 5
     - Write ID (see `Transaction IDs`_).
   * - ``axi_awaddr``
     - out
     - 40
     - Write address.
   * - ``axi_awlen``
     - out
     - 8
     - 3 for a line write-back, 0 for an uncached write.
   * - ``axi_awsize``
     - out
     - 3
     - 4 for a line write-back, log2 of the access size for an uncached
       write.
   * - ``axi_awburst``
     - out
     - 2
     - Always INCR (``2'b01``).
   * - ``axi_awlock``
     - out
     - 1
     - Always 0.
   * - ``axi_awcache``
     - out
     - 4
     - ``4'b1111`` for a line, ``4'b0000`` (device, non-bufferable) for an
       uncached write.
   * - ``axi_awprot``
     - out
     - 3
     - Always ``3'b010``.
   * - ``axi_awvalid``, ``axi_awready``
     - out, in
     - 1, 1
     - Write address handshake.
   * - ``axi_wdata``
     - out
     - 128
     - Write data.
   * - ``axi_wstrb``
     - out
     - 16
     - Byte strobes. All ones on line beats, the accessed bytes on an
       uncached write.
   * - ``axi_wlast``
     - out
     - 1
     - Set on the last beat of a burst.
   * - ``axi_wvalid``, ``axi_wready``
     - out, in
     - 1, 1
     - Write data handshake.
   * - ``axi_bid``
     - in
     - 5
     - Write response ID.
   * - ``axi_bresp``
     - in
     - 2
     - Write response.
   * - ``axi_bvalid``, ``axi_bready``
     - in, out
     - 1, 1
     - Write response handshake.
   * - ``axi_arid``
     - out
     - 5
     - Read ID.
   * - ``axi_araddr``
     - out
     - 40
     - Read address.
   * - ``axi_arlen``, ``axi_arsize``, ``axi_arburst``, ``axi_arlock``,
       ``axi_arcache``, ``axi_arprot``
     - out
     - 8, 3, 2, 1, 4, 3
     - As the write address channel, with 3 and 4 for a line fill.
   * - ``axi_arvalid``, ``axi_arready``
     - out, in
     - 1, 1
     - Read address handshake.
   * - ``axi_rid``
     - in
     - 5
     - Read data ID.
   * - ``axi_rdata``
     - in
     - 128
     - Read data.
   * - ``axi_rresp``
     - in
     - 2
     - Read response, per beat.
   * - ``axi_rlast``
     - in
     - 1
     - Last beat of a burst.
   * - ``axi_rvalid``, ``axi_rready``
     - in, out
     - 1, 1
     - Read data handshake.
   * - ``msip``, ``mtip``, ``meip``, ``seip``
     - in
     - 1 each
     - Interrupt requests. Level sensitive and asynchronous to ``clk``.
   * - ``mtime``
     - in
     - 64
     - Platform timer, synchronous to ``clk``. Read by the ``time`` CSR.
   * - ``reset_vector``
     - in
     - 40
     - Physical address of the first instruction. It must lie in a
       main-memory range and be 2-byte aligned.
   * - ``hart_id``
     - in
     - 64
     - Value of ``mhartid``.

``reset_vector`` and ``hart_id`` must be stable while ``rst_n`` is low and
for as long as the core runs. ``reset_vector`` is read when fetch starts
after the predictor's reset walk.

The core has the following parameters. The testbench uses the defaults.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Parameter
     - Default
     - Meaning
   * - ``MAIN0_BASE``
     - ``0x8000_0000``
     - Base of main-memory range 0.
   * - ``MAIN0_SIZE``
     - ``0x1000_0000``
     - Size of range 0 (256 MiB).
   * - ``MAIN1_BASE``
     - 0
     - Base of main-memory range 1.
   * - ``MAIN1_SIZE``
     - 0
     - Size of range 1. Zero disables the range.
   * - ``L2_SETS``
     - 1,024
     - Sets of the L2, a power of two. 1,024 gives 512 KiB, and 256 gives
       the 128 KiB L2 that ``make pnr`` lays out.

Base and size of each range must be multiples of 4 KiB, and the ranges
must lie below 2\ :sup:`40` and must not overlap.

Reset
-----

The core is one reset domain. ``rst_n`` is synchronous and must be held low
for at least one rising edge of ``clk``. The AXI interconnect and slave
share the reset, so no AXI transfer survives a reset on either side. While
``rst_n`` is low every control register takes its reset value and the core
drives ``axi_awvalid``, ``axi_wvalid``, ``axi_arvalid``, ``axi_rready`` and
``axi_bready`` low.

After ``rst_n`` rises the core clears its predictor tables and the valid
bits of its caches and TLBs in reset walks. The L2's tag walk takes
``L2_SETS`` cycles and the front end's predictor walk 512, and the others
are shorter. ``axi_rready`` and ``axi_bready`` rise when the L2's tag walk
ends. Fetch starts when the predictor walk ends. The first AXI transfer
after reset is the line fill (read, ID 0 to 15, ``arlen`` 3) of the line
holding ``reset_vector``, sent once every walk has ended, at most 1,100
cycles after reset for ``L2_SETS`` up to 1,024. Execution starts in
M-mode with bare translation at ``reset_vector``. Arrays that are not
walked (cache data) may hold anything, which affects only timing.

A reset asserted in the middle of traffic abandons every outstanding
transfer. Because ``rst_n`` also resets the interconnect and the slave, no
read data or write response of a transfer issued before the reset arrives
after it. The core keeps no record of such transfers, so a slave that
completed one afterwards would break the protocol, and the core's behaviour
would then be undefined.

A ``reset_vector`` outside main memory is a configuration error. The first
fetch then takes an instruction access fault without any AXI request, and
the core traps to ``mtvec`` (0, which is I/O) and faults again, so it
issues no transfer at all.

Memory map and attributes
-------------------------

Physical addresses are 40 bits. The main-memory ranges are set by the
parameters above. Every other address below 2\ :sup:`40` is I/O. An access
to a physical address at or above 2\ :sup:`40` takes an access fault and
sends no request.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Attribute
     - Main memory
     - I/O
   * - Cacheable
     - yes, 64-byte lines, write-back
     - no
   * - Executable
     - yes
     - no, instruction access fault
   * - Speculative access
     - yes
     - never
   * - Alignment of loads and stores
     - any, split by the core
     - natural only, else access fault
   * - Access sizes
     - any
     - 1, 2, 4 and 8 bytes
   * - LR, SC and AMOs
     - yes
     - no, access fault when aligned
   * - Page-table walks
     - yes
     - no, access fault
   * - AXI transfer
     - line fill and line write-back
     - single beat, ID 16

A fetch from an I/O address sends no request. The fetched block carries an
instruction access fault, which is taken only if the instruction reaches
commit, so a wrong-path fetch never reads a device. A misaligned I/O load
or store takes a load or store/AMO access fault, not an address-misaligned
exception. An aligned LR to I/O takes a load access fault and an aligned SC
or AMO to I/O a store/AMO access fault. A superpage that a main-memory
range does not cover uniformly is filled into the TLBs as 4 KiB pieces, as
for PMP.

The testbench places these devices in the I/O region. They are part of the
test environment, not of the core.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Address
     - Bytes
     - Register
   * - ``0x1000_0000``
     - 8
     - tohost. A write ends the test: 1 is a pass, another odd value
       (code << 1) | 1 is a failure with that code.
   * - ``0x1000_0008``
     - 8
     - fromhost, reads 0.
   * - ``0x1000_0010``
     - 8
     - Interrupt control, write only. Bit 0 drives ``meip``, bit 1
       ``seip`` and bit 2 ``msip``.
   * - ``0x1000_0018``
     - 8
     - mtimecmp, read and write. The testbench drives ``mtip`` high while
       ``mtime`` >= mtimecmp.
   * - ``0x1000_0020``
     - 8
     - mtime, read only. ``mtime`` counts one per clock from reset.
   * - ``0x1000_0028``
     - 8
     - Console, write. The low byte is printed.
   * - ``0x1000_0030``
     - 8
     - Performance report, write. Each write is logged as
       ``perf <n>: <value>``.
   * - ``0x1000_1000`` to ``0x1000_1FFF``
     - 4 KiB
     - Ordering-checking device. Scratch registers whose accesses are
       logged in order of arrival.

AXI4 master
-----------

The master follows AXI4. Valid signals never wait for the matching ready,
and once raised stay high with stable payload until the handshake.
``axi_rready`` and ``axi_bready`` may be held low for any number of cycles
as back-pressure, and the slave may hold any ready low for any number of
cycles.

Transfers
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 10 10 46

   * - Transfer
     - ID
     - len
     - size
     - Use
   * - Line fill
     - 0 to 15
     - 3
     - 4
     - Refill of a 64-byte line for the I-cache, the D-cache, a page walk
       or a prefetch. The address is 64-byte aligned.
   * - Line write-back
     - 0 to 15
     - 3
     - 4
     - Eviction of a dirty L2 line. Address 64-byte aligned, all strobes
       set.
   * - Uncached read
     - 16
     - 0
     - 0 to 3
     - I/O load of 1, 2, 4 or 8 bytes, naturally aligned. Data is taken
       from the byte lanes of the address within the 16-byte bus.
   * - Uncached write
     - 16
     - 0
     - 0 to 3
     - I/O store, naturally aligned, data on its own byte lanes and
       ``wstrb`` set for exactly the stored bytes.

The core never issues WRAP or FIXED bursts, exclusive accesses, bursts
longer than four beats, narrow bursts of more than one beat, or a transfer
that crosses a 64-byte boundary. Read IDs 17 to 31 and write IDs 17 to 31
are never used.

Transaction IDs
~~~~~~~~~~~~~~~

Read IDs 0 to 15 name the L2 miss registers (MSHRs), so at most one line
fill is outstanding per ID. Write IDs 0 to 15 name the L2 write-back
buffers in the same way. ID 16 carries every uncached access. At most 16
line fills, 16 line write-backs, one uncached read and four uncached
writes are outstanding at once.

Write data follows the order of write addresses and beats of different
writes never interleave. ``axi_wvalid`` may be raised before ``axi_awvalid``
or in the same cycle, so the slave must accept the data and address
channels in either order.

Read data of different IDs may return in any order and may interleave
beat by beat. Read data of one ID returns in order, and write responses of
one ID return in order. The core counts beats itself. ``axi_rlast`` is
checked by assertions only, and a slave that ends a burst early or late
breaks the protocol.

Responses
~~~~~~~~~

OKAY is the only success response. The core treats SLVERR, DECERR and
EXOKAY alike as an error. A line fill with an error on any beat is an
error for the whole line, and the core still accepts all four beats.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Failed transfer
     - Outcome
   * - Line fill for a load, a fetch or a page walk
     - Nothing is installed in the L2 or the L1. The instruction that
       needed the data takes a load, instruction or page-walk access fault
       if it reaches commit. An instruction flushed before commit (by an
       older instruction's trap, interrupt or memory-ordering refetch)
       drops the error of its failed fill; when it runs again, its access
       retries the fill. A later access retries the fill.
   * - Line fill for a prefetch
     - Nothing is installed and nothing is reported.
   * - Line fill needed only by a committed store
     - The store is dropped. ``mbuserr`` records kind 3 and the line
       address, and the bus-error interrupt becomes pending.
   * - Line write-back
     - The line is gone from the caches and its memory contents are
       undefined. ``mbuserr`` records kind 1 and the line address.
   * - Uncached read
     - The load, which is then at the head of the ROB, takes a load access
       fault.
   * - Uncached write
     - The store is dropped. ``mbuserr`` records kind 2 and the access
       address.

A committed store that meets an error never blocks the store queue, so a
later fence or atomic still completes. The CSR chapter describes
``mbuserr`` and the bus-error interrupt (cause 16).

Ordering on AXI
~~~~~~~~~~~~~~~

AXI does not order reads against writes, so the L2 keeps these rules
itself:

* A line fill is not issued while a write-back of the same line is
  outstanding. It waits for the write response.
* A second write-back of a line is not issued while an earlier one is
  outstanding.
* A read and a write of the same line are never outstanding together.
* An uncached read is issued only after the write responses of all older
  uncached writes have arrived.
* Uncached writes are issued in program order on one ID, so they complete
  in program order.

Interrupts and time
-------------------

``msip``, ``mtip``, ``meip`` and ``seip`` are level sensitive. Each passes a
two-flop synchronizer, so a change is seen by the core two or three cycles
later. They appear in ``mip`` bits 3, 7, 11 and 9 (``seip`` is ORed with
the software-writable SEIP bit). An interrupt is held until software
clears its source. ``mtime`` is sampled without synchronization, and a read
of ``time`` returns its value in the cycle the read executes.

An enabled, pending interrupt is taken at commit between two macro-ops, in
the order MEI, MSI, MTI, SEI, SSI, STI and then the bus-error interrupt
(16), which is the lowest. A fused pair is never split by an interrupt.
An interrupt that a CSR write makes pending and enabled is taken before
the next macro-op, unless that is a WFI, which then retires first. The
latency from a pin change to the trap is not specified beyond the
synchronizer. The retire monitor reports the trap in the cycle it is taken
and the testbench applies it to the reference model then.

Addresses and exception values
------------------------------

Virtual addresses are 48 bits in Sv48 and 39 in Sv39, and physical
addresses 40 bits. Every effective address, branch target and jump target
is computed to 64 bits and checked in full:

* With Sv39 or Sv48 active, an address whose upper bits are not copies of
  bit 38 or bit 47 takes a page fault of the access type.
* With bare translation (M-mode, or ``satp.MODE`` = 0), an address at or
  above 2\ :sup:`40` takes an access fault of the access type.

``mtval`` and ``stval`` then hold the full 64-bit address, exactly as
computed. When the faulting address is a fetch target, ``mepc`` or
``sepc`` also holds the full 64-bit target, and the jump or branch itself
completes normally. The core keeps such a value in one exception-value
register at the ROB, because pcs in flight carry only 48 bits and a flag.

A misaligned load or store in main memory is split into two accesses, each
translated and checked. If either half faults, the whole access faults
before any byte is read or written and before any D bit is set. The first
half is checked first. ``xtval`` holds the original address when the first
half faults, and the address of the first byte of the second page when
only the second half faults. That address is the 64-bit sum, and it is
range-checked by the rules above: under Sv48 an ``sd`` at
``0x0000_7FFF_FFFF_FFFC`` takes a store page fault with ``xtval`` =
``0x0000_8000_0000_0000``, and in bare mode an access whose second page
starts at 2\ :sup:`40` takes an access fault with ``xtval`` =
``0x0000_0100_0000_0000``. An access that wraps from the top of the
address space into page 0 is legal. A misaligned LR takes a load
address-misaligned exception and a misaligned SC or AMO a store/AMO
address-misaligned exception, in every region and before any access or
page fault.

Retire monitor
--------------

``dgf_core`` holds one instance ``retire`` of the interface
``dgf_retire_if``, which the testbench reads through the hierarchy. It is
not a port and has no effect on the design.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Signals
     - Meaning
   * - ``valid[3:0]``
     - Slots retiring this cycle. Slot 0 is the oldest.
   * - ``pc``, ``insn``
     - Pc and instruction of the slot. A compressed instruction sits in
       the low 16 bits.
   * - ``fused``, ``insn2_pc``, ``insn2``
     - The slot is a fused pair, with its second instruction and that
       instruction's pc.
   * - ``rd_valid``, ``rd_fp``, ``rd``, ``rd_value``
     - Architectural register written, after the whole pair for a fused
       slot.
   * - ``store_valid``, ``store_paddr``, ``store_data``, ``store_size``
     - Memory write of a committed store, successful SC or AMO, with the
       physical address, right-aligned data and size in bytes.
   * - ``csr_valid``, ``csr_addr``, ``csr_value``
     - CSR written by the slot, and its value in the commit cycle. For a
       counter that a CSRRS or CSRRC writes, that is the value written: the
       counts made since the instruction's read reach the counter in the
       next cycle.
   * - ``trap_valid``, ``trap_interrupt``, ``trap_cause``, ``trap_tval``,
       ``trap_epc``, ``trap_insn``
     - Trap or interrupt taken this cycle, after the valid slots. For a
       trap of an instruction ``trap_epc`` is its pc.

A dropped store (see `Responses`_) is reported when it commits, as every
committed store is.

Where requests meet
-------------------

The table gives the outcome wherever two requests can meet on one address
or resource, or states that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Outcome
   * - A load and older stores to the same bytes
     - Each byte of the load comes from the youngest store older than the
       load in program order that writes that byte, or from memory when
       there is none. Bytes may come from several stores and the cache.
       A load that ran before an older store's address was known is
       flushed and refetched when it reaches the head. Younger stores are
       never seen.
   * - A load and an older SC or AMO to the same bytes
     - The load waits until the atomic has completed and then reads the
       cache. The atomic's operand is never forwarded.
   * - Two committed stores to one 64-bit word
     - Memory ends with the bytes of the younger store where they overlap.
       Stores may be merged before they are written.
   * - An I/O load and older stores
     - The I/O load is sent only when it is the oldest instruction and no
       older store remains in the store queue. It never takes forwarded
       data.
   * - Uncached accesses among themselves
     - They reach AXI in program order, and an uncached read waits for the
       responses of all older uncached writes.
   * - Cacheable and uncached accesses
     - The order in which cacheable data reaches AXI is free. ``fence``
       orders them as seen by the core, and a dirty line reaches memory
       only when it is written back.
   * - A write-back and a refill of one line
     - The refill waits until the write-back has finished, in the L2 and
       on AXI, so it returns the written-back data.
   * - AXI reads and writes to one address
     - Never outstanding together for a line. For I/O see above.
   * - An interrupt and a head instruction with a side effect
     - Once an uncached load, LR, AMO, SC, D-bit update or CSR write has
       been sent, the interrupt waits until the instruction commits and
       ``xepc`` points after it. Before that the interrupt is taken first,
       ``xepc`` holds the instruction's pc, and it executes after the
       return. It never executes twice.
   * - ``fence.i`` and an I-cache refill in flight
     - Fetch is held until both I-cache miss registers and the next-line
       prefetch are idle, then the I-cache and the branch-free filter are
       invalidated. Instructions after ``fence.i`` see every store before
       it.
   * - A store and a fetch of the same address without ``fence.i``
     - The order is free. Fetch may see the old or the new bytes.
   * - ``sfence.vma`` and page walks in flight
     - ``sfence.vma`` runs at the head after the store queue drains. Walks in
       flight belong to younger, squashed instructions and are aborted,
       and their results are dropped. A walk started before the
       ``sfence.vma`` never fills a TLB after it. An aborted walk may
       already have set an A bit.
   * - ``sfence.vma`` by address and a superpage split into 4 KiB entries
     - Entries split from a superpage are marked, and an address-specific
       ``sfence.vma`` also flushes every marked entry.
   * - A store and a page walk reading its PTE
     - Walks read through the D-cache and see drained stores. A store
       still in the store queue may or may not be seen. Software must use
       ``sfence.vma`` after changing a PTE.
   * - An LR/SC reservation and an interrupt or an eviction
     - The reservation covers the 64-byte line of the LR, and an SC of
       either size to any address in that line can use it. It is cleared
       only by an SC, a trap or interrupt, a later LR and eviction of the
       line. An SC without a reservation fails (rd = 1, no write, no store
       reported). An SC checks its address (range, translation, PMP and
       I/O) before its reservation, so an SC that would fault traps even
       without one. The reserved line is held from eviction for 128 cycles
       after the LR reads it, so a constrained LR/SC loop succeeds; a
       refill that evicts the line in the cycle the LR reads it ends the
       reservation, and the SC fails.
   * - A misaligned store crossing into a page without permission
     - The whole store faults and no byte is written, on either page. See
       `Addresses and exception values`_.
   * - A fused pair whose second half faults
     - The pair is split. The first instruction retires and the second
       reports its own pc.
   * - A wrong-path load or fetch whose walk faults
     - Nothing is trapped unless the instruction reaches commit. No TLB
       entry is filled.
