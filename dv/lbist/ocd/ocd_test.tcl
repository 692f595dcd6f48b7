# OpenOCD bench script: runs ALB_CASES through the Tcl layer and prints each outcome, then the
# refusals of ALB_REFUSALS; test_ocd.py writes both from the model and checks the output.
init
source [file join $ALB_REPO sw lbist alb_lbist.tcl]
lbist_select mcu alb.tap

# OpenOCD sleeps between polls while the simulator's clk keeps running.
proc ocd_wait_done {name max_polls} {
    for {set polls 1} {$polls <= $max_polls} {incr polls} {
        set report [lbist_status]
        if {[dict get $report done]} {
            echo "ocd_done $name polls $polls"
            return $report
        }
        sleep 20
    }
    echo "ocd_timeout $name after $max_polls polls"
    return {}
}

foreach case $ALB_CASES {
    set name [dict get $case name]
    echo "ocd_case $name"
    if {[catch {
        lbist_config {*}[dict get $case config]
        if {[dict exists $case chain_lens]} {
            foreach chain_len [dict get $case chain_lens] {
                lbist_chain_len {*}$chain_len
            }
        }
        foreach window [dict get $case masks] {
            lbist_mask {*}$window
        }
        lbist_expect [dict get $case final] [dict get $case ckpts]
        lbist_run
        if {[dict exists $case stop]} {
            if {[catch {lbist_config {*}[dict get $case config]} msg]} {
                echo "ocd_refused_during_run $name $msg"
            }
            lbist_stop
        }
        set report [ocd_wait_done $name 500]
        echo "ocd_report $name $report"
        if {[dict get $case diag]} {
            lbist_diag
        }
    } msg]} {
        echo "ocd_error $name $msg"
    }
    echo "ocd_end $name"
}

foreach {name command} $ALB_REFUSALS {
    if {[catch {eval $command} msg]} {
        echo "ocd_refused $name $msg"
    } else {
        echo "ocd_accepted $name"
    }
}
lbist_select mcu alb.tap
shutdown
