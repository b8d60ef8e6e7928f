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
Core utilization           40% (dgf_dispatch 20%), aspect ratio 1
Placement density          0.60
Pins                       every track of M4 and M6 (left and right) and of M5
                           and M7 (top and bottom)
Macro halo                 2 um, macros placed by the flow's macro placer
Hold repair margin         10 ps before routing, 5 ps on extracted wires
=========================  ===================================================

The RAM macros are the platform's fakeram LEF and Liberty pairs, which have
one timing view that both corners use. dgf_dispatch has 9,605 pins on about
1,200 um\ :sup:`2` of cells, so its die is sized by its pins.

Port timing
-----------

Every input and output port has a maximum and a minimum delay against
``clk_ports``, a virtual copy of ``clk`` with the same period and uncertainty.
In synthesis both clocks are ideal and the virtual clock changes nothing. In
layout the router gives ``clk_ports`` the latency of the clock tree from the
first stage on: launch at a port takes the earliest arrival of the clock at a
register, and capture at a port takes the latest. This stands for a
neighbouring unit whose registers sit behind a tree like this one.

Note that this latency is one value for both corners, and the late value is
taken at the slow corner. At BC the outputs are therefore captured later than
the fast tree reaches the registers (by 160 ps in dgf_icache and 290 ps in
dgf_l2), so output hold at BC is pessimistic and is met by hold buffers. The
cell counts of the results include these buffers.

Reduced sizes
-------------

dgf_l2 is laid out with 256 sets (128 KiB). dgf_issue (165,664 cells) and
dgf_lsu (101,214 cells) are over 40,000 cells and are laid out by their parts:

========================  ===================  ==============================
Part                      Top                  Parameters
========================  ===================  ==============================
dgf_issue_queue_st        dgf_issue_queue      PIPE=5 DEPTH=10 SELECTS=2
dgf_issue_ports           dgf_issue_ports      defaults
dgf_issue_regfile_int     dgf_issue_regfile    REGS=64 (of 144)
dgf_issue_regfile_fp      dgf_issue_regfile    REGS=96 READS=6 WRITES=3
                                               ZERO_REG=0
dgf_lsu_lq                dgf_lsu_lq           none
dgf_lsu_sq                dgf_lsu_sq           none (41,310 cells)
dgf_lsu_storeset          dgf_lsu_storeset     none
dgf_lsu_load              dgf_lsu_load         none
dgf_lsu_dtlb              dgf_tlb              ENTRIES=32 PORTS=2 MISSES=2
========================  ===================  ==============================

The other seven issue queues, the operand selection of ``dgf_issue_read``, the
stage registers of dgf_issue itself and the logic of the dgf_lsu top are not
laid out.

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
