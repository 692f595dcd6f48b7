# OpenOCD bench script: runs MBIST_CASES through the MBIST Tcl layer and prints each outcome,
# then tries the commands of MBIST_REFUSALS; test_ocd.py writes both and checks the output.
init
source [file join $ALB_REPO sw mbist alb_mbist.tcl]
mbist_target mcu mbist.tap

# OpenOCD sleeps between polls while the simulator's clk keeps running.
proc ocd_wait_done {name max_polls} {
    for {set polls 1} {$polls <= $max_polls} {incr polls} {
        set report [mbist_status]
        if {[dict get $report done]} {
            echo "ocd_done $name polls $polls"
            return $report
        }
        sleep 20
    }
    echo "ocd_timeout $name after $max_polls polls"
    return {}
}

foreach case $MBIST_CASES {
    set name [dict get $case name]
    echo "ocd_case $name"
    if {[catch {
        mbist_config {*}[dict get $case config]
        if {[dict exists $case algo]} {
            echo "ocd_algo $name [mbist_algo {*}[dict get $case algo]]"
        }
        echo "ocd_run $name [mbist_run]"
        if {[dict exists $case stop_after]} {
            # STOP once the run has completed that many March elements; a CONFIG before it is
            # refused by the layer, as the run is active
            for {set polls 0} {$polls < 4000} {incr polls} {
                set report [mbist_status]
                if {[dict get $report progress] >= [dict get $case stop_after] ||
                    [dict get $report done]} {
                    break
                }
                sleep 5
            }
            echo "ocd_stopping $name progress [dict get $report progress]\
                state [dict get $report state]"
            if {[catch {mbist_config} msg]} {
                echo "ocd_refused_during_run $name $msg"
            }
            mbist_stop
        }
        set report [ocd_wait_done $name 4000]
        echo "ocd_report $name $report"
        if {[dict get $case diag]} {
            mbist_diag
        }
    } msg]} {
        echo "ocd_error $name $msg"
    }
    echo "ocd_end $name"
}

foreach {name command} $MBIST_REFUSALS {
    if {[catch {eval $command} msg]} {
        echo "ocd_refused $name $msg"
    } else {
        echo "ocd_accepted $name"
    }
}
shutdown
