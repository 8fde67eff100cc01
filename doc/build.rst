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
cell's own.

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

``make synth`` signs off the large build with a worst setup slack of +290 ps at the slow corner and
no failing endpoint. The netlist of 3,826,297 cells was synthesized from the RTL of revision 5310a1e
and timed by the scripts of revision 41463d8. The synthesis configuration and the RTL are the same in
both. The netlist step was started with the flow command of ``make synth-netlist`` before the target
existed, and its time and memory were taken from GNU time and the job's memory cgroup. The timing
steps ran as ``make synth-timing UNIT=arx_top UNIT_LANES=144 SYN_THREADS=1``, with one core beside
another job of the same host. Every step ran in a memory cgroup capped at 9 GB.

.. list-table:: ``make synth``, large build, slow corner, per unit of ``arx_top``
   :header-rows: 1

   * - unit
     - cells
     - worst setup slack at the top, ps
     - worst setup slack inside its blocks, ps
   * - ``u_mlse``, eight detector decoders
     - 2,170,048
     - +1,624
     - +731
   * - ``u_ffe``, sixteen lane groups
     - 796,252
     - +1,509
     - +1,570
   * - ``u_tical``, 36 calibration slices
     - 188,649
     - +290
     - +1,750
   * - ``u_slicer``, ``u_slicer_final``
     - 171,198 each
     - +1,407
     - +865
   * - ``u_ingress``
     - 138,001
     - +1,080
     - none
   * - ``u_retime``
     - 62,961
     - +1,370
     - none
   * - ``u_cdr``
     - 36,188
     - +448
     - none
   * - ``u_adapt``, fifteen free tap integrators
     - 34,600
     - +762
     - +1,671
   * - ``u_mon``
     - 19,745
     - +1,514
     - none
   * - ``u_csr`` (APB and rx_clk ends)
     - 22,192
     - +7,451, +2,008
     - none
   * - ``u_table``
     - 8,928
     - +1,392
     - none
   * - ``u_seq``
     - 3,072
     - +1,886
     - none
   * - ``u_decode``
     - 3,044
     - +2,322
     - none
   * - top-level cells
     - 221
     - +2,055
     - none
   * - whole block
     - 3,826,297
     - +290
     - +731

The worst path of the block runs from a calibration setting in the register file's rx_clk end into
the ``window_log`` input of the calibration slices, over a net whose slew at the slices is
1,360 ps. The worst path inside a block runs from a detector stage's path metric to the decoder's
decision register. The clock loop's timing detector, fed by the tentative slicer's decisions, has +448 ps.

.. list-table:: Repeated blocks of the large build
   :header-rows: 1

   * - block
     - instances
     - cells each
     - slowest input slew at the top, ps
     - slowest arrival at an input, ps
     - longest delay after an output, ps
   * - ``arx_mlse_decoder``
     - 8
     - 263,625
     - 295
     - 234
     - 91
   * - ``arx_ffe_group``
     - 16
     - 49,565
     - 239
     - 208
     - 691
   * - ``arx_slicer``
     - 2
     - 171,198
     - 283
     - 114
     - 2,156
   * - ``arx_tical_slice``
     - 36
     - 3,407
     - 2,297
     - 1,332
     - 1,522
   * - ``arx_adapt_integrator`` (free taps)
     - 15
     - 1,097
     - 765
     - 1,184
     - 913

The slicers' outputs feed the clock loop's timing detector, and the calibration slices and the tap
integrators take settings over heavily loaded nets, so these blocks use more than the 542 ps budget
of a unit at the top. Their boundary paths still pass there, because the top times them with their
real arrivals.

Slew and capacitance limits fail on 1,191 model pins and 26 drivers. Every slew failure is at the
inputs of the calibration slices (1,116 pins on 31 nets, worst 2,296 ps on the settings
``gain_shift``, ``window_log`` and ``offset_shift``) or of the free tap integrators (75 pins on 5
nets, worst 765 ps on ``tap_step``, ``restore`` and the update strobe). The drivers over their
capacitance limit are 16 registers of the register file's rx_clk end that hold calibration settings
(``cfg_target_mag``, ``cfg_settle_step``, ``cfg_level_min``, ``cfg_offset_shift``), 8 drivers in the
calibration block (``first``, ``window_log``, ``offset_shift``, ``gain_shift``) and 2 in the
adaptation (``tap_step`` and the update strobe), each fanning out to every slice or integrator. The two broadcasts of the heaviest blocks are within both limits: the
expected-value table reaches the decoders at 295 ps and the coefficient digits reach the lane groups
at 239 ps. The nets that fail are listed in ``top.rpt`` and are known issues.

.. list-table:: Run time and peak memory of ``make synth``, large build
   :header-rows: 1

   * - step
     - wall time
     - peak resident set, GB
     - cgroup peak, GB
   * - ``netlist`` (the flow to the gate-level netlist)
     - 4,430 s
     - 2.85
     - 3.18
   * - ``split``
     - 20 s
     - 0.37
     - 0.59
   * - ``blocks-first``, five blocks
     - 278 s
     - 0.75
     - 0.99
   * - ``top-first``
     - 372 s
     - 1.51
     - 1.75
   * - ``blocks``, five blocks (decoder 357 s, slicer 347 s, lane group 201 s)
     - 917 s
     - 0.92
     - 1.07
   * - ``top``
     - 220 s
     - 1.56
     - 1.64
   * - whole target
     - 6,237 s (104 minutes)
     - 2.85
     - 3.18

``make synth-timing UNIT=arx_top UNIT_LANES=144 SYN_THREADS=2 SYN_JOBS=2`` on revision dc8c3ca
timed the same netlist again with two blocks side by side and gave the same figures in 709 s (first
blocks 64 s, first top 142 s, blocks 337 s, top 156 s), with a cgroup peak of 1.79 GB.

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

The earlier figures below were measured on an 8-core host shared with other jobs. ``make synth`` ran on a copy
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
   * - one detector decoder in a register wrapper
     - 74,741
     - +961
   * - ``arx_mlse`` outside its decoders
     - 837,459
     - not timed
   * - one lane's branch metrics in a register wrapper
     - 3,534
     - +1,776

The detector rows were synthesized with the ``synth-unit`` recipe in a separate folder around a
register wrapper, and are described in `Detector area`_. ``arx_ffe``, ``arx_tical`` and ``arx_adapt`` were measured on earlier revisions
(``arx_ffe`` and ``arx_tical`` are unchanged since, and ``arx_adapt`` differs only by a ``$clog2`` in
place of a log2 function), and every other row on the present design. The worst path of ``arx_cdr``
runs from the tentative decisions into the timing detector's word sum.

A synthesis of the whole of ``arx_mlse`` at 144 lanes stopped when the host ran out of memory, so the
detector figure is a projection from its parts (`Detector area`_). A ``make synth`` of a later copy, with the detector, adaptation and
calibration at the top but before the register file and monitors, synthesized the whole block in
2 hours 14 minutes (3,834,100 cells), and the flow's flat timing report was then killed at 19.2 GB
of memory, so that run has no slack figure. The hierarchical timing above replaced that report.

The register file's crossings are cut by ``set_clock_groups -asynchronous``. Every path between the
domains ends at a synchronizer or starts at a bus that a handshake holds stable for at least two
cycles of the receiving clock. ``p_rst_n`` is a pclk port of ``arx_csr`` when it is synthesized
alone.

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

Gate-level runs
---------------

Two runs check the synthesized netlist of ``arx_top``: a cold start in the top-level harness
(``make gate-sim``) and a reset from unknown flip-flop state in Icarus (``make gate-reset``). Both
are outside CI. Their rules are in ``dv/gate/gate.mk``, and ``GATE_LANES`` (72) selects the lane
count.

``make gate-synth`` runs the synthesis step of ``synth-unit`` on the whole block, without the timing
report, and the other two targets start from its netlist. It is hierarchical by default
(``GATE_HIERARCHICAL=1``), because a flat synthesis of the small build needs more than 6 GB.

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

``make gate-reset`` compiles the netlist in Icarus with the PDK's Verilog cell models and
``dv/gate/fakeram7_256x32.v``, a model of the histogram RAM macro that returns unknown data after a
cycle without its enable. The testbench ``dv/gate/arx_gate_reset_tb.v`` holds every input at a known
idle value, leaves every flip-flop and RAM word unknown, asserts ``rx_rst_n`` and ``presetn`` for 16
pclk cycles (about 59 rx_clk cycles), releases them and checks after 64 more pclk cycles that every
bit of ``m_rx_valid``, ``irq``, ``m_pi_code``, ``m_skew_trim``, ``s_apb_pready`` and
``s_apb_pslverr`` is 0 or 1. It prints each output, and the target fails on any ``FAIL`` line, on a
missing ``RESULT PASS`` line or when the simulation stops before the check. ``GATE_RESET_NETLIST``
runs the check on another netlist, such as a copy with a fault planted. ``make gate-reset-yosys``
runs the same reset in Yosys's simulator, and ``make gate-reset-rtl`` runs the testbench on the RTL.

Results
~~~~~~~

The runs below were made in a memory limit of 6 GB on the 8-core host, on the RTL of revision
5310a1e with the rules of this section. The same cold start on the RTL of the small build, run by
hand with ``build/small/arx_sim`` and the options of ``make gate-sim``, passes, with data valid 17,267 cycles after the reset release and 22,927
cycles in all, in 14 s.

.. list-table:: ``make gate-synth``
   :header-rows: 1

   * - build
     - cells
     - cell instances in the netlist
     - wall time
     - peak memory
   * - 72 lanes, flat (``GATE_HIERARCHICAL=0``)
     - killed in technology mapping
     -
     - 14 min
     - 6.3 GB
   * - 72 lanes, hierarchical
     - 2,031,895
     - 463,240
     - 38 min
     - 1.9 GB
   * - 36 lanes, hierarchical
     - 1,186,181
     - 349,178
     - 25 min
     - 1.4 GB

The RTL does not run at 36 lanes. ``arx_sim`` builds with ``LANES=36``, but its register table knows
only the two shipped builds, so the read of ``BUILD`` fails, and the sequencer stays in calibration
for the 30,000 cycles of the run. The cold start is therefore run on the small build.

Neither ``make gate-sim`` nor ``make gate-reset`` has completed in 6 GB, at 72 lanes or at 36. Every
attempt below was killed by the memory limit, so the netlist has no cold start and no reset run in
Icarus, and both targets fail on such a host.

.. list-table:: Gate-level attempts, each killed at the 6 GB limit
   :header-rows: 1

   * - run
     - build
     - killed after
   * - Icarus, PDK cell models (``make gate-reset``)
     - 72 lanes
     - 24 s of compilation
   * - Icarus, PDK cell models (``make gate-reset GATE_LANES=36``)
     - 36 lanes
     - about 1 min of compilation
   * - Icarus, cells written as their Liberty functions, by hand
     - 72 and 36 lanes
     - about 1 min of compilation
   * - Verilator, cell instances
     - 72 lanes
     - under 1 min
   * - Verilator with ``--hierarchical``, the largest units as blocks, by hand
     - 72 lanes
     - under 1 min, in the pass over the whole design
   * - Verilator, cells written as their Liberty functions (``make gate-sim``)
     - 72 lanes
     - about 3 min, and about 2 min with ``-O0``

``make gate-reset-yosys`` runs the reset in Yosys's simulator instead, on the netlist with every cell
written as its Liberty function (``dv/gate/cells_to_logic.py``). The wrapper
``dv/gate/arx_gate_ysim.v`` drives both clocks from one pin and both resets from another, holds the
other inputs idle and registers the six outputs. Every flip-flop and RAM word starts unknown, the
resets are held for 16 cycles and released, and after 64 more cycles ``dv/gate/check_vcd.py`` checks
every bit of the registered outputs in the dump. At 36 lanes (``make gate-reset-yosys
GATE_LANES=36``) it passes, with ``m_pi_code`` unknown until the third cycle of reset and every output
known at the end, in 2 min and 5.1 GB. On a copy of that netlist without the assignment from the
flip-flop that drives ``m_rx_valid``, named by ``GATE_YSIM_NETLIST``, the target fails with
``m_rx_valid`` unknown. At 72 lanes Yosys is killed at 6 GB while reading the netlist, so the
small build has no gate-level reset result.

``make gate-reset-rtl`` runs the same testbench on the RTL in Icarus, where the behavioural
statements are less pessimistic about unknown values than the cells. At 72 lanes it passes, with every
bit of the six outputs known, in 12 s and 0.4 GB. On a copy of the RTL without the assignment that
drives ``m_valid`` in ``arx_decode`` it fails with ``m_rx_valid`` unknown, and on a copy whose
``arx_cdr`` keeps ``code_reg`` through reset it fails with all six bits of ``m_pi_code`` unknown.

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
the compile time of -O2 with no slower runs, with the code that runs once at -O0. They go through
ccache with paths taken relative to the tree, in ``build/.ccache``, so a mutant copy takes every
object that its change leaves alone from the clean build. Each step prints
its own time, and the run fails at the first step that fails.

A run of revision 1a1c615, with the random cases and every mutant row in CI, in a clean clone with an
empty ``HOME``, pinned with taskset to six cores of the 8-core host while a layout job shared them,
took 38 minutes (2,288 s). The steps took: lint 416 s, with ``make test-build-all`` beside it ending
739 s after the start, test of the small build 209 s (62 cases), test of the large build 303 s (54
cases), elab 157 s, formal 43 s, model-checks 16 s, coverage 137 s after ``make coverage-build``
(245 s, beside elab, formal and model-checks) and mutants 655 s (38 of 39 rows killed, M22 waived,
with 1,757 cache hits against 627 misses). A run of revision acf2aa6, which differs only in documents
and the layout targets of the Makefile, on six otherwise free cores took 26 minutes (1,535 s): lint
208 s, with ``make test-build-all`` ending 408 s after the start, test of the small build 66 s, test of
the large build 134 s, elab 126 s, formal 41 s, model-checks 13 s, coverage 109 s after ``make
coverage-build`` (183 s) and mutants 635 s (38 of 39 killed, M22 waived). It has not been timed on
eight free cores.

An earlier run of ``bash .ci/run`` in a clean clone with an empty ``HOME`` on the 8-core host took 26 minutes
(1,569 s), within the aim of about 30 minutes. The steps took: lint 195 s, with ``make
test-build-all`` beside it ending 509 s after the start, test of the small build 70 s (46 cases),
test of the large build 134 s (46 cases), elab 173 s, formal 46 s, model-checks 19 s, coverage
110 s after ``make coverage-build`` (238 s, beside elab, formal and model-checks) and mutants 505 s
(29 of 31 killed, two waived as equivalent). The run was made on the revision before the last
documentation change. Before the file-by-file build at -O1 the same steps took 35 minutes.

A run of revision c9d17b0, with the random cases, the coverage step and every mutant row but M38
and M44, was pinned to two cores with taskset while every other job of the host was moved to the
other six cores every five seconds. Up to the coverage check it took 3,044 s: lint 291 s, with ``make
test-build-all`` ending 1,271 s after the start, test of the small build 318 s (62 cases), test of
the large build 513 s (54 cases), elab 239 s, formal 41 s, model-checks 18 s and the coverage runs,
with ``make coverage-build`` (644 s) beside elab, formal and model-checks. The coverage check then
failed on its count of data files, which took no account of the random cases, and the run stopped.
After the count was mended (revision 7c9ddbe), the check passed on the data of that run, and ``make
mutants MUTANT_JOBS=2`` was run in the same clone on the same two cores: 1,253 s, 38 of 40 rows
killed and two waived, with the unmutated copy built in 438 s and the compiler cache giving 2,006
hits against 643 misses. The steps add up to about 73 minutes, within the aim of 120 minutes. The
check itself and the two changes that mended it were not timed on two cores.
