# Alphecca-MBIST commands for OpenOCD: mbist_target, mbist_config, mbist_algo, mbist_run,
# mbist_status, mbist_diag and mbist_stop over the controller's private JTAG registers.
# Field layouts follow the specification's "JTAG registers" section, for mcu and pad.

# ---------------------------------------------------------------- configurations

# SRAM geometry: {words width mux spare_rows spare_ios read_lat}
proc mbist_params {cfg} {
    switch -exact -- $cfg {
        mcu {
            return [dict create num_mems 4 addr_w 12 data_w 32 row_w 9 spare_rows_max 2 \
                spare_ios_max 1 user_elements 16 fail_log_depth 16 idcode 0x1a1b1001 \
                srams {{4096 32 8 2 1 1} {4096 32 8 2 1 2} {1024 32 4 1 1 1} {256 16 4 0 0 1}}]
        }
        pad {
            return [dict create num_mems 1 addr_w 8 data_w 8 row_w 6 spare_rows_max 1 \
                spare_ios_max 1 user_elements 8 fail_log_depth 4 idcode 0x1a1b1001 \
                srams {{256 8 4 1 1 1}}]
        }
        default {
            error "mbist: unknown configuration '$cfg' (mcu or pad)"
        }
    }
}

# Fixed by the specification for every configuration
set ::mbist_max_ops 8
set ::mbist_pause_max 24

proc _mbist_clog2 {n} {
    set bits 0
    while {(1 << $bits) < $n} {
        incr bits
    }
    return $bits
}

proc _mbist_at_least_1 {n} {
    return [expr {$n < 1 ? 1 : $n}]
}

# {field width ...} -> {len L fields {field {lsb width} ...}}, fields packed from bit 0
proc _mbist_layout {layout} {
    set lsb 0
    set fields [dict create]
    foreach {name width} $layout {
        dict set fields $name [list $lsb $width]
        incr lsb $width
    }
    return [dict create len $lsb fields $fields]
}

# Register table: {name {ir IR len L fields {field {lsb width} ...}} ...}, derived from the
# configuration's parameters the way the specification derives it. Records and items have ir -.
# DIAG and REPAIR hold their update and capture fields side by side, and scan the longer length.
proc mbist_fields {cfg} {
    set p [mbist_params $cfg]
    set nm [dict get $p num_mems]
    set miw [_mbist_at_least_1 [_mbist_clog2 $nm]]
    set iow [_mbist_at_least_1 [_mbist_clog2 [dict get $p data_w]]]
    set uiw [_mbist_at_least_1 [_mbist_clog2 [dict get $p user_elements]]]
    set lcw [_mbist_clog2 [expr {[dict get $p fail_log_depth] + 1}]]
    set row_w [dict get $p row_w]

    set rword {apply 1}
    for {set r 0} {$r < [dict get $p spare_rows_max]} {incr r} {
        lappend rword row${r}_en 1 row$r $row_w
    }
    for {set c 0} {$c < [dict get $p spare_ios_max]} {incr c} {
        lappend rword io${c}_en 1 io$c $iow
    }
    set rword_w [dict get [_mbist_layout $rword] len]
    set frec [list pass 1 addr [dict get $p addr_w] vec [dict get $p data_w] elem 4 op 3 bg 3]
    set frec_w [dict get [_mbist_layout $frec] len]
    set loge [list mem $miw rec $frec_w seq 16]
    set loge_w [dict get [_mbist_layout $loge] len]
    set dlog [list valid 1 entry $loge_w run 8]
    set ditem_w [dict get [_mbist_layout $dlog] len]

    set table [dict create]
    foreach {reg ir layout} [list \
        CONFIG 0x08 [list algo 3 mem_en $nm bg 3 bg_set 1 row_fast 1 pause 5 mode 2 log_all 1] \
        ALGO 0x09 [list op 2 index $uiw last 1 element 21] \
        CONTROL 0x0b {run 1 stop 1 clear 1 apply 1} \
        STATUS 0x0c [list result 2 state 4 verdict 3 err_code 4 access 7 source 1 run_count 8 \
                         fuse_err 1 pass 1 mem [expr {5 * $nm}] fails 16 log_level $lcw \
                         log_ovf 1 progress 8] \
        DIAG 0x0d [list result 2 echo 8 data $ditem_w] \
        REPAIR 0x0e [list result 2 echo $miw reg $rword_w unverified 1] \
        MSTAT - {failed 1 rstat 3 unverified 1} \
        ELEM - {pause 1 down 1 nops 3 ops 16} \
        FREC - $frec \
        LOGE - $loge \
        DLOG - $dlog \
        DCNT - {test 16 verify 16} \
        DFIRST - [list valid 1 rec $frec_w] \
        DSOL - [list valid 1 found 1 word $rword_w] \
        RWORD - $rword \
        ] {
        dict set table $reg [dict merge [dict create ir $ir] [_mbist_layout $layout]]
    }
    # a pause element's p sits in the low bits of the ops field
    dict set table ELEM fields p {5 5}
    foreach {reg update} [list DIAG {index 8 pop 1 pop_run 8 pop_seq 16} \
                              REPAIR [list mem $miw write 1 word $rword_w]] {
        set upd [_mbist_layout $update]
        dict set table $reg fields [dict merge [dict get $table $reg fields] \
            [dict get $upd fields]]
        if {[dict get $upd len] > [dict get $table $reg len]} {
            dict set table $reg len [dict get $upd len]
        }
    }
    return $table
}

# The configuration and TAP in use; set them before sourcing with MBIST_CONFIG and MBIST_TAP,
# or afterwards with mbist_target.
proc mbist_target {cfg {tap ""}} {
    global mbist
    set table [mbist_fields $cfg]
    set mbist(cfg) $cfg
    set mbist(params) [mbist_params $cfg]
    set mbist(table) $table
    if {$tap ne ""} {
        set mbist(tap) $tap
    }
    set mbist(journal) {}
    # elements of the user table as this layer wrote them since the last mbist_config
    set mbist(user_len) 0
    return [list $mbist(cfg) $mbist(tap)]
}

if {![info exists ::MBIST_CONFIG]} {
    set ::MBIST_CONFIG mcu
}
if {![info exists ::MBIST_TAP]} {
    set ::MBIST_TAP mbist.tap
}
set ::mbist(tap) $::MBIST_TAP
mbist_target $::MBIST_CONFIG

set ::mbist(state_names) {IDLE CHECK TEST DRAIN APPLY VERIFY DONE ABORT}
set ::mbist(verdict_names) {NONE PASS FAIL REPAIRED ERROR}
set ::mbist(error_names) {NONE NO_MEMS EMPTY_USER BAD_BG BAD_ALGO BAD_PAUSE BAD_MODE ACCESS
    ABORTED}
set ::mbist(access_names) {LOST_WRITE WRITE_BUSY TAP_RESET RUN_IGNORED BAD_CONTROL BAD_APPLY
    BAD_REPAIR}
set ::mbist(rstat_names) {NONE CLEAN REPAIRABLE REPAIRED UNREPAIRABLE VERIFY_FAIL NO_SPARES}
set ::mbist(result_names) {OK DROPPED_BUSY DROPPED_SHORT}
set ::mbist(pass_names) {test verify}
set ::mbist(source_names) {TAP POWER_UP}
# CONFIG codes by position
set ::mbist(algo_names) {mats+ march_c- march_ss march_lr retention user}
set ::mbist(mode_names) {test analyze repair verify}
set ::mbist(log_names) {first all}
set ::mbist(order_names) {column row}

# ---------------------------------------------------------------- bit vectors
# Register values are lists of bits, bit 0 first, so no value depends on the width of the
# interpreter's integers (OpenOCD's Jim Tcl has 64-bit signed integers only).

proc _mbist_name {list_var index} {
    global mbist
    set name [lindex $mbist($list_var) $index]
    if {$name eq ""} {
        return "code$index"
    }
    return $name
}

proc _mbist_say {msg} {
    if {[info commands echo] ne ""} {
        echo $msg
    } else {
        puts $msg
    }
}

proc _mbist_zeros {n} {
    set bits {}
    for {set i 0} {$i < $n} {incr i} {
        lappend bits 0
    }
    return $bits
}

proc _mbist_all_in {text allowed} {
    if {$text eq ""} {
        return 0
    }
    foreach ch [split $text ""] {
        if {[string first $ch $allowed] < 0} {
            return 0
        }
    }
    return 1
}

# A non-negative number of at most 32 bits, in decimal or hex (0x...).
proc _mbist_number {cmd what value} {
    set text [string tolower [string map {_ ""} [string trim $value]]]
    if {[string range $text 0 1] eq "0x"} {
        set digits [string trimleft [string range $text 2 end] 0]
        if {![_mbist_all_in [string range $text 2 end] 0123456789abcdef]} {
            error "$cmd: $what '$value' is not a number"
        }
        if {[string length $digits] > 8} {
            error "$cmd: $what '$value' is too large"
        }
        set number 0
        foreach ch [split $digits ""] {
            set number [expr {($number << 4) | [string first $ch 0123456789abcdef]}]
        }
        return $number
    }
    if {![_mbist_all_in $text 0123456789]} {
        error "$cmd: $what '$value' is not a number"
    }
    set digits [string trimleft $text 0]
    if {[string length $digits] > 10} {
        error "$cmd: $what '$value' is too large"
    }
    set number 0
    foreach d [split $digits ""] {
        set number [expr {$number * 10 + $d}]
    }
    if {$number > 0xffffffff} {
        error "$cmd: $what '$value' is too large"
    }
    return $number
}

proc _mbist_in_range {cmd what value lo hi} {
    set number [_mbist_number $cmd $what $value]
    if {$number < $lo || $number > $hi} {
        error "$cmd: $what $value is out of range $lo..$hi"
    }
    return $number
}

# Position of a name in a list of names (case-insensitive), or an error listing them.
proc _mbist_choice {cmd what value names} {
    set index [lsearch -exact $names [string tolower $value]]
    if {$index < 0} {
        error "$cmd: unknown $what '$value' ([join $names {, }])"
    }
    return $index
}

proc _mbist_bits_hex {bits} {
    set n [llength $bits]
    set hex ""
    for {set lsb [expr {(($n + 3) / 4 - 1) * 4}]} {$lsb >= 0} {incr lsb -4} {
        set nibble 0
        for {set b 3} {$b >= 0} {incr b -1} {
            set bit [lindex $bits [expr {$lsb + $b}]]
            set nibble [expr {($nibble << 1) | ($bit eq "" ? 0 : $bit)}]
        }
        append hex [format %x $nibble]
    }
    return "0x$hex"
}

proc _mbist_hex_bits {hex n} {
    set hex [string tolower [string trim $hex]]
    if {[string range $hex 0 1] eq "0x"} {
        set hex [string range $hex 2 end]
    }
    set bits {}
    for {set i [expr {[string length $hex] - 1}]} {$i >= 0 && [llength $bits] < $n} {incr i -1} {
        set nibble [string first [string index $hex $i] 0123456789abcdef]
        if {$nibble < 0} {
            error "mbist: drscan returned '$hex', not hex"
        }
        for {set b 0} {$b < 4} {incr b} {
            lappend bits [expr {($nibble >> $b) & 1}]
        }
    }
    while {[llength $bits] < $n} {
        lappend bits 0
    }
    return [lrange $bits 0 [expr {$n - 1}]]
}

proc _mbist_field {reg name} {
    global mbist
    return [dict get $mbist(table) $reg fields $name]
}

proc _mbist_put {bits reg name value} {
    lassign [_mbist_field $reg $name] lsb width
    if {$value < 0 || $value >= (1 << $width)} {
        error "mbist: $reg $name $value does not fit in $width bits"
    }
    for {set b 0} {$b < $width} {incr b} {
        lset bits [expr {$lsb + $b}] [expr {($value >> $b) & 1}]
    }
    return $bits
}

# A field of at most 32 bits as an integer.
proc _mbist_get {bits reg name} {
    lassign [_mbist_field $reg $name] lsb width
    set value 0
    for {set b [expr {$width - 1}]} {$b >= 0} {incr b -1} {
        set value [expr {($value << 1) | [lindex $bits [expr {$lsb + $b}]]}]
    }
    return $value
}

# A field as a bit list, for the records and items inside it.
proc _mbist_get_bits {bits reg name} {
    lassign [_mbist_field $reg $name] lsb width
    return [lrange $bits $lsb [expr {$lsb + $width - 1}]]
}

proc _mbist_opts {cmd argv allowed} {
    set opts [dict create]
    if {[llength $argv] % 2} {
        error "$cmd: options come in pairs: -name value"
    }
    foreach {key value} $argv {
        if {[lsearch -exact $allowed $key] < 0} {
            error "$cmd: unknown option '$key' (options: [join $allowed {, }])"
        }
        dict set opts [string range $key 1 end] $value
    }
    return $opts
}

# ---------------------------------------------------------------- scans

proc _mbist_scan {reg bits} {
    global mbist
    set ir [dict get $mbist(table) $reg ir]
    set len [dict get $mbist(table) $reg len]
    irscan $mbist(tap) $ir
    set captured [drscan $mbist(tap) $len [_mbist_bits_hex $bits]]
    return [_mbist_hex_bits $captured $len]
}

# STATUS is always read with its IR scan first: the TCK cycles of the IR scan let the status
# copy catch up, where a DR-only read after TCK was stopped can return a stale copy.
proc _mbist_read_status {} {
    global mbist
    set bits [_mbist_scan STATUS [_mbist_zeros [dict get $mbist(table) STATUS len]]]
    set status [dict create]
    foreach name [dict keys [dict get $mbist(table) STATUS fields]] {
        if {$name ne "mem"} {
            dict set status $name [_mbist_get $bits STATUS $name]
        }
    }
    set mem [_mbist_get_bits $bits STATUS mem]
    set srams {}
    for {set k 0} {$k < [dict get $mbist(params) num_mems]} {incr k} {
        set slot [lrange $mem [expr {5 * $k}] [expr {5 * $k + 4}]]
        lappend srams [dict create failed [_mbist_get $slot MSTAT failed] \
            rstat [_mbist_get $slot MSTAT rstat] unverified [_mbist_get $slot MSTAT unverified]]
    }
    dict set status srams $srams
    return $status
}

# CHECK up to ABORT, except DONE
proc _mbist_active {status} {
    set state [dict get $status state]
    return [expr {$state >= 1 && $state <= 7 && $state != 6}]
}

# One scan of a written register and the STATUS read that shows its result.
proc _mbist_write_once {reg bits} {
    _mbist_scan $reg $bits
    set result [dict get [_mbist_read_status] result]
    switch -exact -- $result {
        0 { return ok }
        1 { return busy }
        2 { error "mbist: $reg write dropped: fewer shifts than its length (DROPPED_SHORT)" }
        default { error "mbist: $reg write: result code $result" }
    }
}

# A dropped CONFIG or ALGO write leaves LOST_WRITE set until the next CONFIG, so the writes
# since the last CONFIG are replayed from it; CONTROL and DIAG are simply retried.
proc _mbist_write {reg bits} {
    global mbist
    set sticky [expr {$reg eq "CONFIG" || $reg eq "ALGO"}]
    if {$reg eq "CONFIG"} {
        set mbist(journal) [list [list CONFIG $bits]]
    } elseif {$sticky} {
        lappend mbist(journal) [list $reg $bits]
    }
    set pending [list [list $reg $bits]]
    for {set attempt 0} {$attempt < 4} {incr attempt} {
        set dropped 0
        foreach entry $pending {
            if {[_mbist_write_once {*}$entry] ne "ok"} {
                set dropped 1
                break
            }
        }
        if {!$dropped} {
            return
        }
        if {$sticky} {
            if {[lindex $mbist(journal) 0 0] ne "CONFIG"} {
                error "mbist: $reg write dropped (DROPPED_BUSY); run mbist_config again"
            }
            set pending $mbist(journal)
        }
    }
    error "mbist: $reg write dropped (DROPPED_BUSY) $attempt times"
}

proc _mbist_refuse_during_run {cmd} {
    set status [_mbist_read_status]
    if {[_mbist_active $status]} {
        error "$cmd: a run is active (state [_mbist_name state_names [dict get $status state]]);\
            mbist_stop first"
    }
}

# ---------------------------------------------------------------- commands

# -mems: "all", a hex mask (0x...) or a list of SRAM indices. Returns the mask.
proc _mbist_mems {cmd value} {
    global mbist
    set nm [dict get $mbist(params) num_mems]
    if {[string tolower $value] eq "all"} {
        return [expr {(1 << $nm) - 1}]
    }
    if {[string match -nocase 0x* $value]} {
        set mask [_mbist_number $cmd -mems $value]
        if {$mask == 0 || $mask >= (1 << $nm)} {
            set all [format 0x%x [expr {(1 << $nm) - 1}]]
            error "$cmd: -mems mask $value is out of range 0x1..$all ($nm SRAMs)"
        }
        return $mask
    }
    if {[llength $value] == 0} {
        error "$cmd: -mems names no SRAM"
    }
    set mask 0
    foreach k $value {
        set k [_mbist_in_range $cmd "-mems SRAM" $k 0 [expr {$nm - 1}]]
        set mask [expr {$mask | (1 << $k)}]
    }
    return $mask
}

# mbist_config ?-algo name? ?-mems all|0xmask|{k ...}? ?-bg index|checker|set?
#   ?-order column|row? ?-pause p? ?-mode test|analyze|repair|verify? ?-log first|all?
# Defaults: March C-, every SRAM, b0, column-fast, p 0, TEST, log mode first. CONFIG empties the
# user table, so mbist_algo comes after it.
proc mbist_config {args} {
    global mbist
    set cmd mbist_config
    set opts [_mbist_opts $cmd $args {-algo -mems -bg -order -pause -mode -log}]
    set opts [dict merge [dict create algo march_c- mems all bg 0 order column pause 0 \
        mode test log first] $opts]
    set p $mbist(params)

    # every value is checked before the first scan
    set algo [_mbist_choice $cmd algorithm [dict get $opts algo] $mbist(algo_names)]
    set mask [_mbist_mems $cmd [dict get $opts mems]]
    set widest 0
    for {set k 0} {$k < [dict get $p num_mems]} {incr k} {
        set width [lindex [dict get $p srams] $k 1]
        if {($mask >> $k) & 1 && $width > $widest} {
            set widest $width
        }
    }
    set bg_set 0
    set bg [string tolower [dict get $opts bg]]
    if {$bg eq "set"} {
        set bg_set 1
        set bg 0
    } elseif {$bg eq "checker"} {
        set bg 7
    } else {
        # b_k exists up to log2 of the widest SRAM in the run
        set bg [_mbist_in_range $cmd "-bg index" $bg 0 [_mbist_clog2 $widest]]
    }
    set row_fast [_mbist_choice $cmd order [dict get $opts order] $mbist(order_names)]
    set pause [_mbist_in_range $cmd -pause [dict get $opts pause] 0 $::mbist_pause_max]
    set mode [_mbist_choice $cmd mode [dict get $opts mode] $mbist(mode_names)]
    set log_all [_mbist_choice $cmd "log mode" [dict get $opts log] $mbist(log_names)]

    set bits [_mbist_zeros [dict get $mbist(table) CONFIG len]]
    foreach {name value} [list algo $algo mem_en $mask bg $bg bg_set $bg_set row_fast $row_fast \
                              pause $pause mode $mode log_all $log_all] {
        set bits [_mbist_put $bits CONFIG $name $value]
    }
    _mbist_refuse_during_run $cmd
    _mbist_write CONFIG $bits
    if {$mbist(user_len)} {
        _mbist_say "$cmd: the user algorithm table is empty again (mbist_algo reloads it)"
    }
    set mbist(user_len) 0
    return [dict create algo [lindex $mbist(algo_names) $algo] mems $mask bg $bg bg_set $bg_set \
        order [lindex $mbist(order_names) $row_fast] pause $pause \
        mode [lindex $mbist(mode_names) $mode] log [lindex $mbist(log_names) $log_all]]
}

# One user element: {up|down|any op ...} with ops r0 r1 w0 w1 ("any" runs up), or {pause p}.
proc _mbist_element {cmd index element} {
    global mbist
    set bits [_mbist_zeros [dict get $mbist(table) ELEM len]]
    set order [string tolower [lindex $element 0]]
    set ops [lrange $element 1 end]
    if {$order eq "pause"} {
        if {[llength $ops] != 1} {
            error "$cmd: element $index '$element': a pause takes one p, {pause p}"
        }
        set p [_mbist_in_range $cmd "element $index pause p" [lindex $ops 0] 0 \
            $::mbist_pause_max]
        set bits [_mbist_put $bits ELEM pause 1]
        return [_mbist_put $bits ELEM p $p]
    }
    set down [lsearch -exact {up any down} $order]
    if {$down < 0} {
        error "$cmd: element $index '$element': unknown order '$order' (up, down, any, or\
            pause p)"
    }
    set down [expr {$down == 2}]
    if {[llength $ops] == 0} {
        error "$cmd: element $index '$element' has no operations"
    }
    if {[llength $ops] > $::mbist_max_ops} {
        error "$cmd: element $index has [llength $ops] operations, at most $::mbist_max_ops"
    }
    set bits [_mbist_put $bits ELEM down $down]
    set bits [_mbist_put $bits ELEM nops [expr {[llength $ops] - 1}]]
    set code 0
    set j 0
    foreach op $ops {
        set opcode [lsearch -exact {r0 w0 r1 w1} [string tolower $op]]
        if {$opcode < 0} {
            error "$cmd: element $index: unknown operation '$op' (r0, r1, w0, w1)"
        }
        # bit 0 write, bit 1 data
        set code [expr {$code | ($opcode << (2 * $j))}]
        incr j
    }
    set ops_w [lindex [_mbist_field ELEM ops] 1]
    for {set b 0} {$b < $ops_w} {incr b} {
        lset bits [expr {[lindex [_mbist_field ELEM ops] 0] + $b}] [expr {($code >> $b) & 1}]
    }
    return $bits
}

# mbist_algo {up r0 w1} {down r1 w0} {pause 4} ...: loads the user table, elements 0..n-1, and n;
# mbist_algo -clear empties it. Give it after mbist_config and run with -algo user.
proc mbist_algo {args} {
    global mbist
    set cmd mbist_algo
    set len [dict get $mbist(table) ALGO len]
    if {$args eq "-clear"} {
        set bits [_mbist_put [_mbist_zeros $len] ALGO op 2]
        _mbist_refuse_during_run $cmd
        _mbist_write ALGO $bits
        set mbist(user_len) 0
        return 0
    }
    if {[llength $args] == 0} {
        error "$cmd: give the elements, e.g. {up w0} {up r0 w1}, or -clear"
    }
    set table_len [dict get $mbist(params) user_elements]
    if {[llength $args] > $table_len} {
        error "$cmd: [llength $args] elements given, the table holds $table_len"
    }
    set writes {}
    set n [llength $args]
    for {set i 0} {$i < $n} {incr i} {
        set element [_mbist_element $cmd $i [lindex $args $i]]
        set bits [_mbist_put [_mbist_zeros $len] ALGO op 1]
        set bits [_mbist_put $bits ALGO index $i]
        set bits [_mbist_put $bits ALGO last [expr {$i == $n - 1}]]
        lassign [_mbist_field ALGO element] lsb width
        set bits [lreplace $bits $lsb [expr {$lsb + $width - 1}] {*}$element]
        lappend writes $bits
    }
    _mbist_refuse_during_run $cmd
    foreach bits $writes {
        _mbist_write ALGO $bits
    }
    set mbist(user_len) $n
    return $n
}

proc _mbist_control {bit} {
    global mbist
    set bits [_mbist_put [_mbist_zeros [dict get $mbist(table) CONTROL len]] CONTROL $bit 1]
    _mbist_write CONTROL $bits
}

# Starts a run from IDLE or DONE; returns its run count, which STATUS shows stepping when the
# RUN is taken.
proc mbist_run {} {
    set status [_mbist_read_status]
    if {[_mbist_active $status]} {
        error "mbist_run: a run is active (state\
            [_mbist_name state_names [dict get $status state]]); mbist_stop first"
    }
    set before [dict get $status run_count]
    _mbist_control run
    for {set polls 0} {[dict get $status run_count] == $before} {incr polls} {
        if {$polls == 16} {
            error "mbist_run: RUN not taken (run count still $before)"
        }
        set status [_mbist_read_status]
    }
    return [dict get $status run_count]
}

proc mbist_stop {} {
    _mbist_control stop
    return
}

# Prints a line and returns the STATUS fields as a dict with names for the codes; when the run
# is over, also a line per SRAM and one of the run's counts.
proc mbist_status {} {
    global mbist
    set raw [_mbist_read_status]
    set state [_mbist_name state_names [dict get $raw state]]
    set verdict [_mbist_name verdict_names [dict get $raw verdict]]
    set cause [_mbist_name error_names [dict get $raw err_code]]
    set access {}
    for {set b 0} {$b < [llength $mbist(access_names)]} {incr b} {
        if {([dict get $raw access] >> $b) & 1} {
            lappend access [_mbist_name access_names $b]
        }
    }
    set srams {}
    set failed {}
    set k 0
    foreach slot [dict get $raw srams] {
        lappend srams [dict create failed [dict get $slot failed] \
            status [_mbist_name rstat_names [dict get $slot rstat]] \
            unverified [dict get $slot unverified]]
        if {[dict get $slot failed]} {
            lappend failed $k
        }
        incr k
    }
    set done [expr {$state eq "DONE" || ($state eq "IDLE" && $verdict ne "NONE")}]
    set report [dict create state $state done $done verdict $verdict error $cause \
        access $access source [_mbist_name source_names [dict get $raw source]] \
        run_count [dict get $raw run_count] fuse_err [dict get $raw fuse_err] \
        pass [_mbist_name pass_names [dict get $raw pass]] srams $srams failed $failed \
        fails [dict get $raw fails] log_level [dict get $raw log_level] \
        log_ovf [dict get $raw log_ovf] progress [dict get $raw progress] \
        result [_mbist_name result_names [dict get $raw result]]]

    if {!$done} {
        set line "$state progress [dict get $raw progress] fails [dict get $raw fails]"
    } elseif {$verdict eq "FAIL"} {
        set line "FAIL srams [join $failed ,] fails [dict get $raw fails]"
    } elseif {$verdict eq "ERROR"} {
        set line "ERROR $cause"
        if {$cause eq "ACCESS"} {
            append line " flags [join $access ,]"
        }
    } else {
        set line $verdict
    }
    _mbist_say "mbist_status: $line"
    if {$done} {
        _mbist_say "mbist_status: run [dict get $raw run_count] source [dict get $report source]\
            pass [dict get $report pass] fails [dict get $raw fails] log [dict get $raw log_level]\
            overflow [dict get $raw log_ovf] progress [dict get $raw progress]\
            access [expr {$access eq {} ? "-" : [join $access ,]}]"
        set k 0
        foreach sram $srams {
            _mbist_say "mbist_status: sram $k failed [dict get $sram failed]\
                status [dict get $sram status] unverified [dict get $sram unverified]"
            incr k
        }
    }
    return $report
}

# Reads one DIAG item (class, number); the data comes through the status copy, so it is re-read
# until the echoed index matches.
proc _mbist_diag_item {cls number} {
    global mbist
    set index [expr {($cls << 5) | $number}]
    set bits [_mbist_put [_mbist_zeros [dict get $mbist(table) DIAG len]] DIAG index $index]
    for {set tries 0} {$tries < 16} {incr tries} {
        set captured [_mbist_scan DIAG $bits]
        if {$tries > 0 && [_mbist_get $captured DIAG echo] == $index} {
            return [_mbist_get_bits $captured DIAG data]
        }
    }
    error "mbist_diag: item $cls:$number never echoed"
}

proc _mbist_record {bits} {
    set rec [dict create]
    foreach name {pass addr vec elem op bg} {
        dict set rec $name [_mbist_get $bits FREC $name]
    }
    return $rec
}

proc _mbist_record_text {rec} {
    return "pass [_mbist_name pass_names [dict get $rec pass]]\
        addr [format 0x%x [dict get $rec addr]] vec [format 0x%x [dict get $rec vec]]\
        elem [dict get $rec elem] op [dict get $rec op] bg [dict get $rec bg]"
}

# The repair word's rows and IOs in use, as {rows {r ...} ios {i ...}}.
proc _mbist_repair_word {bits} {
    global mbist
    set rows {}
    set ios {}
    for {set r 0} {$r < [dict get $mbist(params) spare_rows_max]} {incr r} {
        if {[_mbist_get $bits RWORD row${r}_en]} {
            lappend rows [_mbist_get $bits RWORD row$r]
        }
    }
    for {set c 0} {$c < [dict get $mbist(params) spare_ios_max]} {incr c} {
        if {[_mbist_get $bits RWORD io${c}_en]} {
            lappend ios [_mbist_get $bits RWORD io$c]
        }
    }
    return [dict create apply [_mbist_get $bits RWORD apply] rows $rows ios $ios]
}

# Prints and returns the fail log from its head (as many records as STATUS counts), then per
# SRAM its fail counts, its first fail of each pass and its repair solution.
proc mbist_diag {} {
    global mbist
    set nm [dict get $mbist(params) num_mems]
    set level [dict get [_mbist_read_status] log_level]
    set report [dict create counts {} first {} solutions {}]
    set log {}
    for {set k 0} {$k < $level} {incr k} {
        set data [_mbist_diag_item 0 $k]
        if {![_mbist_get $data DLOG valid]} {
            _mbist_say "mbist_diag: log $k none"
            break
        }
        set entry [_mbist_get_bits $data DLOG entry]
        set rec [_mbist_record [_mbist_get_bits $entry LOGE rec]]
        dict set rec sram [_mbist_get $entry LOGE mem]
        dict set rec seq [_mbist_get $entry LOGE seq]
        dict set rec run [_mbist_get $data DLOG run]
        _mbist_say "mbist_diag: log $k sram [dict get $rec sram] [_mbist_record_text $rec]\
            seq [dict get $rec seq] run [dict get $rec run]"
        lappend log $rec
    }
    dict set report log $log
    for {set n 0} {$n < $nm} {incr n} {
        set data [_mbist_diag_item 1 $n]
        set test [_mbist_get $data DCNT test]
        set verify [_mbist_get $data DCNT verify]
        _mbist_say "mbist_diag: sram $n fails test $test verify $verify"
        dict set report counts $n [list $test $verify]
        for {set p 0} {$p < 2} {incr p} {
            set data [_mbist_diag_item 2 [expr {2 * $n + $p}]]
            set pass [lindex $mbist(pass_names) $p]
            if {[_mbist_get $data DFIRST valid]} {
                set rec [_mbist_record [_mbist_get_bits $data DFIRST rec]]
                _mbist_say "mbist_diag: sram $n first $pass [_mbist_record_text $rec]"
                dict set report first $n $pass $rec
            } else {
                _mbist_say "mbist_diag: sram $n first $pass none"
                dict set report first $n $pass {}
            }
        }
        set data [_mbist_diag_item 3 $n]
        if {![_mbist_get $data DSOL valid]} {
            set solution {}
            set text none
        } elseif {![_mbist_get $data DSOL found]} {
            set solution UNREPAIRABLE
            set text UNREPAIRABLE
        } else {
            set solution [_mbist_repair_word [_mbist_get_bits $data DSOL word]]
            set text "rows [join [dict get $solution rows] ,] ios [join [dict get $solution ios] ,]"
        }
        _mbist_say "mbist_diag: sram $n solution $text"
        dict set report solutions $n $solution
    }
    return $report
}
