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
the table only when its mutant does not build or its line is gone.

Running
-------

``scripts/mutants.py run`` first runs each named test on the unchanged tree
and stops if one fails there. It then applies every row to its own copy and
runs the named test in it, several copies at a time. A row is killed when the
test fails. A build error or a timeout is no kill. A surviving row needs a new
test or a proof of equivalence. At most two survivors may be waived, each with
a reason in ``dv/mutants/waivers.csv`` (columns ``id`` and ``reason``). The run
prints one summary line and exits non-zero when a row survives without a
waiver or gives no result.
