# OpenOCD script of make demo: one die through the Tcl layer, each command and its reply marked
# for alb_demo.py, which sets ALB_REPO and ALB_DIE from the model and checks every reply.
init
source [file join $ALB_REPO sw lbist alb_lbist.tcl]
lbist_select mcu alb.tap

# The replies a command prints come out between its demo_cmd and demo_end lines; a value it only
# returns (lbist_config) is shown as demo_ret, as a telnet session would show it.
proc demo {args} {
    echo "demo_cmd $args"
    if {[catch {{*}$args} result]} {
        echo "demo_error $result"
        echo "demo_end"
        return -code error $result
    }
    if {$result ne "" && [lindex $args 0] ni {lbist_status lbist_diag}} {
        echo "demo_ret $result"
    }
    echo "demo_end"
    return $result
}

# OpenOCD sleeps between polls while the simulator's clk keeps running.
proc demo_wait {max_polls} {
    for {set polls 1} {$polls <= $max_polls} {incr polls} {
        set report [demo lbist_status]
        if {[dict get $report done]} {
            return
        }
        sleep 1000
    }
    echo "demo_timeout after $max_polls polls"
}

if {[catch {
    demo lbist_config {*}[dict get $ALB_DIE config]
    demo lbist_expect [dict get $ALB_DIE final] [dict get $ALB_DIE ckpts]
    demo lbist_run
    demo_wait 60
    if {[dict get $ALB_DIE diag]} {
        demo lbist_diag
    }
} msg]} {
    echo "demo_failed $msg"
}
shutdown
