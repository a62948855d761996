# Tests that are known to fail. They still run and are reported apart.
# Give the reason for each in the README.
KNOWN_FAIL :=
