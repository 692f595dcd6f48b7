# Bound checkers of the MBIST units: every MBIST bench compiles these with its sources.
MBIST_CHECKERS := $(wildcard dv/mbist/checkers/*.sv)
