Continuous integration
======================

CI is one script, ``.ci/run``, that runs on a clean clone and calls the make
targets of the tree. It installs what it uses, sizes its parallelism from the
machine it finds, and runs every stage even after an earlier one has failed,
so that one run gives every result. It fails at its end, naming every failed
stage.

Stages
------

.. list-table::
   :header-rows: 1

   * - Stage
     - Target
     - Checks
   * - lint and elaboration
     - ``make lint elab``
     - Verilator ``-Wall`` and slang on the full and the reduced file list, every waiver in ``rtl/lint.vlt`` with its reason, and Yosys elaboration of both builds without an unintended latch, combinational loop, undriven or multiply driven net
   * - test
     - ``make test``
     - the CI set of unit and top-level tests (see the README, Test sets), each passing only when it exits 0, prints ``TEST PASSED`` and prints no error or assertion failure
   * - coverage
     - ``make coverage``
     - at least 90% of the lines and of the branches of ``rtl/`` over the runs of ``make test``, every exclusion with its reason, and every cover point of the test plan hit
   * - formal
     - ``make formal``
     - every SymbiYosys proof of ``dv/formal/``, passing only on ``DONE (PASS)``
   * - planted faults
     - ``make mutants``
     - every row of ``dv/mutants/table.tsv`` planted in a copy of the tree and run against its test, each killed, proved equivalent or waived with its reason

Lint and elaboration run first and alone, because the elaboration of the
full-size design needs the most memory of any step. ``make test`` and ``make
mutants`` then run side by side to keep every core busy, and coverage and
formal follow once ``make test`` has ended. The logs of the two background
stages are kept in ``build/ci/``, and each stage prints its start and its
wall-clock and CPU time.

Tools
-----

Verilator, Icarus Verilog, slang, Yosys and SymbiYosys with its solvers come
with the machine image. When the run has root, it installs ``make``,
``gcc``, ``g++``, ``python3`` and ``ccache`` from the distribution's
packages. A tool still missing fails the run. An empty ``HOME`` is replaced
by ``/tmp``.

Parallelism and memory
----------------------

The run takes one job per core, at most one per GB of available memory and
never fewer than two. ``make test`` runs that many jobs at once. A unit
bench compiles on two cores, and a top-level testbench on half of the jobs
(``TOP_JOBS``), because the first runs wait on it. The planted faults run
at ``nice`` 10, half as many rows at once as there are jobs. A machine with less than 4 GB of memory fails at the start,
because it cannot hold the Verilator run of the full-size testbench.

Every Verilator and compiler run is started through ``.ci/memgate``, which
waits until 2 GB of memory are available (``CI_MEMORY_MB``). A compiler
started into a full memory brings on the OOM killer, which can end any stage
of the run. Verilator exits before the C++ build of its output starts, so
that its memory is free for the compilers.

Compiled objects are shared through ccache, with the cache in
``build/ccache``. A build whose generated C++ differs from an earlier one in
a few files (another configuration of a bench, a planted fault) compiles
only those.

``make test`` starts the two top-level builds and the longest runs first,
then the tests that the planted faults run against. Each planted fault starts
once ``make test`` has written a passing unmutated run of its test and left
its compiled objects in the cache. A fault whose test ``make test`` has not
run by its end runs that test itself, so no wait can fail the stage.

A test's time limit counts CPU seconds (set per test, ``RUN_LIMIT``
replaces every limit), with a wall-clock limit of four times as much, so
that a loaded machine does not end a run that is still working.

Result
------

We ran ``.ci/run`` on a clean clone with an empty ``HOME`` twice. On two
cores (``taskset -c 0,1``) it ran on commit 1bb350a, with one top-level test
fewer than that commit's successors (``top_image_odd_fields``), while a
layout and ``make test-long`` ran on the other six cores. On eight cores it
ran on commit ab53386, whose RTL equals this tree's, beside a synthesis of
the block and a layout. The planted-fault stage runs beside ``make test``,
and its time counts from the start of ``make test``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Two cores, 1bb350a
     - Eight cores, ab53386
     - Result on ab53386
   * - lint and elaboration
     - 119 s
     - 103 s
     - pass
   * - ``make test``
     - 3,936 s (5,704 CPU s)
     - 1,708 s (7,000 CPU s)
     - pass
   * - ``make coverage``
     - 3 s
     - 4 s
     - 98.6% of the lines and 97.6% of the branches, every cover point hit
   * - ``make formal``
     - 84 s
     - 58 s
     - pass
   * - ``make mutants``
     - 3,889 s
     - 1,388 s
     - 54 rows, 45 killed, 7 proved equivalent, 2 waived, 0 survivors
   * - whole run
     - 4,147 s (69 minutes 7 seconds)
     - 1,874 s (31 minutes 14 seconds)
     - pass

Outside CI
----------

Synthesis, gate-level simulation and the layouts need
OpenROAD-flow-scripts and take longer than CI allows. They run by hand, as
do the long test set and the Murphi models (see the README, Building and
testing). The whole-block link of ``make synth``, ``make gls`` and a layout
each take several GB of memory, as the synthesis and layout notes give.
