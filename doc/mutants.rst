Mutants
=======

The mutants are thirty deliberate one-line faults that check whether the
tests notice a broken design. ``dv/mutants/draw_mutants.py`` drew their lines
once with ``shuf`` from a fixed seed, fifteen in control logic and fifteen in
datapath, across the units, and took each fault from a fixed list of operator
changes. The table ``dv/mutants/mutants.tsv`` holds, per mutant, the line, the
old and new text and the test that should catch it. It was committed before
any mutant ran. A row leaves it only if it does not build or its line is gone,
and a later draw only adds rows.

``dv/mutants/run_mutants.py`` applies each mutant alone to a copy of the tree
and runs its test there. A mutant is killed when the test fails. A build error
or a wall-clock time-out is not a kill. The faults never enter the design.

Running them
------------

``make mutants`` runs all thirty. ``make mutants-ci`` runs the rows of the
units listed in ``dv/mutants/ci_units.txt``, the units whose own tests pass,
and CI runs that target. A surviving mutant fails the run unless
``dv/mutants/waivers.txt`` waives it with a reason. At most two may be waived.

Results
-------

.. list-table:: ``make mutants``
   :header-rows: 1

   * - Units
     - Mutants
     - Killed
     - Survived
   * - ring, det, sync, fft, demap, dint, vit, sig, mpdu, ctl (CI share)
     - 17
     - 16
     - 1 (M29, waived as equivalent)
   * - chest, eq
     - 11
     - 1
     - 10 (M01, M04, M05, M06, M11, M14, M15, M19, M26, M27)
   * - agc
     - 2
     - 0
     - 2 (M08, M20)

The chest, eq and agc rows are not in the CI share, because the benches of
those units have failing cases (see ``doc/known_issues.rst``). The equalizer
bench's listed failures also hide a mutant that breaks only those cases, and
the whole agc bench is listed, so none of its mutants can be killed by it.
Their survivors are listed in the known issues.
