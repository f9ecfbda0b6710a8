# Formal proof commands

# Versions
formal_versions = \
  echo "formal:     $$(sby --version 2>&1 | head -n 1)"; \
  echo "yosys:      $$(yosys -V 2>&1 | head -n 1)"

# Run one task of a proof file into a fresh folder. Exit 0 is a proof,
# 2 a counterexample, 4 an undecided induction and anything else an error.
# $(call prove,PROOF_FILE,TASK,DIR)
prove = sby -f $(1) -d $(3) $(2)

# The line that closes a finished proof log
# $(call proof_done,LOG)
proof_done = grep -E 'DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)' $(1) | tail -n 1
