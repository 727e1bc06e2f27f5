Build flow
==========

Every check runs from the top-level ``Makefile`` on the file list
``rtl/hum.f``, which names the package first, then the shared primitives, the
units and ``hum_top`` in dependency order.

Builds
------

There are two shipped builds. The large build is ``hum_top`` with its default
configuration ``HUM_CFG_LARGE``. The small build is ``hum_top_small`` in
``syn/``, a thin top that instantiates ``hum_top`` with ``HUM_CFG_SMALL`` and
repeats its ports. We use the thin top because Verilator cannot set a struct
parameter from its command line. slang accepts ``-G CFG=hum_pkg::HUM_CFG_SMALL``,
but both linters read the same top so that they check the same thing. The
thin top must follow any change to the ports of ``hum_top``, and lint fails
when it does not.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make venv``
     - Creates ``.venv`` and installs the pinned cocotb, cocotbext-axi,
       cocotbext-apb, cocotb-coverage, pytest and pytest-xdist.
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` with ``rtl/lint/verilator.vlt``, and
       slang with ``-Werror``, on each build. Any warning that is not waived
       fails.
   * - ``make test``
     - pytest over ``dv/`` on ``TEST_JOBS`` workers (one per core, while each
       has 2.5 GB of memory). Tests are
       handed out one at a time, and a worker that runs out takes tests queued
       on another. It fails on a failing test and when no test was
       collected. Coverage is collected unless ``COVERAGE=0`` is given.
   * - ``make elab``
     - Yosys ``read_slang``, then ``hierarchy``, ``proc``, ``flatten`` and
       ``check -assert`` on each build, with the behavioural and the macro RAM
       views.
   * - ``make coverage``
     - ``scripts/coverage.py`` on the data of the last ``make test``, as
       described under Coverage below.
   * - ``make formal``
     - ``sby`` on each file in ``formal/``, one per core (``FORMAL_JOBS``),
       each under a limit of ``FORMAL_LIMIT`` seconds. It fails unless every
       task ends in PASS. The proofs are described in the test plan under
       *Formal proofs*.
   * - ``make mutants``
     - ``scripts/mutants.py run`` on the mutant table, as described in *Mutants*.

Every target stops with a message and a non-zero exit when a tool it needs is
not on ``PATH``.

CI runs ``.ci/run`` on a clean clone. Every job count follows the cores the
run may use, as ``nproc`` reports them with ``taskset`` applied: the test
workers (``TEST_JOBS``, also capped at one per 2.5 GB of memory), ``FORMAL_JOBS``,
``ELAB_JOBS`` and ``SYNTH_JOBS`` (at most four), the proof jobs
(``HUM_PROOF_JOBS``), the mutant jobs (``HUM_MUTANT_JOBS``) and the C++ compile
jobs of each Verilator build (``HUM_SIM_JOBS``, at most four). After the Python
environment, the run goes as follows.

#. ``make lint``, ``make elab``, ``make formal`` and the mutant table's
   equivalence proofs run one after another in the background on a quarter of
   the cores, at least one, because they read only the RTL. Elaboration runs one build at a time,
   because the large build's peaks at about 7 GB.
#. ``make test`` runs at the same time on every core under ``nice``, so the
   stages beside it, which have wall-clock limits, are never starved, and no
   core is idle while they run.
#. ``make coverage`` reads the suite's data once both are done.
#. ``make mutants`` runs last on every core. Its baselines reuse the suite's
   builds, and it reuses the proofs' results.

``.ci/run`` installs ``ccache`` with apt when it is missing, and
``dv/common/sim.py`` then compiles every Verilator build through it, with the
cache in ``build/ccache``. The Verilator runtime is compiled once per set of
flags instead of once per build, and a mutant recompiles only the C++ files
that its change touched (3 of 20 for an admission mutant). Each stage prints
its log, exit code and time in seconds when it ends, and the run fails when
any stage fails.

CI time
-------

We measured each stage's CPU time (user and system) in a worktree, one target
at a time, on the shared 8-core machine while other builds held its load at 25
to 37. Wall times under that load were two to four times the CPU times, so the
table gives CPU time, which the load changes far less. Each proof was run
alone with one job and then all five with two, and the mutant table with two
jobs.

.. list-table::
   :header-rows: 1
   :widths: 18 27 27 28

   * - Stage
     - Before
     - After
     - Parts
   * - lint
     - 29 s
     - 29 s
     - Verilator and slang on both builds
   * - elab
     - 495 s
     - 495 s
     - small 51 s, large 230 s, macro views 37 s and 177 s; the large
       elaborations peak at 6.9 and 7.0 GB
   * - formal
     - 335 s
     - 335 s
     - selector 78 s (``wide`` 68 s), accounts 96 s (``depth`` 68 s), cell
       buffer 27 s, full cell buffer 51 s, queue manager 83 s
   * - proofs
     - over an hour for M006 alone, plus 905 s
     - 290 s (290 s wall with two jobs)
     - alone: M006 70 s, M007 13 s, M027 81 s (was 134 s), M048 67 s (was
       140 s), M061 97 s (was 618 s), each with its control
   * - ``test_host_sched[0]``
     - 105 s
     - 99 s
     - the same 19 cocotb tests, model built, no coverage
   * - ``test_host_sched[1]``
     - 118 s
     - 71 s
     - 19 cocotb tests before, the 10 that depend on the large sizes after
   * - mutants
     - not run
     - 1,346 s (1,325 s wall with two jobs)
     - all 57 rows in two runs with their 15 baselines, which built their own
       models without coverage, and the proofs' results reused; a killed row
       takes 10 to 53 s of wall time with its build, a survivor its whole test
       (M006 and M007 118 s, M061 153 s)

The suite's time was read from a full ``make test`` with six workers and
``--durations=0`` in a separate clone on the same loaded machine, with
coverage on, and from the cocotb times in each ``results.xml``. It had run
112 of its 204 tests after 70 minutes, so the table below holds the slowest
simulations of that part, in wall time. Top-level runs take most of it.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Simulation (results folder)
     - Wall time
     - Cycles of 10 ns
   * - ``verif_flr/top_large/flr_smoke``
     - 2,361 s
     - 121,272
   * - ``verif2/top_large/review_egress_fifo_host1``
     - 1,226 s
     - 49,713
   * - ``sched/host_sched_small`` (19 tests)
     - 1,111 s
     - 928,130
   * - ``verif_lossless/top_large/lossless_129``
     - 1,039 s
     - 35,220
   * - ``verif_flr/top_small/flr_shares``
     - 903 s
     - 121,069
   * - ``verif_tx/top_large/tx_throughput_129``
     - 817 s
     - 31,162
   * - ``sched/host_sched_large`` (19 tests, now 10)
     - 811 s
     - 579,946
   * - ``qm/rx_large``
     - 271 s
     - 21,330
   * - ``read_engine/large`` and ``read_engine/small``
     - 270 s and 196 s
     - 100,931 and 113,994

Every formal task checks its own property set or depth, and none runs twice.
In the host scheduler's bench, driving the queue state only when it changes
and writing back only the strobes raised in the last cycle saved 6% on the
small build, and every test kept its cycle count exactly. The rest of its time
is the bench's own model, cycle by cycle in Python. With ccache, a mutant of the admission unit
builds in 8.8 s of CPU time against 22.2 s without, because 17 of its 20
compiles hit the cache.

We kept the C++ optimization at Verilator's ``-Os``. On the small host
scheduler build with ``weight_commit`` and ``decision_rate``, ``-O0`` built
in 28 s and ran in 16 s, ``-Os`` built in 28 to 30 s and ran in 5 to 6 s,
and ``-O1`` and ``-O2`` built in 36 to 40 s and ran in 5 to 7 s, because the
Python bench sets the pace.

Elaboration checks
------------------

No latch is intended anywhere in the design, so any ``$dlatch`` left by
``proc`` fails. ``check -assert`` fails on combinational loops, nets with more
than one driver and nets with no driver. ``read_slang`` ties a variable that
nothing drives to all-x through a buffer, which ``check`` does not report. The
target therefore dumps every buffer fed by a constant and fails on those fed
by x alone.

RAM views
---------

``hum_ram_1rw`` and ``hum_ram_1r1w`` hold a behavioural array by default. In
simulation the array starts from random contents, which is a property of the
model and not design state. With ``HUM_RAM_MACROS`` defined, any RAM over
4,096 bits is built by ``hum_ram_1rw_tiles`` or ``hum_ram_1r1w_tiles`` from the
ASAP7 ``fakeram7_*`` single-port macros or ``fakeregfile_*`` 1R1W macros. These
two files are listed in ``syn/hum_macros.f`` and not in ``rtl/hum.f``, because
the macros exist only as library cells.

The tiling picks the macro with the smallest total footprint, halo included,
and then the fewest macros. The low address bits go to every macro of a row,
the high bits pick the row, and the read data of the row read last is
selected by a registered row index. A register keeps the last read word,
because the macro output is not held after a write or an idle cycle.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Ports
   * - ``hum_ram_1rw #(DEPTH, WIDTH)``
     - ``clk``, ``en``, ``we``, ``addr``, ``wdata``, ``rdata``. ``rdata`` is
       registered one cycle after ``en`` with ``we`` low and holds otherwise.
   * - ``hum_ram_1r1w #(DEPTH, WIDTH)``
     - ``clk``, ``we``, ``waddr``, ``wdata``, ``re``, ``raddr``, ``rdata``.
       ``rdata`` is registered one cycle after ``re`` and holds otherwise. A
       read and a write of one address in one cycle return the old data.

Addresses are ``$clog2(DEPTH)`` bits wide, and at least one bit.

Coverage
--------

We collect coverage inside the suite's own run, so CI runs the suite once.
``make test`` removes ``build/coverage`` and sets ``HUM_COVERAGE=1``, and
``dv/common/sim.py`` then builds every simulation with ``--coverage-line`` and
``--coverage-user`` and gives each run its own data file in
``build/coverage/data``. Toggle coverage is not collected. ``make coverage``
only reports. It merges the data files with ``verilator_coverage``, writes
annotated sources to ``build/coverage/annotated`` and the report to
``build/coverage/report.txt``.

* **Lines** are the statement lines that Verilator's line and branch points
  list, merged over instances, builds and tests. A line counts as hit when
  any point that runs it was hit.
* **Branches** are Verilator's branch points, which are both arms of each
  ``if`` and of each ``?:``, each merged over instances. Case items and
  ``else if`` arms are line points, so they count under lines.
* Only files under ``rtl/`` count. The harnesses and testbench modules are
  left out.
* Every file of ``rtl/hum.f`` that holds a module must have data, and every
  other file under ``rtl/`` must be excluded whole with a reason.

The target fails below 90% of lines or of branches over the design, when there
is no data, when a module file of ``rtl/hum.f`` has no data, and when an
exclusion matches nothing. The floor is ``COVER_MIN`` and is never lowered to
pass.

Cost
~~~~

The instrumentation costs build time and almost no simulation time. We
measured user and system CPU time on four builds, each built and run with and
without coverage on the shared 8-core machine (the selector with 65
candidates, the small cell buffer, the TX fetch scheduler unit and the small
top level with ``review_byte_credit``).

.. list-table::
   :header-rows: 1

   * - Step
     - Without coverage
     - With coverage
   * - Verilator and C++ build, four builds
     - 414 s
     - 520 s (+26%, from +3% to +38% per build)
   * - Simulation, four runs
     - 62 s
     - 54 s (within the noise of the loaded machine)

The suite builds about 40 models, so coverage adds about a quarter to the
build part of ``make test`` and nothing we could measure to the simulations.
The whole suite was not timed with and without coverage.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.csv`` lists what cannot be reached by design, one row
per line text with the file and the reason. A row removes every line and
branch point on each line of that file whose text, without indentation, equals
the row's text. The text ``function:NAME`` excludes the function ``NAME``
from its header to ``endfunction``, and ``*`` excludes a whole file. We
exclude only these kinds of code:

* assertion-only code and simulation-only checks,
* defaults of cases that list every value the state can take,
* constant functions that are evaluated at elaboration for a parameter and
  never called at run time,
* the macro RAM views, which only synthesis reads.

Cover points
~~~~~~~~~~~~

The test plan's cover points are sampled by the top-level testbench with
cocotb-coverage. Each export writes one file per simulation into
``build/coverage/functional``, replaced at every export because the
database of a simulation grows from test to test. ``make coverage`` adds the
files up, prints the hits of every bin, and fails when a point named in the
test plan's table was never sampled, or when a bin was never hit and is not
in ``dv/coverage/not_reached.csv`` with its reason. A listed bin that is hit
fails as well, so the list stays current.

Layout constraints
------------------

``make pnr`` lays out each unit on its own, so each port of a layout meets a
neighbouring unit that is not there. ``syn/pnr/hum.sdc`` stands in for it with
a maximum and a minimum delay on every port, as described in the timing note
under *Layout*. These delays are given against a virtual clock ``clk_io`` of
the 2,777 ps period, and not against ``clk``.

The rule is that a port delay starts from the neighbour's own clock edge,
which reaches its flops after the clock insertion delay of its tree, as ours
does. ``clk_io`` therefore has a source latency standing for that insertion
delay, with a late and an early value.

* The late value, 450 ps, is the slow-corner insertion delay of the queue
  manager's tree (458 ps, the longest we have seen) rounded down. Setup takes
  it for a neighbour's launch and hold for a neighbour's capture.
* The early value stands for a neighbour on the same balanced tree at the fast
  corner, where its edge comes soonest. Hold takes it for a neighbour's launch
  and setup for a neighbour's capture. It must not exceed the unit's own
  insertion delay at the fast corner, so it is set per unit in
  ``syn/pnr/config.mk`` (``HUM_IO_EARLY_<unit>``). A unit's first figure is
  chosen below any tree we expect of its size, and it is raised to about
  10 ps below the tree its run reports. A lower figure is always the stricter
  one. ``syn/pnr/corner_slack.tcl`` writes the least insertion
  delay of the built tree at each corner, and the check fails a unit whose
  early value is above it.
* Against the ideal edge, an input that changes 20 ps after the edge looks like
  a hold violation as large as the whole insertion delay. This is what the
  queue manager showed after its clock tree (-281.8 ps at ``u_tables.e1_pd``).
* The latency is set with ``set_clock_latency -source -late`` and ``-early``.
  ORFS propagates every clock once the tree is built, and a virtual clock then
  keeps only its source latency.
* Before the tree is built, ``clk`` has the late value as an ideal network
  latency, so placement and its repair see the ports as the built tree will.
  The propagated tree replaces that figure.
* One SDC serves both corners, while the source latency cannot follow the
  corner. Output hold at the fast corner is therefore checked against a
  neighbour's capture at 450 ps, which is pessimistic by the difference
  between the trees, and output setup at the slow corner against a
  neighbour's capture at the early value, which is pessimistic too. Neither check is optimistic.
* A path from an input port straight to an output port, with no flop in
  between, must take at least 450 ps less the early value at the fast corner
  (hold) and at most 661 ps plus the early value at the slow corner (setup).
  ASAP7 cells are about twice as slow at the slow corner, so such a path can
  meet both only in a unit whose own fast-corner tree is above about 100 ps.
  A small unit with such a path fails the check.

The period is set as ``clk_period``, because ORFS takes the delay target for
its abc mapping from the first line of the SDC that sets that name.
