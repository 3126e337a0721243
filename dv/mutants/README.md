# Mutant table

The rows of `mutants.tsv` are deliberate test bugs: one-line faults in the RTL,
drawn with `scripts/mutant_draw.sh` (seed 2026) and applied only to a copy of
the source by `scripts/mutant_run.sh`. A row names the file and line, the old
and new text, and the test that must catch it. A mutant is caught when its
test fails through a check, an assertion or the testbench's cycle watchdog. A
build error or a wall-clock time-out is not a catch. Survivors that are proved
equivalent are listed with their reason in `waivers.tsv`.

Units that are not yet built draw their share in later draws, which only add
rows.
