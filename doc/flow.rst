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
     - pytest over ``dv/`` in parallel, one worker per test file. It fails on a
       failing test and when no test was collected.
   * - ``make elab``
     - Yosys ``read_slang``, then ``hierarchy``, ``proc``, ``flatten`` and
       ``check -assert`` on each build, with the behavioural and the macro RAM
       views.
   * - ``make formal``
     - ``sby`` on each file in ``formal/``, two at a time (``FORMAL_JOBS``),
       each under a limit of ``FORMAL_LIMIT`` seconds. It fails unless every
       task ends in PASS. The proofs are described in the test plan under
       *Formal proofs*.
   * - ``make mutants``
     - ``scripts/mutants.py run`` on the mutant table, as described in *Mutants*.

Every target stops with a message and a non-zero exit when a tool it needs is
not on ``PATH``.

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
