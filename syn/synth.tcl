# Yosys (slang front end) synthesis of one configuration to sky130hd: yosys -c syn/synth.tcl
# Environment: ALB_CFG (mcu or pad), ALB_LIB (Liberty file), ALB_OUT (output folder).
yosys -import
set cfg $::env(ALB_CFG)
set lib $::env(ALB_LIB)
set out $::env(ALB_OUT)
set top alb_lbist_$cfg

read_slang -f rtl/$cfg.f --top $top
hierarchy -check -top $top
synth -top $top -flatten
dfflibmap -liberty $lib
abc -D 20000 -liberty $lib
opt_clean -purge
hilomap -hicell sky130_fd_sc_hd__conb_1 HI -locell sky130_fd_sc_hd__conb_1 LO
setundef -zero
splitnets -ports
opt_clean -purge
autoname
tee -o $out/$cfg.stat stat -liberty $lib
write_verilog -noattr -noexpr $out/$cfg.v
