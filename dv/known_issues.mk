# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL += top_random_2  # the testbench times a restart that waits for a context flush in progress
KNOWN_FAIL += top_trace_sort  # the model applies a skipped usefulness update to a later allocation
KNOWN_FAIL += top_trace_binary_search  # the model counts dropped operations when it picks an allocation way
KNOWN_FAIL += top_patch  # the model gives a slot made conditional by a correction a full TAGE prediction
