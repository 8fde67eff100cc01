Build and Continuous Integration
================================

Every flow is started from the repository root through ``make``. The RTL is read through two file
lists, ``rtl/arx_rx.f`` for the design and ``rtl/arx_sva.f`` for the bound SystemVerilog checkers.
``BUILD`` selects the size, and every output is written under ``build/``.

.. list-table:: Build variables
   :header-rows: 1

   * - variable
     - default
     - meaning
   * - ``BUILD``
     - ``small``
     - ``small`` sets ``LANES`` to 72, ``large`` sets it to 144
   * - ``BUILD_DIR``
     - ``build/$(BUILD)``
     - simulation binaries and logs of the selected build
   * - ``VERILATOR``, ``SLANG``, ``YOSYS``, ``PYTHON``
     - names on ``PATH``
     - tool commands
   * - ``UNIT``, ``UNIT_LANES``
     - ``arx_top``, 144
     - design and lane count of ``make synth-unit``

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - target
     - action
   * - ``test``
     - Runs ``test-top`` and ``test-unit`` for the selected build. The unit testbenches (equalizer,
       slicer, ingress, timing correction, sequencer, decoder, clock loop and register file) run at ``LANES`` on
       three seeds, the detector bench at 72 lanes in the small build only, the equalizer, slicer and
       detector benches also at 18 lanes in the small build, and the top-level cases run ``arx_sim``
       from ``dv/tests/cases/top_tests.txt`` in parallel, ``TOP_JOBS`` at a time (default the number
       of processors), each with a time-out of ``TOP_TIMEOUT`` seconds (900) that fails the case.
   * - ``test-build``, ``test-build-all``
     - Compile the simulator and testbenches of the selected build, or of both shipped builds under
       one job server.
   * - ``test-top-long``
     - Runs the cases of ``dv/tests/cases/top_long.txt``, which are too long for CI.
   * - ``formal``
     - Proves with SymbiYosys the add-compare-select step of the detector at two states
       (``formal-acs``), the sequencer's stage order and enables (unbounded) and its stage bounds
       (k-induction under stage limits of at most 30 cycles, ``formal-seq``), and that a commit at the
       rx_clk end of the register file lands whole or not at all (unbounded, ``formal-csr``). A task
       that does not end in PASS, or whose model lacks the bound checker, fails the target.
   * - ``formal-equiv``
     - Proves with eqy that mutant rows M38 and M44 are equivalent to the design, each on a copy with
       the row applied, and fails unless both end in PASS. Outside CI, about six minutes.
   * - ``coverage``
     - Builds the unit testbenches and the small-build simulator with line and branch coverage
       (``coverage-build``), runs the unit testbenches and the top-level cases, prints the figures
       per unit and checks the cover points of the verification plan. It fails when a run fails or
       leaves no data, when a line of the data is not understood, when lines or branches of the RTL
       are under 90 percent, or when a cover point is missed.
   * - ``model-checks``
     - Checks the float model against theory and its two detectors against each other, and runs the
       short case of the detector invariant (``invariant-short``).
   * - ``invariant``
     - Runs the detector invariant, sliding block against full-length Viterbi on the bit-exact model,
       with 10 million symbols per case. Outside CI.
   * - ``lint``
     - Runs Verilator ``--lint-only -Wall`` and slang on ``arx_top`` with both file lists, once for
       each shipped build (72 and 144 lanes), and checks that the generated register files match
       ``sw/regmap.tsv`` and that every reset define of ``rtl/include/arx_defs.vh`` named in the
       table's ``reset define`` column holds the field's reset value. Any warning fails the target.
   * - ``elab``
     - Reads the design into Yosys for both shipped builds and fails on an inferred latch, a
       combinational loop, an undriven net or a net with more than one driver.
   * - ``mutants``
     - Applies every mutant marked for CI in ``dv/mutants/mutants.tsv`` to its own copy of the RTL and
       runs the test named in its row.
   * - ``synth-unit``
     - Synthesizes ``UNIT`` at ``UNIT_LANES`` with OpenROAD-flow-scripts for ASAP7 and prints the
       cell count and the slow-corner timing summary.
   * - ``synth``
     - Synthesizes and times the large build of ``arx_top`` hierarchically.
   * - ``pnr``
     - Lays out every unit of the small build with OpenROAD-flow-scripts for ASAP7 and checks the
       final reports (Layout). Outside CI.
   * - ``sweep``
     - Writes the SER curve of the selected build on the flat channel.
   * - ``jitter-study``
     - Runs the floating-point model's study of SER against clock-loop delay under sinusoidal jitter.
   * - ``clean``
     - Removes ``build/``.

``jitter-study`` installs SciPy through pip when it is missing, because the float model imports it.

Lint
----

Verilator waivers are kept in ``rtl/lint_waivers.vlt``, each with its reason above it. slang is run
with ``-Weverything -Werror`` less three warning groups, whose reasons are given in the Makefile.

.. list-table:: slang warning groups that are not enabled
   :header-rows: 1

   * - group
     - reason
   * - ``sign-conversion``
     - Concatenations and part-selects are unsigned in Verilog-2005, so every signed wire fed by one
       would warn.
   * - ``arith-op-mismatch``
     - Indexed part-selects multiply a narrow index by an integer width.
   * - ``incomplete-return``
     - Functions return through assignments to their own name, which the check does not follow.

Elaboration
-----------

The Yosys script is ``syn/elab.ys``. The design is read with ``read_slang``, which flattens the
hierarchy, so the loop check also sees paths that cross unit boundaries. After ``hierarchy -check``
and ``proc``, any ``$dlatch``, ``$adlatch``, ``$dlatchsr`` or ``$sr`` cell fails the target, and
``check -assert`` fails it on a logic loop, an undriven net in use or a conflicting driver. The
checks run on word-level cells before technology mapping, so a loop is reported per bit range and
the large build needs no gate-level netlist. Only the design list is read, because the bound checkers
are not part of the netlist.

A function that is called from more than one process must be declared ``automatic``. The frontend
gives the variables of a static function one net for the whole module, and the driver check reports
that net as multiply driven.

The equalizer unrolls its partial products in procedural loops, so the frontend's unroll limit is
raised to 1,000,000 in ``make elab`` and in synthesis. The two builds are read in parallel.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate one-line faults. Each fault is applied
to a copy of ``rtl/`` under ``build/mutants/<id>/`` and never to the product. The table is written
by ``scripts/draw_mutants.py``, which draws lines with ``shuf`` from a seeded random source across the
unit folders, half of them in control logic. A statement counts as control logic when it is a branch
or names a state, flag, counter, enable, commit or lock signal. For each line the script takes the
first operator of its fixed list that applies, starting at a position set by the row number, and
keeps the fault only if Verilator lints the unit without a new warning.

.. list-table:: Fault operators, in order
   :header-rows: 1

   * - operator
     - change
   * - ``eq-to-ne``, ``ne-to-eq``
     - ``==`` and ``!=`` exchanged
   * - ``land-to-lor``, ``lor-to-land``
     - ``&&`` and ``||`` exchanged
   * - ``and-to-or``, ``or-to-and``
     - ``&`` and ``|`` exchanged
   * - ``add-to-sub``, ``sub-to-add``
     - ``+`` and ``-`` exchanged
   * - ``lt-to-le``, ``gt-to-ge``, ``ge-to-gt``, ``le-to-lt``
     - comparison boundary moved by one
   * - ``drop-not``
     - the first ``~`` or ``!`` removed
   * - ``constant-off-by-one``
     - the first sized constant moved by one, or a binary constant's low bit inverted
   * - ``swap-mux``
     - the two results of a conditional operator exchanged
   * - ``ashr-to-lshr``
     - ``>>>`` replaced by ``>>``
   * - ``xor-to-xnor``
     - ``^`` replaced by ``~^``

.. list-table:: Table columns
   :header-rows: 1

   * - column
     - content
   * - ``id``
     - row name, ``M01`` upward
   * - ``unit``, ``file``, ``line``
     - where the fault is applied
   * - ``class``
     - ``control`` or ``data``
   * - ``operator``, ``old``, ``new``
     - the operator and the whole statement before and after
   * - ``build``
     - make target of the test binary, built inside the copy
   * - ``test``
     - command that runs the test inside the copy
   * - ``ci``
     - ``yes`` when the unit's own tests pass and the row runs in ``make mutants``
   * - ``waiver``
     - ``-``, or the reason why a survivor is accepted (at most two rows)
   * - ``note``
     - why a row is not in CI

The table is committed before any run. A row leaves it only when it does not build or its line is
gone, and later draws only append rows. A later draw that replaces rows of one class sets the number
of control rows with ``--control`` and uses a seed of its own.

Each row is judged by the unit testbench of its unit, or by a top-level case of ``arx_sim`` for the
units without a testbench of their own (table stage, adaptation, calibration). The ``ci`` column
and the note of each row give its state in this revision.

``scripts/run_mutants.py`` first builds and runs every distinct test on an unmutated copy and stops
when one of them fails. It then builds each mutant's test in the mutant's own copy and runs it once.
The mutant is killed when the test exits with an error, which covers a failed check, an assertion and
the watchdog. A build error, a build or run past its time limit, a run that ends without a PASS line
and a line that can no longer be found are reported as such and are not kills. The runner prints one
line per row and fails when any row is neither killed nor waived. Rows that are not in CI are listed
with their note. Test binaries in the copies are compiled with ``-O0`` and through ccache, because
the C++ compile takes most of the time of a mutant and the runs are short. The copies differ in one
line, so most objects of a copy come from the cache.

Synthesis
---------

Synthesis uses OpenROAD-flow-scripts from ``$FLOW_HOME`` with the ASAP7 platform, configured by
``syn/config.mk`` and constrained by ``syn/constraint.sdc``. The configuration reads the RTL with the
slang frontend. Every run reads the whole design list, and only the modules below the chosen top are
elaborated. The frontend gives every instance a module of its own, so before synthesis
``syn/merge_copies.tcl`` merges modules whose netlists are identical, and with
``SYNTH_HIERARCHICAL=1`` each repeated module (an equalizer lane group, a detector decoder, a
calibration slice) is synthesized once. Modules under the platform's ``SYNTH_MINIMUM_KEEP_SIZE`` are
flattened into their parent. The flow's default adder map is disabled and timing is reported at the slow
corner (WC), with the fast corner (BC) used for hold.

.. list-table:: Constraints
   :header-rows: 1

   * - item
     - value
   * - rx_clk period (``clk`` on a unit)
     - 2711 ps
   * - pclk period
     - 10000 ps
   * - input and output delay, maximum
     - 20 % of the period of the port's clock
   * - input and output delay, minimum
     - 5 % of the period of the port's clock
   * - pclk ports
     - ``presetn``, ``s_apb_*``, ``irq``

rx_clk and pclk are declared asynchronous, because they meet only inside the synchronizer and
handshake wrappers. ``make synth-unit`` and ``make synth`` set ``ARX_UNBUFFERED_RESET``, which makes
the reset ports and the paths from the reset synchronizer registers false paths. The reset nets are
not buffered before placement, so a synthesis-only run times the data pins and leaves the reset
network to the placed design.

After the flow's report, ``syn/unit_timing.tcl`` writes ``synth_units.rpt`` with the cells, endpoints,
failing endpoints, worst setup slack and worst path of every instance of the top.
``syn/synth_summary.py`` reads the reports and prints the design figures and the per-unit table. It
fails when a report or a section is missing, when the unit cells do not add up to the total, or when
the worst unit slack differs from the design's. ``SYN_THREADS`` (2) sets the thread count of the
timing steps.

Results
-------

The figures below were measured on an 8-core host shared with other jobs. ``make synth`` ran on a copy
of the design taken before the table stage, the detector, adaptation and calibration were at the top,
and took about 97 minutes (67 in Yosys). Its fastest rx_clk period is 2,143 ps, and no unit has a
negative setup slack. The worst path runs from the tentative slicer's decisions into the clock loop's
timing detector.

.. list-table:: ``make synth``, large build, slow corner, per unit of ``arx_top``
   :header-rows: 1

   * - unit
     - cells
     - worst setup slack, ps
   * - ``u_ffe``
     - 796,409
     - +1,509
   * - ``u_slicer``, ``u_slicer_final``
     - 192,646 each
     - +1,132, +1,134
   * - ``u_ingress``
     - 139,235
     - +1,370
   * - ``u_retime``
     - 62,737
     - +1,166
   * - ``u_cdr``
     - 35,323
     - +568
   * - ``u_decode``
     - 2,887
     - +2,326
   * - ``u_seq``
     - 2,046
     - +1,884
   * - top-level cells
     - 263
     - +2,061
   * - whole block
     - 1,424,192
     - +568

.. list-table:: Unit synthesis at the slow corner, 144 lanes (``make synth-unit UNIT=<unit>``)
   :header-rows: 1

   * - unit
     - cells
     - worst setup slack, ps
   * - ``arx_ingress``
     - 145,096
     - +656
   * - ``arx_ffe``, hierarchical
     - 791,324
     - +1,224
   * - ``arx_table``
     - 9,078
     - +1,400
   * - ``arx_slicer``
     - 170,050
     - +833
   * - ``arx_retime``
     - 62,923
     - +876
   * - ``arx_cdr``
     - 35,673
     - +136
   * - ``arx_decode``
     - 3,046
     - +1,899
   * - ``arx_seq``
     - 3,040
     - +1,382
   * - ``arx_tical``
     - 161,411
     - +577
   * - ``arx_adapt``
     - 23,236
     - +996
   * - ``arx_csr``
     - 14,596
     - +1,769
   * - ``arx_mon``, four ``fakeram7_256x32`` macros
     - 20,564
     - +1,373
   * - one detector stage (two ACS steps) in a register wrapper
     - 11,593
     - +1,142
   * - one detector decoder in a register wrapper, earlier compare form
     - 294,024
     - +982

The two detector rows were synthesized with the ``synth-unit`` recipe in a separate folder around a
register wrapper. ``arx_ffe``, ``arx_tical`` and ``arx_adapt`` were measured on earlier revisions
(``arx_ffe`` and ``arx_tical`` are unchanged since, and ``arx_adapt`` differs only by a ``$clog2`` in
place of a log2 function), and every other row on the present design. The worst path of ``arx_cdr``
runs from the tentative decisions into the timing detector's word sum.

The synthesis of ``arx_mlse`` at 144 lanes stopped when the host ran out of memory, so the detector
has no figure of its own. A ``make synth`` of a later copy, with the detector, adaptation and
calibration at the top but before the register file and monitors, synthesized the whole block in
2 hours 14 minutes (3,834,100 cells), and the flow's timing report was then killed at 19.2 GB of
memory, so that run has no slack figure.

The register file's crossings are cut by ``set_clock_groups -asynchronous``. Every path between the
domains ends at a synchronizer or starts at a bus that a handshake holds stable for at least two
cycles of the receiving clock. ``p_rst_n`` is a pclk port of ``arx_csr`` when it is synthesized
alone.

Layout
------

``make pnr`` lays out every unit of the small build on its own through the stock flow of
OpenROAD-flow-scripts (``make -f $FLOW_HOME/Makefile``), from synthesis to the final report, with the
unit as ``DESIGN_NAME``. The configuration is ``syn/pnr/config.mk`` and the constraints are
``syn/constraint.sdc``, the same file as for synthesis. The target fails at once when ``FLOW_HOME``
does not hold the flow's makefile, and it is not part of CI.

The configuration reads the RTL as synthesis does (slang frontend, the whole design list, merged
copies, no adder map) and synthesizes the unit flat. Timing is at the slow corner (``CORNER = WC``),
and the fast corner is loaded beside it (``CORNERS = WC BC``) for the flow's timing and hold repair.
The hold and setup margins are the flow's defaults. The die is sized for a
core utilization of 40 percent and a placement density of 0.55. The four ``fakeram7_256x32``
histogram RAMs of ``arx_mon`` are placed as macros with a halo of 2 um, and their LEF and Liberty
views are added to every run.

.. list-table:: Layout variables
   :header-rows: 1

   * - variable
     - default
     - meaning
   * - ``PNR_SIZE_<unit>``
     - table below
     - top parameters of the unit, as ``NAME value`` pairs
   * - ``PNR_THREADS``
     - 2
     - ``NUM_CORES`` of each run
   * - ``FLOW_HOME``
     - none
     - the ``flow`` folder of OpenROAD-flow-scripts

Each unit has its own target (``make pnr-<unit>``), so units can run side by side with ``make -j``.
``make pnr-sizes`` prints the size table and ``make pnr-check`` checks the reports that are already
there. Results are written under ``build/pnr``, in folders named by the unit and its parameters.

Sizes
~~~~~

A unit is laid out whole when it has fewer than 40,000 cells at 72 lanes, and otherwise at a
smaller size chosen through its own parameters. The sizes are set in the Makefile
(``PNR_SIZE_<unit>``). A reduced size keeps every kind of path of a unit whose lanes are
independent copies. The slicer's prefix over the word is an exception: its depth is the base-2
logarithm of the lane count, so at 8 lanes it has three of the seven levels of the 72-lane word.

.. list-table:: Layout sizes
   :header-rows: 1

   * - unit
     - parameters
     - reason
   * - ``arx_seq``, ``arx_decode``, ``arx_csr``, ``arx_mon``, ``arx_adapt``, ``arx_cdr``
     - ``LANES 72``
     - whole
   * - ``arx_table``
     - none (the unit has no lane parameter)
     - whole
   * - ``arx_retime``
     - ``LANES 8``
     - 40,523 cells at 72 lanes
   * - ``arx_ingress``
     - ``LANES 4``
     - about 72,000 cells at 72 lanes, from the 144-lane synthesis
   * - ``arx_slicer``
     - ``LANES 8``
     - about 85,000 cells at 72 lanes, from the 144-lane synthesis
   * - ``arx_tical``
     - ``LANES 36``
     - the calibration has 36 slices, so 36 lanes is its smallest size
   * - ``arx_ffe``
     - ``LANES 15``
     - the previous word's tail is 15 samples long, so 15 lanes is its smallest size
   * - ``arx_mlse``
     - ``LANES 4 DECODERS 1 BLOCK 4 ACQ 2 TRUNC 1``
     - every lane must be read by a decoder, and with one decoder no window shorter than seven
       steps (four stages) elaborates

The reduced lane counts were chosen for a run time of under an hour on one processor of the shared
host, which ran two to three jobs per processor during the runs below. At that load a unit of
2,000 to 3,000 cells took about 45 minutes, most of it in the detailed router.

Constraints
~~~~~~~~~~~

Layout uses the constraints of synthesis without ``ARX_UNBUFFERED_RESET``, so the reset ports are
timed like every other data port once the flow has buffered the reset nets. Every input and output
port other than the clocks has a minimum and a maximum delay in the domain of its clock. The only
exception is the asynchronous clock group of ``arx_csr``, whose reason is given in the constraint
file.

Check
~~~~~

After the flow's final report, ``syn/pnr/corners.tcl`` reads the final database, its constraints
and the parasitics extracted by OpenRCX (``6_final.spef``) and writes ``7_corners.rpt``: the cells
and their area (fillers, tap cells and spacers left out), routed and unrouted signal nets, the port
counts, the ports that lack a minimum or a maximum delay in the applied constraints, and the worst
setup and hold slack at WC and at BC. The worst paths of each corner are written beside it. The
flow's own final report (``6_finish.rpt``) gives one worst setup slack over both corners and no
worst hold slack, so the script asks for each corner by name.

``syn/pnr/check_layout.py`` reads that report, the router's DRC count (``5_2_route.json``) and the
step logs, and prints one row per unit with the run time and the peak memory of the largest step.
It fails on a negative slack, an unrouted net, a router DRC violation or a port without both
delays, and also when a report or a field is missing, a line cannot be parsed, the report does
not end with its end line or it is older than the final database.

Layout results
~~~~~~~~~~~~~~

The runs below were made with ``make pnr-<unit> PNR_THREADS=1`` on the RTL and flow settings of
revision ab2ab49, four to six units at a time under a common memory limit of 10 GB, on the shared
8-core host. Each flow step ran at 30 to 45 percent of one processor because of the host's load.
Run time is the sum of the flow steps and peak memory is that of the largest step.

.. list-table:: Layout of the small build, ``make pnr-<unit>``, checked by ``make pnr-check``
   :header-rows: 1

   * - unit
     - size
     - cells
     - area, um2
     - setup WC, ps
     - hold WC, ps
     - setup BC, ps
     - hold BC, ps
     - routed nets, unrouted, DRC
     - run time
     - peak memory
   * - ``arx_seq``
     - whole
     - 3,127
     - 377.9
     - +1,345.6
     - +33.9
     - +1,797.9
     - +51.6
     - 3,354, 0, 0
     - 47 min
     - 2.4 GB
   * - ``arx_decode``
     - whole
     - 2,104
     - 282.3
     - +1,762.6
     - +9.6
     - +1,958.9
     - +74.3
     - 2,386, 0, 0
     - 42 min
     - 2.1 GB
   * - ``arx_table``
     - whole
     - 9,439
     - 1,250.0
     - +1,074.5
     - +64.3
     - +1,939.6
     - +56.1
     - 9,455, 0, 0
     - 37 min
     - 6.0 GB

The worst hold slack of the sequencer and the decoder is at the slow corner, on a path from an
input port, where the clock tree is slower than the port's minimum delay assumes. The detailed router of ``arx_table`` ran with four threads in 11 minutes
and reached 6.0 GB. A first attempt with one thread had come down to five violations after 88
minutes when the memory limit stopped it, together with the router of ``arx_csr`` beside it, so
the routers now run one at a time.

The other units had no final result when this revision was written. Their state, with the worst
slack that the flow estimates after global routing (over both corners, before detailed routing),
is:

.. list-table:: Units without a layout result
   :header-rows: 1

   * - unit
     - size
     - cells after global routing
     - setup, hold after global routing, ps
     - state
   * - ``arx_csr``
     - whole
     - 17,061
     - +1,487.6, +12.9
     - detailed routing, second attempt (the first, with one thread, was stopped by the memory
       limit after 54 minutes with 2,848 violations in its first pass)
   * - ``arx_mon``
     - whole, four macros
     - 13,735
     - +1,071.3, +12.7
     - waiting for the router (a first attempt with one thread was stopped to free memory with
       2,447 violations in its second pass)
   * - ``arx_adapt``
     - whole
     - 19,170
     - +633.0, +16.6
     - waiting for the router
   * - ``arx_cdr``
     - whole
     - 27,823
     - +295.9, +33.4
     - waiting for the router
   * - ``arx_retime``
     - ``LANES 8``
     - 21,736
     - +801.8, +14.2
     - waiting for the router
   * - ``arx_ingress``
     - ``LANES 4``
     - 5,113
     - +699.1, +29.2
     - waiting for the router
   * - ``arx_slicer``
     - ``LANES 8``
     - 9,041
     - +1,035.9, +32.6
     - waiting for the router
   * - ``arx_tical``, ``arx_mlse``
     - as above
     - not synthesized yet
     - none
     - waiting, to run alone after the others
   * - ``arx_ffe``
     - ``LANES 15``
     - not run
     - none
     - about 80,000 cells at its smallest size, scaled from the 144-lane synthesis, which is
       beyond what the memory limit allows for one router

``arx_retime`` has 20,808 cells after synthesis at 8 lanes against 40,523 at 72, so most of it does
not scale with the lane count. A figure in this section is a result only where the first table
gives it.

Coverage
--------

The coverage builds are kept in ``build/coverage/small`` and are made by the rules of the test builds
with ``--coverage-line --coverage-user``, the configuration ``dv/coverage/arx_coverage.vlt`` and a
bound module (``dv/coverage/arx_coverage_dump.sv``) whose final block writes the data of each run
to ``build/coverage/data``. The configuration turns coverage off in the bound checkers and the
coverage files. Verilator registers every coverage point in one set-up function, about 14,000 calls
long in the top-level simulator, which GCC had not compiled after six minutes at -O1. The coverage
builds therefore compile the code that runs once at -O0 (``OPT_SLOW``), where the set-up function
takes 16 s, and the evaluation code at -O1.

Before the merge, the hierarchy, page and point number are removed from the keys of every data file,
so that ``verilator_coverage --write`` adds up each source point over instances, parameter copies and
runs. The merged data, the lcov file, the annotated sources and the list of uncovered lines and
branches (``uncovered.txt``) are written to ``build/coverage``. The summary exits with status 2 when
the only fault is a figure under the target.

.. list-table:: ``make coverage`` with three jobs and ``TOP_JOBS=3`` on a shared 6-core host
   :header-rows: 1

   * - step
     - wall time
     - processor time
   * - ``coverage-build`` from a clean tree, of which 83 s verilate the top level
     - 459 s
     - 1,148 s
   * - runs, merge, report and cover points
     - 200 s
     - 548 s

Continuous integration
----------------------

CI runs ``bash .ci/run`` in a fresh clone, with an empty ``HOME`` and no standard input. The script
installs make, g++, pip, coreutils and ccache through apt when they are missing, fails when Verilator
5.052, slang, Yosys, SymbiYosys or Yices is missing, installs SciPy through pip and then runs:

.. code-block:: sh

   make lint && make test BUILD=small && make test BUILD=large && make elab && make formal \
     && make model-checks && make coverage && make mutants

While lint runs, ``make test-build-all`` compiles the simulators and testbenches of both builds in the
background under one job server, with its log in ``build/test-build.log``, and the first test step
waits for it. In the same way ``make coverage-build`` compiles the coverage simulators beside elab,
formal and model-checks, which keep at most two processors busy, and the coverage step waits for
it. Verilated builds are compiled one generated file at a time at -O1, which takes less than half
the compile time of -O2 with no slower runs, and mutant copies at -O0. Each step prints
its own time, and the run fails at the first step that fails.

A run of ``bash .ci/run`` in a clean clone with an empty ``HOME`` on the 8-core host took 26 minutes
(1,569 s), within the aim of about 30 minutes. The steps took: lint 195 s, with ``make
test-build-all`` beside it ending 509 s after the start, test of the small build 70 s (46 cases),
test of the large build 134 s (46 cases), elab 173 s, formal 46 s, model-checks 19 s, coverage
110 s after ``make coverage-build`` (238 s, beside elab, formal and model-checks) and mutants 505 s
(29 of 31 killed, two waived as equivalent). The run was made on the revision before the last
documentation change. Before the file-by-file build at -O1 the same steps took 35 minutes.

A run of an earlier revision, with 38 top-level cases and no coverage step, pinned to two cores with
taskset while the other jobs of the host were kept on the other six cores, took 63 minutes
(3,776 s), within the aim of 120 minutes. Its steps took: lint 274 s, with ``make test-build-all`` ending 1,924 s after the start,
test of the small build 265 s, test of the large build 512 s, elab 151 s, formal 47 s,
model-checks 23 s and mutants 850 s. The other six cores ran compiles and simulations throughout.
The coverage step and the eight cases added since have not been timed on two cores.
