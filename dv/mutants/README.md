# Mutant table

The rows of `mutants.tsv` are deliberate test bugs: one-line faults in the RTL,
drawn with `scripts/mutant_draw.sh` (seed 2026 for the first draw, 2027 for
M21 to M30) and applied only to a copy of the source by
`scripts/mutant_run.sh`. A row names the file and line, the old
and new text, and the test that must catch it. A mutant is caught when its
test fails through a check, an assertion or the testbench's cycle watchdog. A
build error or a wall-clock time-out is not a catch. Survivors that are proved
equivalent, or shown equivalent by reading where stated, are listed with
their reason in `waivers.tsv` (at most two).

Later draws only add rows, and a row leaves the table only when it does not
build or its line is gone. M06, M23, M28, M14 and M15 left it for that
reason and were replaced by M31 to M35 (seed 14). M09, M22, M25 and M27 left
it when the matcher and the input buffer were rebuilt and were replaced by
M36 to M39 (seed 15). A unit's rows take part in `make mutants` once its
own tests pass. The result of every row, with the check, assertion or
watchdog that caught it, is given in the verification plan (section
Deliberate Test Faults).

## Matcher pipeline faults

The rows of `pipe_mutants.tsv` are deliberate test bugs of their own, one-line
faults in the logic of the matcher pipeline and its neighbours, written by
hand so that every top-level test of the matcher pipeline (the `pipe_*`
entries of `dv/tests/top_tests.txt`) has a fault that it must catch. They are
not part of the drawn table and not part of `make mutants` or CI, because each
row needs a top-level build of its own. A row may name several tests,
separated by commas, and each runs on seed 1 against the one build of its
fault. The table is run by

    scripts/mutant_run.sh -t dv/mutants/pipe_mutants.tsv build xsch txp conn sched tmo bcst

which writes its results to `build/pipe_mutants/results.txt`. The unit list
must hold `tmo`, or row P31 is left out, and `bcst`, or row P36 is left out.
Rows P32 to P36 stand for the voiding of a late sink-stall close and for the
BABBLE flags seen by a message on arrival, and they name the directed tests
of those rules rather than `pipe_*` entries. Rows can be picked with `-r`
(for example `-r P20,P21`). Every top-level build in the copies takes several
GB, so `MUTANT_JOBS=1` is advised. The RTL that the rows were run on and
their results are given in the verification plan (section Matcher Pipeline
Faults).
