# Known-failing tests
#
# A test listed here still runs. Its failure is reported as known-fail and
# does not fail make test, and a pass is reported as unexpected-pass. Give
# each entry a comment with its reason.
#
#   KNOWN_FAIL += ftq_full_flush  # FTQ drops the flush while full

KNOWN_FAIL :=
