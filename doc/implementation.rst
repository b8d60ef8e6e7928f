Implementation
==============

The core is laid out unit by unit for ASAP7. Each unit is synthesized at the
slow corner with the script and constraints of ``make synth`` and then placed,
given a clock tree and routed by OpenROAD-flow-scripts on its own asap7
platform, from the synthesized netlist. The layout settings are in
``layout/``, the unit list in ``layout/units.mk`` and the constraints in
``syn/constraints.sdc``, which synthesis and layout share. The tools that run
each step and their versions are listed in ``tools/README.rst``.

Running the layout
------------------

``make pnr`` lays out every unit of ``layout/units.mk``, one after another,
and ``make pnr PNR_UNITS='dgf_icache dgf_l2'`` lays out a subset. The flow's
folder must be given in ``FLOW_HOME``. A layout run uses four threads
(``PNR_THREADS``) and synthesis ``NPROC``. Each unit writes to
``build/pnr/<unit>/``:

==================  ==========================================================
File                Contents
==================  ==========================================================
``synth/``          synthesized netlist and synthesis reports
``final.v``         routed netlist, without fill and tap cells
``final.sdc``       constraints as the flow wrote them after routing
``final.def``       routed design
``result.txt``      result line of the unit and its problems
``logs/``           the flow's logs, one a stage
``reports/``        the flow's reports and the sign-off reports below
``results/``        the flow's databases, parasitics and GDS
==================  ==========================================================

The target prints one line a unit and fails unless every unit passes.

Floorplan and settings
----------------------

=========================  ===================================================
Setting                    Value
=========================  ===================================================
Clock                      2.5 ns, from ``syn/constraints.sdc``
Corners                    WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C)
Core utilization           40% (dgf_dispatch 20%, dgf_fetch 30%), aspect
                           ratio 1
Placement density          0.60
Pins                       every track of M4 and M6 (left and right) and of M5
                           and M7 (top and bottom)
Macro halo                 2 um (dgf_fetch and dgf_lsu_storeset 10 um, with
                           rows kept 5 um off), macros placed by the flow's
                           macro placer
Macro pin columns          dgf_fetch's macros moved by up to 24 nm after
                           placement, each pin column midway between two M5
                           tracks (``layout/macro_pins.tcl``)
Hold repair margin         10 ps before routing, 5 ps on extracted wires
=========================  ===================================================

The RAM macros are the platform's fakeram LEF and Liberty pairs, which have
one timing view that both corners use. dgf_dispatch has 9,605 pins on about
1,200 um\ :sup:`2` of cells, so its die is sized by its pins.

Port timing
-----------

Every input and output port has a maximum and a minimum delay from
``syn/constraints.sdc``. Synthesis times them against ``clk_ports``, a
virtual copy of ``clk`` with the same period and uncertainty, and both clocks
are ideal there. Once the clock tree is built, ``layout/cts.tcl`` moves every
port delay onto ``clk`` at the clock pin of one of the unit's own flip-flops
(``-reference_pin``), with the same value. RAM macros are not taken as
references. Each corner then counts a port from the arrival of its own tree
at that flip-flop, which stands for a neighbouring unit whose registers sit
behind a tree like this one.

=====================  =====================================================
Delay                  Reference
=====================  =====================================================
Input, maximum         the flip-flop that the tree reaches last
Input, minimum         the flip-flop that the tree reaches first
Output, maximum        the flip-flop that the tree reaches first
Output, minimum        the flip-flop that the tree reaches last
=====================  =====================================================

The flow's own repair after the clock tree is skipped
(``SKIP_CTS_REPAIR_TIMING``) and ``layout/cts.tcl`` runs it after the move,
so that no hold buffer is placed for a latency that one corner lacks. A unit
without flip-flops on ``clk`` keeps its delays on ``clk_ports``.

Reduced sizes
-------------

dgf_l2 is laid out with 256 sets (128 KiB). dgf_issue (165,664 cells) and
dgf_lsu (101,214 cells) are over 40,000 cells and are laid out by their parts,
each named after the module that is its top. ``layout/units.mk`` lists them,
and a part of a module that is split later is added there by its new top.

========================  ===================  ==============================
Part                      Top                  Parameters
========================  ===================  ==============================
dgf_issue_queue_alu0      dgf_issue_queue      PIPE=0 DEPTH=8 SELECTS=1
                                               INT_EX_PORTS=31
dgf_issue_queue_alu1      dgf_issue_queue      PIPE=1, otherwise as alu0
dgf_issue_queue_alubr     dgf_issue_queue      PIPE=2, otherwise as alu0
dgf_issue_queue_muldiv    dgf_issue_queue      PIPE=3, otherwise as alu0
dgf_issue_queue_ld        dgf_issue_queue      PIPE=4, otherwise as alu0
dgf_issue_queue_st        dgf_issue_queue      PIPE=5 DEPTH=10 SELECTS=2
                                               INT_EX_PORTS=31
dgf_issue_queue_fp0       dgf_issue_queue      PIPE=6 DEPTH=8 SELECTS=1
                                               INT_EX_PORTS=0
dgf_issue_queue_fp1       dgf_issue_queue      PIPE=7, otherwise as fp0
dgf_issue_ports           dgf_issue_ports      defaults
dgf_issue_slots           dgf_issue_slots      defaults
dgf_issue_regfile_int     dgf_issue_regfile    REGS=64 (of 144)
dgf_issue_regfile_fp      dgf_issue_regfile    REGS=96 READS=6 WRITES=3
                                               ZERO_REG=0
dgf_lsu_lq                dgf_lsu_lq           none
dgf_lsu_sq                dgf_lsu_sq           none (43,828 cells)
dgf_lsu_storeset          dgf_lsu_storeset     none
dgf_lsu_load              dgf_lsu_load         none
dgf_lsu_dtlb              dgf_tlb              ENTRIES=32 PORTS=2 MISSES=2
========================  ===================  ==============================

The queues take the parameters that dgf_issue gives them. Three pieces are
not laid out, because none has a size parameter and the flow takes a
netlist whole: the operand selection of dgf_issue_read, which holds both
register files at full size (about 100,000 cells), the stage logic of the
dgf_issue top and the logic of the dgf_lsu top.

Checks
------

A unit passes when all of these hold:

* every signal net with two or more pins has wiring in the final design, and
  the router's wiring check finds no open;
* a design rule check of the final wiring by the router finds no violation;
* the worst setup and hold slack at WC and at BC, on extracted parasitics,
  are zero or more.

The result line gives these fields. A report that is missing or cannot be read
fails the unit. When the flow stops, the line names the stage it stopped in.

=====================  ========================================================
Field                  Meaning
=====================  ========================================================
cells                  standard cells without fill and tap cells, hold and
                       repair buffers included
macros                 RAM macros
core_area_um2          core area
utilization_pct        cell and macro area over the core area
unrouted               signal nets without wiring
wiring_faults          opens found by the router's wiring check
drc                    design rule violations of the final wiring
setup_wc_ps            worst setup slack at WC
hold_bc_ps             worst hold slack at BC
setup_bc_ps            worst setup slack at BC
hold_wc_ps             worst hold slack at WC
runtime_s              synthesis and layout, in seconds
failed_stage           stage the flow stopped in, or none
=====================  ========================================================

Results
-------

The first table gives the units of the last full set of runs of ``make
pnr`` that were not laid out again on this tree. That set ran one unit at a
time with four threads on a shared machine. These runs timed the ports
against one latency of the virtual clock for both corners, before the port
delays referred to the tree, and they predate this tree's RTL changes to
several units. Slacks are in picoseconds, and the runtime covers synthesis
and layout. Synthesized cells exclude macros, and laid-out cells include the
hold and repair buffers.

======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  ========  ======
Unit                    Synthesized  Laid out  Macros  Util. %   DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time (s)  Result
======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  ========  ======
dgf_rename                   28,418    64,362      11     68.8     0       3.5   -124.4     656.0     11.6       667    fail
dgf_issue_regfile_int        28,055    41,019       0     51.2     0     190.3     13.3     748.5     11.2       403    pass
dgf_issue_regfile_fp         31,171    42,497       0     48.9     0     203.6     20.8     754.2     42.8       259    pass
dgf_lsu_storeset              7,559    10,297       4     45.1   405     436.1     10.0     935.3     18.4       128    fail
======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  ========  ======

In that set dgf_rename missed hold at BC by 124.4 ps on port paths, where
output hold carried the slow corner's port latency.

The second table gives the units laid out again with the port delays on the
tree. dgf_fetch was laid out with four threads, with a load of 4 or less on
the eight cores, on the RTL in which a write of ``mbuserr`` by a CSR
instruction keeps a bus error that arrives between the instruction's read
and its write, and the ALU-BR pipe takes the CSR write intent from the rs1
field; dgf_fetch is unchanged since. dgf_decode was laid out on the RTL
that ships with three threads while other layouts, proofs and simulations
shared the eight cores. dgf_intex and dgf_fpu were laid out last, on the RTL
that ships, one after the other with four threads each while a test run of
four simulations shared the cores. The routed netlists of all three are
proved. dgf_rob was laid out on the RTL that ships, as the note below
it says. Before
them, dgf_decode and dgf_fpu were laid out one after the other with four
threads each, while the machine's load on its eight cores was between 4 and
50. dgf_decode's RTL has the fetch buffer's instruction start marks, set as
each packet enters, and the fusion fit test of the immediates, and dgf_fpu's
the FP rounding and FP add timing changes. Earlier, dgf_l2, dgf_rename and
dgf_dcache were laid out one after the other with four threads each, on the
RTL in which all three are split into modules and dgf_l2 drives its data
banks from registers, with a load of about 70. The other rows come from
earlier runs of this tree. Of those, dgf_lsu_storeset had one or two threads
on a machine loaded far beyond its cores, and the others had three threads,
with up to five layout and proof runs sharing three cores. The runtimes
therefore say little.

======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  ========  ======
Unit                    Synthesized  Laid out  Macros  Util. %   DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time (s)  Result
======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  ========  ======
dgf_decode                   23,229    32,599       0     51.3     0     274.0      8.6    1169.2     49.1       104    pass
dgf_rename                   28,754    45,592      11     52.3     0     166.1      7.0     846.0     30.8       389    pass
dgf_intex                    36,789    43,754       0     45.5     0     324.1      8.9    1150.4     55.4       353    pass
dgf_fpu                      29,695    34,138       0     44.6     0     221.9      9.4    1110.4     61.2       214    pass
dgf_fetch                    29,522    37,959      20     32.7     0     219.2      8.0     908.9     23.6       145    pass
dgf_lsu_storeset              7,559         -       4        -   510         -        -         -        -         -    fail
dgf_l2                       17,555    34,070      19     41.3     0     698.2     10.2    1329.1     28.6       416    pass
dgf_rob                      31,600    46,828      12     47.9     0     394.0      9.0    1193.4     28.5       167    pass
dgf_dcache                   21,567    33,777      19     43.4     0     514.9      9.3    1295.1     45.1       265    pass
dgf_mmu                      24,985    33,426      12     44.2     0     324.9      8.9    1143.8     49.0       710    pass
dgf_icache                   12,980    17,990       6     41.6     0     876.0      6.1    1305.5     50.5       562    pass
dgf_dispatch                 12,280    20,755       0     31.1     0     172.6      7.7     836.2     49.3       498    pass
======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  ========  ======

The third table gives the parts of dgf_issue and dgf_lsu laid out on this
tree's RTL, in the order they were run. That RTL holds the issue queues'
occupancy counted for each pair of bank writes, their free entries written
in every cycle and their upper half of the age matrix, the read ports'
single age compare of each pair of lanes, the load queue's replay payload in
a register-file macro and the store queue's head ROB id register. Each part
was laid out with four threads by ``make pnr PNR_UNITS=<part> NPROC=4``,
one at a time, while a CI run held the load of the eight cores between 40
and 60, and its routed netlist was then proved by ``make equiv EQ_ROUTED=1
EQ_UNITS=<part>``. The proof column gives that run's time, and a part passes
only when both the layout and the proof pass. The issue queues, dgf_lsu_load, dgf_lsu_lq and dgf_lsu_sq were laid out
again on the RTL that ships, with two or three threads each while other
layouts, proofs and simulations shared the eight cores, so their runtimes
say little. That RTL holds the load queue's withdrawn release entering the
issue queues' occupancy last, the load-cancel check on the checked entry
alone, and the load pipe's own fill compare for a waiting miss.

======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  ========  =========  ======
Part                    Synthesized  Laid out  Macros  Util. %   DRC  Setup WC  Hold BC  Setup BC  Hold WC  Time (s)  Proof (s)  Result
======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  ========  =========  ======
dgf_issue_queue_alu0          7,419    10,113       0     48.7     0     564.8      9.7    1008.0     39.4       190          4    pass
dgf_issue_queue_st            9,241    11,147       0     45.6     0     449.6      9.4     983.8     49.7       195          7    pass
dgf_issue_queue_fp0           6,421     7,912       0     46.2     0     640.7     10.2    1057.7     46.7       166          4    pass
dgf_issue_queue_ld            5,432     7,243       0     48.0     0     659.2      9.2    1060.4     50.5       237          3    pass
dgf_issue_queue_alu1          7,419    10,008       0     48.5     0     665.8      9.6    1064.9     43.1       232          3    pass
dgf_issue_queue_alubr        10,185    15,068       0     50.9     0     224.6      9.3     836.1     58.1       330          6    pass
dgf_issue_queue_muldiv        6,184     7,574       0     45.9     0     591.0      8.3    1035.9     48.4        75          4    pass
dgf_issue_queue_fp1           5,397     6,735       0     46.4     0     573.2      8.4    1020.5     47.7        57          3    pass
dgf_issue_slots                  61       109       0     76.0     0    1226.1     11.1    1343.1     53.0        69          2    pass
dgf_issue_ports                 727       952       0     50.9     0     254.7     10.1     877.7     61.9        68          6    pass
dgf_lsu_dtlb                 12,287    14,094       0     44.4     0     246.3      9.9     867.0     58.6       109         12    pass
dgf_lsu_load                  4,959    10,526       0     68.1     0     131.2      9.5     810.5     54.0       152          8    pass
dgf_lsu_lq                   24,503    29,418       2     45.4     0     200.9      9.8     838.6     41.4       338         32    pass
dgf_lsu_sq                   43,851    54,952       0     46.8     0     131.9      9.7     807.3     72.4       281         66    pass
======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  ========  =========  ======

dgf_issue_ports has no clock, so its proof job names none.

On this RTL the ALU0 and ALU1 queues synthesize to 7,489 cells, against
6,529 before the queue changes, and the ALU-BR queue to 10,474, against
8,516. The ALU-BR queue has the least setup slack of the queues at WC
(207.5 ps, against 464.8 ps before).

Layout adds 16,515 cells to dgf_l2, 16,838 to dgf_rename and 12,210 to
dgf_dcache, of which 11,322, 12,008 and 8,917 are hold buffers. Before its
split dgf_rename was synthesized to 27,567 cells and gained 17,219 in
layout, and 35,944 with the ports on the virtual clock. Its worst setup path at WC (166.1 ps, against
366.8 ps before the split) runs from the ``macro.op`` input to the
``macro.ready`` output.

dgf_decode gains 9,370 cells in layout. Its RTL has the skid place between
D1 and D2, so no path from rename reaches D1 or the fetch buffer.

dgf_intex gains 6,965 cells in layout. Its RTL has the mended digit table
that it shares with the FP divider, and an integer divider whose digits
travel one-hot and enter the quotient a cycle after their choice. Its
synthesis meets the clock by 2.7 ps.

dgf_rob was laid out again on the RTL that ships, in which a CSR write keeps
the bus errors of its window and a counter set or cleared keeps the counts
since its read, and the ROB reads its head slots by bank and keeps its
settled head slots as one flag each, with four threads on a machine shared
with other layout, synthesis and simulation runs. It gains 15,228 cells in
layout; its hold buffers and worst path were not read from that run. Its
synthesis met the clock by 12.9 ps.

dgf_fpu gains 4,443 cells in layout. Its RTL has the FP divider's digits
in one-hot copies, copies of the square-root mode and the mended digit
table. Its synthesis put the worst slack at -94.8 ps, in the FMA's last
stage (``u_fma.s5_q``).

The routed netlists of dgf_decode, dgf_intex, dgf_fpu, dgf_l2, dgf_rename
and dgf_dcache from their last runs are proved equal to their RTL by ``make
equiv EQ_ROUTED=1`` (41 s, 42 s, 41 s, 25 s, 50 s and 15 s with four
threads), and so are those of dgf_rob, dgf_mmu, dgf_icache and dgf_dispatch
from their runs. The routed netlist of dgf_fetch on the RTL that ships is
proved in the same way (15 s with eight threads).

dgf_lsu_storeset still stops in the final report with the 10 um halo. Of its
510 violations, 494 are on M4 and M5 (252 spacing, 150 shorts, 104
end-of-line keep-outs), all at the left edges of the two fakeregfile_128x64
macros that the macro placer put in the left column, where the router reaches
each M4 pin by a via to M5 in one column over the pins, and the M4 wires come
too close to the macro's own supply pins. The two macros further in route
clean. A trial run with the left and right port pins moved off M4 gave 512
violations at the same places, so the cause lies at these macros' pins and
not in the channel's ports.

dgf_fetch has 17 fakeregfile_128x64 and three fakeregfile_32x46 macros. Each
has all its signal pins in one column on M4. In fakeregfile_128x64 the
column lies 24 nm from the ends of the macro's own M4 supply strips, so a
via dropped onto a pin puts its M4 enclosure within spacing of a strip.
After the macro placer has run, ``layout/macro_pins.tcl`` moves each macro
sideways by at most half the M5 pitch, so that its pin column lies midway
between two M5 tracks. No via then lands on a pin, and the router enters
every pin on M4 from outside the macro. dgf_fetch gains 8,437 cells in
layout, of which 3,297 are hold buffers. Its worst setup path at WC (219.2
ps) runs from the training item of the write stage (``u_update.w_item``)
into a BTB macro.
