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
- 48-entry load queue and 32-entry store queue with per-byte forwarding, a store-set dependence predictor (1,024-entry set table, last-fetched-store table) under which loads pass older stores of unknown address, ordering-violation detection with refetch from the load, in-order store drain with merging, LR/SC, AMOs, fences, misaligned accesses split across lines and pages at the ROB head, and uncached I/O in program order.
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

One program runs on the core with `make tb-sim TB_ELF=build/tests/<name>.elf`; `dv/tb/README.rst` lists the testbench options.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Tests, including every program on the core with each retired instruction compared | 156 of 158 pass, among them 110 of the 111 programs and two runs with a reset under traffic; the two that fail are known failures, listed below | all | `make test` |
| IPC over the eight integer kernels, warm caches, from the core's counters | 1.01 (sort 0.65, hash 0.81, fsm 0.90, strsearch 1.03, crc32 1.13, list 1.31, matmul 1.51, sieve 1.53) | at least 1.4 | `make measure` |
| Dependent load chain (load-to-use) | 4.00 cycles a load | 4 | `make measure` |
| Mispredicted branch's F1 to correct-path F1 | best 12 cycles, average 14 | at most 13 in the best case | `make measure` |
| Straight-line ALU code | 2.97 macro-ops a cycle | 4 | `make measure` |
| Loop whose taken branch straddles two fetch blocks | 2.42 cycles a round, against 2.47 with the branch inside one block | none stated | `make measure` |
| Indirect-target and return-stack hits | 72.2% of jalr targets that are not returns (interp), 96.9% of returns (calls) | none stated | `make measure` |
| L2 TLB over 768 pages under Sv39 (tlb_pages) | 76.1% of L1 TLB misses hit; 13.2 walks a thousand instructions, 767 of 771 started from the page-walk cache | none stated | `make measure` |
| Streaming reads at 40 cycles of memory latency | stream (256 KiB, served by the L2) 5.67 bytes a cycle at the core; stream_large (640 KiB) 5.02 at the core, where one load pipe bounds it at 8; copy_large (640 KiB) 3.24 read and 0.94 write bytes a cycle on AXI; the L2 alone 14.37 read bytes a cycle on AXI, and 15.11 with write-backs mixed in (8.29 read, 6.82 write) | close to 16 bytes a cycle at the AXI port | `make measure`, `make test` (l2_bandwidth) |
| Core cells after synthesis, SRAM macros excluded | 511,679 (152 macros) | under 500,000 | `make synth` |
| Worst setup slack of the core at the slow corner | -1,033.4 ps with ideal wires; the synthesis tool's layout estimate misses by 526 ps | 0 or more at 2.5 ns | `make synth` |
| Formal proofs | 13 of 13 pass | all | `make formal` |
| Deliberate test bugs (30 one-line faults) | 29 of 30 caught, one waived as equivalent (a re-encoded member of the load queue's wait reason, which every use compares by name) | at most two waived | `make mutants` |
| Line and branch coverage of the RTL, and cover points | lines 98.2%, branches 97.3% (every unit at 90% or more, dgf_rob's branches at 91.0%), 24 of 24 cover points, one excluded with its reason (the master holding the AXI write response, which the L2 never does) | 90% and every cover point | `make coverage` |

`make pnr`, the equivalence check of routed netlists and the gate-level test are release steps that have not been written or run yet.

### Area and timing by unit

Each unit synthesized alone at the ASAP7 slow corner (`make synth`), against its share of the plan. A unit alone sees 500 ps of input delay on its ports, or 250 ps on the ports that `syn/constraints.sdc` lists as driven by a register in the neighbouring unit. The DTLB is counted in dgf_lsu and the ITLB in dgf_icache.

| Unit | Cells | Macros | Share | Worst slack (ps) |
|---|---:|---:|---:|---:|
| dgf_fetch | 34,889 | 20 | 30,000 | -39.1 |
| dgf_icache | 12,949 | 6 | 15,000 | 305.5 |
| dgf_decode | 21,509 | 0 | 22,000 | -15.8 |
| dgf_rename | 27,616 | 11 | 28,000 | 198.3 |
| dgf_dispatch | 11,667 | 0 | 10,000 | -7.8 |
| dgf_issue (queues and register files) | 165,664 | 0 | 140,000 | 64.9 |
| dgf_intex | 36,701 | 0 | 40,000 | -123.8 |
| dgf_fpu | 28,654 | 0 | 45,000 | -226.5 |
| dgf_lsu | 101,214 | 4 | 45,000 | -303.9 |
| dgf_dcache | 21,497 | 19 | 20,000 | 5.3 |
| dgf_mmu | 24,493 | 12 | 25,000 | 88.8 |
| dgf_l2 | 14,728 | 68 | 15,000 | 148.2 |
| dgf_rob | 32,226 | 12 | 40,000 | -71.7 |

The ten worst failing path groups of the whole core, by the register at the end point (`make synth`, whole core, ideal wires):

| End-point register | Worst slack (ps) | End points |
|---|---:|---:|
| `u_decode.u_align.buffer` | -1033.4 | 742 |
| `u_decode.u_align.buffer_present` | -925.0 | 2 |
| `u_decode.d2_valid` | -903.7 | 1 |
| `u_decode.d2_release_valid` | -885.1 | 1 |
| `u_decode.d2_slots` | -877.2 | 52 |
| `u_decode.d2_release_has_branch` | -840.3 | 1 |
| `u_decode.d2_release_ftq` | -833.5 | 4 |
| `u_decode.predict.redirect_link` | -786.1 | 47 |
| `u_decode.predict.redirect_pc` | -773.7 | 48 |
| `u_fpu.u_fp1.u_div.sum_q` | -702.2 | 62 |

## Known issues

Each line names a failing target, a missed figure or a feature not yet built, with its reason.

- The IPC over the integer kernels is 1.01 against the target of 1.4 (`make measure`, which also prints each kernel's lost cycles by event). Sort, hash and fsm are held by data-dependent mispredicts, which take about 80% of sort's cycles and 60% of hash's and fsm's; crc32 runs at its loop-carried chain of 8 cycles a byte, and list loses one cycle a node because oldest-first select gives the single load pipe to the node's older value load before its next-pointer load. Full issue queues in crc32 and list are a symptom of these chains, not a cause.
- The breakdown of lost cycles in `make measure` leaves 40% to 70% of each kernel's cycles unaccounted, because no event counts cycles in which decode and dispatch move fewer than four macro-ops without stalling.
- Straight-line ALU code reaches 2.97 macro-ops a cycle against four (`make measure`, straight_line). Only three pipes (ALU0, ALU1, ALU-BR) execute plain ALU micro-ops, so their queues fill and dispatch takes four, four, three and one in turn.
- The best case from a mispredicted branch's F1 to correct-path F1 is 12 cycles, within the limit of 13, but the average is 14 (`make measure`, mispredict_latency).
- Misaligned loads and stores that cross a doubleword still run at the ROB head in two passes; the split in the load and store pipes is not built. Two tests of it fail and are listed in `dv/known_failures.txt`: lsu_split_pipe (split accesses must complete and forward before an older store's late data commits) and core_lsu_split_rate (four split loads behind two divides take 983 cycles in 16 rounds against 792 for aligned ones, above the limit of 9/8). The store drain merges at most two stores into one write.
- Streaming does not reach the bandwidth targets (`make measure`, `make test`): the L2 alone sustains 14.37 bytes a cycle on the AXI read channel at 40 cycles of memory latency (l2_bandwidth), against close to 16, because D-cache answers must be four cycles apart and about half of the fill answers miss their cycle and later take a bank cycle from incoming beats; stream_large reads 5.02 bytes a cycle at the core over 640 KiB, against the bound of 8 of one load pipe; copy_large moves 3.24 read and 0.94 write bytes a cycle on AXI, since every store miss fetches its line first.
- The core is over the cell limit: 511,679 cells and 152 macros (`make synth`, whole core) against 500,000. Units alone over their shares of the plan are in the area table above: dgf_issue (the queues and stages take about 56,000 cells against 40,000, mostly wake compares, entries written twice a cycle and operand selection), dgf_lsu (flop-based queues, the store-set tables and the DTLB), dgf_fetch (the FTQ and branch-record flop tables), dgf_dcache (its dirty bits take about 3,200 cells) and dgf_dispatch.
- Setup timing at the slow corner misses the 2.5 ns clock (`make synth`): the whole core by 1,033.4 ps with ideal wires and by 526 ps by the synthesis tool's layout estimate. The worst path groups are in the timing table above; the decode groups, which end in the fetch buffer, D2 and the redirect registers, miss in the core far more than in dgf_decode alone (-15.8 ps), and the first FPU group is the square-root step of the FP divider. Units alone that miss are in the area table. Results of one unit vary by up to about 140 ps between runs after changes elsewhere in it.
- The L2's data banks use 2048x39 macros to meet its cell share and the clock at full size; this costs about 37,600 um2 more macro area than 256x128 macros.
- The TLBs hold no ASID: every `sfence.vma` and `satp` write flushes every address space (stated in the memory chapter).
- Decode checks TSR, TW and TVM at commit, not in decode.
- `make pnr`, the equivalence check of the routed netlists and the gate-level test of the synthesized netlist are not written or run.
- The Spike comparison (`make test`, refcheck) leaves out misaligned accesses, which this Spike build traps and offers no option for, programs that use the testbench's interrupt and timer devices, and programs that read the programmable counters; those run only on the core against the reference model.
- A bus-error record of kind 3 in mbuserr cannot be seen by the testbench's memory model; the monitor accepts the core's record for a line whose fill it answered with an error.
