# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target. None at present.

KNOWN_FAIL :=
