# Tests that are known to fail. They still run and are reported apart.
# The README's known issues give the reason for each.
# system_noisy passes at its own seed, 3, but at SEED=4 and SEED=6 one
# window after the recovery from the black hole falls below 0.9.
KNOWN_FAIL := system_noisy
# top_bank_one_conn sends runs of feedback for connection 0 while its
# timeout operations are due. On the tree with the starvation bound fix of
# the issue stage, the issue checker's latency claim stops it: a record
# that was neither held nor behind a held record issued 5 cycles after its
# handshake. It passed on the issue stage before that fix, which had no
# such claim. Whether the design or the checker is at fault is not known.
KNOWN_FAIL += top_bank_one_conn
