# Tests that are known to fail. They still run and are reported apart.
# The README's known issues give the reason for each.
KNOWN_FAIL := system_noisy formal_store_issue_refuted formal_store_issue_takes_refuted
