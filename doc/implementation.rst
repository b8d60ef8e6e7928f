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
(``PNR_THREADS``), and synthesis and the proof use ``NPROC``. Each unit writes
to ``build/pnr/<unit>/``:

==================  ==========================================================
File                Contents
==================  ==========================================================
``synth/``          synthesized netlist and synthesis reports
``final.v``         routed netlist, without fill and tap cells
``final.sdc``       constraints as the flow wrote them after routing
``final.def``       routed design
``equiv/``          proof of the routed netlist against the RTL
``result.txt``      result line of the unit and its problems
``logs/``           the flow's logs, one a stage
``reports/``        the flow's reports and the sign-off reports below
``results/``        the flow's databases, parasitics and GDS
==================  ==========================================================

The target prints one line a unit and fails unless every unit passes.

Units and sizes
---------------

Every unit of the core is laid out whole, at full size except dgf_l2, which
is laid out with 256 sets (128 KiB). dgf_issue and dgf_lsu are over 40,000
cells, but both route whole at full size, so neither is split. The
dgf_core top holds no logic of its own, only the interfaces between the
units and the AXI port's wires, and dgf_tlb is laid out inside dgf_icache
and dgf_lsu.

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
Macro halo                 2 um (dgf_fetch and dgf_lsu 10 um, with rows kept
                           5 um off), macros placed by the flow's macro placer
Macro pin columns          each macro whose signal pins form one column on M4
                           moved by at most half an M5 pitch after placement,
                           the column midway between two M5 tracks
                           (``layout/macro_pins.tcl``)
Hold repair margin         10 ps before routing, 5 ps on extracted wires
=========================  ===================================================

The RAM macros are the platform's fakeram LEF and Liberty pairs, which have
one timing view that both corners use. dgf_dispatch has 9,605 pins on about
1,200 um\ :sup:`2` of cells, so its die is sized by its pins.

The register-file macros (fakeregfile) have all their signal pins in one
column on M4. In fakeregfile_128x64 the column lies 24 nm from the ends of
the macro's own M4 supply strips, so a via dropped onto a pin puts its M4
enclosure within spacing of a strip. Where the macro placer leaves a column
within about 10 nm of an M5 track, the router enters the pins through such
vias, and the layout ends with hundreds of spacing, short and end-of-line
violations at that macro's pins (dgf_fetch and the store-set predictor of
dgf_lsu both showed this). Moving each macro sideways so that its column
lies midway between two tracks keeps every via off the pins, and the router
enters each pin on M4 from outside the macro. A macro is left in place when
the move would overlap another macro or its pins are not in one column.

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

Checks
------

A unit passes when all of these hold:

* every signal net with two or more pins has wiring in the final design, and
  the router's wiring check finds no open;
* a design rule check of the final wiring by the router finds no violation;
* the worst setup and hold slack at WC and at BC, on extracted parasitics,
  are zero or more;
* the routed netlist is proved equal to the unit's RTL, at the unit's layout
  parameters, by the routed proof of ``make equiv`` (netlist checks in
  ``doc/verification.rst``).

The result line gives these fields. A report that is missing or cannot be
read, and a proof that is missing or ends without an answer, fail the unit.
When the flow stops, the line names the stage it stopped in and no proof is
run.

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
proof                  pass, or fail for a proof that failed or did not run
proof_s                seconds of the proof
runtime_s              synthesis, layout and proof, in seconds
failed_stage           stage the flow stopped in, or none
=====================  ========================================================

Results
-------

The table gives the last plain ``make pnr``, run after ``make synth`` on a
clean checkout of the RTL that ships, on eight cores with four layout
threads and eight proof threads, while synthesized-netlist proofs with four
threads shared the machine for part of the run. Every unit passed, and the
whole run took 46 minutes. Slacks are in picoseconds, and the time covers
synthesis, layout and the proof of the routed netlist. Synthesized cells
exclude macros, and laid-out cells include the hold and repair buffers.

======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  =========  ========  ======
Unit                    Synthesized  Laid out  Macros  Util. %   DRC  Setup WC  Hold BC  Setup BC  Hold WC  Proof (s)  Time (s)  Result
======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  =========  ========  ======
dgf_fetch                    29,522    37,959      20     32.7     0     219.2      8.0     908.9     23.6         23       261    pass
dgf_icache                   12,980    17,958       6     41.6     0     839.1     10.3    1311.3     44.6          5        97    pass
dgf_decode                   23,229    32,599       0     51.3     0     274.0      8.6    1169.2     49.1         14       120    pass
dgf_rename                   28,754    46,432      11     52.8     0     110.0      9.7     825.2     32.4         12       137    pass
dgf_dispatch                 12,280    20,755       0     31.1     0     172.6      7.7     836.2     49.3          4        80    pass
dgf_issue                   159,313   208,968       0     46.9     0     636.1      9.1    1053.6     63.5        309       884    pass
dgf_intex                    36,789    43,754       0     45.5     0     324.1      8.9    1150.4     55.4         23       135    pass
dgf_fpu                      29,695    34,138       0     44.6     0     221.9      9.4    1110.4     61.2         30       133    pass
dgf_lsu                      96,951   118,161       6     45.4     0     238.7      8.5     839.2     22.9         52       342    pass
dgf_dcache                   21,524    34,132      19     43.4     0     479.9      9.2    1316.2     63.2          6       107    pass
dgf_mmu                      24,985    33,772      12     44.4     0     249.8      5.5    1106.4     54.2          8       104    pass
dgf_l2 (256 sets)            17,555    33,221      19     41.2     0     716.2      9.1    1330.8     27.3         13       154    pass
dgf_rob                      31,600    46,707      12     47.5     0     428.6      9.5    1218.2     37.5         22       203    pass
======================  ===========  ========  ======  =======  ====  ========  =======  ========  =======  =========  ========  ======

dgf_issue's synthesis of 159,313 cells holds both register files at full
size (144 integer and 96 FP registers). Its least setup slack at WC is
636.1 ps, so the paths between its queues, read ports and slot logic, which
no earlier layout held, meet the clock with room. dgf_lsu holds the load
and store queues, the store-set predictor, the load pipe, the store-address
stage, the head logic and the DTLB, and its least setup slack at WC is
238.7 ps.

Layout adds the most cells, as a share, to dgf_l2 (89%), dgf_dispatch
(69%), dgf_rename (61%), dgf_dcache (59%) and dgf_rob (48%). Most of them
are hold buffers: the hold repairs of those runs inserted 10,589, 4,815,
12,783, 9,227 and 8,571 buffers, by the flow's own repair messages summed
over its stages. dgf_issue took 23,087 and dgf_lsu 11,439.
