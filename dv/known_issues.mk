# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL :=

# Traps sent while a wrong-path stream is open give one BTB write and one
# tagged-table allocation that differ from the reference model, with the
# merge-point units and without them. The fault is not yet placed in the unit
# or the model.
KNOWN_FAIL += top_mp_context
