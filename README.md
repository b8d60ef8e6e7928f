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

- Decoupled front end: a P0 to P2 predictor pipeline writes one 32-byte fetch block a cycle into a 16-entry fetch-target queue. TAGE-class direction predictor (bimodal base and tagged tables), dual-format BTB, indirect-target predictor, 16-entry return stack with repair, branch-free block filter gating the predictor arrays, 32-entry branch record queue trained at commit.
- 32 KiB 4-way VIPT I-cache with a 32-entry ITLB, two miss registers and next-line prefetch. I/O regions are not executable.
- Decode of four macro-ops a cycle from mixed 16- and 32-bit code, including instructions that straddle blocks and pages, with fusion of lui/addi, auipc/jalr, shift/add and compare/branch pairs.
- Rename of four macro-ops a cycle into 144 integer and 96 FP physical registers, with 12 branch checkpoints, zero-idiom elimination and a ready scoreboard.
- Dispatch of up to six micro-ops a cycle with late cracking, steering to eight pipes and load balancing between the twin ALU queues.
- Eight issue queues with oldest-first select, speculative load wakeup with replay, and six shared integer register-file read ports for nine operand slots.
- Three integer ALUs (one with branches), a three-stage multiplier and a radix-16 divider; FP FMA in five cycles, add in three, divide and square root.
- 48-entry load queue and 32-entry store queue with per-byte forwarding, in-order store drain with merging, LR/SC, AMOs, fences, misaligned accesses split across lines and pages, and uncached I/O in program order.
- 32 KiB 8-way write-back D-cache with 10 MSHRs; 512 KiB 8-way L2 with 16 MSHRs and a 128-bit AXI4 master.
- MMU with two page walkers, 16 PMP entries, hardware A/D update and sfence.vma; 160-entry ROB with the CSR file, precise traps, interrupts and performance counters.

The specification is in `doc/`: the ports, AXI4 usage, memory map and ordering rules (`doc/interface.rst`), the CSRs (`doc/csr.rst`), memory ordering and the protocol models (`doc/memory.rst`) and the design review table (`doc/design_review.rst`). Software sees the core through `sw/include/dgf_platform.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the design: `pkg/`, `if/` (interfaces), `common/` (RAM, FIFO, synchronizer and clock-gate wrappers), one folder per unit, `core/`, and one `.f` file list per build |
| `dv/` | reference model (`model/`), top-level testbench (`tb/`), unit testbenches (`unit/`), bound checkers (`checkers/`), test programs (`tests/cases/`), mutant table (`mutants/`), coverage (`coverage/`) and scripts |
| `doc/` | the specification |
| `model/` | Murphi models of the D-cache, L2 and AXI messages and of the LSU pipeline |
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
| Programs run on the core with every retired instruction compared | 71 of 71 pass | all | `make test` |
| IPC over the eight integer kernels, warm caches, from the core's counters | 0.93 | at least 1.4 | `make measure` |
| Dependent load chain (load-to-use) | 4.00 cycles a load | 4 | `make measure` |
| Mispredicted branch's F1 to correct-path F1, best case | 16 cycles | at most 13 | `make measure` |
| Streaming reads at 40 cycles of memory latency, warm pass at the core | 4.28 bytes a cycle (the 256 KiB array is served by the L2) | close to 16 at the AXI port | `make measure` |
| Core cells after synthesis, SRAM macros excluded | 494,718 (136 macros) | under 500,000 | `make synth` |
| Worst setup slack of the core at the slow corner | -788.1 ps with ideal wires; the synthesis tool's layout estimate misses by 242 ps | 0 or more at 2.5 ns | `make synth` |
| Formal proofs | 13 of 13 pass | all | `make formal` |
| Deliberate test bugs (30 one-line faults) | 27 caught, 3 waived | at most two waived | `make mutants` |
| Line and branch coverage of the RTL, and cover points | lines 97.7%, branches 95.4%, 18 of 22 cover points | 90% and every cover point | `make coverage` |

`make pnr`, the equivalence check of routed netlists and the gate-level test are release steps that have not been written or run yet.

## Known issues

Each line names a failing target, a missed figure or a feature not yet built, with its reason.

- The IPC over the integer kernels is 0.93 against the target of 1.4 (`make measure`); sort, hash and fsm are the slowest. Most of their load cancels are loads waiting for every older store address, since the store-set predictor is not built; data-dependent mispredicts and a fetch bubble for branches that straddle two fetch blocks cost the rest.
- Streaming reads reach 4.28 bytes a cycle at the core in stream's warm pass (`make measure`), against close to 16 at the AXI port. The kernel's 256 KiB array fits in the L2, so it does not measure the port; a kernel larger than the L2 is needed. The load pipe is busy in nearly every cycle (each line is loaded, missed and replayed), the D-cache's stride-and-stream prefetcher is not built, and one 8-byte load pipe caps loads at 8 bytes a cycle, so the target cannot be met by loads alone with the planned single load pipe.
- The best case from a mispredicted branch's F1 to correct-path F1 is 16 cycles against the limit of 13 (`make measure`); the stages that add to the plan's twelve have not been traced yet.
- The core as a whole meets the cell limit (494,718 cells, `make synth`), but units are over their shares of the plan (`make synth`, each unit alone): dgf_issue 183,240 against 140,000 (the queues and the registers between select and execute), dgf_lsu 83,140 against 45,000 (flop-based load and store queues and a two-port DTLB), dgf_dispatch 11,623 against 10,000.
- Setup timing at the slow corner misses the 2.5 ns clock (`make synth`): the core's worst slack is -788.1 ps with ideal wires, and the synthesis tool's estimate of the layout misses the clock by 242 ps; the latest path is a step of the integer divider. Units alone, with ideal clocks: dgf_intex -504 ps (ALU input to write-back after the 500 ps input delay), dgf_fpu -188 ps (the divider's residual add), dgf_icache -179 ps (F1 address select into the ITLB), dgf_rob -158 ps (the counter increment), dgf_lsu -114 ps (the address adder), dgf_decode -77 ps, dgf_fetch -19 ps.
- The L2's data banks use 2048x39 macros to meet its cell share and the clock at full size; this costs about 37,600 um2 more macro area than 256x128 macros.
- Three of the 30 deliberate test bugs survive and are waived in `dv/mutants/waivers.txt`, one more than the two allowed (`make mutants`): two look equivalent by reading (12 and 27) but are not proved so by an equivalence checker, and one changes only the predictor's capacity (17).
- Coverage (`make coverage`) meets 90% of lines and branches in total (97.7% and 95.4%), but dgf_mmu's branches reach 80.4% and dgf_rob's 88.6%, and 4 of the 22 cover points are never hit: an AXI write-response stall and an AXI write error (the L2 never stalls B, and no test injects a write error), ten or more reads outstanding on AXI, and the L2 answering both caches in one cycle.
- Not built yet: the store-set dependence predictor (a load waits for every older store address), the D-cache's stride-and-stream prefetcher, the 1,024-entry L2 TLB and the page-walk cache (a second miss to a page being walked does not wait for that walk).
- The FP divider retires four bits a cycle as four radix-2 steps, not two overlapped radix-4 steps; a single-precision divide takes about 11 cycles and a double about 18.
- A misaligned load or store that crosses a doubleword runs at the ROB head in two passes, which is correct but slow. The store drain merges at most two stores into one write.
- Decode accepts LR with a nonzero rs2 field and does not check the reserved fields of fence; the checks of TSR, TW and TVM are done at commit.
- A flush does not repair the speculative global history; the first block fetched after a back-end redirect is predicted without the tagged tables.
- The sfence.vma ASID operand is ignored: every ASID is flushed.
- `make pnr`, the equivalence check of the routed netlists and the gate-level test of the synthesized netlist are not written or run.
- The Spike comparison (`make test`, refcheck) leaves out misaligned accesses, which this Spike build traps, and programs that use the testbench's interrupt and timer devices; those run only on the core against the reference model.
- A bus-error record of kind 3 in mbuserr cannot be seen by the testbench's memory model; the monitor accepts the core's record for a line whose fill it answered with an error.
