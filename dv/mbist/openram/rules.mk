# Real-macro bench: built by its test (test_openram.py), which reads the PDK's OpenRAM model from
# $(PDK_ROOT) when it runs, so nothing of the PDK is an input of the make build.
