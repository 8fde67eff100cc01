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
     - design and lane count of ``make synth-unit`` and ``make synth-hier``
   * - ``SYN_THREADS``, ``SYN_JOBS``
     - 2, 1
     - threads of a synthesis or timing tool, and timing runs of repeated blocks side by side
       (the threads are shared among them)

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
       rx_clk end of the register file lands whole or not at all, and that a copy loaded from the
       next value holds the settings in force at every edge (unbounded, ``formal-csr``). A task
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
     - Synthesizes the large build of ``arx_top`` and signs off its setup timing by hierarchy
       (``synth-hier`` at 144 lanes). Hold is left to ``pnr``.
   * - ``synth-hier``
     - Runs ``synth-netlist`` and then ``synth-timing`` for ``UNIT`` at ``UNIT_LANES``.
   * - ``synth-netlist``, ``synth-timing``
     - Synthesize the hierarchical netlist, or time an existing one by hierarchy and print the
       summary.
   * - ``synth-compare``
     - Times the netlist of a ``synth-hier`` run flat through the worst boundary pins of its
       repeated blocks and compares the slacks with the hierarchical figures. For reduced sizes only.
   * - ``pnr``
     - Lays out every unit of the small build with OpenROAD-flow-scripts for ASAP7 and checks the
       final reports (Layout). Outside CI.
   * - ``sweep``
     - Writes the SER curve of the selected build on the flat channel.
   * - ``grades``
     - Measures the SER of each reliability grade on the flat and optical channels, with and without
       a gain write, and fails when a higher grade has a higher SER (Reliability grades). Outside CI.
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
units without a testbench of their own (table stage, adaptation, calibration, monitors). The ``ci``
column and the note of each row give its state in this revision.

``scripts/run_mutants.py`` first builds the test binaries of all selected rows in one unmutated copy
(``build/mutants/baseline/``), runs every distinct test there and stops when one of them fails. It
then builds each mutant's test in the mutant's own copy and runs it once. The mutant is killed when
the test exits with an error, which covers a failed check, an assertion and the watchdog. A build
error, a build or run past its time limit, a run that ends without a PASS line and a line that can
no longer be found are reported as such and are not kills, and so is a test stopped by SIGKILL from
outside, such as the memory limit. The runner prints one line per row with its build and test times,
the hits and misses of the compiler cache, and fails when any row is neither killed nor waived. Rows
that are not in CI are listed with their note.

Every copy is verilated from its own mutated RTL, and its C++ is compiled through ccache with the
options of the clean build (``SIM_OPT``). Top-level cases built wholly at ``-O0`` ran for 200 s and
more each, where the longest case takes 15 s at ``-O1``. The clean build and the copies share the
cache in ``build/.ccache``, and the Makefile of every tree makes the paths in the compiler commands
relative to that tree, so the unmutated copy comes from the cache after ``make test-build-all``, and
a generated file of a mutant that matches the clean one byte for byte is not compiled again. The gain depends
on the fault. A fault that leaves the set of variables alone (M41) changes two of the 173 generated
C++ files of ``arx_sim``. A fault that adds or removes a variable of the flattened top module (M35)
changes ``Varx_top___024root.h``, which reaches every generated file through the precompiled header,
so the whole simulator is compiled again. Without ccache every copy is compiled in full.

The builds and tests of all copies share one pool of ``MUTANT_JOBS`` slots, passed to make as a job
server, so parallel copies do not each start a full set of compiles. Verilating ``arx_sim`` takes
about two minutes and 1.4 GB, so at most ``MUTANT_HEAVY_JOBS`` (3) of its copies are judged at once,
and they are started first. A memory limit of 6 GB on the whole run is too little for three, and in
the run below it stopped one verilation, so under such a limit ``MUTANT_HEAVY_JOBS`` must be lowered.

.. list-table:: ``make mutants MUTANT_JOBS=6``, revision 50155e0, empty cache, shared 8-core host
   :header-rows: 1

   * - part
     - time
   * - whole run
     - 1,426 s
   * - build of the unmutated copy (``arx_sim`` and nine testbenches)
     - 879 s
   * - unmutated tests, 16 distinct
     - up to 19 s each
   * - a unit-testbench row, build and test
     - 3 to 30 s
   * - a top-level row, build
     - 104 to 141 s, and 510 s for M35
   * - a top-level row, test
     - up to 18 s

Other jobs kept about 20 processes runnable on the host throughout, so the times are longer than on
an idle machine. Of the 40 rows in CI, 37 were killed, M22 and M36 are waived, and M23 ended in a
build error when the 6 GB limit stopped its verilation. The compiler cache gave 1,797 hits against
649 misses. Run again alone (``scripts/run_mutants.py --ids M23`` with the options of the target),
M23 was killed by the table checker in 217 s, of which 98 s were its build, with 364 cache hits and
2 misses. That run shared no cache with the clean build. Inside a CI run on two cores, with the
shared cache, the step took 1,253 s (Continuous integration). M36 left the table later, when its
line went with the detector's branch metrics.

Synthesis
---------

Synthesis uses OpenROAD-flow-scripts from ``$FLOW_HOME`` with the ASAP7 platform, configured by
``syn/config.mk`` and constrained by ``syn/constraint.sdc``. The configuration reads the RTL with the
slang frontend. Every run reads the whole design list, and only the modules below the chosen top are
elaborated. The frontend gives every instance a module of its own, so before synthesis
``syn/merge_copies.tcl`` merges modules whose netlists are identical, and with
``SYNTH_HIERARCHICAL=1`` each repeated module (an equalizer lane group, a detector decoder, a
calibration slice) is synthesized once. The frontend places the ``keep`` attribute of a register on
its wire, which does not stop synthesis from merging equal flip-flops, so the same script also sets
the attribute on the flip-flops that drive a kept wire and splits them into single bits. Yosys
``wreduce`` takes a flip-flop word whose data bits are all one signal for a sign extension and
folds it into one bit whatever its attributes, so without the split a register of one-bit copies
(the calibration's strobes, ``first_group_reg`` among them) would reach the netlist as one
flip-flop. The copies of a broadcast register kept in the RTL for fan-out therefore reach the
netlist. Modules under the platform's
``SYNTH_MINIMUM_KEEP_SIZE`` are flattened into their parent. The flow's default adder map is disabled and timing is reported at the slow
corner (WC), with the fast corner (BC) used for hold.

.. list-table:: ``make synth-unit UNIT=arx_tical UNIT_LANES=36`` without and with the split
   :header-rows: 1

   * - figure
     - revision d45b5f9, no split
     - revision 85b92c1, split
   * - flip-flops of each one-bit copy register (``first_group_reg``, ``estimate_group_reg``,
       ``apply_group_reg``, ``reload_group_reg``, ``rescale_group_reg``)
     - 1
     - 6
   * - flip-flops of the wider copy registers (``common_group_reg`` and seven more)
     - 6 copies each
     - 6 copies each
   * - cells
     - 174,588
     - 179,831
   * - worst setup slack, WC
     - +565.6 ps
     - +670.4 ps
   * - worst hold slack, BC
     - +36.7 ps
     - +36.7 ps

The split adds 25 flip-flops. The other 5,218 added cells are spread over the logic gates of the
netlist (AND2 +1,065, MAJ -635, for example), and their cause was not examined. The worst setup path
of both runs is in the skew trims (``cfg_skew_shift`` into ``u_skew.up_reg``), away from the strobes.

At 144 lanes the clock loop's detector failed its unit timing on the path from ``s_err`` into the
registered word total. The unit constraints put the 542 ps input budget on ``s_err``, and the
negation of the error took about 260 ps of the path before its 14 carry-save levels and the final
18-bit add. The detector now takes a negative term from the inverted error and adds the missing ones
in the slice trees (microarchitecture, Timing detector), at a cost of 7,292 cells.

.. list-table:: ``make synth-unit UNIT=arx_cdr UNIT_LANES=144``
   :header-rows: 1

   * - figure
     - revision 85b92c1
     - revision a5f5aa6
   * - cells
     - 40,185
     - 47,477
   * - endpoints failing setup, WC
     - 21 of 1,585
     - 0 of 1,585
   * - worst setup slack, WC
     - -61.4 ps
     - +179.1 ps
   * - worst setup path
     - ``s_err[513]`` to ``u_ted.m_ted[17]``
     - ``s_dec[57]`` to ``u_ted.m_ted[15]``
   * - worst hold slack, BC
     - +37.6 ps
     - +37.2 ps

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
   * - data path from pclk to rx_clk, maximum, clock latency ignored
     - 2711 ps
   * - data path from rx_clk to pclk, maximum, clock latency ignored
     - 10000 ps

rx_clk and pclk have no fixed phase relation. A shadow set or command payload that a handshake
presents to the rx_clk domain passes the setting select of the register file and the logic of the
units behind it (threshold products of the sequencer, copies and products of the adaptation, clock
loop, detector, timing correction and calibration) before it reaches an rx_clk register. The command
payload changes at the same pclk edge as its request toggle, and the handshake takes it two rx_clk
edges after the first synchronizer flop has caught the toggle, so at least two rx_clk periods after
it changed. Every path from pclk to rx_clk is therefore bounded by one rx_clk period of data path, and every path from rx_clk to pclk
(snapshots, indirect data, events and synchronizer inputs) by one pclk period. Hold is not checked
across the domains, because the handshake and not a clock edge keeps the data stable at the receiving
register.

``make synth`` of the large build on revision b370b74 timed every crossing. The worst path from pclk
to rx_clk, from the command payload register of ``arx_csr_apb`` through the settling limit of
``arx_tical_common`` to its group copy of the match limit ``gain_settle_copy``, has +709.8 ps of
slack against the bound of 2,711 ps. Layout
times the crossings in parts at both corners. The layout of ``arx_csr`` times each path from a pclk
register to an rx_clk output port against the bound less the port's output delay, and every unit
behind it times the rest from its input ports as an rx_clk path within the input delay. A whole
crossing is timed in one run only by ``make synth``, at the slow corner. ``make synth-unit`` and ``make synth`` set ``ARX_UNBUFFERED_RESET``, which makes
the reset ports and the paths from the reset synchronizer registers false paths. The reset nets are
not buffered before placement, so a synthesis-only run times the data pins and leaves the reset
network to the placed design.

After the flow's report, ``syn/unit_timing.tcl`` writes ``synth_units.rpt`` with the cells, endpoints,
failing endpoints, worst setup slack and worst path of every instance of the top.
``syn/synth_summary.py`` reads the reports and prints the design figures and the per-unit table. It
fails when a report or a section is missing, when the unit cells do not add up to the total, or when
the worst unit slack differs from the design's. ``SYN_THREADS`` (2) sets the thread count of the
timing steps. ``make synth-unit`` times its netlist flat, which suits a single unit.

Hierarchical timing
~~~~~~~~~~~~~~~~~~~

The large build holds about 3.8 million cells, and a flat timing run of it needs more memory than the
24 GB host has, so ``make synth`` signs it off by hierarchy. ``make synth-netlist`` runs the flow up
to its gate-level netlist with ``SYNTH_HIERARCHICAL=1``, so that every unique module is synthesized
once. ``make synth-timing`` then times the netlist with OpenSTA (``sta``, installed with OpenROAD),
at the slow corner (WC), with the constraints of ``syn/constraint.sdc`` and the same reset
exceptions as the flow. ``make synth`` checks setup only. The timing models carry maximum delays
and scalar margins, and the reset network and clock tree are not yet built, so hold is checked by
``make pnr`` on the placed design.

A repeated block is the outermost module with more than one instance in the hierarchy. In the large
build these are the equalizer lane group (16 instances), the detector decoder (8), the two slicers,
the calibration slice (36) and the free tap integrator of the adaptation (15). A block's own
submodules, such as the decoder's stages, are timed inside it. A module that holds a single library
cell, such as the monitors' RAM wrapper, stays in the top, because a model would add nothing to the
cell's own. A repeated module without a clock input, such as the detector's branch-metric unit of
one lane, stays in its parent too, because it has no register-bounded path to be timed alone.

.. list-table:: Steps of ``make synth-timing``
   :header-rows: 1
   :widths: 22 78

   * - step
     - action
   * - ``split``
     - ``syn/hier_timing.py`` runs the steps in turn. ``syn/hier_split.py`` finds the repeated blocks, writes a netlist of each block and one of the
       top without them, gives each block a plain name and counts the cells of every unit and
       block. The counts must add up to the netlist's, and the total must equal the flow's
       statistics report.
   * - ``blocks-first``
     - ``syn/block_timing.tcl`` writes a first model of each block with ``write_timing_model`` and the
       paths from its inputs cut. The model gives the top the block's pin loads and its
       clock-to-output delays.
   * - ``top-first``
     - ``syn/top_timing.tcl`` links ``arx_top`` with these models and records the slowest slew at
       every input of each block, over all of its instances.
   * - ``blocks``
     - Each block is timed alone at 2,711 ps, with its inputs driven at the slews of the first top
       pass. The run reports the worst path between the block's own registers and its boundary
       paths against the port budget, and writes the block's model.
   * - ``top``
     - ``arx_top`` is timed with these models in place of the blocks, the pclk domain included. The
       run reports the worst setup slack of the endpoints of each unit, the slowest arrival at the
       inputs of each block and the longest delay after its outputs, and the slew and
       capacitance limits at the model pins.

For the sign-off every setup path is timed once. A path between two registers of one block is timed in the
block's run. A path that enters or leaves a block is timed at the top, through the model's setup
margins and delay tables with the real arrival, slew and load. Every other path, including those
between blocks and in the pclk domain, is timed at the top.

The block runs apply the budget of the unit constraints, 20 % of the period (542 ps), as the maximum
input and output delay. Most block inputs are driven from registers of the parent, and the decoders
and lane groups see their inputs arrive within 240 ps at the top, but the slicers, the calibration
slices and the tap integrators use more of the cycle outside the block (Results). The budget slacks
therefore only locate a failure and are not the sign-off of the boundary paths, which is the top
run. The summary lists the arrival at each block's inputs and the delay after its outputs as the top
saw them, beside the budget slacks.

A model's input margins are scalars taken at one input slew per edge, so each block input is driven
at the slowest rising and the slowest falling slew that any instance of the block sees at the top,
rounded up to 0.1 ps. The final top run fails when a model input sees a slower slew than its model was taken at. Model pins are held to the
standard-cell libraries' ``default_max_transition`` (320 ps), and every driver of a model input to its
own ``max_capacitance``. A failure of either limit is listed by pin and net, grouped by block, and
does not fail the target: the synthesized netlist carries no buffering, which layout adds, and the
repair of a heavily loaded broadcast (a register and replicas per group of blocks) belongs to the
unit that drives it.

The reset nets are left out of both limits while ``ARX_UNBUFFERED_RESET`` is set. A net counts as a
reset net when it is driven, directly or through buffers and inverters, by a reset port or by a
register of a reset synchronizer, which are the sources that the constraints already make false
paths. These nets are buffered in layout together with the rest of the reset network, and a
registered reset copy per unit in the RTL would add a stage that every unit of the rx_clk domain
must share, so that all of them still leave reset at the same edge. Their pins and drivers are still
listed in ``top.rpt`` (kinds ``reset-slew`` and ``reset-capacitance``) and counted on lines of their
own, and the summary prints both counts.

``syn/hier_summary.py`` prints the cells and the worst setup slack of each unit (at the top and inside
its blocks), each block's input slew, internal and budget slacks, the worst paths, the boundary pins,
the limit failures, and the run time and peak memory of every step. The time and memory of each step
are recorded by ``syn/hier_timing.py``, with the peak resident set of the step's process and, when
the job runs in a memory cgroup, the cgroup's peak. The target fails on a negative setup slack at the
top or inside a block, on a model taken below the top's slew, on a failed step, on a missing report,
table or line, and on a line it cannot parse.

``make synth-compare`` checks the method on a netlist small enough to time flat. It links the whole
netlist of a ``synth-hier`` run, and for the two worst input and the two worst output pins of every
block at the top it compares the worst slack through the pin with the hierarchical figure. The target
fails when a hierarchical figure is above the flat one. A figure below the flat one is pessimism of
the model, which has two sources. A block timed alone takes the slowest slew of all its instances,
and it sees none of the constants that the top ties to some of its inputs (the free tap integrators'
limits, for example), so it times paths that the flat run drops.

Results
-------

``make synth`` on revision b370b74, the present RTL, signs off the large build with a worst setup
slack of +322 ps at the slow corner and 3,193,595 cells. The worst path runs from the sequencer's
stage register (``u_seq/m_state[0]``) through the clock loop's ``track`` input into its phase
increment register (``u_cdr/increment_reg``), which the rate estimate takes a cycle later. Its
per-unit figures are in the README (Synthesis). The run took 44 minutes to the netlist at a peak
resident set of 3.1 GB and about 20 minutes of hierarchical timing at 4.0 GB, beside a layout of the
clock loop, the top-level suites of the three builds and a CI run.

Its slew check finds no model pin over the libraries' 320 ps limit and no driver over its
capacitance limit outside the reset nets. On the reset nets, which layout buffers, 53 model pins
are over the slew limit (522.1 ps at the worst, on ``u_adapt/rst_n`` and the synchronized rx_clk
reset), and one driver is over its capacitance limit (145.1 against 92.2, the synchronizer stage
that drives ``u_adapt/rst_n``). The worst path from pclk to rx_clk, from the command payload of the
register file through the calibration's settling limit to a group copy of the match limit, has
+709.8 ps against its bound of 2,711 ps (Synthesis). The worst path of ``u_tical.u_common`` inside
rx_clk takes the same route from the handshake's acknowledge toggle (+610 ps).

.. list-table:: Repeated blocks of the large build, ``make synth``, revision b370b74
   :header-rows: 1

   * - block
     - instances
     - cells each
     - slowest input slew at the top, ps
     - worst setup slack inside, ps
     - slowest arrival at an input, ps
     - longest delay after an output, ps
   * - ``arx_adapt_integrator`` (free taps)
     - 15
     - 1,020
     - 522.2
     - +1,630
     - 1,020
     - 897
   * - ``arx_ffe_group``
     - 16
     - 38,872
     - 127.1
     - +1,879
     - 181
     - 706
   * - ``arx_mlse_decoder``
     - 8
     - 101,844
     - 134.9
     - +961
     - 161
     - 91
   * - ``arx_slicer``
     - 2
     - 170,696
     - 522.2
     - +852
     - 114
     - 2,139
   * - ``arx_tical_slice``
     - 32
     - 3,924
     - 522.2
     - +1,677
     - 219
     - 1,542
   * - ``arx_tical_slice`` (tail slices)
     - 4
     - 4,021
     - 522.2
     - +1,671
     - 315
     - 1,507

The input slews of 522.2 ps are those of the reset pins. The net ``u_adapt/load_group[0]``, which
once drove the ``load`` input of all 15 free tap integrators, reached 437.7 ps at the model pins. The
load now reaches each group of three integrators from its own registered copy (microarchitecture,
Adaptation), and ``make synth-hier UNIT=arx_adapt UNIT_LANES=144`` measured the ``load`` pins at
47.8 ps, against 792.7 ps in the same run of the unreplicated net. The calibration's window-start
strobe stays within the limits, because the flow splits kept registers into single bits before
synthesis (Synthesis).

The unit runs below were taken on the RTL of revision 3bc9711, which adds the copies and keeps
their flip-flops, at 144 lanes. Reset nets were counted apart and none was over either limit.

.. list-table:: Limits at the model pins of the unit runs, revision 3bc9711
   :header-rows: 1

   * - target
     - slowest model input slew, ps
     - pins over 320 ps
     - drivers over their capacitance limit
     - worst setup slack, ps
   * - ``make synth-hier UNIT=arx_tical UNIT_LANES=144``
     - 268.0 (``estimate``)
     - 0
     - 0
     - +956
   * - ``make synth-hier UNIT=arx_ffe UNIT_LANES=144``
     - 266.4 (``digits[130]``), 71.7 on the correction word
     - 0
     - 0
     - +1,298
   * - ``make synth-hier UNIT=arx_adapt UNIT_LANES=144``
     - 437.3 (``load``), 55.2 on the tap steps
     - 15, all on ``load_group[0]``
     - 0
     - +676

The method was first proved at 36 lanes, where ``arx_top`` has two detector decoders and four lane
groups (1,186,181 cells), small enough to be timed flat. ``make synth-timing UNIT=arx_top
UNIT_LANES=36 SYN_THREADS=1`` on revision 41463d8 gave a worst setup slack of +435 ps (+734 ps inside
the decoder). Its netlist took 2,111 s and 1.49 GB, and the timing steps 1,093 s with a peak of
1.23 GB. ``make synth-compare UNIT=arx_top UNIT_LANES=36`` on revision 1f5fd85 timed the same netlist
flat in 113 s and 3.34 GB, with a worst setup slack of +453 ps.

.. list-table:: Worst slack through boundary pins at 36 lanes, with models and flat
   :header-rows: 1

   * - pin
     - with models, ps
     - flat, ps
   * - ``u_mlse/decoder[0].u_decoder/s_table[4681]`` (expected-value table in)
     - +1,768.6
     - +1,768.6
   * - ``u_mlse/decoder[0].u_decoder/m_dec[35]`` (decisions out)
     - +2,518.7
     - +2,518.7
   * - ``u_ffe/g_group[1].u_group/samples[73]``
     - +1,586.2
     - +1,586.2
   * - ``u_ffe/g_group[3].u_group/y[42]``
     - +1,943.9
     - +1,943.9
   * - ``u_slicer/expected[230]``
     - +1,550.9
     - +1,550.9
   * - ``u_slicer/m_dec[61]`` (into the timing detector)
     - +865.4
     - +865.4
   * - ``u_tical/g_slice[20].u_slice/m_offset[0]``
     - +1,172.3
     - +1,172.3
   * - ``u_tical/g_slice[0].u_slice/window_end``
     - +473.1
     - +490.9
   * - ``u_adapt/g_tap[0].g_free.u_tap/restore``
     - +852.8
     - +886.5

Of the 20 pins compared, 16 agree to 0.1 ps. The other four, the ``restore`` and ``window_end``
inputs of two instances each, are 17.8 ps and 33.7 ps pessimistic: the integrators' ``lower`` and
``upper`` limits are tied to constants at the top, which removes paths that the block timed alone
keeps. No figure with models is above the flat one.

The constraints of that run cut the crossings between pclk and rx_clk with ``set_clock_groups
-asynchronous``. The present constraints bound them (Synthesis), and ``make synth-compare`` has not
been run with the bounds. ``p_rst_n`` is a pclk port of ``arx_csr`` when it is synthesized alone.

Detector area
-------------

A decoder is synthesized with the ``synth-unit`` recipe (``make synth-unit
UNIT=arx_mlse_decoder_wrap``) in a copy of the design, outside the repository, whose file list has
one more top, ``arx_mlse_decoder_wrap``. It registers every input
and output of ``arx_mlse_decoder``, and its registers are taken off the cell count by name. The flow
flattens the decoder, so its logic cells carry no module name, while its registers keep theirs and
are counted by name. The logic is split by synthesizing the decoder again with parts taken out
and subtracting: once without the branch metrics, which then come in at the decoder's ports, and once
more with the reliability also tied to zero, which removes the runner-up and margin logic. The
traceback of the decisions with the final ranking was synthesized alone in a register wrapper of its
own. The add-compare-select steps and the survivor pointers are what remains.

``arx_mlse`` outside its decoders is synthesized at 144 lanes with ``SYNTH_HIERARCHICAL=1`` in a copy
whose decoder is a stub that folds all its inputs into one output bit, so that nothing that feeds a
decoder is removed. The stub is kept as a module of its own and its cells are left out. Its timing
step was stopped to stay within the memory of the shared host, so the top has a cell count only.

.. list-table:: One decoder at revision 5310a1e, slow corner, cells by function
   :header-rows: 1

   * - part
     - cells
   * - branch metrics, 42 sets of 16
     - 124,357
   * - branch-metric registers
     - 5,376
   * - add-compare-select steps and survivor pointers
     - 64,023
   * - runner-up, margin and reliability logic, with the traceback's reliability selects
     - 5,776
   * - path-metric, runner-up, predecessor, reliability and pointer registers
     - 1,612
   * - survivor store lines, steps 13 to 30
     - 2,664
   * - traceback of the decisions and final ranking
     - 594
   * - output register
     - 72
   * - decoder
     - 204,474

The decoder's worst setup slack is +1,030 ps, from the path metrics of stage 19 into those of
stage 20. The sample lines and the expected-value taps lie outside the decoders. At 144 lanes the top
of ``arx_mlse`` is 60,990 cells, of which 24,360 are sample-line registers, 3,360 tap registers and
12,672 the final slicer's line. Eight decoders and the top project to 1,696,782 cells for the
detector, above the specification's budget of 0.6 to 1.5 M cells. The branch metrics are 63 percent
of a decoder. Each lane is read by two or three windows, so every decoder formed the metrics of 42
symbols for 18 decisions.

At revision cb05bc4 the branch metrics of a lane are formed once, at the first tap that reads the
lane, and metric lines carry them to the later reads (microarchitecture specification, Sequence detector). The
decoder takes its metrics at its ports, and its logic is otherwise unchanged.

.. list-table:: Detector at 144 lanes, slow corner, before and after the metrics were shared
   :header-rows: 1

   * - part
     - 5310a1e
     - cb05bc4
   * - decoder, of which
     - 204,474
     - 74,741
   * - branch metrics and their registers
     - 129,733
     - 0
   * - add-compare-select steps, survivor pointers, margin, traceback and their registers
     - 74,741
     - 74,741
   * - decoder, worst setup slack
     - +1,030 ps
     - +961 ps
   * - eight decoders
     - 1,635,792
     - 597,928
   * - top of ``arx_mlse``, of which
     - 60,990
     - 837,459
   * - branch metrics, 144 sets of 16 at 3,914
     - in the decoders
     - 563,616
   * - metric lines
     - none
     - 236,544
   * - sample lines
     - 24,360
     - 7,320
   * - expected-value taps
     - 3,360
     - 1,440
   * - final slicer line and the rest
     - 33,270
     - 28,539
   * - detector
     - 1,696,782
     - 1,435,387

The decoder rows were measured with ``make synth-unit UNIT=arx_mlse_decoder_wrap`` and the top rows
with ``make synth-unit UNIT=arx_mlse UNIT_LANES=144 SYNTH_HIERARCHICAL=1``, both in copies as
described above. The decoder's worst path runs from the path metrics of stage 7 into the reliability
register of stage 8. The top's branch metrics are kept as a module of their own there, and a set
comes to 3,914 cells against 2,961 inside the flattened decoder, so the top figure errs on the high
side. A set alone in a register wrapper is 3,534 cells with +1,776 ps of slack, which is the path
of the top from a sample-line and a tap register into a metric line. The rest of the top is
registers, the final slicer's reliability and the output select.

A compare tree of three compares per state in place of six was also tried, on a copy. Alone in a
register wrapper, an add-compare-select step came to 1,949 cells against 1,959, with 250 ps less
slack, and a step with its margin to 3,641 cells against 3,088, so the six parallel compares were
kept.

The margin limits now come from the top as 9-bit values scaled to the outer level of the word's bank
(microarchitecture specification, Sequence detector). Measured as above at revision f6515ae, a
decoder is 76,418 cells with +982 ps of slack, from the path metrics of stage 7 into the runner-up
register of stage 8. That is 1,677 cells more than at cb05bc4. The registers are unchanged (1,612
in the stages, 2,664 in the survivor store and 72 at the output). The only change to the decoder
since cb05bc4 is the limit width, one bit more in each of the 216 margin compares (18 steps, four
states, three limits).

``make synth`` counts 103,545 cells for the same decoder, because the whole block is synthesized
with ``SYNTH_HIERARCHICAL=1``. The flow then keeps every module above the platform's
``SYNTH_MINIMUM_KEEP_SIZE`` of 1,000 gate equivalents, and ``arx_mlse_acs`` became one module for
the 42 steps and the final ranking. Logic behind an unread output of a kept module is not removed,
so the 24 steps whose margin is never read kept their runner-up selects, and the final ranking kept
the 16 adders of a step whose branch metrics are tied to zero. The register wrapper synthesized
with ``SYNTH_HIERARCHICAL=1`` shows the same, with a decoder of 111,537 cells. Its difference to the
103,545 of the whole block was not examined.

At revision 3b31004 the step takes a parameter that leaves out the runner-up select, and the stage
sets it only on the steps 13 to 30 whose margin is read. The decoder ranks the final path metrics
itself with the six compares of a step. The results are the same bit for bit, and a Yosys
equivalence check of the two flattened decoders (``equiv_simple`` and ``equiv_induct``, outside the
make targets) proves every register and output equal. The margin compares stay in the stages,
because each one compares the margin of its own state and step. The limits are already formed once
per bank at the top of ``arx_mlse`` and shared by the eight decoders.

.. list-table:: One decoder with its steps kept as modules, slow corner
   :header-rows: 1

   * - part
     - f6515ae
     - 3b31004
   * - 18 add-compare-select steps with runner-up select
     - 39,222 (2,179 each)
     - 39,222 (2,179 each)
   * - 24 add-compare-select steps without a read margin
     - 52,296 (2,179 each)
     - 44,040 (1,835 each)
   * - final ranking
     - 2,179, as a step
     - in the decoder logic
   * - stage logic outside the steps (margins, survivor pointers, stage registers)
     - 12,781
     - 12,781
   * - decoder logic outside the stages (survivor store, traceback, output register)
     - 5,059
     - 5,262
   * - decoder
     - 111,537
     - 101,305
   * - worst setup slack
     - +747 ps
     - +935 ps
   * - decoder synthesized flat
     - 76,418
     - 73,990
   * - worst setup slack, flat
     - +982 ps
     - +998 ps

The kept rows were measured with ``make synth-unit UNIT=arx_mlse_decoder_wrap
SYNTH_HIERARCHICAL=1`` and the flat rows with ``make synth-unit UNIT=arx_mlse_decoder_wrap``, in
copies as described above. The cells of kept modules come from the flow's statistics. At f6515ae the
worst kept path runs from the final path metrics through the final ranking and the traceback into
the output register. At 3b31004 it runs from the path metrics of stage 14 into a survivor pointer of
stage 15, and flat from the path metrics of stage 8 into the reliability register of stage 9. The
flat decoder is 2,428 cells smaller at 3b31004, and that difference was not split by part. A copy run
with ``SYNTH_MINIMUM_KEEP_SIZE`` at 4,000, which kept fewer modules, gave a decoder of 97,217 cells
at 3b31004.

.. list-table:: Detector at 144 lanes, slow corner
   :header-rows: 1

   * - part
     - f6515ae, measured
     - 3b31004, projected
     - 3b31004, measured
   * - decoder
     - 103,545
     - 93,313
     - 96,046
   * - eight decoders
     - 828,360
     - 746,504
     - 768,368
   * - top of ``arx_mlse``
     - 792,824
     - 792,824
     - 815,719
   * - detector
     - 1,621,184
     - 1,539,328
     - 1,584,087

The first measured column is ``make synth`` of the whole block with the detector RTL of revision
f6515ae, and the last is ``make synth`` on revision 0dc803e, whose detector RTL is that of 3b31004.
The top is the detector less its eight decoders there, and 3b31004 leaves it unchanged. The projected
decoder is the measured one less the 10,232 cells that the kept wrapper runs differ by, which assumes
that the whole block keeps the steps as modules in the same way. The measured decoder
saves 7,499 cells against f6515ae, less than the 10,232 of the kept wrapper runs, and the top of
``arx_mlse`` came out 22,895 cells larger in the same flow, a difference that was not split by part.
The detector stays 84,087 cells above the budget's 1.5 M. Eight decoders synthesized flat (73,990
cells each at 3b31004) with the same top would come to 1,407,639 cells, so most of the excess is the
cost of keeping the decoder's add-compare-select steps and the branch-metric sets as modules in the
hierarchical flow, which also keeps logic behind their unread outputs.

The top was also synthesized alone at f6515ae with a stub decoder, as described above, by the
synthesis step of ``make synth-unit UNIT=arx_mlse UNIT_LANES=144 SYNTH_HIERARCHICAL=1``. Its netlist
was written within a memory cap of 4 GB, but the flow's post-synthesis timing report was stopped by
that cap, so the top again has a cell count only.

.. list-table:: Top of ``arx_mlse`` at 144 lanes with a stub decoder, slow corner
   :header-rows: 1

   * - part
     - cb05bc4
     - f6515ae
   * - branch metrics, 144 sets
     - 563,616 (3,914 each)
     - 549,648 (3,817 each)
   * - metric lines
     - 236,544
     - 236,544
   * - sample lines
     - 7,320
     - 7,320
   * - expected-value taps
     - 1,440
     - 1,440
   * - final slicer line and the rest
     - 28,539
     - 35,804
   * - top of ``arx_mlse``
     - 837,459
     - 830,756

The rest now holds the relative limits of both banks, which were not split out. Alone, the top is
37,932 cells above the figure taken from the whole block, and the kept wrapper's decoder 7,992
above the whole block's, so eight decoders and the top measured alone come to about 100,000 cells
more than ``make synth`` gives. The projection above therefore starts from the whole block.

Equalizer area
--------------

The equalizer is 16 lane groups and a shared top at 144 lanes. ``make synth`` on revision 0dc803e
measured it at 623,508 cells (Results). A lane group forms 144 products, and its column tree
(microarchitecture specification, Feed-forward equalizer) keeps its pipeline register after the
eighth of ten adder levels.

The plan's budget of 0.45 M cells for the 2,304 products of the large build allows about 195 cells
per product, the tree included, against about 270 measured. A lane has 720 partial-product bits,
each an AND-OR and an exclusive-or, about 2.4 cells with the buffers of the broadcast digits and
sample bits, and the tree has 698 full and 26 half adders, each full adder mapped to two
exclusive-nor gates and a majority gate. That is about 110 cells of partial products and 140 of
tree per product before the adder, saturation and registers, which is what the cell library gives
this structure with the flow's adder map off.

The equalizer stays about 173,500 cells above the plan's 0.45 M at 144 lanes, and no further cut of
that size is open in this structure. The full adders are three cells each because the flow maps
them through ABC with the adder map turned off. The platform's adder map would place its full-adder
cell with an inverter on each output. The broadcast digits and sample bits take about 350 buffers
per lane, which layout would add in any case. A pipeline register at the sample input in place of
the one inside the tree would hold 8 bits a lane instead of 82, about 10,700 cells fewer at 144
lanes, but the partial products, the whole tree and the adder would then share one cycle. It was not
tried.

Gate-level runs
---------------

Two runs check the synthesized netlist of ``arx_top``: a cold start in the top-level harness
(``make gate-sim``) and a reset from unknown flip-flop state in Icarus (``make gate-reset``). Both
are outside CI. Their rules are in ``dv/gate/gate.mk``, and ``GATE_LANES`` selects the lane count.
It is 36 by default, the smallest build that the calibration takes (one lane per slice), because
the netlist of the small build is beyond both simulators in 6 GB (Results).

``make gate-synth`` runs the synthesis step of ``synth-unit`` on the whole block, without the timing
report, and the other targets start from its netlist. It is hierarchical by default
(``GATE_HIERARCHICAL=1``), because a flat synthesis of the small build needs more than 6 GB.

Harness at 36 lanes
~~~~~~~~~~~~~~~~~~~

The register map gives the resets of the shipped builds. For another lane count the harness takes a
reset that differs between them as the register file derives it, in proportion to the lanes
(``BUILD.LANES``, ``BUILD.DECODERS``, ``CAL_LEVEL.LEVEL_MIN``, ``CAL_LEVEL.SAT_MAX``) or inversely
(``RETIME.GAIN``), and programs no other setting for the lane count. At 36 lanes a calibration slice
takes one sample per cycle, so the reset window holds 512 samples of a slice, and the settling limit
takes its window factor of 181/128 (microarchitecture document, Offset and gain).

``make gate-sim-rtl`` builds ``arx_sim`` on the RTL at ``GATE_LANES`` and runs the cold start of
``make gate-sim`` with the bit-exact model checked (``--check-model``), as the reference for the
netlist. At 36 lanes Verilator's ``-Wall`` stops the build on the slice gains of the last four lanes,
which ``arx_ingress`` does not read at that lane count because those lanes take the tail gains
(known issues), so the run below gave ``VFLAGS_COMMON`` with ``-Wno-UNUSEDSIGNAL`` added.

``make gate-sim-rtl GATE_LANES=36`` passed on revision 3083732, whose RTL is the present one. The
same cold start was then run with four more seeds on the binary that the target builds
(``build/gate/arx_top_36/arx_sim_rtl``), with the options of ``GATE_RUN``, ``--check-model``,
``--seed N`` and ``+verilator+seed+N``. Every run reached data valid without a calibration timeout,
a discarded calibration window or an error in the delivered data, and its words matched the model.

.. list-table:: Cold start at 36 lanes, flat channel, +150 ppm, revision 3083732
   :header-rows: 1

   * - seed (harness, Verilator)
     - data valid, cycles
     - calibration timeouts
     - bit errors
     - words against the model
   * - 31, 1 (``make gate-sim-rtl``)
     - 25,461
     - 0
     - 0 of 698,400
     - 9,700, none differ
   * - 2, 2
     - 21,365
     - 0
     - 0 of 698,256
     - 9,698, none differ
   * - 3, 3
     - 21,365
     - 0
     - 0 of 698,328
     - 9,699, none differ
   * - 4, 4
     - 23,413
     - 0
     - 0 of 698,400
     - 9,700, none differ
   * - 5, 5
     - 21,365
     - 0
     - 0 of 698,256
     - 9,698, none differ

The data valid cycle is counted from the release of ``rx_rst_n``, and the timeouts are
``ST_EVENTS.TIMEOUTS`` at the end of the run.

Cold start
~~~~~~~~~~

``make gate-sim`` builds ``arx_sim`` around the netlist and runs one cold start on the flat channel
to data valid, with the PRBS checked by the monitor's counter and the delivered data checked against
the transmitted stream (``--prbs-check --expect-errors 0 --expect-detector``). Without the internal
observation points the harness cannot compare with the bit-exact model, so ``--check-model`` is not
given. The points the harness reads in every run (``seq_state``, ``ffe_y``, ``ffe_valid``,
``slicer_dec``, ``retime_y``, ``final_dec``, ``cdr_freq``) survive synthesis as single-bit nets of
the top, and ``dv/gate/observe.py`` gathers them back into vectors that ``dv/gate/arx_top_gate.vlt``
makes public. Verilator runs out of memory on the cell instances, so
``dv/gate/cells_to_logic.py`` writes each cell as the logic of its Liberty function (slow corner, RVT)
inside the unit that holds it. The flip-flops start from random values
(``--x-initial unique`` and ``+verilator+rand+reset+2``).

Verilation and the C++ compile are separate rules, so an interrupted compile resumes from the objects
it has. The netlist's C++ is compiled at ``-O0`` (``GATE_SIM_OPT``), because at ``-O1`` a file took one
to two minutes on the loaded host, and ``GATE_SIM_JOBS`` (4) sets the compile jobs.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-reset`` compiles the netlist in Icarus with the PDK's Verilog cell models and
``dv/gate/fakeram7_256x32.v``, a model of the histogram RAM macro that returns unknown data after a
cycle without its enable. The testbench ``dv/gate/arx_gate_reset_tb.v`` holds every input at a known
idle value, leaves every flip-flop and RAM word unknown, asserts ``rx_rst_n`` and ``presetn`` for 16
pclk cycles (about 59 rx_clk cycles), releases them and checks after 64 more pclk cycles that every
bit of ``m_rx_valid``, ``irq``, ``m_pi_code``, ``m_skew_trim``, ``s_apb_pready`` and
``s_apb_pslverr`` is 0 or 1. It prints each output, and the target fails on any ``FAIL`` line, on a
missing ``RESULT PASS`` line or when the simulation stops before the check. ``GATE_RESET_NETLIST``
runs the check on another netlist, such as a copy with a fault planted.

``make gate-reset-logic`` runs the same testbench in Icarus on the netlist with every cell written as
its Liberty function (``dv/gate/cells_to_logic.py``), because the compile with the PDK's models
needs more than 10 GB at 36 lanes (Results), which only fits while no other large job runs. A flip-flop is then a register written on the clock edge, which starts unknown
and takes an unknown ``D`` as the PDK's model does. ``GATE_RESET_LOGIC_NETLIST`` names another
netlist. ``make gate-reset-yosys`` runs the reset in Yosys's simulator, and ``make gate-reset-rtl``
runs the testbench on the RTL.

Results
~~~~~~~

``make gate-synth GATE_LANES=36`` on revision 94be129 wrote a hierarchical netlist of 326,773 logic
cells and 90,162 flip-flops (as counted by ``dv/gate/cells_to_logic.py``) in 82 min and 1.61 GB, on
the 8-core host beside two layouts, the whole-block synthesis and a CI run. The six copies of the
calibration's window-start strobe are kept as six flip-flops. ``make gate-reset-yosys
GATE_LANES=36`` passed on that netlist in 4 min 20 s at a peak of 5.7 GB: after the reset every bit
of ``m_rx_valid``, ``irq``, ``m_pi_code``, ``m_skew_trim``, ``s_apb_pready`` and ``s_apb_pslverr``
was known, and all were 0. ``make gate-sim`` was not run on it, because it did not fit in the memory
left beside those jobs. ``make gate-reset`` was started on it and stopped by the host's
out-of-memory killer at 10.2 GB while Icarus was still compiling the netlist with the PDK's cell
models, beside the clock loop's layout (10 GB) and a CI run. On revision 15ddeaa, whose RTL is the
same, ``make gate-reset`` passed beside only the verilation of ``make gate-sim``. Icarus compiled
the netlist with the PDK's cell models in about 2 minutes and the run took about 2 minutes, with
every bit of ``m_rx_valid``, ``irq``, ``m_pi_code``, ``m_skew_trim``, ``s_apb_pready`` and
``s_apb_pslverr`` known after reset. On the netlist of revision 1e04409 ``make gate-reset-logic``
was started and stopped while Icarus compiled the netlist (4.8 GB at that point).

On revision b370b74, the present RTL, ``make gate-synth GATE_LANES=36`` wrote the netlist in 19 min
at a peak of 1.4 GB, beside the whole-block synthesis, the 200G suite and a CI run. ``make
gate-reset`` passed on it with every bit of ``m_rx_valid``, ``irq``, ``m_pi_code``, ``m_skew_trim``,
``s_apb_pready`` and ``s_apb_pslverr`` known (all 0) after reset. ``make gate-sim`` passed on the
same netlist: data valid came at cycle 21,365, and the 349,236 symbols after it had no slicer,
tentative or detector error, with 72 bits delivered in every one of the 8,005 cycles, 53 phase wraps
while valid, ``CNT_PRBS_ERR`` 0 with the PRBS checker locked, and no interrupt.

On revision 5e249d8, whose RTL is that of the release, ``make gate-synth GATE_LANES=36`` wrote the
netlist in 25 min at a peak of 1.4 GB, and ``make gate-reset`` passed on it in about 3 min with
every bit of ``m_rx_valid``, ``irq``, ``m_pi_code``, ``m_skew_trim``, ``s_apb_pready`` and
``s_apb_pslverr`` known (all 0) after reset. ``make gate-sim`` passed on the same netlist in 36 min,
beside the layouts and a CI run, with no peak memory recorded: data valid came
at cycle 25,461, and the 347,580 symbols after it had no slicer, tentative or detector error, with
72 bits delivered in every one of the 8,004 cycles and 52 phase wraps while valid. The runs went
beside ``make synth``, the layouts of the release RTL and the top-level suites.

On revision 368b7d2, before the one-sided branch metric and the skew walk, ``make gate-synth
GATE_LANES=36`` wrote the netlist in 24 min 35 s at a peak of 1.6 GB, and ``make gate-reset`` passed on it in 9 min
at a peak of 10.4 GB with every bit of ``m_rx_valid``, ``irq``, ``m_pi_code``, ``m_skew_trim``,
``s_apb_pready`` and ``s_apb_pslverr`` known (all 0) after reset. ``make gate-sim`` passed on the
same netlist in 21 min at a peak of 7.0 GB: data valid came at cycle 23,925, and the 347,652
symbols after it had no slicer, tentative or detector error, with 72 bits delivered in every one
of the 8,006 cycles and 52 phase wraps while valid. At 36 lanes the frequency-lock threshold resets
to 64, which is why data valid came later than in the run below. Both ran beside ``make synth`` and
a CI run.

On revision be58622 ``make gate-synth GATE_LANES=36`` wrote the netlist in about 25 minutes, and ``make gate-reset`` passed on it with every bit of
``m_rx_valid``, ``irq``, ``m_pi_code``, ``m_skew_trim``, ``s_apb_pready`` and ``s_apb_pslverr``
known (all 0) after reset. ``make gate-sim`` passed on the same netlist: verilation took 580 s at
6.8 GB, data valid came at cycle 21,877, and the 347,544 symbols after it had no slicer, tentative
or detector error, with 72 bits delivered in every one of the 8,003 cycles and 52 phase wraps while
valid. The run below on revision dd572d0 was the first.

``make gate-sim`` compiles once the harness is built with ``ARX_NETLIST=1`` (verification plan,
Netlist build), which leaves out every read of an internal signal other than the observation
points. On the 36-lane netlist of revision dd572d0 (``make gate-synth GATE_LANES=36``, 24 min 56 s
at a peak of 1.6 GB) the observation step found all seven points, verilation took 480 s into 601
C++ files, the compile at ``-O0`` with two jobs took about 28 minutes, and the run took about 3
minutes. It passed: data valid at cycle 21,877 (23,413 in ``make gate-sim-rtl`` on the same RTL,
whose flip-flops start from other random values), no slicer, tentative or detector error in 347,544
symbols, ``CNT_PRBS_ERR`` 0 with the PRBS checker locked, and no interrupt. The checks of the commit
spacing, the table version and the snapshot against the last commit printed that they were not run
in the netlist build.

In Icarus the PDK's models are the cost. Compiling ``arx_tical`` alone (176,238 cells) took 2.23 GB
with them and 1.56 GB with the cells written as their Liberty functions, against 0.78 GB for reading
the netlist and elaborating ``arx_seq`` alone, which is about 8.2 KB per cell against 4.5 KB. Loading
the compiled ``arx_tical`` in ``vvp`` took 0.67 GB against 0.37 GB. The timing blocks are not the
cost: with them removed from a copy of the models the compile still took 2.23 GB. Each cell is a
module instance with its own scope, ports and primitives, where the Liberty function is one
assignment. The same arithmetic gives 9.2 GB for the whole netlist with the PDK's models, and it
underestimated the logic version (5.4 GB against the 6.5 GB measured), so the PDK run at 36 lanes
was expected to need 9 to 11 GB. On revision 94be129 the compile alone had reached 10.2 GB when it
was stopped, so it needs more.

The small build was not run at gate level. Its netlist (2,031,895 cells, revision 5310a1e) has about
twice the cells of the 36-lane one, whose verilation already took 6.7 GB, and at 72 lanes Verilator,
Icarus and Yosys were each stopped by a 6 GB limit on revision 5310a1e. ``make gate-reset-yosys
GATE_LANES=36`` passed on revision 5310a1e in 2 min and 5.1 GB, and failed with ``m_rx_valid``
unknown on a copy of the netlist without the assignment from the flip-flop that drives it. ``make
gate-reset-rtl`` passed at 72 lanes on the same revision in 12 s and 0.4 GB, and failed on a copy of
the RTL without the assignment that drives ``m_valid`` in ``arx_decode`` and on a copy whose
``arx_cdr`` keeps ``code_reg`` through reset. Neither was repeated on this revision.

Layout
------

``make pnr`` lays out every unit of the small build on its own through the stock flow of
OpenROAD-flow-scripts (``make -f $FLOW_HOME/Makefile``), from synthesis to the final report, with the
unit as ``DESIGN_NAME``. The configuration is ``syn/pnr/config.mk`` and the constraints are
``syn/constraint.sdc``, the same file as for synthesis. The target fails at once when ``FLOW_HOME``
does not hold the flow's makefile, and it is not part of CI.

The settings that layout shares with synthesis (platform, corners, frontend, design list, macros,
utilization and density) are kept in ``syn/common.mk``, which ``syn/config.mk`` and
``syn/pnr/config.mk`` both include. The layout configuration adds only the unit's top parameters and
a flat synthesis. It reads the RTL as synthesis does (slang frontend, the whole design list, merged
copies, no adder map). Timing is at the slow corner (``CORNER = WC``),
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
   * - ``PNR_UNTIL``
     - ``finish``
     - last flow step of the run (``synth``, ``floorplan``, ``place``, ``cts``, ``grt``)

Each unit has its own target (``make pnr-<unit>``), so units can run side by side with ``make -j``.
A run with ``PNR_UNTIL`` set to an earlier step stops there and writes no final report, and a later
run of the same target resumes from the last step's results. This lets the cheap steps of one unit
run beside the detailed router of another. Every file of the design list is a prerequisite of every
unit's synthesis, so a change to any RTL file, even one that the unit does not use, starts the next
run of every unit from synthesis again.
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
   * - ``arx_tical_slice``, ``arx_tical_common`` and ``arx_tical_skew`` in place of ``arx_tical``
     - ``PER_SLICE 2 PER_LOG 1 TAIL 1``, ``LANES 72 PER_LOG 1``, and whole
     - the calibration has 36 slices, so 36 lanes is its smallest size, and there it has 179,831
       cells (``make synth-unit UNIT=arx_tical UNIT_LANES=36``, revision 85b92c1), past what one
       router holds in this machine's memory. Its repeated slice, its common logic and its skew
       estimator, which has no size parameter, are laid out at their sizes in the small build in
       its place. The slice is laid out with the tail gain of slices 32 to 35 (``TAIL 1``), which
       the other 32 slices lack, so its layout holds the logic of every slice
   * - ``arx_ffe_group`` and ``arx_ffe_word`` in place of ``arx_ffe``
     - ``GROUP_LANES 3``, and ``LANES 72 GROUP_LANES 9``
     - ``arx_ffe`` at its smallest legal size (15 lanes, because the previous word's tail is 15
       samples long) has 81,737 cells, past what one router holds in memory. The unit is the lane
       groups and the word module (coefficient sets, Booth digits, correction copies, sample
       history), and nothing else, so its repeated lane group and its word module at the small
       build's size are laid out in its place
   * - ``arx_mlse``
     - ``LANES 4 DECODERS 1 BLOCK 4 ACQ 2 TRUNC 1``
     - every lane must be read by a decoder, and with one decoder no window shorter than seven
       steps (four stages) elaborates

The reduced lane counts were chosen for a run time of under an hour on one processor of a shared
host. Most of a run is spent in the detailed router.

Constraints
~~~~~~~~~~~

Layout uses the constraints of synthesis without ``ARX_UNBUFFERED_RESET``, so the reset ports are
timed like every other data port once the flow has buffered the reset nets. Every input and output
port other than the clocks has a minimum and a maximum delay in the domain of its clock. The only
exceptions are the bounds between pclk and rx_clk in ``arx_csr`` (Synthesis), whose reason is also
given in the constraint file.

Corner libraries
~~~~~~~~~~~~~~~~

Every layout step reads the libraries of both corners, and so does the timing report of
``make synth-unit``. STA builds its timing graph from the cells of the first corner read and takes
the delays at the other corner from the matching arcs of that corner's library. An arc that the
other library lacks is timed there with the tables of the first corner. The slow corner is read
first (``CORNERS = WC BC`` in ``syn/common.mk``), and the layout check fails a unit otherwise.

The platform installs a later characterization of the fast-corner SIMPLE library
(``asap7sc7p5t_SIMPLE_RVT_FF_nldm_250407``) under the file name of the 211120 release. It gives the
path from each input to the output of XOR2 and XNOR2 (three drive strengths each) and to the sum
output of HAxp5 an unconditional non-unate arc beside the two conditional arcs that the slow-corner
library also has. Each delay and slew table of an unconditional arc is that of one of the
conditional arcs. STA reports these 14 arcs as unmatched (STA-1111), each of them twice, which gives
28 warnings. The arcs belong to the fast-corner cells only and never enter the graph, so every arc
of the graph has its own fast-corner arc and no BC figure rests on a missing one. The conditional
arcs cover both edges of every input. Being non-unate, the unconditional arcs would also pair each
input edge with the delay of the other input state, which the cell never shows. HAxp5, XOR2xp5 and
XNOR2xp5 are on the platform's dont-use list, so netlists hold only the x1 and x2 gates. Read in the
other order, the unconditional arcs would be in the graph and WC would time them with fast-corner
tables.

``make synth-arcs`` times the hold of a ``make synth-unit`` netlist at BC twice, once with the
libraries read as the flow reads them and once with the fast-corner libraries alone, where the
unconditional arcs are in the graph. It fails when an endpoint meets hold only without them. In both
netlists below the unconditional arcs lower the hold slack of some endpoints by a few ps and leave
the worst BC hold slack as it is.

.. list-table:: ``make synth-arcs``, hold slack at BC
   :header-rows: 1

   * - netlist
     - endpoints
     - worst, as the flow reads the libraries
     - worst, fast-corner libraries alone
     - endpoints that change
     - largest change
     - least slack of a changed endpoint
   * - ``make synth-unit UNIT=arx_tical UNIT_LANES=36``, revision 85b92c1
     - 16,823
     - +36.7 ps
     - +36.7 ps
     - 1,919
     - -6.1 ps
     - +60.9 ps
   * - ``make synth-unit UNIT=arx_cdr UNIT_LANES=144``, revision a5f5aa6
     - 1,585
     - +37.2 ps
     - +37.2 ps
     - 361
     - -8.2 ps
     - +76.2 ps

Check
~~~~~

After the flow's final report, ``syn/pnr/corners.tcl`` reads the final database, its constraints and
the parasitics extracted by OpenRCX (``6_final.spef``) and writes ``7_corners.rpt``. The parasitics
are read for each corner by name, because ``read_spef`` without a corner annotates only the first
one. The report holds the cells and their area (fillers, tap cells and spacers left out), routed and
unrouted signal nets, the port counts, the ports that lack a minimum or a maximum delay in the
applied constraints, and the worst setup and hold slack at WC and at BC. The worst paths of each
corner are written beside it. The flow's own final report (``6_finish.rpt``) gives one worst setup
slack over both corners and no worst hold slack, so the script asks for each corner by name.

``syn/pnr/check_layout.py`` reads that report, the router's DRC count (``5_2_route.json``) and the
step logs, and prints one row per unit with the run time and the peak memory of the largest step.
It fails on a negative slack, an unrouted net, a router DRC violation or a port without both
delays, and also when a report or a field is missing, a line cannot be parsed, the report does
not end with its end line or it is older than the final database. From the log of the corner step
(``7_corners.log``) it also fails a unit whose fast-corner libraries were read first, and a unit
for which STA reports a slow-corner arc that the fast-corner library lacks, because that arc would
be timed at BC with slow-corner tables (Corner libraries).

Layout results
~~~~~~~~~~~~~~

The rows below are the latest run of each unit of ``make pnr``, each made with ``make pnr-<unit>``
on the 8-core host (``PNR_THREADS=2``, and 4 for the earlier ``arx_cdr`` row of revision 15ddeaa),
up to four flow runs side by side beside CI runs and the whole-block synthesis, and each checked by
``syn/pnr/check_layout.py`` as ``make pnr-check`` runs it. The revision column gives the RTL and
flow settings of each row. The units were not run in one ``make pnr`` call, because the host's
memory holds two large routers beside other work but not sixteen.

The rows of ``arx_seq``, ``arx_cdr``, ``arx_tical_slice`` and ``arx_tical_common`` are of the
present RTL. ``arx_cdr`` (revision b370b74) ran beside ``make synth``, the top-level suites and a CI
run, ``arx_seq`` (revision fcb5759, whose ``arx_seq`` is the present one) beside an earlier run of
the clock loop, and the two calibration units (revision 390603d, the present RTL of both) side by
side before them. The worst setup path of ``arx_cdr`` at WC runs from ``track`` through the loop
filter to ``m_freq`` (+164.9 ps), that of ``arx_seq`` from ``cfg_adapt_min`` through the exit of FFE adaptation to
``restart_next`` (+730.8 ps), and that of ``arx_tical_common`` from ``cfg_settle_step_next``
through the settling limit, its window factor and the factor of the match loop's shift to a group
copy of the match limit (+461.1 ps). The rows of ``arx_csr`` and ``arx_adapt`` are of revisions
e509dd0 and 48bde0e, whose RTL of those units is the present one but for a comment in
``arx_adapt``. The layout of ``arx_adapt`` came out cell for cell as on the release RTL in 96
minutes on the loaded host. The row of ``arx_ingress`` is of revision 3161d89, whose RTL of that unit is
the present one. Of the other rows, ``arx_decode``, ``arx_slicer``, ``arx_table``, ``arx_tical_skew``
and ``arx_ffe_group`` and ``arx_ffe_word`` hold the RTL of the release, and ``arx_mon``,
``arx_retime`` and the shared files differ from it only in logic of the 200G build that was proved
equivalent at 72 and 144 lanes (200G build). The layout of ``arx_mlse`` on the release RTL was started twice and both runs were stopped in
detailed routing by the host's out-of-memory killer, at 7.4 GB and at 10.5 GB after 53 minutes, when
CI builds ran beside them. Its row is therefore that of revision 45d2275, before the clip flags of the
timing correction and the detector (known issues).

Before revision 60fa3a2 the corner step read the extracted parasitics for WC only. On
``arx_decode`` the parasitics lowered the BC hold slack from +74.3 to +68.4 ps and the BC setup
slack from +1,958.9 to +1,939.4 ps. ``arx_ingress`` and ``arx_slicer`` were run again on revision
dd572d0, whose RTL of both units is that of revision 1e04409, and their BC setup slack fell from
+1,543.5 to +1,503.7 ps and from +1,711.9 to +1,617.1 ps with the parasitics. Every row now
includes them.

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
     - revision
   * - ``arx_seq``
     - whole
     - 6,359
     - 824.9
     - +730.8
     - +37.4
     - +1,205.0
     - +52.0
     - 6,591, 0, 0
     - 13 min
     - 2.3 GB
     - fcb5759
   * - ``arx_decode``
     - whole
     - 2,104
     - 282.3
     - +1,762.6
     - +9.6
     - +1,939.4
     - +68.4
     - 2,386, 0, 0
     - 13 min
     - 2.2 GB
     - fb03068, corner step of 60fa3a2
   * - ``arx_ingress``
     - ``LANES 4``
     - 4,775
     - 541.7
     - +775.2
     - +46.7
     - +1,505.2
     - +49.5
     - 4,883, 0, 0
     - 16 min
     - 3.2 GB
     - 3161d89
   * - ``arx_slicer``
     - ``LANES 8``
     - 8,588
     - 995.7
     - +1,073.5
     - +38.1
     - +1,617.1
     - +43.9
     - 9,241, 0, 0
     - 22 min
     - 3.5 GB
     - dd572d0
   * - ``arx_table``
     - whole
     - 9,854
     - 1,306.8
     - +1,056.7
     - +60.4
     - +1,908.3
     - +55.7
     - 9,865, 0, 0
     - 81 min
     - 3.5 GB
     - 94be129
   * - ``arx_mon``
     - whole
     - 14,496
     - 3,180.9
     - +1,203.3
     - +46.8
     - +1,813.8
     - +17.3
     - 16,064, 0, 0
     - 35 min
     - 6.0 GB
     - 3fd2891
   * - ``arx_adapt``
     - whole
     - 23,907
     - 2,956.8
     - +657.6
     - +32.1
     - +1,250.3
     - +33.7
     - 25,754, 0, 0
     - 96 min
     - 7.0 GB
     - 48bde0e
   * - ``arx_csr``
     - whole
     - 18,530
     - 2,517.9
     - +845.8
     - +31.8
     - +1,197.3
     - +34.9
     - 19,934, 0, 0
     - 63 min
     - 6.1 GB
     - e509dd0
   * - ``arx_cdr``
     - whole
     - 33,548
     - 4,016.0
     - +164.9
     - +58.3
     - +1,210.3
     - +45.4
     - 34,290, 0, 0
     - 42 min
     - 9.4 GB
     - b370b74
   * - ``arx_retime``
     - ``LANES 8``
     - 22,459
     - 2,882.3
     - +880.2
     - +28.7
     - +1,586.1
     - +22.4
     - 22,640, 0, 0
     - 33 min
     - 6.4 GB
     - 5e249d8
   * - ``arx_tical_slice``
     - ``PER_SLICE 2 PER_LOG 1 TAIL 1``
     - 3,459
     - 441.5
     - +909.7
     - +28.1
     - +1,264.2
     - +51.4
     - 3,581, 0, 0
     - 8 min
     - 1.8 GB
     - 390603d
   * - ``arx_tical_common``
     - ``LANES 72 PER_LOG 1``
     - 11,870
     - 1,606.0
     - +461.1
     - +29.0
     - +1,356.2
     - +25.4
     - 12,995, 0, 0
     - 24 min
     - 3.7 GB
     - 390603d
   * - ``arx_tical_skew``
     - whole
     - 24,934
     - 3,719.1
     - +1,115.0
     - +50.7
     - +1,698.4
     - +38.9
     - 25,226, 0, 0
     - 45 min
     - 7.9 GB
     - 5e249d8
   * - ``arx_ffe_group``
     - ``GROUP_LANES 3``
     - 12,976
     - 1,841.7
     - +1,260.0
     - +19.9
     - +1,740.7
     - +69.2
     - 13,368, 0, 0
     - 78 min
     - 4.6 GB
     - d45b5f9, corner step of 60fa3a2
   * - ``arx_ffe_word``
     - ``LANES 72 GROUP_LANES 9``
     - 3,749
     - 513.4
     - +1,375.2
     - +19.4
     - +1,799.1
     - +37.4
     - 4,004, 0, 0
     - 7 min
     - 1.8 GB
     - c3b962a
   * - ``arx_mlse``
     - ``LANES 4 DECODERS 1 BLOCK 4 ACQ 2 TRUNC 1``
     - 34,254
     - 4,438.6
     - +713.0
     - +54.4
     - +1,516.6
     - +23.2
     - 34,596, 0, 0
     - 64 min
     - 9.7 GB
     - 45d2275

``arx_tical_slice`` and ``arx_tical_common`` stand in for the calibration (Sizes). The common
module holds all of the calibration's own logic and is laid out whole. The skew estimator
``arx_tical_skew``, 65,168 cells in the 36-lane netlist of ``make gate-synth`` on revision
94be129, holds the window and interval sums of all 36 slices and has no size parameter, so it is
past what one router holds and is timed by ``make synth`` only (known issues). A form of the
estimator that takes the interval sums and the deviations through one adder and one comparator, a
slice per cycle, routed whole at about 25,000 cells with positive setup and hold slack at both
corners and no DRC (``make pnr-arx_tical_skew`` on a revision outside this history). It was not
merged, because its later trim steps change the run of ``cold_postcursor_minus`` in the small
build, which then ends with two symbol errors of the sequence detector after data valid (known
issues, Detector errors on the strong-postcursor channel). The equalizer's word-level
logic (its coefficient sets, Booth digits, correction copies and sample history) is in the same
position (Sizes).

The detector's word-version delay line (``version_reg``) is at least two elements deep, so the
detector elaborates at its layout size without slang's compatibility option. The flow passes that
option to slang in every run all the same (``--compat=vcs`` in its synthesis preamble).

The router's memory does not follow the cell count. ``arx_ingress`` took 5.1 GB at 4,772 cells,
``arx_adapt`` 6.8 GB at 24,342 and ``arx_mlse`` 9.9 GB at 34,833, so two large routers fit beside
other work in the 24 GB host but not three. The first detailed route of ``arx_cdr`` on revision 94be129 was
stopped by the host's out-of-memory killer at 8.1 GB, with two other routers and the whole-block
synthesis beside it, and the run was resumed from its global route. On revision 15ddeaa the whole
run of ``make pnr-arx_cdr PNR_THREADS=4`` passed the layout check at a peak of 8.5 GB.

200G build
----------

The 200G build is selected with ``BUILD=200g`` (``LANES`` = 288). Its RTL is that of the other builds,
with parameters that take their present value at 72 and 144 lanes. Each unit whose RTL changed for
it was compared with the release RTL (revision e74134f, whose RTL of these units is that of the release) at 72 and
144 lanes. The checks below were run on the unit as it was changed, before the other changes of the
200G build were merged, and none was run again after the merge.

.. list-table:: Equivalence at 72 and 144 lanes against the release RTL
   :header-rows: 1

   * - unit
     - method
     - result
   * - ``arx_cdr`` with its detector, flattened
     - Yosys ``equiv_make``, ``equiv_simple -seq 5``, ``equiv_induct -seq 5``, ``equiv_status -assert``
     - every cell proven (50,538 at 72 lanes, 79,554 at 144)
   * - ``arx_csr``
     - Yosys ``equiv_make``, ``equiv_struct``, ``equiv_simple``, ``equiv_induct``, ``equiv_status
       -assert``, registers matched by name
     - every cell proven (12,325 at each size), before the 200G loop-gain resets were set, which
       change only the 288-lane values
   * - ``arx_mon``
     - Yosys ``equiv_make``, ``equiv_simple -seq 5``, ``equiv_induct -seq 5``
     - every cell proven (40,607 at 72 lanes, 45,389 at 144)
   * - ``arx_count``
     - eqy, ``sat`` strategy at depth 10
     - equivalent at the widths of 72 and 144 lanes (and 18)
   * - ``arx_top``
     - not compared; the change is the slew-limit parameter of the ``arx_cdr`` instance, 4 at 72 and 144
       lanes
     - lint only

A change of the detector's tap functions that would have kept slang's default constant-evaluation
limit at 288 lanes was proven equivalent at 72 lanes but was undecided at 144 lanes, so it was not
merged. Lint and elaboration raise the limit instead (``--max-constexpr-steps``).

The seven-weight timing correction changed ``arx_retime``, ``arx_csr`` and ``arx_top`` again. Each
was compared with revision cf0d3e4 at 72 and 144 lanes with Yosys's equivalence flow
(``equiv_make``, ``equiv_simple``, ``equiv_induct`` or ``equiv_struct``, ``equiv_status -assert``).

.. list-table:: Equivalence at 72 and 144 lanes against revision cf0d3e4
   :header-rows: 1

   * - unit
     - method
     - result
   * - ``arx_retime``, revision 639f3db
     - ``equiv_simple -seq 1``, ``equiv_induct -seq 2``, the new weight input added to the gold as an
       input that drives nothing, so the proof holds for every weight value
     - every cell proven (11,571 at 72 lanes, 22,227 at 144)
   * - ``arx_csr``, revision 0defc15
     - ``equiv_struct``, ``equiv_simple``, ``equiv_induct``, registers matched by name, after
       ``sat -seq 1`` proved both weight ports 0 in every state and they were made internal
     - every cell proven (9,054 at each size)
   * - ``arx_top``, revision 0defc15
     - the top's own logic and wiring, with ``arx_csr`` and the reset and handshake cells as logic
       and every other unit a black box whose inputs must be proven equal, the old ``u_retime`` cell
       given reach 1 and zero weights
     - every cell proven (14,853 at 72 lanes, 19,101 at 144)

A deliberate fault was caught by each kind of script: a swapped lane select in ``arx_retime`` (720
cells unproven at 72 lanes), a changed ``DET_ENABLE`` reset in ``arx_csr`` and a swapped
``enable`` connection of ``u_retime`` in ``arx_top``. The scripts were run by hand and are not
part of the tree.

``make elab`` reads the 200G build alone after the other two, because it takes 5 minutes at a peak of
7.4 GB. A testbench at 288 lanes compiles in under a minute (``-j2``, without the compiler cache),
and a verilated 288-lane top took 9 min 40 s to verilate at a peak of 6.0 GB and 26 minutes to
compile with three jobs, which is why CI runs only the unit testbenches at 288 lanes.

The 200G loop gains come from the float model's loop-gain study (float model, Loop-gain study):
acquisition one shift more in both paths (13 and 19), tracking shifts 12 and 21. The study refutes
the plan's figure that one shift less passes about 0.7 of the tone. It passes 0.79 to 0.90, and the
timing correction takes out about 0.08 UI and leaves 0.015 to 0.022 UI rms.

200G timing
~~~~~~~~~~~

``make synth BUILD=200g`` on revision cf0d3e4, before the seven-weight timing correction, wrote the
netlist in 3,752 s at a peak of 5.3 GB and timed it by hierarchy in about 23 minutes, beside a
two-core CI run and the 288-lane simulator build. It found 6,104,974 cells, a worst setup slack of
+527 ps (``u_cdr``), no model pin over the slew limit and no driver over its capacitance limit, the
reset nets included. The repeated blocks are those of the large build, with 32 equalizer lane groups
and 16 decoders. The README gives the cells and slack of each unit.

The new ``arx_retime`` was synthesized alone at 288 lanes and reach 3 (revision a10d173, whose
``arx_retime`` is the present one) with the flow's synthesis step, ``syn/unit_timing.tcl`` and the
unit constraints, one thread, at a peak of 1.1 GB in 12 minutes. ``make synth-unit`` passes only
``LANES`` to the flow, so the run set ``VERILOG_TOP_PARAMS`` to ``LANES 288 SLOPE_REACH 3`` on the
flow's command line. It gave 318,369 cells (115,507 for the two-neighbour form in the whole-block
run) and a worst setup slack of +846.9 ps, in the unchanged estimate logic. The new stages have
+1,202.4 ps (weight products), +1,129.3 ps (entry table) and +1,124.0 ps (lane sum into the output
register). This unit run stands in for the whole-block run of ``u_retime``, and the whole block has
not been synthesized again with it (known issues).

200G top-level measurements
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The suite was run with ``build/200g/arx_sim`` built from revision b370b74, the present RTL, with
``dv/harness/run_top.sh`` as ``make test-top BUILD=200g`` runs it, three jobs at a time beside a
layout, ``make synth`` and a CI run. The simulator took about 20 minutes to build with two jobs.

Every one of the 94 cases passed: 78 directed (``top_200g.txt`` with the cases it takes from
``top_tests.txt``) and 16 random. Every case delivered 576 bits per cycle from data valid on, except
where data valid falls by design (signal loss, and the resets and signal losses that some random
cases draw), and the model comparisons (``model_match``, ``model_match_frozen``,
``model_match_slope``, ``commit_traffic`` and ``main_force_commit``) found no difference. The
slowest cold start to data valid is ``flock_tone_postcursor_minus_det_on`` at cycle 58,083, after
one timeout of FFE adaptation (known issues). Of the other cases, four ``cdr_hold_pullin_*`` cases
with the short stages reach data valid at 33,186 to 47,585 cycles after one or two timeouts of FFE
adaptation, and every other case by cycle 22,902. On the RTL before the hold changes
``cdr_hold_pullin_plus_632`` had no timeout (its run then drifted 7.5 UI) and now has two (known
issues), and the other three timed out as often as now.
``commit_traffic``, ``reg_traffic``, ``commit_fields`` and ``commit_data_fields`` run twice the
symbols of the other builds, because they count events per valid cycle and a word holds twice the
symbols. In the hold cases data valid stayed high throughout, and the phase moved by at most
0.0531 UI over a single-level run.

The sweeps and jitter runs below were made with a simulator of revision 25453a6, before the fixes
of the register file, the sequencer, the gain write, adaptation's main-tap feed and the clock loop's
hold (known issues).

.. list-table:: SNR at SER 2e-4, 200G build, revision 25453a6
   :header-rows: 1

   * - channel
     - reference, dB
     - measured, dB
     - difference, dB
   * - flat (theory)
     - 18.225
     - 18.317
     - +0.092
   * - optical (float model)
     - 18.737
     - 18.907
     - +0.170

The sweeps ran ``arx_sim --sweep snr=17.5:19.5:0.5 --seed 1`` (``make sweep BUILD=200g`` covers 15 to
22 dB) on each channel. Every point used holds at least 400 errors, and the point at 19.0 dB on the
flat channel and at 19.5 dB on the optical channel stopped at the symbol cap and were not used.

.. list-table:: SER with jitter against SER without, 200G build, revision 25453a6
   :header-rows: 1

   * - channel
     - SNR, dB
     - weights
     - errors without and with the tone
     - ratio
   * - flat
     - 18.3
     - reset
     - 812 and 1,213
     - 1.49
   * - optical
     - 19.0
     - reset
     - 606 and 951
     - 1.57
   * - strong postcursor
     - 19.0
     - reset
     - 1,991 and 4,811
     - 2.42
   * - strong postcursor
     - 19.0
     - the channel's own slope (2, -7, -59, 29, 48, -18, 8)
     - 1,968 and 5,028
     - 2.55
   * - strong postcursor
     - 19.0
     - derivative through a postcursor of 0.5 (-5, 0, -64, 32, 48, -22, 21)
     - 1,965 and 5,061
     - 2.58
   * - strong postcursor
     - 19.0
     - two neighbours (0, 0, -64, 0, 64, 0, 0)
     - 1,973 and 5,888
     - 2.98

Each run is ``make jitter BUILD=200g`` (3 million symbols, +150 ppm, seed 11) with ``--channel`` and
``--snr`` as given and ``--slope-weights`` for the sets other than the reset. The strong-postcursor
channel misses the target of 2 (known issues). In every run of that channel with the tone the first
FFE adaptation stage timed out and data valid came at cycle 58,083.


Top-level measurements
----------------------

The figures of ``make test`` below were taken by ``bash .ci/run`` of revision 5965a50 in a clean
clone with an empty ``HOME`` (Continuous integration). ``make test`` runs the directed cases and the
random seeds of ``dv/tests/cases/random_<build>.txt`` together, and every delivered word is
PRBS-checked. A random case draws its link and its events in traffic from the seed (signal loss,
saturation bursts, resets of either domain, register writes and commits, freeze, force and
snapshots).

.. list-table:: ``make test``, revision 5965a50
   :header-rows: 1

   * - build
     - directed cases
     - random cases
     - passed
     - known-failing
   * - small
     - 137
     - 16
     - 153 of 153
     - none
   * - large
     - 137
     - 8
     - 145 of 145
     - none

The lock monitor's per-word thresholds and the restarts of the clock loop's held rate change the
logs of some cases that neither a gain write of less than one nor a late pull-in reaches. Every
small-build case of revision 9e3126f was run with ``dv/harness/run_top.sh`` on the simulators of
revisions 04580d5 (before the three changes) and b370b74. 121 of the 134 logs were the same but for
the run time and the wording of the harness's gain-write note. In the other 13 a figure after data
valid differs by a few errors, rail samples, a target code or skew trims, and ``cold_gain_double_postcursor`` reaches data valid at cycle 24,498
against 23,982. Every case passed on both. The jitter runs and the long single-level run were
therefore repeated on the present RTL (SER), and the reliability grades were not (known issues).

SER
~~~

The SNR at SER 2e-4 is read from the points of ``make sweep`` around 2e-4, that is from
``build/<build>/arx_sim --sweep snr=15:22:0.5 --channel flat --seed 1``, and on the optical channel
from the same sweep with ``--channel optical`` (``make sweep CHANNEL=optical``). Every point used
holds 400 errors. The flat channel is compared with theory, 0.75 erfc(sqrt(SNR/10)) = 18.225 dB.
The optical channel is compared with the float model with one lane in 72 sampled for the small
build and one in 144 for the large build (revision f07f5d7). ``make sweep`` judges every channel
against theory, so with ``CHANNEL=optical`` it reports the 0.2 dB target as missed and exits with an
error, and the optical row is judged against the float model by hand. The sweeps below were run on
revision 61e3a77. Earlier figures of the same RTL (18.370, 18.312, 18.913 and 18.839 dB, on a
revision that is not in this history) were read from sweeps over 17.5 to 19.5 dB, whose points draw
other noise.

.. list-table:: SNR at SER 2e-4, ``make sweep``, revision 61e3a77
   :header-rows: 1

   * - channel
     - build
     - reference, dB
     - measured, dB
     - difference, dB
   * - flat
     - small
     - 18.225
     - 18.345
     - +0.120
   * - flat
     - large
     - 18.225
     - 18.297
     - +0.072
   * - optical
     - small
     - 18.710
     - 18.915
     - +0.205
   * - optical
     - large
     - 18.692
     - 18.818
     - +0.126

``make float-sweep CHANNEL=<channel>`` gives the float model's SNR at SER 2e-4 with adaptation and
the detector. The sweeps were stopped once the points on both sides of 2e-4 had 400 errors, at
18.5 dB for the flat and postcursor channels and at 19.0 dB for the optical channel.

.. list-table:: Float model, SNR at SER 2e-4, revision f07f5d7
   :header-rows: 1

   * - channel
     - SNR, dB
   * - flat
     - 18.228
   * - optical
     - 18.692
   * - postcursor
     - 18.410

``make jitter`` compares the SER with 0.2 UIpp of sinusoidal jitter at 1/20,000 of the symbol rate
and 150 ppm against the SER without jitter, over 3 million symbols with at least 526 errors per
point. ``make jitter BUILD=small`` and ``BUILD=large`` run the flat channel, and the same runs with
``--channel`` and ``--snr 19.0`` give the other two channels. The runs below were made on the
simulators of revision b370b74 with the options of ``make jitter``, and gave the same ratios as on
revisions b9495cd and 61e3a77, whose RTL is that of the release. On revision 3fd2891, before the one-sided branch metric, the ratios were 1.09, 1.15 and
0.80 in the small build and 1.15, 1.11 and 0.99 in the large build, in the order of the table.

.. list-table:: SER with jitter against SER without, ``make jitter``, revision b370b74
   :header-rows: 1

   * - channel
     - SNR, dB
     - small build
     - large build
   * - flat
     - 18.3
     - 1.12
     - 1.14
   * - optical
     - 19.0
     - 1.15
     - 1.15
   * - strong postcursor
     - 19.0
     - 1.14
     - 1.08

``make invariant`` (revision 61e3a77) found no disagreement between the sliding-block decisions and
a full-length Viterbi on the model in 10 million symbols on each of its cases: flat, postcursor,
optical, postcursor with rho at its cap, and optical at 1.2 times the gain with 14.5 percent of the
samples clipped.

Detector at clipped samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The branch metric is one-sided at a lane whose main-tap sample clipped (microarchitecture, Sequence
detector). With the two-sided metric, ``acq_tone_postcursor_plus_304`` (large build) delivered one
detector error at 32 dB, because the ADC clipped level 3 after level 3 on three slices whose drawn
gain and offset put the peak at 153 to 155 LSB, up to 20 codes short of the expected value, and
3 3 3 tied with 3 2 3. With the one-sided metric the case passes, and so does
``cold_postcursor_minus`` (small build), which ended with two detector errors of the same kind when
the skew estimator's walk changed the calibration's trajectory.

The rule costs SER where the clipping is mild. On the same samples of ``make invariant`` (10 million
symbols per case), the one-sided column comes from revision 61e3a77 and the two-sided column from
``make invariant`` on revision ab50e66, before the clip sides reached the model. That revision has no
``optical_clip`` case, whose two-sided figure was not measured on a revision in this history.

.. list-table:: Detector SER, two-sided and one-sided metric, ``make invariant``, revisions ab50e66 and 61e3a77
   :header-rows: 1

   * - case
     - samples clipped
     - two-sided
     - one-sided
   * - postcursor
     - 12.8 percent
     - 5.803e-4
     - 5.830e-4
   * - postcursor, rho at its cap
     - 12.8 percent
     - 7.793e-4
     - 8.391e-4
   * - optical_clip
     - 14.5 percent
     - not run
     - 8.089e-4

At the top level the change lay within the spread between runs. ``arx_sim --channel postcursor
--snr 19.0 --ppm 150 --pattern prbs31 --symbols 3000000 --seed 11 --eye off``, with 12.6 percent of
the ADC samples at the rails, gave a detector SER of 6.736e-4 (small) and 6.858e-4 (large) on
revision 4131317 and 6.572e-4 and 6.905e-4 on revision 61e3a77, whose calibration also has the skew
walk.

Cold start to data valid
~~~~~~~~~~~~~~~~~~~~~~~~

Every cold start begins at a random phase, with offsets up to 6 LSB, a gain spread and
skews up to 0.05 UI. The table gives the range
over the ``cold_*``, ``flock_tone_*`` and ``jitter_*`` cases of each condition, with the detector on
unless stated, on revision 4131317. On revision 5e249d8 the latest data valid over the
same cases came at 34,022 cycles in the small build (``flock_tone_postcursor_plus_det_off``) and at
31,095 in the large build (``cold_gain_half_postcursor``, half the analog gain), and the table was
not drawn up again.

.. list-table:: Cycles to data valid, ``make test``, revision 4131317
   :header-rows: 1

   * - condition
     - small build
     - large build
   * - flat, optical and strong-postcursor channels at +150 and -150 ppm
     - 21,365 to 24,437
     - 21,365 to 23,413
   * - jitter tone on every channel at +150 and -150 ppm, detector on and off
     - 20,341 to 34,022
     - 21,365 to 24,437
   * - half the harness's analog gain
     - 22,901 to 26,485
     - 22,901 to 29,559
   * - top of the input range
     - 19,829 to 24,437
     - 21,365 to 23,413
   * - after the gain returns to 1.0 from twice the gain
     - 20,910 to 23,982
     - 20,910 to 23,470

At twice the harness's analog gain the outer level at the cursor is 192 LSB against the ADC's 127,
and 43 to 48 percent of the ADC samples are at the rails (harness of revision 0e8f2c8). This is
above the input range of the interface specification (Input range). ``cold_gain_double_flat``,
``cold_gain_double_optical``, ``cold_gain_double_postcursor``, ``lock_loss_gain_double``,
``lock_loss_double_optical`` and ``lock_loss_double_postcursor`` keep that gain and check the
specified behaviour: the timeouts are counted, ``TIMEOUT`` is raised, and neither data valid nor
lock is reached. They then expect data valid within 60,000 cycles of the gain's return to 1.0, with
every word PRBS-checked.

The frequency-lock rule also accepts a loop that slips at a steady rate. On the strong-postcursor
channel under the jitter tone the bias of the TED can hold F away from the line rate. In the first
frequency acquisition of ``flock_tone_postcursor_minus_det_on`` (small build, ``arx_sim
--loop-trace``, revision eb1a416) F settled near 1.05 code per cycle against 0.69 for the line rate,
while the phase slipped by about 0.004 UI per cycle. On revision 69f6fb7, before the registered code
step and the leading-one cell of the clock loop, the flag rose in that state after 12,306 cycles of
frequency acquisition, the tracking gains of phase lock pulled the loop to the line rate, and the
run reached data valid at 28,036 cycles.

A series of cold starts on revision 58ad203 ran the options of ``flock_wrong_rate_postcursor``
(strong-postcursor channel, the jitter tone, the detector on, ``--loop-trace``), changing only the
seed and the sign of the offset, with the flat and optical channels under the same options beside
them. A lock counts as one at a wrong rate when the code rate over the 1,024 cycles before the flag
is more than 40 percent of the offset away from the line rate. The correct locks slipped by at most
0.0038 UI per cycle and the wrong ones by at least 0.0053.

.. list-table:: Cold starts under the tone, revision 58ad203
   :header-rows: 1

   * - build, channel, offset
     - seeds
     - failed
     - latest data valid, cycles
     - locks at a wrong rate
     - frequency-acquisition timeouts
   * - small, strong postcursor, -150 ppm
     - 300 to 399
     - 0
     - 48,521
     - 8
     - 3
   * - small, strong postcursor, +150 ppm
     - 300 to 339
     - 0
     - 28,024
     - 38
     - 0
   * - small, optical and flat, each sign
     - 300 to 309
     - 0
     - 25,461
     - 0
     - 0
   * - large, strong postcursor, -150 ppm
     - 300 to 339
     - 1 (324)
     - 45,949, and none in 324
     - 0
     - 9
   * - large, strong postcursor, +150 ppm
     - 300 to 339
     - 2 (303, 304)
     - 47,997, and none in 303
     - 0
     - 7
   * - large, optical and flat, each sign
     - 300 to 309
     - 0
     - 28,021
     - 0
     - 0

Every wrong-rate lock was still slipping when phase lock ended and was pulled in by FFE
adaptation, at most 5,686 cycles after the flag, and FFE adaptation took 12,288 cycles in every run.
Every timeout was one of frequency acquisition followed by a restart from ADC calibration. In seeds
303 and 324 of the large build it came twice, because F wandered between -0.95 and -1.69 code per
cycle around the line rate of -1.38 and two quiet windows never followed each other, so FFE
adaptation began only at cycle 47,902 and data valid missed 60,000 cycles
(``acq_tone_postcursor_plus_303``, ``acq_tone_postcursor_minus_324``). Seed 304 reached data valid
at 23,413 and then delivered one detector error (``acq_tone_postcursor_plus_304``, known issues).

The frequency-lock threshold of the large build now resets to 256 (microarchitecture
specification, Frequency lock). On revision 368b7d2 the 80 large-build starts of the strong-postcursor
rows above (seeds 300 to 339 at each sign) all reached data valid, at 41,853 cycles at the latest,
and only one of them (seed 329 at -150 ppm) timed out once in frequency acquisition, against 16
timeouts and two misses of data valid before. Seed 304 still ends with its detector error. The
small build's threshold stays at 128, so its rows stand.

Calibration window
~~~~~~~~~~~~~~~~~~

The ``cal_window_*`` cases start the link with calibration windows below the reset (verification
plan, Top-level tests). They were run with ``dv/harness/run_top.sh``, as ``make test`` runs them, on
the simulators of revision 606ec56 in each build. Every case passed with one stay in ADC
calibration, which ended without a timeout. ``make test`` of the present RTL (revision b370b74)
gave the same data-valid cycles in the small and large builds.

.. list-table:: ``cal_window_*``, revision 606ec56, data valid and the stay in ADC calibration, cycles
   :header-rows: 1

   * - samples of a slice in a window
     - small build
     - large build
     - 200G build
   * - 512
     - 20,853, 1,543
     - 20,469, 1,159
     - 20,278, 967
   * - 256 (four starts)
     - 20,469 to 20,597, 1,159 to 1,287
     - 20,277, 967
     - 20,118 to 20,662, 807 to 839
   * - 128
     - 20,277, 967
     - 20,117, 807
     - 20,134, 823
   * - 64
     - 20,149, 839
     - 20,053, 743
     - not run (below the shortest window)
   * - shortest window (``CAL_CTRL.WINDOW`` 0)
     - 20,277, 967 (32 samples)
     - 20,149, 839 (64 samples)
     - 20,086, 775 (128 samples)

A wider run of the same input, four starts (+150, -150, +60 and -110 ppm, seeds 1001 to 1004) at
every ``CAL_CTRL.WINDOW`` from 0 to the reset of 5 in the small and large builds, 48 runs of
``arx_sim`` of revision 606ec56, passed in every run with one stay in ADC calibration. Data valid
came at 20,053 to 21,877 cycles, the latest at the reset window, whose runs matched those of the
RTL before the window factor start for start. On the RTL before the window factor (revision
ce7e331) the same 48 runs failed at every window of 256 samples of a slice or fewer and passed at
512 and more, and the ``cal_window_*`` cases failed in both builds at 256 samples and fewer, but for
one of the four 256-sample starts of the small build. In the 200G build five of the six cases that
it then ran failed on that RTL (all but ``cal_window_512``), with ADC calibration past its timeout.

Data valid after a gain write, a late pull-in and a loop shift of 0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three groups of cases run the link with the short stages (verification plan, Top-level tests): a
gain write of 0.25 (``lock_gain_write_quarter_*``, 19 dB, ``ADAPT_MIN`` 12,288) or 0.5
(``lock_gain_write_half``, 30 dB, ``ADAPT_MIN`` 128) about 1,050 cycles after data valid, a
single-level run of 400 words 320 cycles after data valid or a burst of 50 words at -128 1,500
cycles after it on the strong-postcursor channel at +150 ppm, where the frequency loop often locks
at a steady wrong rate and adaptation pulls it in late (``cdr_hold_pullin_*``), and a cold start
with ``CAL_GAIN.OFFSET_SHIFT`` or ``GAIN_SHIFT`` 0 (``cal_offset_shift_zero_*``,
``cal_gain_shift_zero_*``). They were run with ``dv/harness/run_top.sh`` on the simulators of the
RTL before the three changes (revision 04580d5, with the harness of revision 8437bdf) and of the
present RTL (revision b370b74).

.. list-table:: Cases of the three groups, RTL before the changes and present RTL
   :header-rows: 1

   * - cases
     - build
     - revision 04580d5
     - revision b370b74
   * - ``lock_gain_write_quarter_*``
     - small, large, 200G
     - 4 of 4 fail in each build, ``m_rx_valid`` falls 76 to 80 cycles after the command with one
       relock
     - 4 of 4 pass in each build, no relock
   * - ``lock_gain_write_half``
     - small, large, 200G
     - fails in the large build (``m_rx_valid`` falls 15 cycles after the command), passes in the
       others
     - passes in each build
   * - ``cdr_hold_pullin_plus_*``
     - small, large
     - 4 of 4 fail in each build, drift 6.6 to 8.3 UI (small) and 7.6 to 9.0 UI (large)
     - 4 of 4 pass, drift at most 0.024 UI (small) and 0.016 UI (large)
   * - ``cdr_hold_pullin_plus_*``
     - 200G (five seeds)
     - 3 of 5 fail, drift 6.1 to 7.5 UI, two drift 0.001 UI
     - 5 of 5 pass, drift at most 0.017 UI
   * - ``cdr_hold_pullin_burst_*``
     - small, large, 200G
     - 2 of 2 fail in each build, 46 to 1,310 wrong symbols outside words b - 2 to e + 3 and a slip
     - 2 of 2 pass in each build, no wrong word outside words b - 2 to e + 3
   * - ``cal_offset_shift_zero_*``
     - small, large
     - 4 of 4 fail in each build: no data valid in 60,000 cycles (small), one to five calibration
       timeouts or no data valid (large)
     - 4 of 4 pass in each build, data valid at 22,283 to 22,287 cycles, no timeout
   * - ``cal_offset_shift_zero_*``, ``cal_gain_shift_zero_*``
     - 200G, and ``cal_gain_shift_zero_*`` in every build
     - pass, no timeout
     - pass, no timeout

The wider runs behind the choice of the hold rule are in the microarchitecture document (Restarts in
tracking). In the small build the wait for the hold delayed data valid by up to 1,800 cycles in the
starts that lock at a steady wrong rate, and by none in the other small-build cases of ``make test`` but
``cold_gain_double_postcursor`` (516 cycles). With the options of the ``cdr_hold_pullin_*`` cases
at -150 ppm and without their run, 11 of 24 small-build starts time out in FFE adaptation on both
RTLs, with the same data-valid cycle in every start (known issues).

Input range and gain
~~~~~~~~~~~~~~~~~~~~

On the optical channel at the nominal gain no ingress output sample is at the 8-bit rails from data
valid on, against 3.4 percent of the ADC samples in the small build and 3.5 percent in the large
build, and the largest ingress magnitude is 116 (``rails_optical``, revision 94be129). At the
harness's analog gain the strong-postcursor channel sits at the top of the input range. Its largest
noiseless samples at the cursor phase are 144 LSB against the 8-bit limit of 127, and about
12 percent of its samples are at the rails (harness of revision 90c1810).

The common gain is set from the window peak during ADC calibration and held afterwards, so a later
rise of the noise or of the amplitude clips at the ingress although the ADC clips nothing. The
background gain step (microarchitecture specification, Background gain step) lowers the gain in
steps of 0.8125 while the window peak stays at the rails, and a step can be taken in every stage
after ADC calibration, as a gain write can. ``rails_optical_half_low_snr`` runs at half the analog
gain and lets the SNR fall from 32 to 15 dB, and ``rails_optical_ramp`` raises the analog gain by
1.3x over 16,000 cycles. Both count the rails from 10,240 cycles after the fall or the end of the
rise, and found none at the ingress there in both builds. Every run took one step, the rise caused
no error, and the model replay was exact.

.. list-table:: Gain steps and ingress samples at the rails from data valid on
   :header-rows: 1

   * - case
     - build
     - gain step
     - ingress at the rails
     - revision
   * - ``rails_optical_half_low_snr``, seed 127
     - small
     - 939 cycles after the fall
     - 14 of 1,518,336 samples (9.2e-6)
     - dd572d0
   * - ``rails_optical_half_low_snr``, seed 127
     - large
     - 939 cycles after the fall
     - 84 of 3,036,672 samples (2.8e-5)
     - dd572d0
   * - ``rails_optical_ramp``
     - small
     - 10,667 cycles into the ramp
     - 8 samples in the rise
     - 94be129
   * - ``rails_optical_ramp``
     - large
     - 9,131 cycles into the ramp
     - 4 samples in the rise
     - 94be129

``rails_optical_half_low_snr`` reads ``ST_GAIN.STEPS`` in a snapshot that ends before the fall and in
one at the start of its rail check, and fails unless the count rose between them
(``--expect-step-after-event``). A step before the fall is legal, because ``PEAK_TARGET`` (124) is
within 2.4 percent of ``STEP_LIMIT`` (127), and it happens by chance. At seed 120 the window peak
of the small build reached the rails in two windows of frequency acquisition, the only step was
taken at cycle 5,904, and the fall to 15 dB then stayed under the limit, so that seed fails the
check. One of nine small-build seeds (120 to 128) and none of eight large-build seeds stepped
early. The case runs at seed 127, where the fall raises the noise at the ADC from 0.88 to 6.23 LSB
rms against a noiseless peak of 70.6 LSB, and the step follows within three windows.

``cal_gain_write`` writes a gain of 1.25 in traffic (``CAL_SCALE.FACTOR`` 320,
``COMMAND.GAIN_WRITE``). The common gain C becomes C' = (C x F + 128) >> 8, the targets are scaled,
and the ingress and the slicer change at one word. No error came in either build, and every word
was PRBS-checked. ``cal_gain_refused`` checks that refused writes change nothing.

.. list-table:: Gain write of 1.25, ``cal_gain_write``, revision 94be129
   :header-rows: 1

   * - build
     - mean slice gain, before and after
     - C' - C
     - targets after the write
   * - small
     - 484.4 to 605.5
     - 121
     - -114 -37 39 114
   * - large
     - 492.1 to 615.2
     - 123
     - -115 -39 39 115

Traffic and counters
~~~~~~~~~~~~~~~~~~~~

From data valid on, every case that reaches it delivers the whole word (288 bits in the large build,
144 in the small build) with no gap, loss or duplicate across phase wraps, commits and calibration
updates, including a phase wrap forced onto a commit edge (``prbs_wraps``, ``commit_*``).

The register cases write and commit every set in traffic, move every field of each set alone,
change ``PRECODE`` and ``BIT_SWAP`` at one word, force and release each adaptation group, and reset
each domain alone after odd and even commits and during a commit. They passed in both builds on
revision e7cac7a. ``commit_data_fields`` checks the switch word of ``PRECODE`` and ``BIT_SWAP``
against the bound from the bus, which spans 14 or 15 words at 100 MHz and 368.9 MHz. In every switch
of its runs on that revision (its line of the directed list through ``run_top.sh``, both builds) the
word came 4 edges after the first access edge of the ``COMMIT`` write.

``snapshot_counts`` compares the monitor counters in a snapshot with the testbench's own counts over
the words that ``CNT_WORDS`` counts, with saturation bursts, disagreements and pseudo-errors in
flight. Five snapshots in traffic were compared in each build, and every one and the counts at the
end of the run were exact (revision 94be129). The counts are also exact in every case run with the
model.

``single_level_long`` (``make test-top-long``) runs 60,000 cycles of a single level on the flat
channel at +150 ppm with the case's own seed. On revision b370b74, run alone with the options of its
line, the phase drifted by -0.0313 UI in the small build and by +0.0156 UI in the large build, with
no error or slip, as on revision b9495cd. The other three cases of ``make test-top-long``
(``trim_centre_long``, ``skew_alternate_long``, ``rho_postcursor``) passed in both builds on
revision b9495cd and were not repeated.

Reliability grades
------------------

``make grades`` counts the delivered symbols and symbol errors in each grade of ``m_rx_rel`` on the
flat and optical channels, once at the nominal analog gain and once after a gain write of 1.25, with
20 million symbols in each run. The runs and the order rule are given in the verification plan
(Measurements). The four runs are independent, so ``-j2`` runs two at a time, and each log is kept
in ``build/<build>/grades``.

Both builds meet the order in every run, and every grade of every run holds at least 184 errors.
The background gain step is off in every run (``--gain-step off``), because at 16 dB the noise
takes the window peak to the rails and the step would take back the written gain. With the step on,
the flat run after the write ended at a signal scale of 92 in the small build (revision 94be129), so
it no longer measured the higher scale. The signal scale in the tables is that of the targets read
at the end of each run, half the sum of the outer targets' magnitudes. The runs of both builds were
made with ``make grades`` on revision b9495cd, one run at a time in each build, with the simulators
of its CI run on the shared host. The runs of the release RTL (revision 61e3a77) met the order too.

.. list-table:: ``make grades BUILD=small``, revision b9495cd
   :header-rows: 1

   * - channel
     - gain
     - signal scale
     - grade
     - symbols
     - errors
     - SER
   * - flat
     - nominal
     - 91
     - 0
     - 183,297
     - 51,342
     - 2.80e-1
   * - flat
     - nominal
     - 91
     - 1
     - 572,819
     - 21,991
     - 3.84e-2
   * - flat
     - nominal
     - 91
     - 2
     - 2,573,579
     - 3,953
     - 1.54e-3
   * - flat
     - nominal
     - 91
     - 3
     - 16,792,793
     - 184
     - 1.10e-5
   * - flat
     - 1.25
     - 113
     - 0
     - 176,619
     - 50,493
     - 2.86e-1
   * - flat
     - 1.25
     - 113
     - 1
     - 597,577
     - 22,753
     - 3.81e-2
   * - flat
     - 1.25
     - 113
     - 2
     - 2,429,125
     - 3,743
     - 1.54e-3
   * - flat
     - 1.25
     - 113
     - 3
     - 16,919,167
     - 204
     - 1.21e-5
   * - optical
     - nominal
     - 77
     - 0
     - 150,551
     - 47,973
     - 3.19e-1
   * - optical
     - nominal
     - 77
     - 1
     - 461,159
     - 28,319
     - 6.14e-2
   * - optical
     - nominal
     - 77
     - 2
     - 1,684,358
     - 10,758
     - 6.39e-3
   * - optical
     - nominal
     - 77
     - 3
     - 17,826,420
     - 7,073
     - 3.97e-4
   * - optical
     - 1.25
     - 93
     - 0
     - 203,431
     - 67,527
     - 3.32e-1
   * - optical
     - 1.25
     - 93
     - 1
     - 567,194
     - 43,577
     - 7.68e-2
   * - optical
     - 1.25
     - 93
     - 2
     - 1,877,002
     - 16,991
     - 9.05e-3
   * - optical
     - 1.25
     - 93
     - 3
     - 17,474,861
     - 8,312
     - 4.76e-4

.. list-table:: ``make grades BUILD=large``, revision b9495cd
   :header-rows: 1

   * - channel
     - gain
     - signal scale
     - grade
     - symbols
     - errors
     - SER
   * - flat
     - nominal
     - 92
     - 0
     - 184,474
     - 52,349
     - 2.84e-1
   * - flat
     - nominal
     - 92
     - 1
     - 605,079
     - 22,102
     - 3.65e-2
   * - flat
     - nominal
     - 92
     - 2
     - 2,466,094
     - 3,715
     - 1.51e-3
   * - flat
     - nominal
     - 92
     - 3
     - 16,989,025
     - 199
     - 1.17e-5
   * - flat
     - 1.25
     - 115
     - 0
     - 173,749
     - 50,543
     - 2.91e-1
   * - flat
     - 1.25
     - 115
     - 1
     - 602,805
     - 23,229
     - 3.85e-2
   * - flat
     - 1.25
     - 115
     - 2
     - 2,518,158
     - 3,687
     - 1.46e-3
   * - flat
     - 1.25
     - 115
     - 3
     - 16,949,960
     - 194
     - 1.14e-5
   * - optical
     - nominal
     - 77.5
     - 0
     - 152,469
     - 48,017
     - 3.15e-1
   * - optical
     - nominal
     - 77.5
     - 1
     - 465,910
     - 27,870
     - 5.98e-2
   * - optical
     - nominal
     - 77.5
     - 2
     - 1,724,791
     - 10,574
     - 6.13e-3
   * - optical
     - nominal
     - 77.5
     - 3
     - 17,901,646
     - 6,541
     - 3.65e-4
   * - optical
     - 1.25
     - 93.5
     - 0
     - 216,282
     - 71,493
     - 3.31e-1
   * - optical
     - 1.25
     - 93.5
     - 1
     - 576,879
     - 44,465
     - 7.71e-2
   * - optical
     - 1.25
     - 93.5
     - 2
     - 1,928,169
     - 17,561
     - 9.11e-3
   * - optical
     - 1.25
     - 93.5
     - 3
     - 17,523,486
     - 8,313
     - 4.74e-4

On the flat channel the write raises the signal scale from 91 to 113 in the small build and from
92 to 115 in the large build, above the scale of about 95 at which the branch-metric clip starts to
cut (microarchitecture document, Branch-metric scale). The share of symbols in each grade moves by
at most 0.72 of a percentage point, and the SER of each grade by at most 10.0 percent in the small
build and 5.5 percent in the large build, so at this scale the grades stay close to those at the
nominal scale. After the write 7.8 percent (small build) and 8.5 percent (large build) of the
ingress output samples are at the rails, against none at the nominal gain.

On the optical channel the targets settle at a scale of 77 (small build) and 77.5 (large build), so
the write brings it only to 93 and 93.5 and the region above 95 is not reached there. With the write 11.7
percent (small build) and 12.1 percent (large build) of the ingress output samples are at the rails,
against none at the nominal gain, and the SER of every grade rises. The detector SER rises from
4.7e-3 to 6.8e-3 in the small build and from 4.6e-3 to 7.0e-3 in the large build. The order of the
grades holds in every run.

In runs of ``arx_sim --grade-ser`` on the flat channel at 15, 16 and 17 dB the SER of the lowest
grade stayed between 0.24 and 0.32, because that grade holds the symbols whose add-compare-select
margin is close to zero. The SNR of each channel is therefore chosen so that the highest grade
collects at least 100 errors within the run, and not for a given SER of the lowest grade.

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

   make lint && make test BUILD=small && make test BUILD=large && make test-unit BUILD=200g \
     && make elab && make formal && make model-checks && make coverage && make mutants

While lint runs, ``make test-build-all`` compiles the simulators and testbenches of both builds in the
background under one job server, with its log in ``build/test-build.log``, and the first test step
waits for it. In the same way ``make coverage-build`` compiles the coverage simulators beside elab,
formal and model-checks, which keep at most two processors busy, and the coverage step waits for
it. Verilated builds are compiled one generated file at a time at -O1, which takes less than half
the compile time of -O2 with no slower runs, with the code that runs once at -O0. They go through
ccache with paths taken relative to the tree, in ``build/.ccache``, so a mutant copy takes every
object that its change leaves alone from the clean build. Each step prints
its own time, and the run fails at the first step that fails.

A run of revision cf0d3e4, which holds every 200G check of CI but the retime testbench at 288 lanes,
in a clean clone with an empty ``HOME`` and no standard input, pinned to two cores (``taskset -c
0,1``, so ``nproc`` gives 2) that no other job used, passed every step in 5,112 s (85 minutes), under
the limit of 100 minutes. The other six cores ran the 200G synthesis, the 288-lane simulator and
its suite. The steps took: lint 674 s (three builds), with ``make test-build-all`` beside it ending
1,453 s after the start, test of the small build 426 s, test of the large build 711 s, the unit
testbenches at 288 lanes 8 s (built during lint), elab 372 s, formal 46 s, model-checks 21 s,
coverage-build 711 s, coverage 584 s and mutants 1,219 s. The retime testbench at 288 lanes, added
later, adds the compile and three runs of one testbench, which have not been timed on two cores.

A run of revision 5965a50 in a clean clone with an empty ``HOME`` and no standard input, on the eight
cores of the host (``nproc`` gave 8) beside the 200G suite, ``make synth`` and the gate-level runs,
passed every step in 3,013 s: lint 1,245 s (three builds), with ``make test-build-all`` beside it
ending with it, test of the small build 262 s (153 of 153 cases), test of the large build 369 s
(145 of 145), the unit testbenches at 288 lanes 4 s (18 of 18 runs), elab 254 s, formal 31 s,
model-checks 11 s, coverage-build 296 s, coverage 234 s (99.7 percent of lines, 99.3 percent of
branches, 40 of 40 cover points) and mutants 603 s (34 of 34 rows killed). The same steps took
1,892 s on the idle host for revision 9e3126f. The mutant rows of the clock loop run its testbench
for 20,000 cycles, because 10,000 no longer reach the stimulus goals of its rate estimate. M22, once
waived as equivalent, is killed by the sequencer's bound checker of the window results, so no row
is waived. The lines that coverage misses are the full-adder row of the seven-weight timing correction, which
only the 288-lane form uses, and the saturations listed in the verification plan (Code coverage).
