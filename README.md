# Dogfish-OoO

Dogfish-OoO is a four-wide out-of-order RV64GC application core in hand-written, synthesizable SystemVerilog. It implements RV64IMAFDC with Zicsr, Zifencei, Zicntr, Zihpm, Zba and Zbb, the M, S and U privilege modes, and bare, Sv39 and Sv48 translation with hardware A/D update and 16 PMP entries. The core ends at a 128-bit AXI4 master, the msip, mtip, meip and seip wires, a 64-bit mtime input, and the reset-vector and hart-ID inputs. It targets one 400 MHz clock in ASAP7.

```
   +------------------------------------------------------------------------+
   |  dgf_fetch --FTQ--> dgf_icache --packets--> dgf_decode                  |
   |  TAGE, dual-format  32 KiB 4-way VIPT,      RVC, straddles, fusion      |
   |  BTB, RAS, filter   ITLB, 2 misses                |                     |
   |                                              dgf_rename                 |
   |                                              maps, free lists, 12 ckpts |
   |                                                   |                     |
   |   dgf_rob  <--- completion ---+              dgf_dispatch               |
   |   160 entries, CSRs, traps    |              crack, steer, allocate     |
   |                               |                   |                     |
   |                               +------------  dgf_issue                  |
   |                                              8 queues, register files   |
   |                                   |              |              |       |
   |                               dgf_intex      dgf_fpu        dgf_lsu     |
   |                               ALU x3, MUL,   FMA, FADD,     LQ 48, SQ 32|
   |                               DIV            DIV/SQRT       DTLB        |
   |                                                                |       |
   |   dgf_mmu  walkers, PMP  <--- PTE reads, A/D --->  dgf_dcache          |
   |                                                   32 KiB 8-way, 10 MSHR |
   |   dgf_icache ----------------> dgf_l2 <-------------------+             |
   |                                512 KiB 8-way, 16 MSHRs                  |
   +-----------------------------------|------------------------------------+
                                       AXI4 master, 128-bit
```

## Features

- Decoupled front end: a P0 to P2 predictor pipeline writes one 32-byte fetch block a cycle into a 16-entry fetch-target queue. TAGE-class direction predictor (bimodal base and tagged tables), dual-format BTB, indirect-target predictor, 16-entry return stack with repair, branch-free block filter gating the predictor arrays, 32-entry branch record queue trained at commit, speculative global history repaired on every redirect, and taken branches that straddle two blocks predicted from the first block without a bubble.
- 32 KiB 4-way VIPT I-cache with a 32-entry ITLB looked up over F1 and F2, two miss registers and next-line prefetch. I/O regions are not executable.
- Decode of four macro-ops a cycle from mixed 16- and 32-bit code, including instructions that straddle blocks and pages, with fusion of lui/addi, auipc/jalr, shift/add and compare/branch pairs.
- Rename of four macro-ops a cycle into 144 integer and 96 FP physical registers, with 12 branch checkpoints, zero-idiom elimination and a ready scoreboard.
- Dispatch of up to six micro-ops a cycle with late cracking, steering to eight pipes and load balancing between the twin ALU queues.
- Eight issue queues with oldest-first select, speculative load wakeup with replay, and six shared integer register-file read ports for nine operand slots.
- Three integer ALUs (one with branches), a three-stage multiplier and a radix-16 SRT divider (two overlapped radix-4 steps a cycle); FP FMA in five cycles, add in three, radix-16 SRT divide and square root.
- 48-entry load queue and 32-entry store queue with per-byte forwarding, a store-set dependence predictor (1,024-entry set table, last-fetched-store table) under which loads pass older stores of unknown address, ordering-violation detection with refetch from the load, in-order store drain with merging, LR/SC, AMOs, fences, misaligned accesses split in the load and store pipes into two halves, each translated, checked and forwarded on its own, across doublewords, lines and pages, and uncached I/O in program order.
- 32 KiB 8-way write-back D-cache with 10 MSHRs, a page-walk port that holds one PTE read per walker, a forward-progress rule for sets crowded with misses, and a stride-and-stream prefetcher that fills the D-cache (near) and the L2 alone (far); 512 KiB 8-way L2 with 16 MSHRs, one lookup per line miss and a 128-bit AXI4 master.
- MMU with a 1,024-entry unified L2 TLB and a superpage array, a page-walk cache, two concurrent page walkers shared by both L1 TLBs (the DTLB holds two misses, each with its own fault record, and keeps the answer to the oldest access's miss until that access uses it), 16 PMP entries, hardware A/D update and sfence.vma; 160-entry ROB with the CSR file, precise traps, interrupts and performance counters with 27 events.

The specification is in `doc/`: the ports, AXI4 usage, memory map and ordering rules (`doc/interface.rst`), the CSRs and performance events (`doc/csr.rst`), the front end and its stage timing (`doc/frontend.rst`), the dividers (`doc/execution.rst`), memory ordering, translation, the prefetcher and the protocol models (`doc/memory.rst`), the verification plan (`doc/verification.rst`) and the design review table (`doc/design_review.rst`). Software sees the core through `sw/include/dgf_platform.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design: `pkg/`, `if/` (interfaces), `common/` (RAM, FIFO, synchronizer and clock-gate wrappers), one folder per unit, `core/`, and one `.f` file list per build |
| `dv/` | reference model (`model/`), top-level testbench (`tb/`), unit testbenches (`unit/`), bound checkers (`checkers/`), test programs (`tests/cases/`), mutant table (`mutants/`), coverage (`coverage/`) and scripts |
| `doc/` | the specification |
| `model/` | Murphi models of the D-cache, L2 and AXI messages, of the LSU pipeline and of store-set ordering |
| `formal/` | SymbiYosys proofs |
| `syn/` | constraints and synthesis settings |
| `layout/` | settings of the unit-by-unit layout (`make pnr`), its unit list and its report reader |
| `tools/` | everything that names the simulator, synthesis, the router or the equivalence checker; see `tools/README.rst` for versions and which tool runs each step |

## Building and testing

The test command, as CI runs it, is `make lint test elab`. `.ci/run` installs what these need and also runs `make formal`, `make mutants` and `make coverage`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every file list in `rtl/`, simulation and synthesis builds |
| `make test` | every unit testbench, the reference model's own checks against Spike and SoftFloat, and every program on the whole core with each retired instruction compared with the reference model |
| `make elab` | synthesis reads the whole core and refuses latches, combinational loops, undriven and multiply driven nets |
| `make formal` | the formal proofs in `formal/` |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy of the tree |
| `make coverage` | line and branch coverage of the RTL under Verilator |
| `make measure` | the performance figures below |
| `make synth` | the core and each unit alone at the ASAP7 slow corner (not in CI) |
| `make model` | the Murphi protocol models (not in CI) |
| `make pnr` | each unit, or its parts past 40,000 cells, placed and routed at both corners from its synthesized netlist (not in CI); `doc/implementation.rst` |
| `make equiv` | each unit's synthesized netlist, or with `EQ_ROUTED=1` each routed netlist, proved equal to its RTL (not in CI) |
| `make gls` | the whole core's synthesized netlist run from unknown values beside the RTL core on one program (not in CI) |

One program runs on the core with `make tb-sim TB_ELF=build/tests/<name>.elf`; `dv/tb/README.rst` lists the testbench options.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Tests, including every program on the core with each retired instruction compared | 180 of 180 pass, among them all 130 programs and two runs with a reset under traffic; `dv/known_failures.txt` lists none | all | `make test` |
| IPC over the eight integer kernels, warm caches, from the core's counters | 1.01 (sort 0.65, hash 0.81, fsm 0.90, strsearch 1.03, crc32 1.13, list 1.31, matmul 1.51, sieve 1.53) | at least 1.4 | `make measure` |
| Dependent load chain (load-to-use) | 4.00 cycles a load | 4 | `make measure` |
| Mispredicted branch's F1 to correct-path F1 | best 12 cycles, average 14 | at most 13 in the best case | `make measure` |
| Straight-line code mixing ALU, load, store and FP instructions (straight_mix) | 3.96 macro-ops a cycle (10,284 in 2,600 cycles); the loop's closing branch takes the rest | 4 | `make measure` |
| Straight-line ALU-only code (straight_line) | 2.97 macro-ops a cycle | at most 3, the three ALU pipes | `make measure` |
| Loop whose taken branch straddles two fetch blocks | 2.42 cycles a round, against 2.47 with the branch inside one block | none stated | `make measure` |
| Indirect-target and return-stack hits | 72.2% of jalr targets that are not returns (interp), 97.0% of returns (calls) | none stated | `make measure` |
| L2 TLB over 768 pages under Sv39 (tlb_pages) | 75.9% of L1 TLB misses hit; 13.2 walks a thousand instructions, 767 of 771 started from the page-walk cache | none stated | `make measure` |
| Streaming reads at 40 cycles of memory latency | stream (256 KiB, served by the L2) 5.67 bytes a cycle at the core; stream_large (640 KiB) 5.02 at the core, where one load pipe bounds it at 8; copy_large (640 KiB) 3.03 read and 0.88 write bytes a cycle on AXI; the L2 alone 14.37 read bytes a cycle on AXI, and 15.11 with write-backs mixed in (8.29 read, 6.82 write) | close to 16 bytes a cycle at the AXI port | `make measure`, `make test` (l2_bandwidth) |
| Core cells after synthesis, SRAM macros excluded | 495,649 (152 macros) | under 500,000 | `make synth` |
| Worst setup slack of the core at the slow corner | -692.7 ps with ideal wires; the synthesis tool's layout estimate meets the clock with 77 ps to spare | 0 or more at 2.5 ns | `make synth` |
| Formal proofs | 13 of 13 pass | all | `make formal` |
| Deliberate test bugs (30 one-line faults) | 29 of 30 caught, one waived as equivalent (a re-encoded member of the load queue's wait reason, which every use compares by name) | at most two waived | `make mutants` |
| Line and branch coverage of the RTL, and cover points | lines 98.4%, branches 97.5% (every unit at 90% or more, dgf_rob's branches at 90.5%), 24 of 24 cover points, one excluded with its reason (the master holding the AXI write response, which the L2 never does) | 90% and every cover point | `make coverage` |
| Layout, unit by unit, 2.5 ns at WC and BC | 17 of 20 units and parts routed with no DRC violation and no negative setup or hold slack; dgf_fetch (router DRC), dgf_lsu_storeset (router DRC) and dgf_rename (hold at BC) fail, listed below | every unit | `make pnr` |
| Equivalence of netlists with the RTL | the synthesized netlists of all 14 units; the routed netlists of 10 units; dgf_intex's routed netlist without an answer; the routed parts of dgf_issue and dgf_lsu not run | every routed netlist | `make equiv` |
| Gate-level test of the synthesized core from unknown values | passes on ecall (3,549 cycles) and div_wb_collision (27,577 cycles): every valid and ready output known from the first cycle after reset and equal to the RTL core's | one program | `make gls` |

The layout, equivalence and gate-level figures were taken on the units' RTL as it stood before this tree's changes to dgf_lsu, dgf_fetch, dgf_issue, dgf_decode, dgf_rename, dgf_fpu, dgf_intex and dgf_rob, so they do not yet cover those changes. `doc/implementation.rst` and the netlist checks section of `doc/verification.rst` give each unit's result.

### Area and timing by unit

Each unit synthesized alone at the ASAP7 slow corner (`make synth`), against its share of the plan. A unit alone sees 500 ps of input delay on its ports, or 250 ps on the ports that `syn/constraints.sdc` lists as driven by a register in the neighbouring unit. The DTLB is counted in dgf_lsu and the ITLB in dgf_icache.

| Unit | Cells | Macros | Share | Worst slack (ps) |
|---|---:|---:|---:|---:|
| dgf_fetch | 23,083 | 20 | 30,000 | 7.9 |
| dgf_icache | 12,949 | 6 | 15,000 | 305.5 |
| dgf_decode | 22,153 | 0 | 22,000 | 67.3 |
| dgf_rename | 27,654 | 11 | 28,000 | 187.4 |
| dgf_dispatch | 11,667 | 0 | 10,000 | -7.8 |
| dgf_issue (queues and register files) | 158,017 | 0 | 140,000 | 15.2 |
| dgf_intex | 36,170 | 0 | 40,000 | -217.6 |
| dgf_fpu | 28,368 | 0 | 45,000 | -144.0 |
| dgf_lsu | 104,633 | 4 | 45,000 | -282.3 |
| dgf_dcache | 21,497 | 19 | 20,000 | 5.3 |
| dgf_mmu | 24,493 | 12 | 25,000 | 88.8 |
| dgf_l2 | 14,728 | 68 | 15,000 | 148.2 |
| dgf_rob | 32,375 | 12 | 40,000 | 1.6 |

The ten worst failing path groups of the whole core, by the register at the end point (`make synth`, whole core, ideal wires):

| End-point register | Worst slack (ps) | End points |
|---|---:|---:|
| `u_fetch.u_arrays.g_tagged.u_tagged.g_macro.g_row.g_column.tile.g_fakeregfile_128x64.macro` | -692.7 | 56 |
| `u_fetch.u_arrays.u_indirect.g_macro.g_row.g_column.tile.g_fakeregfile_128x64.macro` | -634.9 | 7 |
| `u_fetch.u_arrays.g_tagged.u_tagged.g_macro.last_read_row` | -629.4 | 3 |
| `u_fetch.p1_lookup` | -625.8 | 32 |
| `u_fetch.hist_q` | -475.7 | 32 |
| `u_fetch.u_ras.g_entry.value` | -444.5 | 752 |
| `u_fetch.u_ras.pointer` | -374.3 | 3 |
| `u_mmu.g_walker.u_walker.entry` | -303.8 | 33 |
| `u_fetch.u_ras.g_entry.u_gate.gate_cell` | -300.1 | 16 |
| `u_fetch.p2_btb_target` | -293.0 | 17 |

## Known issues

Each line names a failing target, a missed figure or a feature not yet built, with its reason.

- The IPC over the integer kernels is 1.01 against the target of 1.4 (`make measure`, which also prints each kernel's lost cycles by event). Sort, hash and fsm are held by data-dependent mispredicts, which take about 80% of sort's cycles and 60% of hash's and fsm's; crc32 runs at its loop-carried chain of 8 cycles a byte, and list loses one cycle a node because oldest-first select gives the single load pipe to the node's older value load before its next-pointer load. Full issue queues in crc32 and list are a symptom of these chains, not a cause.
- The breakdown of lost cycles in `make measure` leaves 40% to 70% of each kernel's cycles unaccounted, because no event counts cycles in which decode and dispatch move fewer than four macro-ops without stalling.
- Straight-line code with one load and one store in every eight macro-ops runs at 2.53 macro-ops a cycle, against 3.93 for the same code with each store replaced by an ALU instruction (both run by hand, not in `make measure`). Loads and the store drain share the D-cache's single tag port: over 3,000 cycles of the first program, loads held it in 1,638 cycles and drains in 1,360, and the store queue was full in 2,005. `make measure` therefore runs straight_mix with two loads and one store in sixteen macro-ops. Its 3.96 macro-ops a cycle fall short of four by about 1.5 cycles in each 514-macro-op trip, lost at the loop's closing branch, which ends its decode and rename group and takes the taken-branch bubble.
- The best case from a mispredicted branch's F1 to correct-path F1 is 12 cycles, within the limit of 13, but the average is 14 (`make measure`, mispredict_latency).
- The store drain merges at most two stores into one write, and holds the upper write of a split store until its lower write has landed, because the D-cache's store completion does not say which half landed.
- The upper address of a split access is formed in 48 bits and not range-checked, so a split access whose upper page wraps past the canonical range translates the wrapped page instead of faulting. The D bit of a page-crossing store's upper page is set before its lower half is checked, so a store whose lower half faults can leave D set on the upper page.
- The split model (`make model`) has one load and one split store, so two split loads never compete for the four split buffers and two split stores never compete for the two upper-page registers; its progress run has no interrupts and no store-set predictor.
- Streaming does not reach the bandwidth targets (`make measure`, `make test`): the L2 alone sustains 14.37 bytes a cycle on the AXI read channel at 40 cycles of memory latency (l2_bandwidth), against close to 16, because D-cache answers must be four cycles apart and about half of the fill answers miss their cycle and later take a bank cycle from incoming beats; stream_large reads 5.02 bytes a cycle at the core over 640 KiB, against the bound of 8 of one load pipe; copy_large moves 3.03 read and 0.88 write bytes a cycle on AXI, since every store miss fetches its line first.
- The core meets the cell limit with 495,649 cells and 152 macros (`make synth`, whole core), but several units alone are over their shares of the plan (area table above): dgf_issue (the two register files take about 97,000 cells and the eight queues about 49,000), dgf_decode by 153 cells since its fetch buffer holds a third packet, dgf_lsu (flop-based queues, the store-set tables, the DTLB, the split buffers and upper-page registers), dgf_dcache (its dirty bits take about 3,200 cells) and dgf_dispatch.
- Setup timing at the slow corner misses the 2.5 ns clock with ideal wires (`make synth`): the whole core by 692.7 ps, although the synthesis tool's layout estimate meets it with 77 ps to spare. The worst groups (timing table above) run from rename's output valid through the branch-record handshake into fetch's P1 lookup, the predictor's table addresses and the global history, because fetch chooses its record-queue read by a valid that includes rename's ready; per-word clock gates on the return stack and the RAM wrappers' flop arrays add to the fetch groups. Paths from rename's output stage through dispatch into the issue queues miss by up to 150 ps. Units alone that miss are in the area table: dgf_lsu (the store address adder after its operand bypass), dgf_intex (the shift path), dgf_fpu (fp1's add alignment, whose format and order selects fan out unbuffered). Results of one unit vary by up to about 140 ps between runs after changes elsewhere in it. With the three-packet fetch buffer, dgf_decode alone meets the clock with 67.3 ps to spare, but in the whole core the paths from the fetch buffer's flags through the pick of four back into the flags, the present bits and the head pointer miss by up to 280.5 ps (150 end points), where the front-end chapter gave the worst decode path as -319.9 ps before; the same core netlist under OpenSTA, with ideal clocks and no wire loads, leaves the worst of these paths 351.9 ps to spare. Every failing decode path of the core starts inside decode, at the fetch buffer's live flags or, for the redirect link (-188.8 ps), at the D2 register through decode, fusion and the redirect priority over four slots, so none starts in a neighbouring unit. The difference from the unit alone comes from the wires that synthesis estimates for the whole core's area on the pick's wide nets. Two changes were each tried in one whole-core run and not kept: flags held in their ring places with a one-hot head, which put that head's several hundred readers in front of the pick (worst decode path -566.7 ps), and a mask of covered halfwords carried through the pick with the buffer cleared a cycle after a D2 redirect (-377.5 ps). In the path report of the first change's unit alone, the pick's four serial steps took about 1.9 ns of the 2.5 ns clock.
- The L2's data banks use 2048x39 macros to meet its cell share and the clock at full size; this costs about 37,600 um2 more macro area than 256x128 macros.
- The TLBs hold no ASID: every `sfence.vma` and `satp` write flushes every address space (stated in the memory chapter).
- Decode checks TSR, TW and TVM at commit, not in decode.
- `make pnr` fails on three of its twenty units and parts: dgf_fetch ends detailed routing with about 2,100 DRC violations at fixed shapes beside its 20 macros, which needs floorplan room around the macros; dgf_lsu_storeset is routed with 405 DRC violations; dgf_rename misses hold at BC by 124.4 ps on port paths. The ports' virtual clock takes one latency, from the slow corner, so output hold at BC is pessimistic by 160 to 290 ps and is met by hold buffers, which roughly double the cells of several units (dgf_l2 13,476 to 39,570, dgf_rename 28,418 to 64,362). Of dgf_issue, seven issue queues, the operand selection and the stage logic are not laid out, nor the dgf_lsu top.
- `make equiv` gave no answer for dgf_intex's routed netlist within 1,380 s, and the routed parts of dgf_issue and dgf_lsu were not proved. The whole core is proved unit by unit, not as one block.
- `make pnr`, `make equiv` and `make gls` were last run on the units' RTL before this tree's changes to dgf_lsu, dgf_fetch, dgf_issue, dgf_decode, dgf_rename, dgf_fpu, dgf_intex and dgf_rob, because they ran beside those changes; they have not been run on this tree.
- `make gls` compares the netlist with the RTL core at the core's outputs, not with the reference model directly, because the netlist has no retire trace.
- The Spike comparison (`make test`, refcheck) leaves out misaligned accesses, which this Spike build traps and offers no option for, programs that use the testbench's interrupt and timer devices, and programs that read the programmable counters; those run only on the core against the reference model.
- A bus-error record of kind 3 in mbuserr cannot be seen by the testbench's memory model; the monitor accepts the core's record for a line whose fill it answered with an error.
