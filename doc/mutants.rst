Mutants
=======

The rows of ``dv/mutants/mutants.csv`` are deliberate bugs planted to test the
tests. Each is applied to a copy of the tree under ``build/mutants/`` and never
to the sources.

Each row changes one line of RTL and names the pytest node that must fail
because of it.

.. list-table::
   :header-rows: 1

   * - Column
     - Meaning
   * - ``id``
     - ``M`` and a running number
   * - ``file``, ``line``
     - The RTL line, counted from 1
   * - ``old``, ``new``
     - The line's text without indentation, before and after
   * - ``kind``
     - ``control`` or ``data``
   * - ``test``
     - The pytest node run against the mutant

Drawing
-------

``scripts/mutants.py draw --file F --count N --seed S --test NODE --kind K``
lists the logic lines of ``F`` outside the assertion blocks, shuffles them with
``shuf`` fed by a repeatable random source seeded with ``S``, and appends the
first ``N`` lines not already in the table. The fault on each line is the
first operator of a fixed list that changes it:

* ``==`` to ``!=`` and back
* ``&&`` to ``||`` and back
* ``&`` to ``|`` and back
* ``+`` to ``-`` and back
* ``<`` to ``<=`` and ``>=`` to ``>``
* ``1'b0`` to ``1'b1`` and back
* an ``if`` condition inverted
* a ``!`` removed
* a decimal constant raised by one

With ``--kind control`` only control lines are drawn, and with ``--kind data``
only the others. A control line is one with a condition, a handshake, an
enable, a state or a last or done flag in it (the ``CONTROL`` pattern of the
script). Each unit's share is drawn half from each kind, so that the 30 rows
split evenly.

The table is committed before any run. Later draws only add rows. A row leaves
the table only when its mutant does not build or its line is gone. It then
moves to ``dv/mutants/removed.csv`` with a ``reason`` column, and a later draw
never takes its line again. When an edit only moves a line, ``scripts/mutants.py
relocate`` follows it: a row (or control) whose text is no longer at its line
takes the one line of its file with that text, or the one line of ``rtl/`` with
it when the file was split. It reports, and leaves alone, every row whose text
is gone or found more than once, for a decision by hand.

Running
-------

``scripts/mutants.py run`` applies every row to its own copy and runs the
named test in it, one copy per core (``HUM_MUTANT_JOBS`` or ``--jobs``). Each
named test also runs once on the unchanged tree, in the same pool and ahead of
the copies, and the run stops if one fails there. These baseline runs take
``HUM_COVERAGE`` from ``make``, so after ``make test`` they reuse its builds,
while the copies build without coverage. The copies share one ccache
directory (``build/ccache``), so a copy recompiles only the C++ files its
change touched. A copy's simulation stops at its first failing cocotb test
(``COCOTB_MAX_FAILURES=1``), since that failure already kills the row. A row
is killed when the test fails. A build error or a wall-clock timeout
(``HUM_MUTANT_TIMEOUT``, 900 s) is no kill.

A mutant builds only if slang elaborates the changed module, as the lint and
synthesis flows do. Verilator accepts a constant index past the end of an
unpacked array and wraps it to the index width, so such a fault can reach
simulation unchanged in behaviour although slang rejects it. The run checks the
unchanged module with slang first and reports ``build-error`` for a mutant that
only the change breaks. A surviving row needs a new test or a proof of
equivalence. At most two survivors may be waived, each with a reason in
``dv/mutants/waivers.csv`` (columns ``id`` and ``reason``). The run prints one
summary line and exits non-zero when a row survives without a waiver or gives
no result.

Equivalence proofs
------------------

A row whose fault cannot change the design is proved equivalent with eqy. It is
listed in ``dv/mutants/equivalent.csv``.

.. list-table::
   :header-rows: 1

   * - Column
     - Meaning
   * - ``id``
     - The row
   * - ``proof``
     - The eqy configuration, under ``dv/mutants/eqy/``
   * - ``control``
     - A row of ``dv/mutants/controls.csv`` that the proof must reject
   * - ``reason``
     - Why the fault leaves the design unchanged

The ``[gold]`` section of a configuration reads the sources through ``@GOLD@``
and the ``[gate]`` section through ``@GATE@``. The script puts the unchanged
tree in place of ``@GOLD@`` and a copy with the row applied in place of
``@GATE@``, under ``build/mutants/eqy/``. A proof reads the unit alone, at the
small build, or at a configuration of the formal package when the fault does
not depend on the size: ``FORMAL_CFG`` for the reclaim walker (M027) and the PD
reserve (M048), and ``MUTANT_CFG`` for the host scheduler (M006) and the TX
doorbell table (M061). The design is flattened first.

Every proof names a control from ``dv/mutants/controls.csv``, a fault in the
same file known to change the design, in the columns of the table. The proof
counts only if the same configuration fails on its control. We added this
because the ``sat`` strategy, whose gold flops start undefined, passed a fault
the tests kill, so the proofs use the ``sby`` strategy.

When ``run`` sees a listed row survive its test, it runs the row's proof, and
the row counts as resolved only if eqy passes it and fails its control. Each
proof leaves its outcome in ``build/mutants/proofs/`` with a digest of the
tracked sources, its configuration, the row and the control, and an
``equivalent`` with the same digest is reused, so that CI can run
``scripts/mutants.py prove`` beside the test suite and ``make mutants`` later
takes its results. The host scheduler's row M006 is proved on ``hum_rx_host_sched`` at two
functions of two classes per host (``MUTANT_CFG`` of the formal package), with
its WFQ decision engine (``hum_rx_sched_wfq``) and turn engine
(``hum_rx_sched_turn``) read as black boxes. Its fault is in the scheduler's own
class table and writes one past the last class, which does not depend on the
size. Both instances are the same in gold and gate, so their inputs are proved
equal and their outputs are taken as equal inputs, which proves the whole
scheduler. The boxes are made with ``--best-effort-hierarchy`` and the Yosys
``blackbox`` command, because the slang front end cannot box a module with a
type parameter. This leaves about 50 partitions and takes under a minute of CPU
time each for the row and its control C001 (the descriptor count's function
reset in the same file), where the whole scheduler had over 3,000 partitions
and ran for more than an hour. Row M061, which writes one past the last class of
the TX doorbell table's class rows, is proved on ``hum_tx_fetch_sched_db`` at
``MUTANT_CFG`` as well, with 92 partitions instead of the small build's 608
(about 100 s of CPU time for the row and its control C004 instead of 620 s).
Row M007 is proved on ``hum_rx_sched_rows`` alone, where its line moved when
the turn engine was split, against the control C006 in the same file. A proof
that fails, times out or cannot start (eqy missing, configuration missing, line
gone) is no result, so ``make mutants`` fails. ``scripts/mutants.py prove
[ids]`` runs the listed proofs alone.
