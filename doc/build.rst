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
     - Not implemented yet. The target fails with a message.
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
2 hours 14 minutes (3,834,100 cells), and the flow's flat timing report was then killed at 19.2 GB
of memory, so that run has no slack figure. The hierarchical timing above replaced that report.

The register file's crossings are cut by ``set_clock_groups -asynchronous``. Every path between the
domains ends at a synchronizer or starts at a bus that a handshake holds stable for at least two
cycles of the receiving clock. ``p_rst_n`` is a pclk port of ``arx_csr`` when it is synthesized
alone.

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
