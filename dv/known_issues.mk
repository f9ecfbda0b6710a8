# Tests that fail for a known reason. Each runs, is reported as known-fail or
# unexpected-pass, and does not fail the test target.

KNOWN_FAIL += top_trace_binary_search  # the drop pulse does not identify the refused operation, so the model cannot follow 126 drops exactly
