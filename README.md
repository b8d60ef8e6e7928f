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

- Decoupled front end: a P0 to P2 predictor pipeline writes one 32-byte fetch block a cycle into a 16-entry fetch-target queue. TAGE-class direction predictor (bimodal base and tagged tables), dual-format BTB, indirect-target predictor, 16-entry return stack with repair, branch-free block filter gating the predictor arrays, 32-entry branch record queue trained at commit, and speculative global history repaired on every redirect.
- 32 KiB 4-way VIPT I-cache with a 32-entry ITLB, two miss registers and next-line prefetch. I/O regions are not executable.
- Decode of four macro-ops a cycle from mixed 16- and 32-bit code, including instructions that straddle blocks and pages, with fusion of lui/addi, auipc/jalr, shift/add and compare/branch pairs.
- Rename of four macro-ops a cycle into 144 integer and 96 FP physical registers, with 12 branch checkpoints, zero-idiom elimination and a ready scoreboard.
- Dispatch of up to six micro-ops a cycle with late cracking, steering to eight pipes and load balancing between the twin ALU queues.
- Eight issue queues with oldest-first select, speculative load wakeup with replay, and six shared integer register-file read ports for nine operand slots.
- Three integer ALUs (one with branches), a three-stage multiplier and a radix-16 SRT divider (two overlapped radix-4 steps a cycle); FP FMA in five cycles, add in three, radix-16 SRT divide and square root.
- 48-entry load queue and 32-entry store queue with per-byte forwarding, a store-set dependence predictor (1,024-entry set table, last-fetched-store table) under which loads pass older stores of unknown address, ordering-violation detection with refetch from the load, in-order store drain with merging, LR/SC, AMOs, fences, misaligned accesses split across lines and pages at the ROB head, and uncached I/O in program order.
- 32 KiB 8-way write-back D-cache with 10 MSHRs and a stride-and-stream prefetcher that fills the D-cache (near) and the L2 alone (far); 512 KiB 8-way L2 with 16 MSHRs and a 128-bit AXI4 master.
- MMU with a 1,024-entry unified L2 TLB and a superpage array, a page-walk cache, two concurrent page walkers shared by both L1 TLBs (the DTLB holds two misses), 16 PMP entries, hardware A/D update and sfence.vma; 160-entry ROB with the CSR file, precise traps, interrupts and performance counters with 27 events.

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
| Tests, including every program on the core with each retired instruction compared | 132 of 136 pass, among them 87 of the 91 programs and two runs with a reset under traffic; the four that fail are known failures, listed below | all | `make test` |
| IPC over the eight integer kernels, warm caches, from the core's counters | 0.96 (sort 0.62, hash 0.77, fsm 0.87, strsearch 1.01, crc32 1.13, sieve 1.14, list 1.31, matmul 1.49) | at least 1.4 | `make measure` |
| Dependent load chain (load-to-use) | 4.00 cycles a load | 4 | `make measure` |
| Mispredicted branch's F1 to correct-path F1 | best 12 cycles, average 13 | at most 13 in the best case | `make measure` |
| Straight-line ALU code | 2.96 macro-ops a cycle | 4 | `make measure` |
| Indirect-target and return-stack hits | 72.2% of jalr targets that are not returns (interp), 96.5% of returns (calls) | none stated | `make measure` |
| L2 TLB over 768 pages under Sv39 (tlb_pages) | 76.0% of L1 TLB misses hit; 13.2 walks a thousand instructions, 767 of 772 started from the page-walk cache | none stated | `make measure` |
| Streaming reads at 40 cycles of memory latency | stream (256 KiB, served by the L2) 5.67 bytes a cycle at the core; stream_large (640 KiB) 4.81 at the core, where one load pipe bounds it at 8; copy_large (640 KiB) 3.22 read and 0.94 write bytes a cycle on AXI; the L2 alone 11.66 read bytes a cycle on AXI | close to 16 bytes a cycle at the AXI port | `make measure`, `make test` (l2_bandwidth) |
| Core cells after synthesis, SRAM macros excluded | 507,634 (152 macros) | under 500,000 | `make synth` |
| Worst setup slack of the core at the slow corner | -880.8 ps with ideal wires; the synthesis tool's layout estimate misses by 361 ps | 0 or more at 2.5 ns | `make synth` |
| Formal proofs | 13 of 13 pass | all | `make formal` |
| Deliberate test bugs (30 one-line faults) | 30 of 30 caught, none waived | at most two waived | `make mutants` |
| Line and branch coverage of the RTL, and cover points | lines 98.1%, branches 97.1% (every unit at 90% or more), 21 of 23 cover points | 90% and every cover point | `make coverage` |

`make pnr`, the equivalence check of routed netlists and the gate-level test are release steps that have not been written or run yet.

## Known issues

Each line names a failing target, a missed figure or a feature not yet built, with its reason.

- The IPC over the integer kernels is 0.96 against the target of 1.4 (`make measure`, which also prints each kernel's lost cycles by event). Loads now pass older stores of unknown address, but sort, hash and fsm lose most of their cycles to a front end that delivers nothing (data-dependent mispredicts) and list and crc32 to dispatch stalls on full issue queues.
- Straight-line ALU code reaches 2.96 macro-ops a cycle against four (`make measure`, straight_line). Only three pipes (ALU0, ALU1, ALU-BR) execute plain ALU micro-ops, so their queues fill and dispatch takes four, four, three and one in turn.
- Four tests fail and are listed in `dv/known_failures.txt`: core_tlb_thrash livelocks when loads to more pages than the DTLB holds are in flight (the same pages miss again and again, each miss is answered, and nothing retires); core_lsu_set_loop, core_lsu_set_partial and core_lsu_set_squash miss their counter limits with the store-set predictor (violations recur for two stores of one set and after a squash, and store-data waits are undercounted). The three store-set tests retire only right values; core_tlb_thrash hangs.
- After a mispredict kills a store, its set's entry in the last-fetched-store table is cleared, not pointed back at an older store of the set, so a trained load can violate once more (a flush, not a wrong value; stated in the memory chapter).
- A misaligned load or store that crosses a doubleword still runs at the ROB head in two passes; the split in the load and store pipes is not built. The store drain merges at most two stores into one write.
- A taken branch that straddles two fetch blocks costs a fetch bubble.
- Streaming does not reach the bandwidth targets (`make measure`, `make test`): the L2 alone sustains 11.66 bytes a cycle on the AXI read channel at 40 cycles of memory latency (l2_bandwidth), against close to 16, because each line miss takes two two-cycle L2 lookups; stream_large reads 4.81 bytes a cycle at the core over 640 KiB, against the bound of 8 of one load pipe; copy_large moves 3.22 read and 0.94 write bytes a cycle on AXI, since every store miss fetches its line first.
- The core is over the cell limit: 507,634 cells and 152 macros (`make synth`, whole core) against 500,000. Units alone over their shares of the plan (`make synth`): dgf_issue 166,176 against 140,000, dgf_lsu 95,034 against 45,000 (flop-based queues and the store-set tables), dgf_fetch 33,367 against 30,000, dgf_dcache 22,479 against 20,000, dgf_dispatch 11,638 against 10,000.
- Setup timing at the slow corner misses the 2.5 ns clock (`make synth`): the whole core by 880.8 ps with ideal wires and by 361 ps by the synthesis tool's layout estimate, the latest path in the FMA's last stage. Units alone: dgf_intex -258 ps (ALU result and branch resolution from issue's registers), dgf_lsu -256 ps (address adders), dgf_icache -195 ps (ITLB lookup from the FTQ address), dgf_rob -178 ps (oldest-event tree of the ROB array), dgf_fpu -144 ps (FMA first stage and FP1 add after the bypass), dgf_fetch -59 ps and dgf_decode -41 ps; both dividers meet the clock. Results of one unit vary by up to about 140 ps between runs after changes elsewhere in it.
- The L2's data banks use 2048x39 macros to meet its cell share and the clock at full size; this costs about 37,600 um2 more macro area than 256x128 macros.
- The D-cache's page-walk port takes one PTE read while a miss is out, so the two walkers serialize on PTE misses. When both DTLB misses fault, the second overwrites the single fault record and the first access walks again.
- The TLBs hold no ASID: every `sfence.vma` and `satp` write flushes every address space (stated in the memory chapter).
- A replayed load reaches the prefetcher with a pc hash of zero, so misses after a replay train stride entry 0.
- Found by reading and not tested: in dgf_issue_queue, an entry written during a mispredict is killed by the branch mask of the free slot it lands in rather than its own, which is safe only while dispatch writes no micro-op that such a kill should remove; and the package's `sq_older` and `lq_older` give the wrong answer for a full queue (the LSU uses its own compares).
- Two of the 23 cover points are never hit at the top level (`make coverage`): the L2 answering both caches in one cycle, which only the L2's own testbench reaches, and the master holding the AXI write response, since the L2 holds BREADY high outside its reset walk.
- Decode checks TSR, TW and TVM at commit, not in decode.
- `make pnr`, the equivalence check of the routed netlists and the gate-level test of the synthesized netlist are not written or run.
- The Spike comparison (`make test`, refcheck) leaves out misaligned accesses, which this Spike build traps and offers no option for, programs that use the testbench's interrupt and timer devices, and programs that read the programmable counters; those run only on the core against the reference model.
- A bus-error record of kind 3 in mbuserr cannot be seen by the testbench's memory model; the monitor accepts the core's record for a line whose fill it answered with an error.
