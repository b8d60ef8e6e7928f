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

- Decoupled front end: a P0 to P2 predictor pipeline writes one 32-byte fetch block a cycle into a 16-entry fetch-target queue. TAGE-class direction predictor (bimodal base and tagged tables), dual-format BTB, indirect-target predictor, 16-entry return stack with repair, branch-free block filter gating the predictor arrays, 32-entry branch record queue trained at commit, speculative global history repaired on every redirect, and taken branches that straddle two blocks predicted from the first block without a bubble, and a 32-entry micro-BTB looked up in P1 whose hits launch the next block in the following cycle, checked and overridden by P2.
- 32 KiB 4-way VIPT I-cache with a 32-entry ITLB looked up over F1 and F2, two miss registers and next-line prefetch. I/O regions are not executable.
- Decode of four macro-ops a cycle from mixed 16- and 32-bit code, including instructions that straddle blocks and pages, with fusion of lui/addi, auipc/jalr, shift/add and compare/branch pairs.
- Rename of four macro-ops a cycle into 144 integer and 96 FP physical registers, with 12 branch checkpoints, zero-idiom elimination and a ready scoreboard.
- Dispatch of up to six micro-ops a cycle with late cracking, steering to eight pipes and load balancing between the twin ALU queues.
- Eight issue queues with oldest-first select, speculative load wakeup with replay, and six shared integer register-file read ports for nine operand slots.
- Three integer ALUs (one with branches), a three-stage multiplier and a radix-16 SRT divider (two overlapped radix-4 steps a cycle); FP FMA in five cycles, add in three, radix-16 SRT divide and square root.
- 48-entry load queue and 32-entry store queue with per-byte forwarding, a store-set dependence predictor (1,024-entry set table, last-fetched-store table) under which loads pass older stores of unknown address, ordering-violation detection with refetch from the load, in-order store drain with merging, LR/SC, AMOs, fences, misaligned accesses split in the load and store pipes into two halves, each translated, checked and forwarded on its own, across doublewords, lines and pages, and uncached I/O in program order.
- 32 KiB 8-way write-back D-cache with 10 MSHRs, a page-walk port that holds one PTE read per walker, a forward-progress rule for sets crowded with misses, and a stride-and-stream prefetcher that fills the D-cache (near) and the L2 alone (far); 512 KiB 8-way L2 with 16 MSHRs, one lookup per line miss and a 128-bit AXI4 master.
- MMU with a 1,024-entry unified L2 TLB and a superpage array, a page-walk cache, two concurrent page walkers shared by both L1 TLBs (the DTLB holds two misses, each with its own fault record, and keeps the answer to the oldest access's miss until that access uses it), 16 PMP entries, hardware A/D update and sfence.vma; 160-entry ROB with the CSR file, precise traps, interrupts and performance counters with 29 events.
- MMU with a 1,024-entry unified L2 TLB and a superpage array, a page-walk cache, two concurrent page walkers shared by both L1 TLBs (the DTLB holds two misses, each with its own fault record, and keeps the answer to the oldest access's miss until that access uses it), 16 PMP entries, hardware A/D update and sfence.vma; 160-entry ROB with the CSR file, precise traps, interrupts and performance counters with 27 events, and slot events that place every dispatch slot of every cycle in one class (filled, empty after a redirect or otherwise, or blocked by a named resource).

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
| IPC over the eight integer kernels, warm caches, from the core's counters | 1.07 (sort 0.65, hash 0.83, fsm 0.99, strsearch 1.04, crc32 1.13, list 1.31, matmul 1.95, sieve 1.65) | at least 1.4 | `make measure` |
| Dependent load chain (load-to-use) | 4.00 cycles a load | 4 | `make measure` |
| Mispredicted branch's F1 to correct-path F1 | best 12 cycles, average 14 | at most 13 in the best case | `make measure` |
| Straight-line code mixing ALU, load, store and FP instructions (straight_mix) | 3.96 macro-ops a cycle (10,284 in 2,600 cycles); the loop's closing branch takes the rest | 4 | `make measure` |
| Straight-line ALU-only code (straight_line) | 2.97 macro-ops a cycle | at most 3, the three ALU pipes | `make measure` |
| Mispredicted branch's F1 to correct-path F1 | best 12 cycles, average 14.7 over 1,072 mispredicts, and 14.6 over the 834 whose branch had its operands ready at dispatch | at most 13 in the best case | `make measure` (mispredict_latency) |
| Dispatch slots of the integer kernels by class | crc32, sort and matmul, each adding up to four times its cycles exactly (table below); the other five kernels not run | every slot in one class | `make measure` |
| Straight-line ALU code | 2.97 macro-ops a cycle | 4 | `make measure` |
| Loop whose taken branch straddles two fetch blocks | 2.42 cycles a round, against 2.47 with the branch inside one block | none stated | `make measure` |
| Indirect-target and return-stack hits | 72.2% of jalr targets that are not returns (interp), 97.0% of returns (calls) | none stated | `make measure` |
| L2 TLB over 768 pages under Sv39 (tlb_pages) | 75.9% of L1 TLB misses hit; 13.2 walks a thousand instructions, 767 of 771 started from the page-walk cache | none stated | `make measure` |
| Streaming reads at 40 cycles of memory latency | stream (256 KiB, served by the L2) 5.67 bytes a cycle at the core; stream_large (640 KiB) 5.04 at the core, where one load pipe bounds it at 8; copy_large (640 KiB) 3.01 read and 0.88 write bytes a cycle on AXI; the L2 alone 14.48 read bytes a cycle on AXI, and 15.17 with write-backs mixed in (8.45 read, 6.72 write) | close to 16 bytes a cycle at the AXI port, at least 15.5 from the L2 | `make measure`, `make test` (l2_bandwidth) |
| Core cells after synthesis, SRAM macros excluded | 497,093 (152 macros) | under 500,000 | `make synth` |
| Worst setup slack of the core at the slow corner | -295.8 ps with ideal wires; the synthesis tool's layout estimate meets the clock with 16 ps to spare | 0 or more at 2.5 ns | `make synth` |
| Formal proofs | 13 of 13 pass | all | `make formal` |
| Deliberate test bugs (30 one-line faults) | 29 of 30 caught, one waived as equivalent (a re-encoded member of the load queue's wait reason, which every use compares by name) | at most two waived | `make mutants` |
| Line and branch coverage of the RTL, and cover points | lines 98.4%, branches 97.5% (every unit at 90% or more, dgf_rob's branches at 90.5%), 24 of 24 cover points, one excluded with its reason (the master holding the AXI write response, which the L2 never does) | 90% and every cover point | `make coverage` |
| Layout, unit by unit, 2.5 ns at WC and BC | last full run, before the ports were timed against the tree: 17 of 20 units and parts passed, and dgf_fetch (router DRC), dgf_lsu_storeset (router DRC) and dgf_rename (hold at BC) failed. Run again on this tree: dgf_rename (hold at BC 7.6 ps, 27,567 cells laid out as 44,786), dgf_intex (36,892 laid out as 43,273), seven issue queues and dgf_issue_slots pass, dgf_lsu_storeset fails with 510 router DRC violations; the other 17 of the 28 units and parts were not run again | every unit | `make pnr` |
| Equivalence of netlists with the RTL | the synthesized netlists of all 14 units (dgf_intex and dgf_fpu proved again on this tree); the routed netlists of 11 units, of them dgf_intex's and dgf_rename's on this tree, and of dgf_issue_slots and seven issue queues; the other routed parts of dgf_issue and those of dgf_lsu not run | every routed netlist | `make equiv` |
| Gate-level test of the synthesized core from unknown values | passes on ecall (3,554 cycles, on this tree) and earlier on div_wb_collision (27,577 cycles): every valid and ready output known from the first cycle after reset and equal to the RTL core's | one program | `make gls` |

Apart from the runs named as on this tree, the layout, equivalence and gate-level figures were taken on the units' RTL as it stood before this tree's changes to dgf_lsu, dgf_fetch, dgf_issue, dgf_decode, dgf_rename, dgf_fpu, dgf_intex and dgf_rob. `doc/implementation.rst` and the netlist checks section of `doc/verification.rst` give each unit's result.

### Dispatch slots by kernel

Each kernel's measured window, as a share of four slots a cycle (`make measure`, events 30 to 47 in `doc/csr.rst`). Squashed slots are filled slots less committed macro-ops. All four turns of crc32, sort and matmul ran, and the classes of each add up to exactly four times its cycles. The other five kernels were not run on this tree.

| Kernel | Cycles | IPC | Filled | Squashed | Empty after redirect | Empty | ROB | Other blocked classes | Mispredicts a thousand instructions |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|
| sort | 55,649 | 0.64 | 35.1% | 18.9% | 32.7% | 27.5% | 0.0% | 4.7% (ST 4.2%, LD 0.5%) | 82.7 |
| crc32 | 16,425 | 1.12 | 28.2% | 0.1% | 0.3% | 9.4% | 0.0% | 62.1% (ALU0 53.5%, ALU1 8.4%, ALU-BR 0.1%, ST 0.1%) | 0.3 |
| matmul | 37,244 | 1.58 | 44.5% | 5.0% | 7.0% | 11.5% | 0.0% | 37.0% (branch records 36.9%) | 7.2 |

The largest losses are the front end's in sort (empty after a redirect, then empty) and the issue queues' in crc32, whose ALU queues fill behind its loop-carried chain through the table load. Sort's next loss is the ST queue, which takes one store a cycle because a store fills both of its writes, so the second store of a swap waits a cycle. Matmul loses 36.9% of its slots while decode holds a group for a free entry of the 32-entry branch record queue, which frees entries only at commit; this is the largest back-end loss measured, and it lies in fetch's record queue. When both twins are full the group is counted against ALU0, the first queue checked. No kernel measured lost a slot to the ROB, the LQ, the SQ or checkpoints, and matmul lost 10 slots in 148,976 to free registers, so no back-end loss in dispatch, rename or the ROB was found to remove.

### Area and timing by unit

Each unit synthesized alone at the ASAP7 slow corner (`make synth`), against its share of the plan. A unit alone sees 500 ps of input delay on its ports, or 250 ps on the ports that `syn/constraints.sdc` lists as driven by a register in the neighbouring unit. The DTLB is counted in dgf_lsu and the ITLB in dgf_icache.

| Unit | Cells | Macros | Share | Worst slack (ps) |
|---|---:|---:|---:|---:|
| dgf_fetch | 29,191 | 20 | 30,000 | 57.3 |
| dgf_icache | 12,949 | 6 | 15,000 | 305.5 |
| dgf_decode | 22,153 | 0 | 22,000 | 67.3 |
| dgf_rename | 27,654 | 11 | 28,000 | 187.4 |
| dgf_dispatch | 11,667 | 0 | 10,000 | -7.8 |
| dgf_issue (queues and register files) | 158,017 | 0 | 140,000 | 15.2 |
| dgf_decode | 20,257 | 0 | 22,000 | 24.1 |
| dgf_rename | 28,754 | 11 | 28,000 | 155.4 |
| dgf_dispatch | 12,280 | 0 | 10,000 | 71.6 |
| dgf_issue (queues and register files) | 162,338 | 0 | 140,000 | 48.7 |
| dgf_intex | 36,170 | 0 | 40,000 | -217.6 |
| dgf_fpu | 28,368 | 0 | 45,000 | -144.0 |
| dgf_lsu | 107,480 | 4 | 45,000 | -147.7 |
| dgf_intex | 36,892 | 0 | 40,000 | -83.2 |
| dgf_fpu | 28,526 | 0 | 45,000 | -137.8 |
| dgf_lsu | 104,633 | 4 | 45,000 | -282.3 |
| dgf_dcache | 21,497 | 19 | 20,000 | 5.3 |
| dgf_mmu | 24,985 | 12 | 25,000 | 23.9 |
| dgf_l2 | 18,847 | 70 | 15,000 | 19.1 |
| dgf_rob | 32,375 | 12 | 40,000 | 1.6 |

The ten worst failing path groups of the whole core, by the register at the end point (`make synth`, whole core, ideal wires). This run was taken before dgf_fetch was split into its present modules and before training took the array read ahead of P0; those two changes were synthesized with the unit alone only.

| End-point register | Worst slack (ps) | End points |
|---|---:|---:|
| `u_rob.u_array.event_q` | -295.8 | 80 |
| `u_fpu.u_fp1.u_div.sum_q` | -274.8 | 57 |
| `u_issue.g_queue.u_queue.src_q` | -269.6 | 309 |
| `u_decode.u_align.buffer_flags` | -247.1 | 99 |
| `u_rob.u_array.done_first` | -216.3 | 160 |
| `u_fpu.u_fp1.u_div.carry_q` | -196.6 | 57 |
| `u_fpu.u_fma.s3_product_q` | -195.3 | 8 |
| `u_rob.u_array.done_second` | -194.0 | 160 |
| `u_decode.u_align.buffer_present` | -192.7 | 2 |
| `u_lsu.u_lq.bus_error` | -173.4 | 44 |

## Known issues

Each line names a failing target, a missed figure or a feature not yet built, with its reason.

- The IPC over the integer kernels is 1.07 against the target of 1.4 (`make measure`, which also prints each kernel's lost cycles by event). Sort, hash and fsm are held by data-dependent mispredicts, which take about 80% of sort's cycles and 60% of hash's and fsm's; crc32 runs at its loop-carried chain of 8 cycles a byte, and list loses one cycle a node because oldest-first select gives the single load pipe to the node's older value load before its next-pointer load. Full issue queues in crc32 and list are a symptom of these chains, not a cause.
- The breakdown of lost cycles in `make measure` leaves 40% to 70% of each kernel's cycles unaccounted, because no event counts cycles in which decode and dispatch move fewer than four macro-ops without stalling.
- Straight-line code with one load and one store in every eight macro-ops runs at 2.53 macro-ops a cycle, against 3.93 for the same code with each store replaced by an ALU instruction (both run by hand, not in `make measure`). Loads and the store drain share the D-cache's single tag port: over 3,000 cycles of the first program, loads held it in 1,638 cycles and drains in 1,360, and the store queue was full in 2,005. `make measure` therefore runs straight_mix with two loads and one store in sixteen macro-ops. Its 3.96 macro-ops a cycle fall short of four by about 1.5 cycles in each 514-macro-op trip, lost at the loop's closing branch, which ends its decode and rename group and takes the taken-branch bubble.
- The micro-BTB launches a block a cycle in the fetch unit's own testbench, but on the core a loop of one block takes 2.24 cycles a round against one, and matmul's inner loop 3.78 cycles a round against its load-pipe bound of two (`make measure`; `doc/frontend.rst`). Training and lookup share the predictor arrays' one read port, so every round also spends a read on its branch record, and matmul's loop spans two blocks. A loop of two blocks has no program of its own on the core.
- straddle_loop's loop closed by a straddling branch (2.40 cycles a round) is now slower than the same loop inside one block (2.24), against the rule that it be no slower, because the micro-BTB holds no straddling branch (`make measure`).
- The best case from a mispredicted branch's F1 to correct-path F1 is 12 cycles, within the limit of 13, but the average is 14 (`make measure`, mispredict_latency).
- The store drain merges at most two stores into one write, and holds the upper write of a split store until its lower write has landed, because the D-cache's store completion does not say which half landed.
- The split model (`make model`) holds one split buffer and one upper-page register, which stand for the last free one of the four buffers and the two registers, so a younger access never takes one while two are free; its competing loads are always split and never fault, and its progress runs have no store-set predictor.
- Streaming does not reach the bandwidth targets (`make measure`, `make test`): the L2 alone sustains 14.48 bytes a cycle on the AXI read channel at 40 cycles of memory latency, and 15.17 with write-backs mixed in (l2_bandwidth), against the 15.5 its specification commits to (l2_bandwidth_target fails), which by reasoning, not yet by measurement, comes from too few lines in flight from the testbench's requesters and from the five cycles that a fill waits for an answer job when it cannot be answered as its beats arrive; stream_large reads 5.04 bytes a cycle at the core over 640 KiB, against the bound of 8 of one load pipe; copy_large moves 3.01 read and 0.88 write bytes a cycle on AXI, since every store miss fetches its line first.
- The core meets the cell limit with 497,093 cells and 152 macros (`make synth`, whole core), but several units alone are over their shares of the plan (area table above): dgf_issue (the two register files take about 97,000 cells and the eight queues about 51,000), dgf_lsu (flop-based queues, the store-set tables, the DTLB, the split buffers and upper-page registers), dgf_dcache (its dirty bits take about 3,200 cells) and dgf_dispatch.
- Setup timing at the slow corner misses the 2.5 ns clock with ideal wires (`make synth`): the whole core by 295.8 ps, although the synthesis tool's layout estimate meets it with 16 ps to spare. Rename's ready now ends in registers at dgf_fetch's edge, because branch records and block releases are written there a cycle after decode hands them over. The worst groups (timing table above) are in the ROB's event and completion registers, fp1's divider, the issue queues' sources and decode's fetch buffer. In the core, 15 end points of dgf_fetch still fail, by up to 43.8 ps, all on the BTB write data from the training register, although dgf_fetch alone meets the clock with 57.3 ps. Units alone that miss are in the area table: dgf_lsu (the store address adder after its operand bypass), dgf_intex (the shift path), dgf_fpu (fp1's add alignment, whose format and order selects fan out unbuffered). Results of one unit vary by up to about 140 ps between runs after changes elsewhere in it.
- dgf_l2 is at 18,847 cells against its share of 15,000 (`make synth`): the fill buffer's answer registers (three beats for the assembled fill and three for answer jobs, and the assembled fill's last beat), its write stage and the uncached beat's register add about 4,100 cells. rtl/l2/dgf_l2.sv is still past 600 lines of logic and rtl/dcache/dgf_dcache.sv has not been split.
- The IPC over the integer kernels is 1.01 against the target of 1.4 (`make measure`, which also prints each kernel's dispatch slots by class). Sort, hash and fsm are held by data-dependent mispredicts, which take about 80% of sort's cycles and 60% of hash's and fsm's; crc32 runs at its loop-carried chain of 8 cycles a byte, and list loses one cycle a node because oldest-first select gives the single load pipe to the node's older value load before its next-pointer load. Full issue queues in crc32 and list are a symptom of these chains, not a cause.
- `make measure` did not run to completion on this tree, because the simulator ran about ten times slower than usual on the shared machine. Its kernel runs were made one by one instead: all four turns of crc32, sort and matmul, whose slot classes pass the sum check, so the slot table above leaves out five kernels and the IPC figure above predates this tree. The counter stops around the reads also moved the kernels' code, and their windows changed: crc32 1.12 over 16,425 cycles against 1.13 over 16,384, sort 0.64 over 55,649 against 0.65 over 55,573, and matmul 1.58 over 37,244 against 1.51 over 39,077.
- In the cycle after dispatch splits a group, every empty slot takes the class that stopped the group, including slots that the group never had (its own gap class is not kept), so a short group that is also split counts its gap as blocked.
- Straight-line ALU code reaches 2.97 macro-ops a cycle against four (`make measure`, straight_line). Only three pipes (ALU0, ALU1, ALU-BR) execute plain ALU micro-ops, so their queues fill and dispatch takes four, four, three and one in turn.
- The best case from a mispredicted branch's F1 to correct-path F1 is 12 cycles, within the limit of 13, but the average is 14.7 (`make measure`, mispredict_latency). Branches whose operands were ready at dispatch average 14.6, so the wait for operands does not explain the gap.
- The store drain merges at most two stores into one write, and holds the upper write of a split store until its lower write has landed, because the D-cache's store completion does not say which half landed.
- The upper address of a split access is formed in 48 bits and not range-checked, so a split access whose upper page wraps past the canonical range translates the wrapped page instead of faulting. The D bit of a page-crossing store's upper page is set before its lower half is checked, so a store whose lower half faults can leave D set on the upper page.
- The split model (`make model`) has one load and one split store, so two split loads never compete for the four split buffers and two split stores never compete for the two upper-page registers; its progress run has no interrupts and no store-set predictor.
- Streaming does not reach the bandwidth targets (`make measure`, `make test`): the L2 alone sustains 14.37 bytes a cycle on the AXI read channel at 40 cycles of memory latency (l2_bandwidth), against close to 16, because D-cache answers must be four cycles apart and about half of the fill answers miss their cycle and later take a bank cycle from incoming beats; stream_large reads 5.02 bytes a cycle at the core over 640 KiB, against the bound of 8 of one load pipe; copy_large moves 3.03 read and 0.88 write bytes a cycle on AXI, since every store miss fetches its line first.
- The core met the cell limit with 495,649 cells and 152 macros (`make synth`, whole core) before the slot events, which grew dgf_dispatch and dgf_rename alone by about 1,700 cells and have not been through a whole-core run; several units alone are over their shares of the plan (area table above): dgf_issue (the two register files take about 97,000 cells and the eight queues about 51,000), dgf_lsu (flop-based queues, the store-set tables, the DTLB, the split buffers and upper-page registers), dgf_dcache (its dirty bits take about 3,200 cells), dgf_dispatch (12,280 cells, of which the slot-event logic is part) and dgf_rename (28,754 cells, over by 754 since it registers dispatch's classes of each op and the classes of its gaps).
- Setup timing at the slow corner misses the 2.5 ns clock with ideal wires (`make synth`): the whole core by 692.7 ps, although the synthesis tool's layout estimate meets it with 77 ps to spare. The worst groups (timing table above) run from rename's output valid through the branch-record handshake into fetch's P1 lookup, the predictor's table addresses and the global history, because fetch chooses its record-queue read by a valid that includes rename's ready; per-word clock gates on the return stack and the RAM wrappers' flop arrays add to the fetch groups. Paths from rename's output stage through dispatch into the issue queues missed by up to 150 ps (to the issue queues' bank-swap register) before rename registered dispatch's classes of each op, the ranks of its output stage and the valid bits; the whole core has not been synthesized again since, while dgf_dispatch alone went from -7.8 ps to 71.6 ps. Units alone that miss are in the area table: dgf_lsu (the store address adder after its operand bypass), dgf_intex (the shift path), dgf_fpu (fp1's add alignment, whose format and order selects fan out unbuffered). Results of one unit vary by up to about 140 ps between runs after changes elsewhere in it.
- The core meets the cell limit with 495,649 cells and 152 macros (`make synth`, whole core), but several units alone are over their shares of the plan (area table above): dgf_issue (the two register files take about 97,000 cells and the eight queues about 51,000), dgf_lsu (flop-based queues, the store-set tables, the DTLB, the split buffers and upper-page registers), dgf_dcache (its dirty bits take about 3,200 cells) and dgf_dispatch.
- Setup timing at the slow corner misses the 2.5 ns clock with ideal wires (`make synth`): the whole core by 692.7 ps, although the synthesis tool's layout estimate meets it with 77 ps to spare. The worst groups (timing table above) run from rename's output valid through the branch-record handshake into fetch's P1 lookup, the predictor's table addresses and the global history, because fetch chooses its record-queue read by a valid that includes rename's ready; per-word clock gates on the return stack and the RAM wrappers' flop arrays add to the fetch groups. Paths from rename's output stage through dispatch into the issue queues miss by up to 150 ps. Units alone that miss are in the area table: dgf_lsu (the store address adder after its operand bypass); dgf_intex, by 83.2 ps into the ALU write-back registers behind the op decode and the shift amount, which fan out to every bit without buffers, and by less in the integer divider's iteration and the multiplier's first stage, although the synthesis tool's layout estimate meets its clock with 12 ps to spare; dgf_fpu, by 137.8 ps in fma's output stage, fp1's add normalization and the FP divider's iteration, with the estimate meeting by 2 ps. Results of one unit vary by up to about 140 ps between runs after changes elsewhere in it.
- The core meets the cell limit with 495,649 cells and 152 macros (`make synth`, whole core), but several units alone are over their shares of the plan (area table above): dgf_issue (the two register files take about 97,000 cells and the eight queues about 49,000), dgf_decode by 153 cells since its fetch buffer holds a third packet, dgf_lsu (flop-based queues, the store-set tables, the DTLB, the split buffers and upper-page registers), dgf_dcache (its dirty bits take about 3,200 cells) and dgf_dispatch.
- Setup timing at the slow corner misses the 2.5 ns clock with ideal wires (`make synth`): the whole core by 692.7 ps, although the synthesis tool's layout estimate meets it with 77 ps to spare. The worst groups (timing table above) run from rename's output valid through the branch-record handshake into fetch's P1 lookup, the predictor's table addresses and the global history, because fetch chooses its record-queue read by a valid that includes rename's ready; per-word clock gates on the return stack and the RAM wrappers' flop arrays add to the fetch groups. Paths from rename's output stage through dispatch into the issue queues miss by up to 150 ps. Units alone that miss are in the area table: dgf_lsu (the store address adder after its operand bypass), dgf_intex (the shift path), dgf_fpu (fp1's add alignment, whose format and order selects fan out unbuffered). Results of one unit vary by up to about 140 ps between runs after changes elsewhere in it. With the three-packet fetch buffer, dgf_decode alone meets the clock with 67.3 ps to spare, but in the whole core the paths from the fetch buffer's flags through the pick of four back into the flags, the present bits and the head pointer miss by up to 280.5 ps (150 end points), where the front-end chapter gave the worst decode path as -319.9 ps before; the same core netlist under OpenSTA, with ideal clocks and no wire loads, leaves the worst of these paths 351.9 ps to spare. Every failing decode path of the core starts inside decode, at the fetch buffer's live flags or, for the redirect link (-188.8 ps), at the D2 register through decode, fusion and the redirect priority over four slots, so none starts in a neighbouring unit. The difference from the unit alone comes from the wires that synthesis estimates for the whole core's area on the pick's wide nets. Two changes were each tried in one whole-core run and not kept: flags held in their ring places with a one-hot head, which put that head's several hundred readers in front of the pick (worst decode path -566.7 ps), and a mask of covered halfwords carried through the pick with the buffer cleared a cycle after a D2 redirect (-377.5 ps). In the path report of the first change's unit alone, the pick's four serial steps took about 1.9 ns of the 2.5 ns clock.
- The L2's data banks use 2048x39 macros to meet its cell share and the clock at full size; this costs about 37,600 um2 more macro area than 256x128 macros.
- The TLBs hold no ASID: every `sfence.vma` and `satp` write flushes every address space (stated in the memory chapter).
- Decode checks TSR, TW and TVM at commit, not in decode.
- `make pnr` has not been run in full since the ports were timed against the clock tree at each corner. Of the units run again, dgf_rename now meets hold at BC with 17,219 cells of repair, against 35,944 before, and dgf_lsu_storeset still fails with 510 router DRC violations, 494 of them at the pins of the two fakeregfile_128x64 macros in the left column, where the router reaches each M4 pin by a via to M5 in one column over the pins; a 10 um halo did not clear them, nor did moving the side port pins off M4 in a trial run. dgf_fetch, with the same macro and its earlier 2,100 violations, was not run again. The other units of the earlier run kept their hold buffers for the slow corner's port latency at BC (dgf_l2 13,476 cells laid out as 39,570). The st issue queue was laid out only with the earlier port timing (9,881 cells laid out as 14,736, passing), and three pieces are not laid out at all: the operand selection of dgf_issue_read (which holds both register files at full size), the stage logic of the dgf_issue top and the logic of the dgf_lsu top.
- `make equiv` has not proved the routed register files, read ports and st queue of dgf_issue, nor the routed parts of dgf_lsu. The whole core is proved unit by unit, not as one block.
- `make pnr` and `make equiv` were last run in full on the units' RTL before this tree's changes to dgf_lsu, dgf_fetch, dgf_issue, dgf_decode, dgf_rename, dgf_fpu, dgf_intex and dgf_rob, because they ran beside those changes.
- `make gls` compares the netlist with the RTL core at the core's outputs, not with the reference model directly, because the netlist has no retire trace.
- The reference model reads the page tables on every access, so a program that changes a PTE without `sfence.vma` is checkable only where the core must read that PTE again (a store to a page whose D bit is clear); a core that rightly keeps using a stale translation elsewhere would be reported as a mismatch.
- The Spike comparison (`make test`, refcheck) leaves out misaligned accesses, which this Spike build traps and offers no option for (the model's split accesses are checked by splitcheck instead), programs that use the testbench's interrupt and timer devices, and programs that read the programmable counters; those run only on the core against the reference model.
- By the micro-BTB's counter rules, a branch that is taken on every other trip keeps its entry's counter between 1 and 2, or between 0 and 1, by its history. In the first case every trip is overridden, and in the second every taken trip, one bubble each, so the decrement on a direction override helps only patterns with two or more taken trips in a row (core_ubtb_alternating accepts either case).
- Two top-level programs cannot see whether they reached the case they aim at: dr15_fill_writeback sweeps the time at which a dirty line is evicted after its fill, but cannot tell whether a write-back met a fill still in the L2's fill buffer, and alubr_priority sweeps the number of adds waiting in the ALU queues, but cannot tell whether the timed add was taken by ALU-BR.
- The memory model answers an error on every beat of a burst, so no test has a fill with one failed beat among good ones.
- A bus-error record of kind 3 in mbuserr cannot be seen by the testbench's memory model; the monitor accepts the core's record for a line whose fill it answered with an error.
