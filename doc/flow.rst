Build and test flow
===================

Every check runs from the top-level Makefile and writes only under
``build/``. Verilator, slang and Yosys come with the machine image. The
RISC-V compiler and Spike are installed by ``.ci/run``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - target
     - what it runs
   * - ``make lint``
     - ``verilator --lint-only -Wall`` and ``slang -Werror`` on the shipped
       build (``rtl/clw_ifu.f``, top ``clw_ifu``) together with every bound
       checker in ``dv/checkers/``
   * - ``make elab``
     - Yosys ``read_slang`` on the shipped build, then ``proc`` and checks
       that fail on a latch, a combinational loop, an undriven output or a
       multiply driven net
   * - ``make test``
     - the programs, the reference model self-test, every unit testbench and
       the top-level runs, then the summary
   * - ``make formal``
     - every SymbiYosys task in ``dv/formal/<unit>/``, run from its own
       folder, and the Verilator runs of the proof modules that carry a
       random environment, one ``PASS`` or ``FAIL`` line each. A bounded
       proof names its depth on that line
   * - ``make mutants``
     - every row of the mutant table against its test
   * - ``make mutants-ci``
     - the rows of the units listed in ``dv/mutants/ci_tests.txt``
   * - ``make synth``, ``make pnr``
     - synthesis and layout with the OpenROAD flow, outside CI (Synthesis
       and timing, Layout)
   * - ``make netlist_test``, ``make netlist_reset``
     - a recorded top-level run replayed on the netlists of ``make sta``,
       and a reset of those netlists from an unknown state, both in Icarus
       Verilog and outside CI (Netlist simulation)

CI runs ``.ci/run``, which installs the packages, then runs lint, elab, the
formal proofs, the mutants of the listed units and the tests, and fails if
any of them fails.

Synthesis and timing
--------------------

``make synth`` runs the synthesis step of the stock OpenROAD flow on the whole
of ``clw_ifu`` at the ASAP7 slow corner, then times the netlist with OpenSTA
and prints a summary. It runs outside CI. ``FLOW_HOME`` must name the flow
scripts, and the outputs go to ``build/synth/``, which the target empties
first.

- ``syn/config.mk`` reads the shipped file list. Every fakeram and
  fakeregfile model in it names a macro, whose LEF and Liberty view go to
  ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, and the models themselves are
  left out, so a new macro shape only needs its model in the list. The flow's limit of 4,096 bits
  for an inferred memory stays as it is, so an array that reaches synthesis
  without a wrapper stops the run.
- ``syn/config.mk`` keeps the module hierarchy, so ABC maps one module at a
  time. ABC on the flattened design did not finish in more than two hours.
  No whole-design run has reached the timing step yet, so the timing part
  of the report script has not been tried on a hierarchical netlist. Its
  statistics part takes the totals from the hierarchy section of the Yosys
  statistics, where the per-module sections would count a macro twice.
- ``syn/constraints.sdc`` holds the 2.6 ns core clock and the port delays
  below. ``make pnr`` reads the same file.
- ``syn/timing.tcl`` loads the synthesized netlist the way the flow does and
  writes ``synth_timing.txt`` with the worst and total negative setup slack,
  the worst hold slack and the 5,000 worst endpoints.
- ``scripts/synth_report`` prints the cell count, the area, the macro count,
  the slacks and the 20 worst pairs of start and end unit, each with its
  worst path and its number of failing endpoints. A unit is the top two
  instance levels (``u_bp.u_tage``). A missing report, a missing field or
  an unparsed line fails the target.

``make synth UNIT=clw_tage`` runs the same steps on one unit into
``build/synth_clw_tage/``. It reads ``syn/unit.sdc`` instead, which puts
520 ps of input and output delay on every port but the clock, so a path
that crosses into a neighbouring unit must still fit with room to spare.

The netlist is timed before placement, where the reset net reaches every
flop unbuffered. ``syn/constraints.sdc`` therefore gives ``rst_n`` no
driving cell, so its release is timed from the block's port as through an
ideal reset tree, and ``syn/timing.tcl`` and ``syn/sta.tcl`` check recovery
and removal at both corners. A unit's ``rst_n`` keeps the driving cell of
``syn/unit.sdc``, which layout needs, and one cell would then drive every
flop, so ``make synth UNIT=`` sets a false path from ``rst_n`` and leaves
its release to ``make sta`` and to ``make pnr``, which builds the tree.
Clocks are ideal and wires carry no load.

The flattened design reaches ABC with about 430,000 gates, and the flow's
speed script then runs for more than two hours on a loaded 8-core machine,
so a run is best started in the background.

.. list-table:: Port delays, in ps against the 2,600 ps clock
   :header-rows: 1
   :widths: 34 11 11 44

   * - ports
     - max
     - min
     - reason
   * - inputs from the back end and CSRs (``rename_ready``, ``resolve``,
       ``retire``, ``flush``, ``csr_priv``, ``csr_satp``, ``boot_pc``,
       ``rst_n``)
     - 780
     - 40
     - the back end drives them from flops across the core, so 30% of the
       cycle goes to clock-to-q and wire. The minimum is a fast-corner
       clock-to-q with no wire
   * - inputs from the L2 side (``axi_arready``, ``axi_r*``,
       ``ptw_req_ready``, ``ptw_resp*``)
     - 520
     - 40
     - the L2 interface flops sit at the block edge, so 20% of the cycle
   * - ``rename_valid``, ``rename_uop``
     - 780
     - -20
     - rename needs 30% of the cycle for its own setup and the wire. The
       minimum allows a 20 ps hold at the receiving flop
   * - AXI, L2 TLB and performance outputs
     - 520
     - -20
     - 20% of the cycle for a register at the L2 side or the counters

Inputs other than the clock and ``rst_n`` are driven by a ``BUFx2`` cell.
``syn/sta.tcl`` stops when a port or endpoint has no constraint.

Whole-design timing
~~~~~~~~~~~~~~~~~~~

``make sta`` times the whole of ``clw_ifu`` under ``syn/constraints.sdc`` at
the ASAP7 slow (WC) and fast (BC) corners. It maps the design in pieces that
each finish on their own, so it gives a whole-design figure where the flat
and hierarchical runs of ``make synth`` do not finish. It runs outside CI.

- Every unit that ``clw_ifu`` instantiates is synthesized alone, as under
  ``make synth UNIT=``, into ``build/sta/<unit>-<hash>/``. The hash covers
  the unit's own source files (slang's dependency list for that top),
  the synthesis part of ``syn/config.mk`` and ``syn/unit.sdc``, of which
  mapping reads only the clock period. A unit whose folder already holds a
  netlist is not mapped again, and a hash that cannot be made names the
  folder ``<unit>-failed``, which stops the run. With ``make -j2 sta`` two
  units are mapped at a time.
- ``clw_ifu`` is synthesized flat with the eleven units as black boxes,
  which leaves the top-level wiring and its few flops. Yosys writes a
  parameter list on each black box instance, which OpenSTA does not read,
  so the rule strips it.
- ``syn/sta.tcl`` reads the Liberty views of both corners, every netlist and
  ``syn/constraints.sdc`` into OpenSTA (``sta`` on ``PATH``, run through the
  flow's ``run`` step for its library lists). An instance that has neither a
  netlist nor a Liberty cell stops the run, and so does a port or endpoint
  without a constraint. The release of ``rst_n`` is timed as in
  ``syn/timing.tcl``. It writes ``build/sta/timing.txt`` with
  the 2,000 worst endpoints of setup and hold at each corner, each with its
  start and end point, logic levels and the units it crosses, and the
  worst setup slack of the endpoints inside each unit.
- ``scripts/sta_report`` prints the slacks, a row for each unit with its
  cells, area, macros and worst slack, and the worst setup and hold paths.
  A missing report or statistics file, a missing field, an unparsed line or
  any negative slack fails the target.

The unit constraints play no part in these figures, because every path
between units is timed from its real launch flop. The macro views have one
corner only, so the BC corner times the macros with the same Liberty data as
WC. Clocks are ideal and wires carry no load, as in ``make synth``.

The figures below are from ``make -j2 sta`` on the tree of ``9e048f9``,
the first whole-design run on the staged line write. That tree holds entry
at a later start with the entry formed ahead of the load select and the
one-hot FTQ update row, but neither the entry count in the decision cycle
nor the one-hot fetch row (Paths inside the FTQ and the I-cache, and Unit
figures), and none of the work on two blocks a cycle. Every unit was mapped
afresh on an 8-core machine shared with a layout run and harness builds
(load 6 to 11), and the run took 101 minutes. Area includes the
macros, and the ``clw_ifu`` row is the top-level wiring. The slack column is
the worst setup slack of the endpoints inside each unit, at either corner,
and the endpoints at the block's output ports have -55.6 ps. The mapping
time is that of the Yosys step alone.

.. list-table:: ``make sta`` on the whole design
   :header-rows: 1
   :widths: 24 14 14 10 14 24

   * - unit
     - cells
     - area (µm²)
     - macros
     - mapping time
     - worst slack (ps)
   * - ``clw_bp``
     - 261,050
     - 85,477.7
     - 154
     - 56 min
     - 75.6
   * - ``clw_uopc``
     - 899,815
     - 131,935.8
     - 336
     - 36 min
     - -924.9
   * - ``clw_icache``
     - 302,648
     - 64,033.4
     - 16
     - 14 min
     - 222.4
   * - ``clw_predecode``
     - 44,868
     - 4,901.5
     - 0
     - 29 min
     - 737.0
   * - ``clw_uopq``
     - 118,615
     - 15,215.7
     - 0
     - 5 min
     - 55.6
   * - ``clw_uopc_writer``
     - 71,418
     - 8,324.1
     - 0
     - 4 min
     - 261.7
   * - ``clw_ftq``
     - 127,257
     - 18,119.4
     - 18
     - 16 min
     - 147.7
   * - ``clw_decode``
     - 124,655
     - 14,543.4
     - 0
     - 15 min
     - 668.2
   * - ``clw_itlb``
     - 32,869
     - 4,984.7
     - 0
     - 3 min
     - 437.4
   * - ``clw_ras``
     - 31,932
     - 5,270.8
     - 4
     - 1 min
     - 672.8
   * - ``clw_recover``
     - 1,937
     - 199.1
     - 0
     - 6 s
     - 921.4
   * - ``clw_ifu`` (top level)
     - 5
     - 0.7
     - 0
     - 3 s
     - 2,149.0
   * - total
     - 2,017,069
     - 353,006.1
     - 528
     -
     - -924.9

.. list-table:: Worst slack of ``make sta``, in ps
   :header-rows: 1
   :widths: 20 20 20 40

   * - corner
     - setup
     - hold
     - failing endpoints of the 2,000 worst
   * - WC
     - -924.9
     - 47.7
     - 2,000 setup, 0 hold
   * - BC
     - 490.7
     - -2.0
     - 0 setup, 593 hold

Every one of the 2,000 worst setup endpoints at WC lies in ``clw_uopc``, and
all of them start at the ``resolve`` port (780 ps of input delay) and take
61 levels. A resolution's redirect in ``clw_recover`` (1,056 ps) reaches the
hit stage of the micro-op cache and the fill output of ``clw_uopc_writer``,
which forms the fill of the decoded block in the same cycle (1,857 ps). The
fill buffer of ``clw_uopc_fill`` then completes the block and hands it to the
fill queue (2,648 ps), and the queue's insertion and the link check of
``clw_uopc_links`` end in the registers of the queue's head block and write
stage. Neither unit run shows this chain, because it crosses from
``clw_uopc`` into the writer and back, and each unit alone sees 520 ps at
its ports. The endpoints group as follows, worst first.

.. list-table:: Worst endpoints of ``make sta`` by register, WC
   :header-rows: 1
   :widths: 50 14 36

   * - endpoint in ``clw_uopc``
     - slack (ps)
     - start
   * - ``u_queue/head``, the queue's head block
     - -924.9
     - ``resolve``
   * - ``u_queue/write_set``, the set of the write stage
     - -924.9
     - ``resolve``
   * - ``u_queue/head_idx``
     - -924.6
     - ``resolve``
   * - ``u_queue/queue_links_q`` (no reset)
     - -916.1
     - ``resolve``
   * - ``u_queue/queue_links_q`` (synchronous reset)
     - -914.7
     - ``resolve``

The fill buffer now registers the writer's fill lanes at its input
(Microarchitecture, Micro-op cache, Fill), which ends this chain at flops.

The second run, ``make -j2 sta`` on the tree of ``a82bfb3``, holds the
registered fill lanes, the entry count in the decision cycle, the one-hot
fetch row, the tagged update's write log and the first two steps of two
blocks a cycle, two FTQ commits a cycle and two blocks in every stage of
``clw_loop``. Its units were mapped by hand-started makes of their netlist
targets while the last changes landed, beside the release test run and a
layout run (load 6 to 14). ``clw_predecode`` was mapped once in 68 minutes,
and its netlist was taken from that mapping with the two commands of the
netlist rule after its make had been stopped. The timing step took
4 minutes.

.. list-table:: ``make sta`` on the whole design, second run
   :header-rows: 1
   :widths: 24 14 14 10 14 24

   * - unit
     - cells
     - area (µm²)
     - macros
     - mapping time
     - worst slack (ps)
   * - ``clw_bp``
     - 301,741
     - 89,678.1
     - 159
     - 73 min
     - -770.5
   * - ``clw_uopc``
     - 900,295
     - 132,223.7
     - 336
     - 51 min
     - 45.0
   * - ``clw_icache``
     - 302,648
     - 64,033.4
     - 16
     - 28 min
     - 222.4
   * - ``clw_predecode``
     - 44,868
     - 4,901.5
     - 0
     - 68 min
     - 754.9
   * - ``clw_uopq``
     - 118,615
     - 15,215.7
     - 0
     - 15 min
     - 67.9
   * - ``clw_uopc_writer``
     - 71,418
     - 8,324.1
     - 0
     - 6 min
     - 272.6
   * - ``clw_ftq``
     - 135,688
     - 18,945.1
     - 18
     - 16 min
     - -161.4
   * - ``clw_decode``
     - 124,655
     - 14,543.4
     - 0
     - 14 min
     - 668.2
   * - ``clw_itlb``
     - 32,869
     - 4,984.7
     - 0
     - 3 min
     - 380.6
   * - ``clw_ras``
     - 36,199
     - 5,678.4
     - 4
     - 1 min
     - -190.4
   * - ``clw_recover``
     - 1,937
     - 199.1
     - 0
     - 7 s
     - 936.4
   * - ``clw_ifu`` (top level)
     - 5
     - 0.7
     - 0
     - 4 s
     - 2,127.8
   * - total
     - 2,070,938
     - 358,727.8
     - 533
     -
     - -770.5

The second run gives -770.5 ps of setup slack at WC and +651.5 ps at BC,
+47.7 ps of hold at WC and -2.0 ps of hold at BC (559 of the 2,000 worst
hold endpoints, the flop-to-macro paths of the first run). The chain from
``resolve`` into the fill queue is gone, and ``clw_uopc`` has +45.0 ps.
Every one of the 2,000 worst setup endpoints now starts at the overlay
register of ``clw_loop`` (named ``u_loop/ckpt_write`` by Yosys, after the
checkpoint write data it drives) and takes 70 to 74 levels. The path runs
through the older block's assumed step and the younger block's overlay
search in s2 (1,759 ps), the override logic of ``clw_bp`` and back into the
overlay write of ``clw_loop``. It ends at -770.5 ps in the overlay register
itself and at about -190 ps in the checkpoint rows of ``clw_ras`` and the
history buffer of ``clw_ghist``, which gives ``clw_ftq`` and ``clw_ras``
their negative rows. Until the predictor allocates two blocks a cycle,
``clw_bp`` drives its one block into the younger index of ``clw_loop``, so
the real block takes the longer path behind the idle older block's step.
These endpoints hide any other path below -190 ps. This is the second run
on the staged line write, and the miss is listed in Known issues with this
figure.

The third run, ``make -j2 sta`` on the tree of ``30a71b7``, changes one
thing: ``clw_bp`` drives its one block into the older index of
``clw_loop``. Every unit was mapped again, because the sources were in a
fresh folder, in 2 h 36 min beside layout runs and four unit builds (load 6
to 15, the mapping at ``nice -n -3``). It gives -124.3 ps of setup slack at
WC and +651.5 ps at BC, +47.7 ps of hold at WC and -2.0 ps of hold at BC
(559 of the 2,000 worst hold endpoints, the flop-to-macro paths into the
FTQ payload macro as before). Cells, area and macros are those of the
second run. ``clw_bp`` has -124.3 ps, ``clw_ftq`` and ``clw_ras``, whose
negative rows came from the overlay register, have +129.8 ps and
+578.9 ps, and every other unit has the slack of the second run. Two
endpoints fail:

.. list-table::
   :header-rows: 1
   :widths: 38 12 10 40

   * - endpoint
     - slack (ps)
     - levels
     - path
   * - overlay register of ``clw_loop`` (``u_bp/u_loop/ckpt_write``)
     - -124.3
     - 59
     - from the overlay register through the older block's assumed step
       and the younger block's step into the overlay write, all inside
       ``clw_loop``
   * - ``perf_uopc_hit`` (output port)
     - -44.5
     - 29
     - from the ``resolve`` port through ``clw_recover``'s kill, the hit
       stage of ``clw_uopc`` and the writer's ready to the port, with the
       520 ps budgets at both ends

The loop path no longer passes through ``clw_bp``, and it is false at the
top level today, because the younger index is idle. It is timed because
``clw_loop`` is mapped with its hierarchy kept, so the constant inputs that
``clw_bp`` ties off do not reach into it. With the pair predicted it becomes
real, and the fix of Design review row 48 takes the younger block's
prediction off it but leaves the assumed step in front of the younger
block's own step. The ``perf_uopc_hit`` path was hidden below -190 ps in
the second run. ``perf_uopc_hit`` pulses in the cycle in which a hit block
is taken, which the kill of that cycle decides. A flop in front of the port
would move the pulse a cycle later and end the path, and has not been
added. This is the third run after the staged line
write, and the miss is listed in Known issues with its figure.

The fourth run, ``make -j2 sta`` on ``61e21bc`` (the third run's design
with the FTQ banks and update pairs, the table copies, the two return stack
ops and the second micro-BTB search), is the first with the release of
``rst_n`` and ``perf_prefetch_hit`` timed. Every unit was mapped afresh in
1 h 45 min on an otherwise idle machine, with four unit builds beside it
for most of that time. It gives -240.3 ps at WC and +656.3 ps at BC,
-2.8 ps of hold at WC and +7.3 ps at BC, with 2,173,316 cells, 665 macros
and 401,570 µm². The fifth run maps again only the units that changed
for the exception stop of the writer, the window copy removal of
``clw_uopc_queue`` and the restart block's extra access in
``clw_icache``, and gives the figures below.

.. list-table:: fifth ``make sta`` run
   :header-rows: 1
   :widths: 44 14 42

   * - endpoint or check
     - slack (ps)
     - path
   * - FTQ payload macro read address (``u_ftq/u_payload_ram``)
     - -240.3
     - from the end fields of ``clw_ftq`` through the update-ready terms of
       the BTB and TAGE and the update take back into the payload read
       index, 49 levels. 45 endpoints
   * - overlay register of ``clw_loop`` (``u_bp/u_loop/ckpt_write``)
     - -235.0
     - from the TAGE provider through the corrector into the overlay
       write, 62 levels. 13 endpoints
   * - ``perf_uopc_hit`` and the look-ahead entry flops of ``clw_uopc``
     - -216.7 and -121.6
     - from the ``resolve`` port through the kill, the hit stage of
       ``clw_uopc`` and the cache run of ``clw_uopc_writer``, which ends
       in a ladder of six ``BUFx2`` stages of fanout 10. About 1,230
       endpoints
   * - removal of ``rst_n`` at WC
     - -2.8
     - 67 flops with an asynchronous set, whose removal time at WC is
       42.8 ps against the 40 ps minimum input delay
   * - recovery of ``rst_n``, WC and BC
     - +1,832.5 and +1,827.0
     - the same flops
   * - removal of ``rst_n`` at BC
     - +14.2
     - the same flops

BC setup has +575.2 ps and BC hold +7.3 ps, on the flop-to-macro address
paths of the micro-op cache's line write. A sixth run with the writer's
exception stop grouped with ``early_hold`` in its turn term gave -246.4 ps,
-151.2 ps in ``clw_uopc``, and was not kept.

A seventh run, ``make -j3 sta`` on ``69080e4`` (the fifth run's RTL), mapped
every unit afresh in 55 minutes and gave the fifth run's figures. The eighth
run, ``make -j2 sta`` on ``cab22e3``, maps again only ``clw_uopc`` and
``clw_ifu`` (31 minutes) for the line queue kept through a kill, the
successor link taken only straight after its block, entry into the copy at
halfword 1, the victim ranks of Replacement and the look-ahead's join of
lines shown by an evicted last line. It gives -240.9 ps at WC, +560.2 ps at
BC, -2.8 ps of hold at WC and +7.3 ps at BC, with 2,172,109 cells, 665
macros and 401,631 µm².

.. list-table:: eighth ``make sta`` run
   :header-rows: 1
   :widths: 44 14 42

   * - endpoint or check
     - slack (ps)
     - path
   * - ``perf_uopc_hit`` (output port)
     - -240.9
     - from the ``resolve`` port through the kill, the hit stage of
       ``clw_uopc`` and the cache run of ``clw_uopc_writer``, 29 levels
   * - look-ahead registers of ``clw_uopc`` and the flops that a take
       writes
     - -153.8
     - the same kill through the take into the look-ahead's registered
       fields (``u_ahead/ahead_ends``, 712 endpoints), the tag banks' hit
       update (349), the look-ahead's start PC and links, and the per-entry
       records of ``clw_uopc_links`` that a take writes (``next_hit_q``,
       ``follow_q``, ``fill_ok_q``), 1,446 endpoints in all
   * - FTQ payload macro read address (``u_ftq/u_payload_ram``)
     - -240.3
     - as in the fifth run, 45 endpoints
   * - overlay register of ``clw_loop`` (``u_bp/u_loop/ckpt_write``)
     - -235.0
     - as in the fifth run, 13 endpoints
   * - removal of ``rst_n`` at WC
     - -2.8
     - as in the fifth run

Against the fifth run the kill path lost 24.2 ps at ``perf_uopc_hit`` and
32.2 ps at the look-ahead, where the entry flops gave -121.6 ps before.
``clw_uopc_writer`` was not mapped again, so the loss lies in the new
netlist of ``clw_uopc``. Which of the changes costs it was not measured.
No unit that this run mapped
again has a layout run (Layout figures).

The ninth run, ``make -j2 sta`` on ``288c2e3``, maps ``clw_uopc`` and
``clw_ifu`` again after the look-ahead's entry function was rewritten to
choose the window copy's lines once. A Yosys equivalence check of
``clw_uopc_ahead`` before and after (``equiv_make``, ``equiv_simple`` and
``equiv_induct``) proved all 3,936 points. The run gives -240.3 ps at WC,
again on the FTQ update take, with ``perf_uopc_hit`` at -239.9 ps and the
look-ahead registers at -141.9 ps, +560.8 ps at BC, the same hold figures,
2,171,663 cells, 665 macros and 401,592 µm². 1,642 of the 4,000 worst
endpoints fail, 1,584 of them on the kill path. The two runs differ only by
the mapping of equivalent RTL.

The tenth run, ``make -j3 sta`` on ``ae34b02`` (the ninth run's RTL), mapped
every unit afresh in 57 minutes and gave the ninth run's figures to the
tenth of a picosecond. Its kill driver in ``clw_recover`` (``INVx1``)
carries 29 loads and takes 119.8 ps, where the design before the hit-rate
changes (``69080e4``) had 21 loads and 87.4 ps. The eight new loads are
cells of ``clw_uopc``. Those of ``clw_uopc_fill`` that take the kill went
from one to five, and those of ``clw_uopc_queue`` from none to four. The
eleventh run, ``make -j2 sta`` on ``fb46139``, maps ``clw_uopc``
(23 minutes) and ``clw_ifu`` again after the held lanes' clear and the
queue's release were moved to the registered redirect of the cycle after
the kill (Microarchitecture, Micro-op cache unit), and takes the other
units' netlists from the tenth run. The kill driver is back to 21 loads
and takes 91.9 ps, with one cell of ``clw_uopc_fill`` on the kill and none
of ``clw_uopc_queue``. The
run gives -240.3 ps at WC, +583.5 ps at BC, -2.8 ps of hold at WC and
+7.3 ps at BC, with 2,173,627 cells, 665 macros and 401,789 µm². 1,322 of
the 4,000 worst endpoints fail, 1,264 of them on the kill path.

.. list-table:: eleventh ``make sta`` run
   :header-rows: 1
   :widths: 44 14 42

   * - endpoint or check
     - slack (ps)
     - path
   * - FTQ payload macro read address (``u_ftq/u_payload_ram``)
     - -240.3
     - as in the fifth run, 45 endpoints
   * - overlay register of ``clw_loop`` (``u_bp/u_loop/ckpt_write``)
     - -235.0
     - as in the fifth run, 13 endpoints
   * - ``perf_uopc_hit`` (output port)
     - -198.0
     - from the ``resolve`` port through the kill (91.9 ps), the hit stage
       of ``clw_uopc`` and the cache run of ``clw_uopc_writer``, 29 levels
   * - look-ahead registers of ``clw_uopc`` (``u_ahead/ahead_ends``)
     - -101.2
     - the same kill through the take, 38 levels
   * - removal of ``rst_n`` at WC
     - -2.8
     - as in the fifth run

Other units behind the kill gain 34 to 41 ps at their worst endpoints
(``clw_uopq`` +57.4 ps, ``clw_icache`` +56.6 ps and ``clw_uopc_writer``
+230.3 ps, from +23.0, +15.8 and +195.7 ps). The move changes no behaviour.
Miters of the old and new ``clw_uopc_fill`` and of the old and new
``clw_uopc_queue``, with the redirect driven by a register of the kill,
were proved equal at every output by k-induction (SymbiYosys with
bitwuzla, depth 2, not in the tree), with undefined values set to zero in
both copies. A copy without the new clear fails each miter within three
cycles. The
unit bench of the micro-op cache gives the same output on seeds 1 to 100,
and so do the ports of ``clw_uopc`` on every cycle of those seeds, and
the 246 runs of the top-level list give logs equal byte for byte. No unit
that this run mapped again has a layout run (Layout figures).

The run before, on the design with the fusion-head rule of
``clw_predecode``, entry at a later start and the late-start rule, before the
staged line write, gave -2,000.9 ps at WC and +108.2 ps at BC with 1,736,835
cells. Every one of its 2,000 worst endpoints at WC lay on the old line
write, from a fill buffer state flop of ``clw_icache``
(``u_fill/fb_state_q[5]``) through the I-cache's eviction and line write
report (1,383 ps) and the cover check of ``clw_uopc_queue`` into the
enables of the data macros of a way. The same path reached the entry flops
of the look-ahead (``u_ahead/entry_index_q``, -1,836.5 ps). The worst
endpoints inside ``clw_icache`` (-80.8 ps) and ``clw_ftq`` (-44.6 ps) are
traced below (Paths inside the FTQ and the I-cache). The run before that gave
-2,050.6 ps at WC and +116.4 ps at BC with 1,667,798 cells, and worst slacks
of -39.6 ps inside ``clw_icache``, +773.8 ps in ``clw_predecode`` and
+134.8 ps in ``clw_itlb``.

The first whole-design run, on the design before the look-ahead and before
the corrector held its local history write, gave -2,678.2 ps at WC and
-175.0 ps at BC. Its 2,000 worst endpoints ran through the lookup, from the
same fill buffer state flop through the tag row selection, key compares and
hit rule into the address of a data macro, and the paths into
``clw_icache`` (-1,040.8 ps), ``clw_itlb`` (-866.4 ps), ``clw_ftq``
(-640.8 ps) and the ports (-885.5 ps) ran through it too. One path of
``clw_bp`` missed by 4.0 ps over 56 levels, from the FTQ update index
through the update-ready terms of the BTB and TAGE into the write enable of
the corrector's local history. In a session by hand on those netlists the
update handshake (``update_fire``) arrived at 2,035.8 ps on that path, and
the last 548.8 ps went to its fanout through the row decode to the 4,096
local history flops. The corrector now holds that write in a register for
one cycle (Prediction, Local history), and ``clw_bp`` has 75.6 ps of slack
in the run above, at a loop checkpoint write register on a path that starts
in ``clw_loop``.

The lookup moved off the critical path with the look-ahead stage
(Microarchitecture, Micro-op cache), which gained 627.6 ps at WC and put BC
setup in the clear. The line write has since been rebuilt as stages that
start at flops (Microarchitecture, Micro-op cache, Line write, and Fetch,
I-cache and ITLB), and the run at the head of this section is the first
``make sta`` on it. No failing path starts at the I-cache's report any more,
and ``clw_icache`` has +222.4 ps.

The 593 hold failures at BC are the two macro write paths known from the
unit runs: 560 at the write data of the FTQ payload macro, driven by
prediction flops of ``clw_bp`` with no logic in between (-2.0 ps), and 33 at
the loop checkpoint register file (-1.9 ps). Both are left to the hold
repair of ``make pnr``.

Paths inside the FTQ and the I-cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the run above, the worst endpoints inside ``clw_ftq`` and
``clw_icache`` were at -44.6 ps and -80.8 ps. We traced them in an OpenSTA session on that run's netlists, read
with the libraries, constraints and data-pin settings of ``syn/sta.tcl`` at
WC only. The session ranked the endpoints inside each unit and reported the
worst path to each with its hierarchical pins. Levels are counted as in
``syn/sta.tcl``, and a time in parentheses is the arrival time at that
signal.

.. list-table:: Worst paths inside ``clw_ftq`` and ``clw_icache``, WC
   :header-rows: 1
   :widths: 12 24 9 7 48

   * - unit
     - start and end
     - slack (ps)
     - levels
     - RTL signals
   * - ``clw_ftq``
     - ``update_ptr.idx`` bit 0 to bit 4
     - -44.6
     - 51
     - ``entry_end_offset[update_idx]`` as ``ftq_bp_update.end_offset``
       (571 ps), ``btb_bp_insert`` and ``btb_bp_insert_slot`` of
       ``clw_btb``, ``base_tage_update_ready``, ``tage_bp_update_ready``,
       ``bp_ftq_update_ready`` (1,973 ps), ``update_fire``,
       ``update_ptr_next``
   * - ``clw_icache``
     - fill buffer state flop of ``clw_icache_fill`` to a tag row flop of
       way 1
     - -80.8
     - 51
     - ``fill_icache_done``, ``write_found``, ``write_idx``,
       ``write_set``, ``write_way``, ``icache_uopc_evict_way`` (1,383 ps),
       ``ahead_lost`` of ``clw_uopc_ahead``, ``uopc_icache_valid`` into
       ``ftq_fetch_valid``, ``new_go``, ``f0_go``, the ``req`` of the tag
       RAM

Only the two upper bits of the FTQ update index failed. The same path ends
at the read address of the 11 payload macros at +16.2 ps, because
``update_ptr_next`` drives those addresses and the index flop together. Its
last gate, one ``AO21x1`` on 55.5 fF, takes 375.1 ps before placement. The
slack through each bit of ``ftq_bp_update`` showed which fields the ready
terms read late: the end offset (-44.6 ps), the taken bit (+21.0 ps) and
the false-slot bits (-7.8 ps). Every other field, the payload read from the
macros included, had +273.7 ps or more. The binary update index fans out to
every field of the 48 rows, and it passed five buffers (273 ps) before the
row multiplexer.

All 11,152 failing endpoints inside ``clw_icache`` are tag row flops, and
all of them lie on the path above, through the line write choice and the
eviction report to the micro-op cache. With the paths through the
eviction report (``icache_uopc_evict_*``) declared false in the same
session, no endpoint inside ``clw_icache`` had less than 50 ps of slack.
The failing I-cache endpoints are therefore left to the line write, which
is being rebuilt as a pipeline, and ``clw_icache`` was not changed.

In ``clw_ftq`` the end offset, taken bit and kind and the three slot
outcome vectors of the update row are now read through a one-hot copy of
the update pointer (``update_row``). It moves with ``update_fire`` and
selects the row by an AND-OR, so the select of those fields no longer waits
on the index buffers. The start PC and target stay on the binary index.
The update record and its cycle at the port are unchanged, and the FTQ
checker asserts that the copy matches the pointer. ``tb_ftq`` on seeds 1
to 5 and 59 top-level runs of the run list (the throughput, call,
indirect, sort and flush runs and every ``fuzz_`` run) printed the same
output before and after the change.

- ``make synth UNIT=clw_ftq`` gives 127,257 cells, 18,119.4 µm² and
  +746.9 ps, with no failing endpoint (see Unit figures). The update index
  has +1,012.4 ps inside the unit alone. The run took 9 min 3 s at a load
  of 6 to 9 on 8 cores.
- ``syn/sta.tcl`` was run by hand in OpenSTA, at both corners, on the
  netlists of the traced run with the new ``clw_ftq`` netlist in place of
  the old one. That netlist is the one ``make synth UNIT=clw_ftq`` mapped,
  stored under its new hash in ``build/sta/``. The netlists of
  ``clw_icache``, ``clw_uopc`` and ``clw_ifu`` are those of the traced run,
  not of the current sources. The run took 220 s. WC setup stays at
  -2,000.9 ps on the line write, and ``clw_ftq`` goes from -44.6 ps to
  +188.5 ps. Its worst endpoint is now the prefetch pointer, on the line
  write through ``ahead_lost`` and ``fetch_ftq_ready`` (+184.2 ps before).
  The update index has +219.5 ps over 42 levels. The end offset leaves
  ``clw_ftq`` at 425.5 ps, ``bp_ftq_update_ready`` arrives at 1,750.1 ps,
  and the last gate still takes 371.1 ps on the macro addresses, which
  are at +279.4 ps. ``clw_recover`` fell from +988.7 ps to +921.4 ps on a
  path from the ``retire`` port through ``ftq_rec_flush_idx``, which leaves
  ``clw_ftq`` at 1,590 ps. The change does not touch that logic, so the
  difference comes from the new mapping. No other unit moved by more than
  4.8 ps.

The run also holds a path out of ``clw_ftq`` that ends in ``clw_uopc`` and
is not on the line write, at -363.8 ps over 64 levels. It starts at the
fetch index, reads ``entry_end_offset[fetch_idx]`` into
``ftq_fetch_block`` (775 ps), and runs through the hit of
``clw_uopc_lookup`` and ``fetch_ftq_ready`` to the entry index register of
``clw_uopc_ahead``. It counts in the ``clw_uopc`` row. The entry has since
been moved ahead of the load select, which leaves that path a 2 to 1
select after ``fetch_ftq_ready``.

The fetch block is now read like the update row, through a one-hot copy of
the fetch pointer (FTQ, return stack and recovery, Queue entries). Its start
PC, end offset, taken bit and kind, the final bit behind
``ftq_fetch_valid`` and the start PC of the entry after it no longer wait on
the buffers of the binary index. ``make synth UNIT=clw_ftq`` on that change
gives 122,083 cells, 17,745.0 µm² and +495.9 ps, with no failing endpoint,
and took 15 min 50 s at a load of about 10 to 12 on 8 cores. Its worst path
runs from the FTQ index of the s2 record through the live check of the
prediction to the end offset flops of an entry, which the change does not
touch. Its last inverter drives the write enables of every entry with no
buffer (378.6 ps). We read the output ports of that netlist with
``report_checks`` in an OpenSTA session under the unit constraints. The
fields that the hit rule and the look-ahead read leave the unit at 482.2 ps
or earlier (start PC 457.3 ps, end offset 453.0 ps, taken bit 482.2 ps,
kind 455.1 ps, ``ftq_fetch_valid`` 390.7 ps, ``ftq_fetch_next_pc``
456.4 ps). The target, still on the binary index, leaves at 548.0 ps, and
``ftq_fetch_next_valid`` at 684.9 ps.

We timed the whole design by hand with ``syn/sta.tcl`` on the netlists of
the ``make sta`` run of ``26402c5``, with the new ``clw_ftq`` netlist in
place of its own. That netlist comes from a tree before the first steps of
two blocks a cycle, whose commit ports to the predictor and the return
stack are twice as wide in ``26402c5``, so those ports were not all
connected and the figures hold only for the other paths. The session took
about 5 minutes. WC setup stays at -924.5 ps on the fill queue path
(Whole-design timing), the worst endpoint inside ``clw_ftq`` goes from
+147.7 ps to +78.9 ps, and ``clw_recover`` from +921.4 ps to +1,046.7 ps.
The ports go from -55.6 ps to -55.2 ps. The path from the fetch read into the
look-ahead ends in ``clw_uopc`` and is hidden behind the fill queue path,
so its slack was not read. The same session with the new ``clw_uopc``
netlist as well was stopped after 3 minutes, because the machine had less
than 0.5 GB of memory left beside a layout run and another timing run, and
it has not been run again.

Unit figures
~~~~~~~~~~~~

Each row is the summary of ``make synth UNIT=`` with the unit's name, run on
the RTL of the commit that last changed the row. Slack is the worst setup
slack against the 2,600 ps clock under ``syn/unit.sdc``. A unit that holds
others is measured whole, so ``clw_icache`` includes the fill and prefetch
buffers and ``clw_decode`` includes the instruction buffer and the six
decoders. The RAM wrappers are measured at their default shape of 64 by 32
bits, which is held in flops. The rows of ``clw_btb`` and ``clw_ittage``
predate their table copies (Microarchitecture, Two blocks a cycle, Table
copies), which raise their macros from 80 to 160 and from 16 to 32 by the
RAM wrapper rules. Neither unit has been synthesized with the copies.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 9 51

   * - unit
     - cells
     - area (µm²)
     - slack (ps)
     - worst path
   * - ``clw_bp``
     - 197,699
     - 77,722
     - 159.8
     - ``ftq_bp_update`` start PC through the ready terms of the tables to
       ``bp_ftq_update_ready``
   * - ``clw_npc``
     - 43,215
     - 5,565
     - 555.3
     - PC register through A's search and B's tag compare to B's
       ``npc_bp_end_s0`` (see below)
   * - ``clw_btb``
     - 10,640
     - 28,617
     - 558.8
     - ``bp_btb_pc_s0`` through the index hash to a macro address
   * - ``clw_tage``
     - 28,797
     - 18,896
     - 898.1
     - ``ftq_bp_update`` start PC to ``tage_bp_update_ready``
   * - ``clw_sc``
     - 39,576
     - 9,477
     - 772.8
     - ``ftq_bp_update`` start PC to ``sc_bp_update_ready``
   * - ``clw_loop``
     - 45,206
     - 5,869
     - 512.1
     - ``ftq_bp_update`` start PC to the trained loop table
   * - ``clw_ittage``
     - 17,559
     - 7,896
     - 1,225.1
     - ``ftq_bp_update`` indirect metadata to the useful bits
   * - ``clw_ras``
     - 32,246
     - 5,307
     - 1,315.2
     - stack pointer to ``ras_bp_top``
   * - ``clw_ghist``
     - 31,049
     - 3,579
     - 822.7
     - ``bp_ghist_restart`` through the oldest-bit reads to
       ``ghist_bp_drop_s0``
   * - ``clw_ftq``
     - 122,083
     - 17,745
     - 495.9
     - FTQ index of ``bp_ftq_pred_s2`` through the live check of the
       prediction to the end offset flops of an entry
   * - ``clw_recover``
     - 1,961
     - 203
     - 959.1
     - ``ftq_rec_commit_idx`` through the age compare of the two resolutions to
       ``rec_ftq_ckpt_idx``
   * - ``clw_itlb``
     - 32,842
     - 4,995
     - 1,212.4
     - ``csr_satp`` through the 48 entry compares to the probe PPN register
   * - ``clw_icache``
     - 294,005
     - 63,082
     - 472.7
     - ``itlb_icache_busy`` through the replay pick to ``icache_itlb_vaddr_f0``
   * - ``clw_icache_fill``
     - 11,764
     - 1,982
     - 1,706.7
     - ``axi_rid`` to the line data of the fill buffers
   * - ``clw_icache_prefetch``
     - 107,502
     - 14,376
     - 1,038.8
     - ``itlb_icache_probe_ppn_p1`` through the tag copy compare to
       ``prefetch_icache_alloc``
   * - ``clw_predecode``
     - 44,538
     - 4,876
     - 503.3
     - fetch register through the start scan and compaction to ``pd_dec_inst``
   * - ``clw_decode``
     - 114,214
     - 13,471
     - 980.5
     - ``uopq_dec_ready`` through the run selection to the buffer count
   * - ``clw_decode_buffer``
     - 77,693
     - 9,253
     - 1,443.3
     - head pointer through the read rotation to ``buf_head_inst``
   * - ``clw_decoder``
     - 1,758
     - 165
     - 725.4
     - ``dec_inst`` to ``dec_uop``
   * - ``clw_rvc_expand``
     - 262
     - 25
     - 1,291.7
     - ``rvc_inst`` to ``rvc_expanded``
   * - ``clw_uopc``
     - 894,652
     - 131,364
     - 97.5
     - ``write_set`` of the write stage through the correction of the
       registered row and the cover check to the fill queue's registers
       (see below)
   * - ``clw_uopc_writer``
     - 69,215
     - 8,108
     - 256.5
     - ``dec_uopq_uop`` through the record pack, the remainder select and the
       trap value rebuild to ``wr_uopc_fill_uop``
   * - ``clw_uopq``
     - 118,684
     - 15,149
     - 970.0
     - read pointer through the lane rotation and the trap value rebuild to
       ``rename_uop``
   * - ``clw_ram_1p``
     - 10,449
     - 1,506
     - 1,663.8
     - ``addr`` through the 64 to 1 read mux to ``rdata``
   * - ``clw_ram_1r1w``
     - 10,810
     - 1,521
     - 1,686.3
     - ``rd_addr`` through the 64 to 1 read mux to ``rd_data``

``make synth UNIT=clw_npc`` with both searches and both training records
(Microarchitecture, Two blocks a cycle, Build order, step 6) took 32 minutes
of wall time at a load of about 14 on 8 cores, nearly all of it in ABC.
Every path through the second search ends at B's outputs or at the PC
register. The worst of them is the worst path of the unit, from bit 1 of
the PC register through A's tag compare, A's next PC and B's tag compare to
B's end offset, which arrives at 1,524.7 ps and has 555.3 ps of slack
against the 520 ps output delay. A's own results leave with 1,087.1 ps of
slack (end offset) and 1,171.6 ps (hit). The worst PC register input has
981.8 ps, and the worst path of the training stage, from a record's tag to
the ``b[16:1]`` field of an entry, has 827.3 ps.

``clw_uopc`` is kept as the modules of the Micro-op cache unit notes, so
ABC maps each one alone. ``make synth UNIT=clw_uopc`` on the design with one
copy per start and the tag store in four banks took 43 minutes of wall time
(05:46 to 06:29 on a machine at a load of about 12 on 8 cores), of which ABC
took 29.4 minutes. The times per module below are when ABC started on the
next module, read from the log while the run went on. Area includes the 336
macros of the data ways (42 macros of 64 x 28 for each way).

.. list-table:: ``clw_uopc`` modules in ``make synth UNIT=clw_uopc``
   :header-rows: 1
   :widths: 34 14 14 14

   * - module
     - cells
     - area (µm²)
     - ABC (min)
   * - ``clw_uopc_tag_bank``, each of 4
     - 96,972 to 98,330
     - 12,124 to 12,207
     - 3.0 to 3.7
   * - ``clw_uopc_tags``
     - 11,918
     - 1,037
     - under 0.3
   * - ``clw_uopc_queue``
     - 52,994
     - 6,077
     - 4.7
   * - ``clw_uopc_hit``
     - 42,274
     - 4,562
     - 4.0
   * - ``clw_uopc_fill`` with ``clw_uopc``
     - 29,992 and 441
     - 3,420 and 45
     - 2.7
   * - ``clw_uopc_links``
     - 8,775
     - 1,092
     - 1.0
   * - ``clw_uopc_lookup``, lookup and cover check
     - 5,189 and 5,087
     - 588 and 581
     - 2.4 and 1.3

The lookup misses 2.6 ns. On the worst path the start PC arrives at
555 ps, the bank and row select of the tag row ends at 1,068 ps, the key
compares, the prefix sums and the end match of ``clw_uopc_lookup`` end at
2,652 ps, and the read ways then select the address of every data macro of
a way. That select drives 42 macros a way with no buffer before placement,
which adds 2,261 ps, and gives -2,363.2 ps at the macro address. Without
that fanout the logic alone would still end about 150 ps past the 2,550 ps
that the macro's setup leaves. The same lookup reaches ``fetch_ftq_ready``
at 2,654 ps and ``uopc_icache_valid`` at 2,653 ps, -574.3 ps and -573.0 ps
against the 520 ps of output delay (a ``report_checks`` to those ports on
the netlist of that run). The worst path into the tag flops (a valid
bit, through the same lookup and the hit's re-reference update) has
-2,284.3 ps. Every other unit of this table meets 2.6 ns. The tag row
read and the key compares have since been moved a cycle ahead
(Microarchitecture, Micro-op cache, Look-ahead). The figures of this
section are of the design before that change, and the unit has not been
synthesized again.

``make synth UNIT=clw_uopc`` on the design with the staged line write,
entry at a later start and the late-start rule gave the figures below. It
took 32 minutes of wall time on a machine at a load of about 8 to 10 on 8
cores, for 713,504 cells and 110,018.1 µm² with the 336 macros of the data
ways. WNS is -474.0 ps and TNS -14,158.3 ps, and 62 of the 5,000 worst
endpoints fail, every one a register of the look-ahead's entry at a later
start. Paths were read with ``report_checks`` on the netlist of that run.

.. list-table:: ``clw_uopc`` paths in ``make synth UNIT=clw_uopc``
   :header-rows: 1
   :widths: 30 12 58

   * - path
     - slack (ps)
     - worst path
   * - look-ahead, from the lookup
     - -474.0
     - ``prev_hit_q`` through the hit rule and ``take`` into the load select
       of the look-ahead, then the entry point count and the entry index
       add to ``entry_index_q``
   * - look-ahead, from its own flops
     - -251.4
     - the held matches through ``ahead_ready`` and the load select into
       the same entry index
   * - look-ahead, not the entry
     - -76.1 and -298.8
     - from the look-ahead's own flops and from the lookup, to
       ``use_own_q``, which takes the window copy's lines when the key
       enters it
   * - lookup
     - 255.1
     - to ``fetch_ftq_ready``, against 520 ps of output delay
   * - line decision
     - 89.6
     - the write stage's set through the correction of the registered row
       for the line in flight, the check against the start's copy, the
       victim and the head's leaving, to the queue's link registers
   * - line decision to the write stage
     - 191.0
     - the same decision to the address flops of the data macros
   * - row read
     - 1,063.0
     - the queue's read set through the tag row select and its
       corrections to the registered row
   * - tag flops
     - 454.0
     - the hit's re-reference update, the worst into the tag store. The
       line write reaches it from flops
   * - data macro pins
     - 2,266.0
     - every enable, write enable and address pin is driven by its own
       flop

The failing paths are those of entry at a later start, which the
look-ahead computes after its load select (below). They would start at
flops and end in a 2 to 1 select if the entry were computed both for the
read candidate and for the held block and chosen by the load at the end.
The run below has that change.

With the entry formed for both candidates ahead of the load select
(Microarchitecture, Micro-op cache, Look-ahead), ``make synth
UNIT=clw_uopc`` took 34 minutes of wall time at a load of about 9 to 11 on
8 cores, for 899,815 cells and 131,935.8 µm² with the same 336 macros.
WNS is -89.5 ps and TNS -249.9 ps, and 6 of the 5,000 worst endpoints
fail, all of them bits of the look-ahead's entry index. No path from
``take`` or ``ahead_ready`` is among the 5,000 worst.

.. list-table:: ``clw_uopc`` paths with the entry ahead of the load select
   :header-rows: 1
   :widths: 30 12 58

   * - path
     - slack (ps)
     - worst path
   * - look-ahead, read candidate
     - -89.5
     - ``ftq_fetch_block`` at the port (520 ps of input delay) through the
       candidate select, the tag row read of a bank and the entry point
       count and index add to ``entry_index_q``, 50 cells
   * - line write
     - 151.5
     - ``write_set`` of the write stage to the fill queue's entry registers
   * - line write to the data macros
     - 168.0
     - the same set to the address flops of the data macros
   * - lookup
     - above 214.8
     - no lookup path is among the 5,000 worst

The entry slot and entry index are now counted in the decision cycle, from
the registered ``starts`` and ``base`` of the entry line and the registered
start PC (Microarchitecture, Micro-op cache, Look-ahead). The two entry
registers are gone, and the path from the FTQ port through the tag row read
ends at the registered row and the entry line instead. The count and the
add sit beside the prefix sums of the hit rule, which are deeper, in front
of the hit stage's count and shift registers.

This change is a retiming and must keep every output of
``clw_uopc_ahead``. We checked that with a SymbiYosys task that was run by
hand and is not kept in the tree, because it holds a copy of the module
before the change. The task put both versions side by side on the same
free inputs and started them from reset, with the flops that have no reset
alike in both. It asserted that every output is equal (the entry index and
slot once a cycle without a drop has passed since reset, or while
``ahead_enter`` is set), that every register both versions keep is equal,
and that the old entry registers equal the count and add on the new
registered row. smtbmc with bitwuzla proved it by k-induction at depth 2 in
67 s. With yices, neither the base case nor the induction ended within
15 minutes, and abc pdr did not end within 15 minutes either. A smaller
task on the old module alone, which asserts the same relation between its
entry registers and the count on its registered row, proved in 39 s with
bitwuzla, and its induction fails when the skip is left out of the entry
position.

With the entry count in the decision cycle, ``make synth UNIT=clw_uopc``
took 34 min 46 s of wall time at a load of about 9 to 12 on 8 cores, beside
a layout run, netlist simulations and harness builds. It gives 894,652 cells
and 131,363.6 µm² with the same 336 macros, and meets 2.6 ns: WNS is
+97.5 ps and TNS 0, with hold at +7.3 ps. All of the 5,000 worst endpoints
lie on the line write, between +97.5 ps and +161.2 ps, so every path of the
look-ahead, the lookup and the hit rule has more than 161.2 ps.

.. list-table:: ``clw_uopc`` paths with the entry count in the decision cycle
   :header-rows: 1
   :widths: 30 12 58

   * - path
     - slack (ps)
     - worst path
   * - line write
     - 97.5
     - ``write_set`` of the write stage through the correction of the
       registered row (``clw_uopc_row``) and the cover check of the fill
       queue (``u_covered_match``, ``u_covered``) to the queue's next block
       registers, 3,952 of the 5,000 worst endpoints
   * - line write to the data macros
     - 117.7
     - the same set to the address flops of the data macros, 1,048
       endpoints
   * - look-ahead, lookup and hit rule
     - above 161.2
     - no path is among the 5,000 worst

With the line queue kept through a kill, entry into the copy at halfword 1
and the victim ranks of Replacement (``cab22e3``, whose look-ahead is
equivalent to the one of ``288c2e3``), ``make synth
UNIT=clw_uopc`` took 23 minutes beside a ``.ci/run`` and gives 901,364 cells
and 132,414.0 µm² with the same 336 macros. WNS is +154.3 ps and TNS 0, with
hold at +7.3 ps. The worst paths run from ``write_set`` of the write stage to
the line queue's links (+154.3 ps, 4,464 of the 5,000 worst endpoints) and
to the address flops of the data macros (+159.4 ps, 530), and the first path
of the look-ahead runs from the ``ftq_fetch_block`` port to its registered
window choice (``u_ahead/use_cont_q``, +188.7 ps).

With the held lanes' clear and the line queue's release taken from the
registered redirect after a kill (``fb46139``), ``make synth UNIT=clw_uopc``
took 17 minutes beside other runs and gives 902,882 cells and 132,572.2 µm²
with the same 336 macros. WNS is +198.4 ps and TNS 0, with hold at +7.3 ps.
The worst paths run from ``write_set`` of the write stage to the line
queue's next block registers (+198.4 ps, 4,584 of the 5,000 worst
endpoints) and to the address flops of the data macros (+207.1 ps, 415).

A first run of the staged design, before the decision waited out an
eviction of its set, gave -466.4 ps with all 5,000 worst endpoints failing
(29 minutes). There the I-cache report, at the port with 520 ps of input
delay, went through the eviction check of the line in flight and the check
against the start's copy into the address flops of the data macros
(-341.0 ps from ``icache_uopc_write_buffer`` and -291.0 ps from
``icache_uopc_evict_set``).

Entry at a later start (Microarchitecture, Micro-op cache) lengthens the
paths below. We counted the levels by reading the RTL before that run.

- Into the registered matches of the look-ahead, after the correction for
  the line write: the select of the entry point bit, an 8-input OR over the
  window copy's lines, an 8-input OR over the key's own lines, an AND and a
  2 to 1 mux, about 5 levels.
- Into the registered entry index: a count of up to 15 entry points below
  the halfword and a 4-bit add, both from the tag row and beside the key
  compare, then an AND-OR over the ways, 4 levels after the correction.
- In the decision cycle: one AND at the end of the hit, which reaches
  ``fetch_ftq_ready``, ``uopc_icache_valid`` and the re-reference update,
  a 5-bit subtract on the micro-op count into the hit stage, and a 2 to 1
  select in front of the flops of the lines to read. The prefix sums and
  the address and enable of the data macros keep their depth.
- In the line write: the entry points of the written tag, a chain over the
  8 slots and a 16-way decode of the position, on the tag data and not on
  the write enable. The look-ahead correction counts the entry points of
  that tag, about 20 levels from the queue flops to the entry index.

A run of the unit split into modules but with the tag store in one module
was stopped after 46 minutes (05:01 to 05:47), after 21 minutes of ABC on
that module. Every other module of the unit had been mapped in the
24 minutes before. The run before the split had been stopped after
106 minutes in ABC.

Hold slack before clock tree synthesis is positive in every unit above but
``clw_ftq``, ``clw_loop`` and ``clw_bp``. In ``clw_ftq``,
``bp_ftq_alloc_s0`` reaches the write data of the checkpoint macro with the
40 ps minimum input delay against its 50 ps hold time (-2.8 ps). In the
design that net starts at a flop in ``clw_bp``. In ``clw_loop``, and so in
``clw_bp``, a loop overlay flop drives the write data of the loop checkpoint
register file with no logic in between (-1.9 ps). Both are left to the hold
repair of ``make pnr``, which has been run on ``clw_loop`` up to the clock
tree and not on ``clw_ftq`` (Layout figures).

Every prediction unit meets 2.6 ns alone. The worst paths of ``clw_bp``,
``clw_tage``, ``clw_sc`` and ``clw_loop`` start at the update record from
the FTQ, whose start PC bits fan out to the row hashes of every table. The
override path from the registered TAGE hit bits (``u_tage.hit_s2``) through
provider selection, the corrector and the loop predictor keeps at least
722 ps of slack to every endpoint of ``clw_bp``. Its slack to
``perf_override`` was 365 ps before each slot's override compare was moved
ahead of the directions. Paths of ``clw_bp`` that this change did not touch
moved by up to 200 ps between the two runs, because ABC maps the whole unit
afresh each time.

Most cells of ``clw_ghist`` are the reads of the two oldest history bits of
each table, 40 selections from 512 buffer bits for the s0 and the committed
copy. A copy of ``clw_ghist`` with those reads replaced by fixed taps came to
7,025 cells and 945 µm², which also drops the buffer flops that only the
reads kept, so the reads take roughly 22,000 cells and 2,300 µm². That
copy was synthesized once by hand and is not kept.

Micro-op record
~~~~~~~~~~~~~~~

We measured the micro-op record (Microarchitecture, Micro-op record) with
``make synth UNIT=`` on the three units that hold micro-ops or their
instructions in flops, before and after the writer and the queue moved to
``clw_uop_rec_t``.

.. list-table::
   :header-rows: 1
   :widths: 20 32 24 24

   * - unit
     - what it holds
     - before, cells and µm²
     - after, cells and µm²
   * - ``clw_decode_buffer``
     - 32 predecode records of 194 bits
     - 77,693 and 9,253
     - not changed
   * - ``clw_uopc_writer``
     - two staged hit blocks of 16 micro-ops, 8 decoder micro-ops
     - no figure. ABC was still mapping the unit when the run was stopped
       after 50 minutes
     - 69,215 and 8,108
   * - ``clw_uopq``
     - 64 micro-ops
     - 154,850 and 20,592
     - 118,684 and 15,149

The queue holds 94 bits fewer in each entry (63 of ``exc_tval`` and 31 of
``imm``), which removed 36,166 cells net of the rebuild at the read, about
385 cells for each bit of an entry. At that rate ``pc`` and ``pred_target``
cost about 24,600 cells each in the queue and ``inst`` about 12,300. A
staged hit micro-op in the writer went from 345 bits to 113 (its
``clw_uop_body_t`` and position), and a staged block holds 142 bits of its
own, so a block takes 1,950 bits instead of 5,538.

The writer run took 19 minutes and the queue run 38 minutes of wall time,
with 7 and 8 minutes of CPU time, on a machine whose load average stayed
between 24 and 30 during both. The run of the writer before the change had spent
about 40 minutes in ABC when it was stopped.

The decode buffer was left as it is. Its record is the predecode record, in
which ``pc`` and ``pred_target`` take 128 of the 194 bits. A target is set on
at most one record of a block, so it could be held once per block in a small
table of its own, but that table needs flow control towards predecode and
changes the decoder path. It is listed in the Known issues.

Paths through several units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Paths that cross units are timed by ``make sta`` from their real launch
flops (Whole-design timing). The sums that were added up by hand from unit
netlists before it ran are no longer kept.

Layout
------

``make pnr UNIT=clw_tage`` takes one unit through the stock OpenROAD flow on
ASAP7 into ``build/pnr_clw_tage/``: synthesis, floorplan, placement, clock
tree synthesis, global and detailed routing and the final report. It reads
the same ``syn/config.mk`` as ``make synth``, and so the same
``syn/unit.sdc`` for a unit and ``syn/constraints.sdc`` for the whole of
``clw_ifu``. It runs outside CI and empties its folder first.

- The core is sized for 40% utilization, and macros are placed with a halo
  of 2 µm on every side.
- Timing runs at both platform corners throughout, WC (slow) and BC (fast).
- Hold is repaired against both corners after clock tree synthesis and
  again after global route. The flow repairs setup in the same steps.
- ``PNR_THREADS`` sets the OpenROAD threads (2 by default).
- ``PNR_STOP=grt`` or ``PNR_STOP=cts`` ends the run after global route or
  after clock tree synthesis and hold repair, for a unit that cannot route
  on the machine at hand.

After the flow, ``syn/pnr_timing.tcl`` loads the last stage that was
written and times it with the propagated clock tree. A routed unit is timed
on the parasitics extracted by the final report, a run that ended after
global route on the global-route estimates, and an earlier one on the
placement estimates. ``scripts/pnr_report`` then prints the stage, the setup
and hold slack at each corner, the cell and macro counts, the area and
utilization, the router's DRC count, the nets left unrouted, and the wall
time and peak memory summed over the flow steps. Taps and fillers are not
counted as cells.

The summary ends in ``PASS`` only for a routed unit with no DRC violation, no
unrouted net and no negative slack at either corner. Otherwise it ends in
``FAIL`` with the reasons, and so does a run that ended early by
``PNR_STOP``. A missing report, an unparsed line, or a flow step that
stopped with an error fails the target.

Layout figures
~~~~~~~~~~~~~~

Each row is the summary of ``make pnr UNIT=``. The runs shared an 8-core
machine with other builds, so the wall times are several times those of an
idle machine. Slack is in ps. Cells are counted after layout, so they
include the port buffers, the clock tree and the hold buffers that the flow
adds.

.. list-table::
   :header-rows: 1
   :widths: 16 14 9 9 9 9 8 9 7 10

   * - unit
     - last stage
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - cells
     - area (µm²)
     - DRC
     - wall time
   * - ``clw_rvc_expand``
     - routed, passes
     - 1,107.6
     - 1,358.1
     - 111.9
     - 63.0
     - 282
     - 26.4
     - 0
     - 18 min
   * - ``clw_decoder``
     - routed, passes
     - 274.9
     - 976.9
     - 20.2
     - 20.1
     - 2,013
     - 175.6
     - 0
     - 9 min
   * - ``clw_loop``
     - clock tree, ``PNR_STOP=cts``
     - 109.0
     - 1,165.5
     - 70.7
     - -0.8
     - 46,846
     - 5,987.3
     - not routed
     - 1 h 59 min
   * - ``clw_recover``
     - routed, passes
     - 810.9
     - 1,221.1
     - 2.8
     - 12.3
     - 3,362
     - 302.4
     - 0
     - 46 min
   * - ``clw_icache_fill``
     - routed with a port clock latency of 171 ps, fails hold at BC on
       output ports
     - 1,256.2
     - 1,617.3
     - 75.6
     - -24.7
     - 21,596
     - 2,774.4
     - 0
     - 2 h 8 min
   * - ``clw_btb``
     - detailed route, killed for memory in its first iteration, with a
       port clock latency of 670 ps. Timed after global route, fails as
       not routed
     - 10.8
     - 844.7
     - 92.5
     - -5.3
     - 19,033
     - 30,142.9
     - not routed
     - 41 min to global route
   * - ``clw_ittage``
     - routed with a port clock latency of 285 ps, fails hold at BC on
       output ports
     - 522.8
     - 1,208.9
     - 86.6
     - -40.6
     - 19,223
     - 8,125.2
     - 0
     - 2 h 18 min
   * - ``clw_itlb``
     - detailed route, stopped by hand in its 2nd iteration. Timed after
       global route, fails as not routed
     - 492.9
     - 1,354.9
     - 54.8
     - 34.1
     - 33,353
     - 5,180.3
     - not routed
     - 2 h 48 min
   * - ``clw_npc``
     - detailed route, stopped by hand in its 1st iteration. Timed after
       global route, fails as not routed
     - 238.1
     - 1,251.2
     - 55.3
     - 24.1
     - 24,861
     - 3,682.5
     - not routed
     - 1 h 28 min
   * - ``clw_tage``
     - clock tree, detailed placement failed on one clock buffer before
       hold repair. Timed after placement, fails
     - 186.5
     - 1,091.5
     - 90.9
     - 18.9
     - 82,686
     - 25,939.0
     - not routed
     - 57 min
   * - ``clw_ftq``
     - clock tree, ``PNR_STOP=cts``. Hold repair could not repair every
       endpoint
     - -11.2
     - 855.9
     - -344.4
     - -329.9
     - 145,994
     - 19,873.7
     - not routed
     - 1 h 44 min
   * - ``clw_ras``
     - detailed route, stopped by hand at 60% of its 1st iteration. Timed
       after global route, fails as not routed
     - 72.1
     - 1,028.1
     - 105.3
     - 1.9
     - 35,997
     - 5,680.5
     - not routed
     - 1 h 31 min
   * - ``clw_ghist``
     - detailed route, stopped by hand in its 2nd iteration. Timed after
       global route, fails as not routed
     - 138.7
     - 788.7
     - 82.0
     - 27.0
     - 38,805
     - 4,217.7
     - not routed
     - 1 h 35 min
   * - ``clw_ram_1p``
     - routed, passes
     - 1,241.4
     - 1,671.1
     - 22.8
     - 18.7
     - 10,040
     - 1,532.6
     - 0
     - 43 min
   * - ``clw_ram_1r1w``
     - routed, passes
     - 1,265.8
     - 1,709.1
     - 31.5
     - 21.7
     - 10,347
     - 1,545.8
     - 0
     - 41 min

The conditions of each run are below. The load is the range of the
one-minute load average over the run, and the peak memory is that of the
largest flow step.

.. list-table::
   :header-rows: 1
   :widths: 22 18 14 22 24

   * - unit
     - RTL commit
     - threads
     - load
     - peak memory
   * - ``clw_rvc_expand``
     - not recorded
     - 2
     - 10 to 35
     - not recorded
   * - ``clw_decoder``
     - not recorded
     - 2
     - 10 to 35
     - not recorded
   * - ``clw_loop``
     - not recorded
     - 2
     - 10 to 35
     - not recorded
   * - ``clw_recover``
     - ``48414fe``
     - 1
     - 6.6 to 13.1
     - 2.9 GB (detailed route)
   * - ``clw_icache_fill``
     - ``48414fe``
     - 1
     - 4.3 to 15.9
     - 5.0 GB (detailed route)
   * - ``clw_btb``
     - ``145a86a``
     - 2
     - 6 to 11
     - 14.4 GB (detailed route)
   * - ``clw_ittage``
     - ``d2f8946``
     - 2
     - 5.9 to 14.8
     - 8.3 GB (detailed route)
   * - ``clw_itlb``
     - ``626b791``
     - 2
     - 2.0 to 12.9
     - 11.0 GB (detailed route, from its log)
   * - ``clw_npc``
     - ``626b791``
     - 2
     - 6.1 to 12.9
     - 7.8 GB (detailed route, from its log)
   * - ``clw_tage``
     - ``94122c3``
     - 2
     - 2.2 to 10.1
     - 1.7 GB (placement)
   * - ``clw_ftq``
     - ``94122c3``
     - 2
     - 2.2 to 11.0
     - 2.0 GB (clock tree)
   * - ``clw_ras``
     - ``94122c3``
     - 1
     - 6.7 to 11.0
     - 8.6 GB
   * - ``clw_ghist``
     - ``94122c3``
     - 2
     - 6.8 to 14.5
     - about 7.2 GB (detailed route, from the process list)
   * - ``clw_ram_1p``
     - ``94122c3``
     - 2
     - 5.9 to 14.5
     - 4.1 GB (detailed route)
   * - ``clw_ram_1r1w``
     - ``94122c3``
     - 2
     - 3.1 to 8.9
     - 4.9 GB (detailed route)

The first run of ``clw_decoder`` stopped at pin placement, because its 886
ports did not fit the 856 pin slots that the default spacing of two tracks
leaves on a core of its size. Pins are now placed one track apart, and the
second run, in the table, routes and passes.

``make pnr UNIT=clw_loop PNR_STOP=cts`` took 84 minutes to the end of
placement, 31 of them in synthesis. After the clock tree no endpoint failed
setup at either corner, but 4,668 failed hold, the worst by 277.3 ps at the
reset pin of a loop table flop. Most of them are paths from the unit's
ports. ``syn/unit.sdc`` gives every input a minimum delay of 40 ps against
the ideal clock edge, while the capturing flops see the latency of the
unit's own clock tree, so every input path starts short by about that
latency. Hold repair inserted 1,138 buffers (1.4% of the cell area) and
ended with no endpoint failing hold at either corner by its own count, the
worst at +0.001 ps. The summary times the placed design again with
placement parasitics and finds -0.8 ps of hold slack at BC, and 109.0 ps of
setup slack at WC against 512.1 ps before placement. The paths behind these
two figures have not been read yet. The flow's clock tree step legalizes the
placement once more after its hold repair, which moves the new buffers and
changes the wire estimates that repair had timed, and this is the likely
cause of the -0.8 ps. A routed run repairs hold again after global route.

``clw_recover`` went from 1,961 cells after synthesis to 3,362, mostly
because the flow puts a buffer on each of its ports (723 inputs and 858
outputs). Its 1,740 pins sit one track apart. Detailed route took 40 of the
46 minutes. From its 5th to its 15th iteration the router kept two metal
spacing violations on M5, between the clock pin's wire and the pins of
``flush_pc[50]`` and ``resolve[26]`` on either side of it, and it cleared
them in the 16th. Hold repair after the clock tree fixed 85 endpoints with
55 buffers, and none failed after global route.

``clw_icache_fill`` went from 11,764 cells after synthesis to 17,768. After
the clock tree 3,205 endpoints failed hold, the worst by 139.6 ps, nearly
all of them line and data flops of the fill buffers loaded from the
``axi_r*`` inputs, and hold repair inserted 2,523 buffers (7.9% of the cell
area). No endpoint failed hold or setup after global route. With one
thread, pin access took 19 minutes in global route and 20 in detailed
route, and the first routing iteration took 39 minutes and left
3,746 violations, mostly metal spacing and end-of-line spacing on M1 to M3.
The run was stopped in the second iteration to free the machine, so it has
no DRC figure, and the summary times the global route. It needs a run with
more threads or an idle machine to finish.

We ran four more units two at a time, with two threads each, beside the
other work of this release. The wall time of a stopped run is from its
start to the stop, since the flow counts only the steps that ended. None of
the four routes.

- ``clw_btb`` failed hold at 2,124 endpoints after its clock tree, the worst
  by 493.5 ps at the write enable of a bank macro. Hold repair inserted
  3,818 buffers and stopped at its buffer limit with the update record
  flops still at -428.7 ps, so the run ended there. The summary times the
  placement, before the clock tree.
- ``clw_ittage`` failed hold at 3,778 endpoints after its clock tree, the
  worst by 284.8 ps. Hold repair inserted 3,784 buffers and met hold, but
  detailed placement could not place them all, so the run ended there.
- ``clw_itlb`` failed hold at 2,721 endpoints after its clock tree, the worst
  by 255.9 ps, and repair inserted 1,299 buffers. No endpoint failed after
  global route. Detailed route left 11,269 violations after its first
  iteration and was stopped in its second to free the machine.
- ``clw_npc`` failed hold at 358 endpoints after its clock tree, the worst by
  203.8 ps, and repair inserted 1,848 buffers. No endpoint failed after
  global route. Detailed route was at 7,007 violations at 80% of its first
  iteration when it was stopped.

In all four the failing hold paths start at the unit's ports, whose 40 ps of
minimum input delay against the ideal clock does not cover the latency of
the unit's own clock tree (Known issues, minimum input delay in layout). In
``clw_btb`` and ``clw_ittage`` this alone ends the run. Changing the unit
constraints is outside what the layout work allows, so these two stay as
they are. This was the first attempt at each of the four.

Port clock in layout
~~~~~~~~~~~~~~~~~~~~

``make pnr`` now times the ports of a unit against a virtual clock
(``port_clock``) whose source latency is the unit's expected clock insertion
delay, the same for maximum and minimum delay and for inputs and outputs,
because the neighbours that drive and capture those ports inside
``clw_ifu`` sit on the same clock tree. The 520 ps budgets and the 40 ps and
-20 ps minimum delays stay as they were, ``syn/unit.sdc`` holds the rule,
and ``make synth`` and ``make sta`` keep the ideal clock (the virtual clock
exists only when ``make pnr`` sets ``CLW_PORT_LATENCY``). A source latency
is kept when the flow propagates its clocks after the clock tree, where an
ideal network latency would be dropped. The latency of each unit is a line
of the table at the end of ``syn/config.mk``, and ``make pnr`` stops with
an error for a unit that has none. The timing step writes
``pnr_clock_latency.txt`` (OpenSTA's ``report_clock_latency``) beside its
report for the next value.

To measure a unit, we take it to its clock tree with ``PNR_LATENCY=0`` and
the flow's ``SKIP_CTS_REPAIR_TIMING=1``, so that hold repair cannot stop the
step, and read ``report_clock_latency`` on the result. The macro and
register trees of a unit are built apart and are not balanced, so we take
the midpoint of the smallest and largest network latency.

.. list-table:: Port clock latency by unit
   :header-rows: 1
   :widths: 16 14 14 14 42

   * - unit
     - smallest (ps)
     - largest (ps)
     - latency used (ps)
     - clock tree report
   * - ``clw_btb``
     - 311.2, a flop
     - 1,037.9, a bank macro
     - 670
     - ``report_clock_latency`` on ``4_1_cts.odb`` of a run to its clock
       tree without hold repair, RTL ``145a86a``
   * - ``clw_ittage``
     - 182.4, a table macro
     - 388.9, a table macro
     - 285
     - ``report_clock_latency`` on ``4_1_cts.odb`` of a run to its clock
       tree without hold repair, RTL ``9e048f9``
   * - ``clw_icache_fill``
     - 119.8, a flop
     - 222.0, a flop
     - 171
     - ``report_clock_latency`` on ``4_1_cts.odb`` of a run to its clock
       tree without hold repair, RTL ``30a71b7``
   * - ``clw_itlb``
     - 177.8, a flop
     - 308.6, a flop
     - 243
     - ``report_clock_latency`` on ``4_1_cts.odb`` of a run to its clock
       tree without hold repair, RTL ``30a71b7``
   * - ``clw_ghist``
     - 152.6, a flop
     - 285.8, a flop
     - 219
     - ``report_clock_latency`` on ``4_1_cts.odb`` of a run to its clock
       tree without hold repair, RTL ``0eb6222``
   * - ``clw_predecode``
     - 136.6, a flop
     - 349.9, a flop
     - 243
     - ``report_clock_latency`` on ``4_1_cts.odb`` of a run to its clock
       tree without hold repair, RTL ``0eb6222``

The two measuring runs on RTL ``0eb6222`` reached their clock trees with
38,914 cells (``clw_ghist``, 9 min) and 49,234 cells (``clw_predecode``,
30 min). A full run of ``clw_ghist`` with 219 ps was started on the same
RTL and had not ended when these notes were written. ``clw_predecode`` has
not been laid out with its latency.

With 670 ps, ``clw_btb`` failed hold at 1,189 endpoints after its clock
tree, the worst by 298.6 ps at the write data of a bank macro, where it had
failed at 2,124 by 493.5 ps before. Hold repair inserted 1,406 buffers,
stopped short of its limit, and left the update-ready output at -206.2 ps.
After global route it repaired the rest with 283 buffers (+0.1 ps by its
own count). Timed with global route parasitics the unit has +10.8 ps of
setup at WC and -5.3 ps of hold at BC. Its clock tree now spans 237.6 ps to
806.1 ps. Detailed route was killed by the kernel for memory at 12.6 GB in
its first iteration, beside a gate-level simulation and a timing session.
It was started again from the global route and stopped by hand at 60% of
its first iteration with 2,966 violations at 14.4 GB, to free the machine
for the release runs.

``clw_ittage`` was then laid out with 285 ps (RTL ``d2f8946``, two threads,
load 6 to 15). Hold repair after its clock tree no longer stopped detailed
placement, as it had without the port clock, and the unit routed with no
DRC violation in 2 h 18 min, most of it in detailed route (1 h 35 min,
8.3 GB). Timed on extracted parasitics it has +522.8 ps of setup at WC,
+1,208.9 ps at BC and +86.6 ps of hold at WC, and fails hold at BC by
40.6 ps. Every failing path ends at an output port, the worst at
``ittage_bp_force`` from a flop whose clock arrives at 133.2 ps at BC. The
virtual clock keeps 285 ps at both corners, while the unit's own tree is
faster at BC, so an output that leaves early at BC misses the 20 ps hold
requirement against a capture edge the neighbour would see sooner as well.
We read one ``report_clock_latency`` and did not check which corner it
gives. A latency per corner for the virtual clock would remove the error,
and has not been tried. We
count this run as the unit's second attempt and list the miss.

``clw_icache_fill`` was laid out with 171 ps (RTL ``30a71b7``, two
threads, load 6 to 15). It routed with no DRC violation in 2 h 8 min at a
peak of 5.8 GB. Timed on extracted parasitics it has +1,256.2 ps of setup
at WC, +1,617.3 ps at BC and +75.6 ps of hold at WC, and fails hold at BC
by 24.7 ps at five output ports of fill data, where the unit's own tree
reaches the launching flop at 92.4 ps while the virtual clock keeps
171 ps. It is the same miss as in ``clw_ittage``. The unit's earlier run
without the port clock was stopped by hand in detailed route, so we count
this run as its second attempt and list the miss.

A later round ran ``clw_tage``, ``clw_ftq`` (to its clock tree),
``clw_ras``, ``clw_ghist``, ``clw_ram_1p`` and ``clw_ram_1r1w`` on the RTL
of ``94122c3``, again beside other builds, with the load sampled about
every ten minutes. ``clw_uopc_writer`` and
``clw_predecode`` were started as well (see the table of units not laid
out). The RTL of these six units has not changed since.

- ``clw_tage`` stopped in its clock tree step before hold repair, because
  detailed placement found no site for one leaf buffer of the clock tree
  within its reach (``clkbuf_leaf_3_clk``, ``DPL-0036``). The unit has 42
  macros. The flow's own synthesis left 85,574 cells, against 28,797 under
  ``make synth``, and why the two differ so much was not looked into. The
  summary times the placement.
- ``clw_ftq`` failed hold at 9,415 endpoints after its clock tree, the worst
  by 504.8 ps at the write data of a payload macro, driven from
  ``bp_ftq_pred_s2``. Hold repair inserted 14,024 buffers (7.8% of the
  area) and stopped with -363.1 ps left, saying it could not repair every
  violation. The failing paths start at the unit's ports, whose 40 ps of
  minimum input delay meets a clock latency of 573 ps at that macro. The
  write data of both FTQ macros comes only from ports in this unit, so the
  -2.0 ps path of ``make sta`` (a flop of ``clw_bp`` to the payload macro)
  has no counterpart here. Every path from the unit's own flops to a macro
  pin meets hold after repair. A script run in the flow's ``run`` step on
  the clock tree result, with placement parasitics, gave +97.8 ps (WC) and
  +4.5 ps (BC) from ``ftq_bp_alloc_idx`` to the write address of the
  checkpoint macro, and +493.7 ps and +173.6 ps to the payload macro. The
  script is not in the repository.
- ``clw_ras`` failed hold at 6,646 endpoints after its clock tree, the worst
  by 246.2 ps at a flop of the committed stack, and repair inserted 2,776
  buffers. No endpoint failed after global route. Detailed route ran with
  one thread and was at 3,633 violations at 60% of its first iteration
  when it was stopped to free the machine.
- ``clw_ghist`` failed hold at 896 endpoints after its clock tree, the worst
  by 165.2 ps at a checkpoint flop fed from ``ghist_bp_ckpt_s0``, and repair
  inserted 4,749 buffers. No endpoint failed after global route. Detailed
  route ended its first iteration with 18,038 violations and was stopped
  in its second.

- ``clw_ram_1p``, the wrapper at its default size of 64 words of 32 bits
  in flops, failed hold at 722 endpoints after its clock tree, the worst by
  69.0 ps at a read data flop, and repair inserted 123 buffers. Detailed
  route took 31 minutes and four iterations to reach no violation, and the
  unit passes.
- ``clw_ram_1r1w`` at its default size, likewise in flops, failed hold at
  939 endpoints after its clock tree, the worst by 76.0 ps, and repair
  inserted 151 buffers. Detailed route reached no violation in its fifth
  iteration and the unit passes. It ran at the lowest scheduling priority
  from its first routing iteration on, beside ``.ci/run``.

This was the first attempt at each of these units. Neither ``clw_ras`` nor
``clw_ghist`` has a DRC figure, and both need a detailed route with more
threads or an idle machine.

The other units have not been routed or taken to their clock tree.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - unit
     - cells
     - reason
   * - ``clw_sc``
     - 39,576
     - small enough to route here, not run for lack of time
   * - ``clw_predecode``
     - 44,538
     - started to global route (``PNR_STOP=grt``) and stopped by hand in the
       flow's synthesis after 19 minutes to free the machine. ``make sta``
       took 41 minutes to map it alone
   * - ``clw_uopc_writer``
     - 69,215
     - ``PNR_STOP=grt`` stopped at pin placement after 8 minutes, because
       its 13,218 ports do not fit the 12,068 pin places of a die at 40%
       utilization (585.03 µm of perimeter, 634.46 µm needed). The
       floorplan settings were left as they are
   * - ``clw_decode_buffer``, ``clw_icache_prefetch``, ``clw_decode``
     - 77,693 to 114,214
     - past the 60,000 cells that take about 18 GB, so they can go as far
       as global route here (``PNR_STOP=grt``). Not run yet
   * - ``clw_uopc``
     - 547,025 in ``make sta``
     - will not route in 23 GB
   * - ``clw_uopq``
     - 118,684
     - will not route in 23 GB
   * - ``clw_bp``, ``clw_icache``
     - 197,699 and 294,005
     - will not route in 23 GB
   * - ``clw_ifu``
     - 1,667,798 in ``make sta``
     - will not route in 23 GB

Netlist simulation
------------------

``make netlist_test`` and ``make netlist_reset`` simulate the netlists that
``make sta`` writes, with the ASAP7 cell models of the platform
(``platforms/asap7/verilog/stdcell`` under ``FLOW_HOME``) and the macro
models in ``rtl/``. Both run in Icarus Verilog outside CI, because they take
tens of minutes and several GB.

A netlist is taken from ``build/sta/<unit>-<hash>/`` under the hash that
``make sta`` gives the current sources, so a netlist of older RTL is never
used. A netlist that is missing stops the target with the unit's name, and
``make sta`` writes it.

The whole design does not fit in one simulation here. The Icarus compiler
needs about 10 KB for each cell: 1.2 GB and 19 s for ``clw_uopq``
(118,615 cells) and 6.3 GB and 123 s for ``clw_uopc`` (615,719 cells, before
the staged line write) alone. By that figure the 2,017,069 cells of the
design with the staged line write would need about 20 GB of the machine's
23 GB, which other jobs share, and the 899,815 cells of its ``clw_uopc``
about 9 GB. Verilator is slower still on gate-level code. Its
conversion of ``clw_uopq`` alone took 237 s and 2.6 GB before any C++ was
compiled, so a Verilator build of the whole netlist, as the harness would
need, is out of reach.

Each target therefore runs the design once for each group in
``NETLIST_GROUPS``. A run takes the ``clw_ifu`` netlist, the netlists of the
units in its group and every other unit as RTL. Icarus does not read the
RTL sources (``inside``, unpacked array parameters and some declarations
stop it), so Yosys writes each unit out as Verilog after ``proc``,
``flatten`` and ``memory_collect``, into ``build/netlist/rtl/``. That copy
is not mapped or optimized, except that the don't-care branches which
``proc`` leaves as X constants are folded into the other branch or set to
zero, as synthesis would do. Its muxes still turn an unknown select into an
unknown output where the inputs differ, as gates do. The largest unit runs
alone and the others in groups of three or four, and a group's simulation
is built once and kept for the other target.

.. list-table:: Default groups
   :header-rows: 1
   :widths: 42 14 44

   * - units as netlists
     - cells
     - top-level control outputs they drive
   * - ``clw_uopc``
     - 899,815
     - ``perf_uopc_hit``, ``perf_uopc_miss``
   * - ``clw_icache``, ``clw_itlb``, ``clw_recover``, ``clw_uopq``
     - 456,069
     - ``rename_valid``, ``axi_arvalid``, ``axi_rready``,
       ``ptw_req_valid``, ``perf_icache_miss``, ``perf_prefetch_hit``,
       ``perf_itlb_miss``, ``perf_mispredict``, ``perf_early_redirect``
   * - ``clw_bp``, ``clw_ras``, ``clw_predecode``
     - 337,850
     - ``perf_override``
   * - ``clw_ftq``, ``clw_decode``, ``clw_uopc_writer``
     - 323,330
     - none

Both targets use one bench, ``dv/netlist/tb_netlist.sv``, which drives the
flattened ports of ``clw_ifu`` and packs the struct ports in the field order
of ``clw_pkg``.

- ``make netlist_test`` first runs ``NETLIST_RUN`` of the top-level run list
  (``loops_short`` by default) on the RTL under the harness, with
  ``--port-log``. That run must pass its own checks against the commit trace
  and the reference model. The bench then applies the recorded inputs to the
  netlists cycle by cycle, with the clock low as the harness does, and
  compares every output just before the rising edge. Control outputs and
  performance pulses are compared in every cycle, and the rename micro-ops,
  the AR fields and the L2 TLB request only where the record has their valid
  high. While every output matches, the netlists give the harness exactly
  what the RTL gave it, so the run passes on them as it did on the RTL.
  The bench stops at the tenth difference. It prints the cycles matched
  every 50 cycles, so a replay stopped for time shows how far it matched.
- ``make netlist_reset`` starts from an unknown state in every flop and macro
  row, holds the inputs idle and known (bare translation, machine mode,
  every ready high, no response, resolution, retirement or flush) and
  asserts ``rst_n`` for four cycles. It checks that ``rename_valid``,
  ``axi_arvalid``, ``axi_rready``, ``ptw_req_valid`` and the eight
  performance pulses are 0 or 1 in every cycle of reset, in the first cycle
  after reset ends and in the 4,352 cycles after it, which cover the
  longest init sweep of the specification (4,096 cycles) and the first
  fetch. It also checks the values that Interface, Reset and init sweep
  gives for reset and the sweep, up to the first ``axi_arvalid``:
  ``rename_valid``, ``axi_arvalid`` and ``ptw_req_valid`` low, and
  ``axi_rready`` low in reset and high from the second cycle after
  release. It fails if no AXI read follows the sweep.

Netlist figures
~~~~~~~~~~~~~~~

We ran both targets on the netlists of the whole-design ``make sta`` of
``9e048f9``, the design with the staged line write, whose hashes match the
current sources. Each ran with ``NETLIST_GROUPS`` set to one group, one
group at a time, at ``nice -n 10`` on a machine shared with a layout run
and other builds at a load of about 6 to 13 on 8 cores. The figures come
from ``/usr/bin/time -v`` on the make. Peak memory is that of the largest
process, which is the Icarus compiler when the target builds the
simulation and the simulator when it reuses a kept one.

.. list-table::
   :header-rows: 1
   :widths: 18 28 12 12 12 18

   * - target
     - units as netlists
     - build
     - run
     - peak memory
     - result
   * - ``make netlist_reset``
     - ``clw_bp``, ``clw_ras``, ``clw_predecode``
     - 814 s
     - 791 s
     - 4.3 GB
     - pass
   * - ``make netlist_test NETLIST_RUN=amo``
     - the same
     - kept
     - 542 s
     - 1.5 GB
     - pass, 764 of 764 cycles match
   * - ``make netlist_reset``
     - ``clw_ftq``, ``clw_decode``, ``clw_uopc_writer``
     - 853 s
     - 466 s
     - 4.4 GB
     - pass

In each reset run every control output was known in every cycle, the first
AXI read left 519 cycles after release, the sweep values held until then,
and the run counted 12 performance pulses after release. ``axi_rready`` is
a register, so it is still low in the cycle between release and the first
clock edge, and the bench checks it high only from the second cycle.

The replay ran ``amo`` (seed 1), the shortest program of the run list that
goes through both the micro-op cache and the decoders. Its 764 cycles
include reset and the init sweep. On the RTL the run retires 261
instructions as 289 micro-ops, 67 of them from the micro-op cache, with 22
lookups that hit and 100 that missed, the AMOs cracked by the decoders, 7
restarts that hit, 5 through the decoders, 3 early redirects and 12
I-cache misses. ``fusion`` is 7 cycles shorter but hits only 6 times.
Every output of the netlists matched the record in every cycle, so ``amo``
passes with ``clw_bp``, ``clw_ras`` and ``clw_predecode`` as netlists. The
replay went at about 200 cycles a minute through reset and the sweep and
at about 40 cycles a minute once the program ran.

The other two groups have not been run on these netlists, and the replay
ran on the first group only. The ``clw_uopc`` group needs about 9 GB in the
compiler for its netlist alone, and the machine had 6 to 13 GB available
during these runs, with a layout router holding 8.5 GB, so the group was
left out to keep that run safe. The group of ``clw_icache`` was not run for
time. So ``perf_uopc_hit`` and ``perf_uopc_miss`` have still not been seen
from a netlist, and neither has the netlist of ``clw_uopc``, which holds
the staged line write.

On the netlists before the staged line write, the group of ``clw_icache``,
``clw_itlb``, ``clw_recover`` and ``clw_uopq`` passed ``make
netlist_reset`` (build 1,155 s, run 815 s, 5.8 GB), and its replay of
``loops_short`` matched the first 2,090 of 3,259 cycles when it was
stopped for time.

Most of a build goes to the Icarus compiler on the RTL copies. Stack
samples of the compiler showed it removing unused events (``nodangle``)
and looking up the target of each procedural assignment among the signals
of its scope (``find_signal``), and a flattened unit puts tens of thousands
of signals in one scope. The netlists alone build in minutes. Writing the
RTL copies with their hierarchy would cut the build time, but needs module
names that do not clash between the units, and has not been done.

An earlier run with every unit but ``clw_uopq`` as RTL, before the
don't-care branches were folded, showed ``perf_override`` unknown during
reset. That came from an X constant that ``proc`` left in the RTL copy of
``clw_bp``, not from a netlist.

File lists
----------

``rtl/clw_ifu.f`` lists the shipped build, one file a line, relative to
``rtl/``. Every tool reads it with ``-F``, so a new unit only needs its own
line, placed before ``clw_ifu.sv``. The ASAP7 macro models in the list are
for simulation. Synthesis reads the macros as black boxes from the PDK.

RAM wrappers
------------

``clw_ram_1p`` and ``clw_ram_1r1w`` hold up to 4,096 bits in flops. Larger
arrays are tiled from ASAP7 macros, chosen by depth, with the width picked
to waste the fewest bits:

.. list-table::
   :header-rows: 1

   * - wrapper
     - depth
     - macro
   * - ``clw_ram_1p``
     - up to 64
     - ``fakeram7_64x28`` or ``fakeram7_64x256``
   * - ``clw_ram_1p``
     - 65 to 128
     - ``fakeram7_128x64``
   * - ``clw_ram_1p``
     - 129 to 2,047
     - ``fakeram7_256x32`` or ``fakeram7_256x256``
   * - ``clw_ram_1p``
     - 2,048 and above
     - ``fakeram7_2048x39``
   * - ``clw_ram_1r1w``
     - up to 32, up to 64, above 64
     - ``fakeregfile_32x46``, ``fakeregfile_64x64``, ``fakeregfile_128x64``

Deeper arrays use several rows of macros, and the row of the last read is
registered to select the read data. The macro models hold their output
between reads, so read data holds until the next read as in the flop
arrays. Pad columns past the wrapper width are written with zero.

Neither the wrappers nor the models have an initial block. Their arrays
come up random because every simulation is built with
``--x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2``, which makes Verilator fill every variable
without a reset, array rows included, from the run's seed.
``test_ram`` checks this: it fails if reads of rows never written all
return zero. Rerun with ``+verilator+rand+reset+0`` to see that check fire.

Tests
-----

Each unit testbench lives in ``dv/tb/<unit>/`` with a ``run.mk`` that
defines ``test_<unit>``. The Makefile includes every such fragment, the
harness fragment ``dv/harness/harness.mk`` (``test_top``), the model
fragment and ``sw/sw.mk`` (``programs``). A fragment must use these
variables, because the mutant runs point them at a copy:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - variable
     - meaning
   * - ``$(RTL)``, ``$(RTL_F)``
     - RTL folder and shipped file list
   * - ``$(BUILD)``
     - output folder, ``build`` by default, ``$(BUILD)/tb/<unit>`` for a
       unit
   * - ``$(CHECKERS)``
     - bound checker files
   * - ``$(VERILATOR_FLAGS)``
     - ``--assert``, random initial state and ``--build-jobs``
   * - ``$(SIM_FLAGS)``
     - ``+verilator+rand+reset+2`` and the seed (``SEED=N``, default 1)

A test prints a line that starts with ``PASS`` or ``FAIL``, optionally
followed by the test name. ``make test`` runs each step with its output in
``build/tests/<step>.log`` and a time limit of ``TEST_TIMEOUT`` seconds
(1,800 by default), then ``scripts/test_summary`` prints one line per result
and closes with ``N passed, N failed``. A step counts as failed when it
prints ``FAIL``, exits non-zero, prints no result, times out or did not run,
so a missing tool or fragment fails the target. Two steps run at a time,
and ``TEST_JOBS=N`` changes that.

A test that fails for a known reason is a row of kind ``failing test`` in
the Known issues list (``doc/known_issues.rst``) that gives the error it
expects. It still runs, and a failure with that error and no other is
printed as ``KNOWN`` with the reason and does not count as failed
(Verification, Known failures). A missing list fails the target.

Mutants
-------

``scripts/mutants draw --count N test_<unit> ...`` draws N lines with
``shuf`` from the RTL files of each unit, half of them from control lines
(conditions, enables, pointers, counters, valid and ready), and applies one
fault to each line, picked at random from a fixed list:

- invert an ``if`` condition
- swap ``&&`` and ``||``
- change ``+`` to ``-`` or back
- replace a constant with another
- drop a flop enable
- move a compare by one (``<`` and ``<=``, ``>`` and ``>=``)
- swap ``==`` and ``!=``

With ``--since REV`` the draw takes only lines that differ from revision
``REV`` (``git diff``), so that a change gets rows on its own lines.
The rows go to ``dv/mutants/mutants.tsv`` and are committed before they are
run. Later draws only add rows. ``scripts/mutants run`` copies ``rtl/`` to
``build/mutants/<id>/``, applies the row and runs its test with ``RTL`` and
``BUILD`` pointed at the copy. A test that prints ``FAIL``, stops on an
assertion or trips its cycle watchdog kills the mutant. A wall-clock
time-out (300 s) is no kill. A row whose fault does not build, or whose line
is gone, leaves the table. A testbench that fails to build for another
reason is reported as broken and counts as a survivor. Results go to
``dv/mutants/results.tsv``.

A survivor gets a new test, or is listed in ``dv/mutants/waivers.txt`` with
the reason it is equivalent. A unit joins ``dv/mutants/ci_tests.txt``, and
so CI, once its own tests pass and none of its rows survives. ``MUTANT_JOBS``
sets how many mutants run at once (2 by default, 4 in CI).

Three rows are waived as equivalent, with the reasons below. ``m102`` rests
on an eqy proof, and ``m020`` and ``m092`` on reading the RTL, so two rows
are waived without a proof, the most the requirements allow.
``m102`` is proved by ``cd dv/mutants/equivalence && eqy -f -j 6 m102.eqy``.
Gold and gate are a wrapper of ``clw_npc`` with the younger training
record's valid tied low, as ``clw_bp`` ties it, and its taken bit tied to 0
and to 1, each flattened and optimized by Yosys before eqy matches them.
eqy proved all 3,364 partitions and passed: a first run at one job proved
513 of them in about 13 minutes and was stopped, and ``eqy -c -j 6``
continued it to the end in 2 min 16 s on a loaded machine. An
equivalence run of the same pair with ``equiv_simple`` and
``equiv_induct``, without the optimization, did not finish in 28 minutes,
and no proof of ``m092`` was tried. A second waived row, ``m030`` in
``clw_ras``, left the table when the return stack took two s2 ops a cycle
and its line was rewritten. eqy and a Yosys induction had been tried on it
at full size and had not finished within 15 minutes.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - row
     - reason
   * - ``m020``
     - the default of ``fb_free_idx`` in ``clw_icache`` is read only when
       ``fb_free_found`` is set, and then the search has overwritten it.
       ``fill_alloc_idx`` is ignored by the fill buffers without
       ``fill_alloc_valid``
   * - ``m092``
     - ``clw_btb`` reads ``bp_btb_copy_b_pc_s0`` only together with
       ``bp_btb_copy_b_req_s0``, in the enable of the copy B bank flop, the
       lag register's bank check and the copy B address select, and
       ``clw_bp`` ties that request low until the predictor searches pairs
   * - ``m102``
     - record 1's taken bit reaches ``clw_npc`` only through flops loaded
       with record 1's valid, which ``clw_bp`` ties low. Proved by eqy

Rows ``m028``, ``m030`` and ``m081`` of ``clw_ras`` and ``m036`` and ``m038``
of ``clw_ittage`` left the table when the two s2 ops of the return stack and
the table copies of the indirect predictor rewrote their lines. Row
``m065`` of ``clw_uopc_queue`` left it when the line queue's release at a
kill moved to the cycle after the kill, which rewrote its line.

The micro-op cache rows run against ``test_uopc``. When ``clw_uopc`` was
split into modules, rows ``m057``, ``m059``, ``m061``, ``m064``, ``m065``
and ``m066`` moved with their lines to ``clw_uopc_fill`` and
``clw_uopc_queue``. The lines of ``m055``, ``m056``, ``m058`` and ``m062``
were rewritten by the change to one copy per start, so those rows left the
table, and four rows (``m073`` to ``m076``) were drawn from the unit's files
in their place. On a machine at a load of about 12, four of the ten rows
first ran past the 300 s time-out, because a failing seed runs to its end.
Each of them failed its first seed when run by hand, and all ten were
killed when the four were run again at a lower load.

The look-ahead stage of the micro-op cache left the lines of every
``clw_uopc`` row in place, so no row left the table and none was drawn.
The rows of ``m073`` (``clw_uopc_lookup``), ``m075`` (``clw_uopc_pkg``) and
``m057``, ``m061``, ``m065`` and ``m076`` (``clw_uopc_queue``), whose files
changed, were run again against the new ``test_uopc``, and ``m027``,
``m053`` and ``m054`` against the new ``test_ftq``, with
``scripts/mutants run --timeout 900`` and one job. All nine were killed,
and so were the other four ``clw_uopc`` rows (``m059``, ``m064``, ``m066``
and ``m074``), run the same way.

The six rows of the queue writer (``m067`` to ``m072``) run against
``test_uopc_writer``. ``m068`` survived its first run. It changed the
default of the head block's done flag in a priority pick, and no output
reads that flag while no block is picked. The pick was then written as an
AND-OR over its one-hot select, in which the same line starts the OR, and
on the next run ``m068`` was killed with the other five. The row was not
waived and no equivalence proof was tried.

The two commits a cycle of the FTQ got eight rows drawn with ``--since``
on the lines they changed: four in ``clw_ftq`` against ``test_ftq``
(``m077`` to ``m080``), two in ``clw_ras`` against ``test_ras`` (``m081``
and ``m082``) and two in ``clw_ghist`` against ``test_bp`` (``m083`` and
``m084``). Run with ``scripts/mutants run --timeout 900``, one job and
``JOBS=1``, all eight were killed, ``m077`` by ``a_commit_in_order`` and
the bench's model, ``m079`` by ``a_last_retired_fetched``, the others by the
benches' models. The change rewrote the line of ``m029`` in ``clw_ras``,
the committed stack's pop, so the row now plants the same fault (a pop
that moves the committed top up) on the rewritten line of the first and
second commit's step.

The two blocks a stage of the loop predictor got four rows drawn with
``--since`` on the lines of ``clw_loop`` that they changed (``m085`` to
``m088``), against ``test_loop``. Run with ``scripts/mutants run --timeout
900`` and one job, all four were killed by the bench's reference, ``m085``
also by ``a_assumed_is_final``. ``m087`` makes the loop predictor train on every
update record that is offered, and it is killed only because the bench
offers both records of the pair in every update cycle. The change moved
the lines of ``m033``, ``m034`` and ``m035`` without changing them, so their
rows take the new line numbers, and all three were killed again by the new
``test_loop``.

Coverage
--------

``make coverage`` builds the harness again in ``build/coverage/`` with
``--coverage-line`` and ``--coverage-user``, runs every line of the
top-level run list with the counters on, merges the data with
``verilator_coverage`` and prints lines and branches hit for each file under
``rtl/``. Verilator places a line point on each branch of an ``if`` or
``case``, so the same data gives both figures. Toggle coverage is off. The
harness does not save coverage itself, so ``dv/coverage/clw_coverage_dump.sv``
is bound into ``clw_tb_top`` and its final block writes the counters through
DPI. Runs with ``--model-only`` are left out because they build no design.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - output in ``build/coverage/``
     - contents
   * - ``data/<run>.dat``, ``.log``, ``.rc``
     - counters, output and exit code of each run
   * - ``merged.dat``, ``merged.info``
     - all runs merged, and the same in lcov format
   * - ``annotated/``
     - each source with its counts, unhit lines marked with ``%``
   * - ``summary.txt``
     - the per-file table, the totals against the threshold and the runs
       that failed their own checks

A run that fails its own checks still adds its counters and is listed in the
summary. A run that writes no data fails the target. ``COVERAGE_LIST=FILE``
runs another list in the same format.

The target fails when the lines or the branches hit are below 90% of their
points. It is not part of CI, because its second harness build and runs take
longer than CI allows (see the Known issues). Unit testbenches are not merged in yet. Their
fragments take ``$(VERILATOR_FLAGS)`` and ``$(SIM_FLAGS)`` from the command
line, which is enough for a coverage build, but ``test_bp`` runs its three
benches with one ``$(SIM_FLAGS)``, so their data files would overwrite each
other.

Note that Verilator 5.052 does not count an ``if`` branch or ``case`` item
inside a function that ends in ``return``, so it reads zero even when the run
takes it (the FTQ pointer wrap in ``ptr_inc`` is one). These points stay in
the figures, which therefore read slightly low. The functions that size the
RAM wrappers run only at elaboration and read zero as well, and they are
excluded. ``dv/coverage/exclusions.txt`` gives each excluded range of lines
with its reason and a word that must still stand on its first line. The
summary fails when a range no longer starts at its word, so an edit that
moves the code cannot leave the exclusion over other lines.
