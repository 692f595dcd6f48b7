# Yosys (slang front end) synthesis of one configuration to sky130hd: yosys -c syn/synth.tcl
# Environment: ALB_BLOCK (lbist), ALB_CFG (mcu or pad), ALB_LIB (Liberty file), ALB_OUT (output
# folder). The top is alb_<block>_<cfg> from rtl/<block>/<cfg>.f.
yosys -import
set block $::env(ALB_BLOCK)
set cfg $::env(ALB_CFG)
set lib $::env(ALB_LIB)
set out $::env(ALB_OUT)
set top alb_${block}_$cfg

read_slang -f rtl/$block/$cfg.f --top $top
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
