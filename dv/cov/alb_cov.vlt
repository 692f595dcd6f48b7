// Coverage build settings for `make coverage`: only rtl/ is measured.
`verilator_config
coverage_off -file "dv/*"
