Verification
============

Mutant analysis
---------------

A mutant is a one-line fault placed in a copy of ``rtl/`` to show that a test notices it. The
product files are never changed. The mutants are kept in ``dv/mutants/table.tsv``, one row each,
with the following columns.

========== ====================================================================================
Column     Meaning
========== ====================================================================================
``id``     row number, never reused
``unit``   unit whose file holds the line
``file``   RTL file, relative to the repository root
``line``   line number in that file
``class``  ``control`` or ``data``
``old``    line as drawn, without its indent
``new``    line with the fault applied
``test``   ``unit:<name>`` runs ``dv/unit/<name>/run.sh``, ``top:<test>`` runs ``fc_tb +test=<test>
           +seed=1`` (``top:<test>:<seed>`` picks another seed)
``status`` ``killed``, ``waived-equivalent`` or ``survived``, with the reason where needed
========== ====================================================================================

Drawing
~~~~~~~

``scripts/mutants.py draw`` collects every line of the unit files that one of a fixed list of
operators can change. Reset branches, declarations, preprocessor lines and lines that hold an
assertion, a cover or a system task are left out. The candidates are shuffled by ``shuf`` with a
fixed random source and taken round robin over the units, alternating control and data lines, so
that half of the rows are control logic. The first operator of the list that applies to a line
gives its fault:

=============== ===========================================
Operator        Replacement
=============== ===========================================
``==``          ``!=``
``!=``          ``==``
``&&``          ``||``
``||``          ``&&``
``1'b1``        ``1'b0``
``1'b0``        ``1'b1``
``>=``          ``>``
``>``           ``>=``
``+ 1'b1``      ``- 1'b1``
binary ``+``    ``-``
binary ``-``    ``+``
``!`` prefix    removed
``~`` prefix    removed
``'0``          ``'1``
=============== ===========================================

The table was committed before any run. It only grows. A row leaves it only when its mutant does
not build or its line no longer holds the old text, and a later draw adds rows after the last one.

Running
~~~~~~~

``scripts/mutants.py run --units "<units>"`` takes the rows of those units (``--ids`` adds rows by
number). For every row it copies ``rtl/``, ``dv/``, ``scripts/`` and ``sw/`` into the build folder,
applies the fault, elaborates ``fc_cdu`` with Verilator, builds the row's test and runs it. A
failing test kills the mutant, and this includes an assertion and the testbench watchdog. A build
error and a time-out (``--timeout``, 1,800 s by default) are never kills. Mutants run in parallel
(``--jobs``, 4 by default), and each Verilator build is limited to ``--build-jobs`` make jobs
(2 by default) through ``OMP_NUM_THREADS``, which ``nproc`` honours in every build script. The
run ends with the count of killed, waived and surviving rows and its wall time, and ``--record``
writes ``killed`` into the status column.

``--survey`` runs, after the row's own test, every entry of ``dv/tests/cases/regression.list``
against each top-level mutant and lists the tests that kill it. It is used to choose a row's test
and is not part of CI.

Survivors
~~~~~~~~~

A surviving mutant gets a new or stronger test that kills it. A mutant that no test can tell
apart from the product may instead be proved equivalent with ``eqy`` and waived, with a reason,
and at most two rows of the table may be waived. ``scripts/mutants.py prove --ids <id>`` runs the
proof set up in ``dv/mutants/m<id>.eqy``, with the product in ``gold/`` and the mutant in
``gate/``. Units outside the changed logic are boxed, so their inputs are compared but their
contents are not read.

Results
~~~~~~~

The table holds 30 rows. Every row builds and every line still holds its old text.

========== ===== ====== ====== ========
Unit       Rows  Killed Waived Survived
========== ===== ====== ====== ========
merge      3     3      0      0
coinc      3     3      0      0
hist       4     3      0      1
ingress    4     4      0      0
calib      4     2      0      2
lor        4     3      1      0
listmode   4     3      0      1
csr        4     1      1      2
========== ===== ====== ====== ========

Rows 17 and 22 are waived, each proved equivalent by ``eqy``. Rows 6, 10 and 27 are also equivalent
by inspection and no test can kill them, but the waiver limit is already reached, so they stay as
survivors. Row 6 adds unit counts that ``fc_cdu`` ties to zero, row 10 changes only the range of an
assertion loop, and row 27 changes the push address of the pending list when nothing is pushed.
Rows 26, 28 and 30 need new top-level tests, whose purpose is given in their status.

The rows of ``merge``, ``coinc`` and ``hist`` run in 6.7 minutes with ``--jobs 6 --build-jobs 2``.
A top-level row takes 5 to 8 minutes, most of it the Verilator build of ``fc_cdu``. Both figures
were measured on a shared 8-core machine under heavy load from other jobs. A full run of all 30
rows in one command has not been timed.
