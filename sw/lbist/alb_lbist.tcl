# Alphecca-LBIST commands for OpenOCD: lbist_config, lbist_chain_len, lbist_mask, lbist_expect,
# lbist_run, lbist_status, lbist_stop and lbist_diag over the controller's private JTAG registers.
# Field layouts follow the specification's "JTAG registers" section, for mcu and pad.

# ---------------------------------------------------------------- configurations

proc lbist_params {cfg} {
    switch -exact -- $cfg {
        mcu {
            return [dict create num_chains 32 max_chain_len 1024 prpg_w 64 misr_w 64 \
                num_domains 4 mask_entries 32 ckpt_depth 16 pattern_w 16 \
                default_poly 0xb000000000000001]
        }
        pad {
            return [dict create num_chains 4 max_chain_len 64 prpg_w 32 misr_w 32 \
                num_domains 1 mask_entries 4 ckpt_depth 8 pattern_w 16 \
                default_poly 0xc0000401]
        }
        default {
            error "lbist: unknown configuration '$cfg' (mcu or pad)"
        }
    }
}

proc _lbist_clog2 {n} {
    set bits 0
    while {(1 << $bits) < $n} {
        incr bits
    }
    return $bits
}

# Register table: {name {len L ir IR fields {field {lsb width} ...}} ...}, derived from the
# configuration's parameters the way the specification derives it.
proc lbist_fields {cfg} {
    set p [lbist_params $cfg]
    set pw [dict get $p pattern_w]
    set prpg [dict get $p prpg_w]
    set misr [dict get $p misr_w]
    set ciw [_lbist_clog2 [dict get $p num_chains]]
    if {$ciw < 1} {
        set ciw 1
    }
    set clw [_lbist_clog2 [expr {[dict get $p max_chain_len] + 1}]]
    set mlw [_lbist_clog2 [expr {[dict get $p max_chain_len] + 17}]]
    set kw [_lbist_clog2 [dict get $p ckpt_depth]]
    if {$kw < 1} {
        set kw 1
    }

    set table [dict create]
    foreach {reg ir layout} [list \
        CONFIG 0x08 [list patterns $pw seed $prpg poly $prpg chain_len $clw shift_div 4 \
                         ckpt_log2 4 settle 2] \
        MASK 0x09 [list op 2 chain $ciw first $pw last $pw] \
        EXPECT 0x0a [list final 1 index $kw signature $misr] \
        CHAINLEN 0x0e [list chain $ciw length $clw] \
        CONTROL 0x0b [list run 1 stop 1 clear 1] \
        STATUS 0x0c [list result 2 state 4 verdict 2 err_code 4 err_chain $ciw err_phase 1 \
                         fail_final 1 fail_ckpt $kw win_first $pw win_last $pw access 4 \
                         progress $pw] \
        DIAG 0x0d [list result 2 echo 8 data [expr {$misr + 1}]] \
        ] {
        set lsb 0
        set fields [dict create]
        foreach {name width} $layout {
            dict set fields $name [list $lsb $width]
            incr lsb $width
        }
        dict set table $reg [dict create ir $ir len $lsb fields $fields]
    }
    # DIAG is written with the item index in its low bits; its items sit in the data field
    dict set table DIAG fields index [list 0 8]
    dict set table DITEM [dict create ir - len [expr {$misr + 1}] fields [dict create \
        length [list 0 $mlw] code [list $mlw 4] signature [list 0 $misr] valid [list $misr 1]]]
    return $table
}

# The configuration and TAP in use; set them before sourcing with LBIST_CONFIG and LBIST_TAP,
# or afterwards with lbist_select.
proc lbist_select {cfg {tap ""}} {
    global lbist
    set table [lbist_fields $cfg]
    set lbist(cfg) $cfg
    set lbist(params) [lbist_params $cfg]
    set lbist(table) $table
    if {$tap ne ""} {
        set lbist(tap) $tap
    }
    set lbist(journal) {}
    set lbist(masks) 0
    # L of the last lbist_config, which lbist_chain_len checks against; unknown until one
    set lbist(chain_len) ""
    return [list $lbist(cfg) $lbist(tap)]
}

if {![info exists ::LBIST_CONFIG]} {
    set ::LBIST_CONFIG mcu
}
if {![info exists ::LBIST_TAP]} {
    set ::LBIST_TAP alb.tap
}
set ::lbist(tap) $::LBIST_TAP
lbist_select $::LBIST_CONFIG

set ::lbist(state_names) {IDLE CHECK FLUSH_PRE LOAD CAPTURE SHIFT FLUSH_POST COMPARE DONE ABORT}
set ::lbist(verdict_names) {NONE PASS FAIL ERROR}
set ::lbist(error_names) {NONE ZERO_PATTERNS BAD_CHAIN_LEN ZERO_SEED BAD_POLY BAD_CKPT ACCESS
    STUCK0 STUCK1 INVERTED LONG BAD_SEQUENCE SHORT ABORTED}
set ::lbist(access_names) {LOST_WRITE WRITE_BUSY MASK_FULL TAP_RESET}
set ::lbist(result_names) {OK DROPPED_BUSY DROPPED_SHORT}

# ---------------------------------------------------------------- bit vectors
# Register values are lists of bits, bit 0 first, so no value depends on the width of the
# interpreter's integers (OpenOCD's Jim Tcl has 64-bit signed integers only).

proc _lbist_name {list_var index} {
    global lbist
    set name [lindex $lbist($list_var) $index]
    if {$name eq ""} {
        return "code$index"
    }
    return $name
}

proc _lbist_say {msg} {
    if {[info commands echo] ne ""} {
        echo $msg
    } else {
        puts $msg
    }
}

proc _lbist_zeros {n} {
    set bits {}
    for {set i 0} {$i < $n} {incr i} {
        lappend bits 0
    }
    return $bits
}

proc _lbist_all_in {text allowed} {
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

# Bits of a non-negative number given in hex (0x...) or decimal, any size; error if it needs
# more than width bits.
proc _lbist_value_bits {value width what} {
    set text [string tolower [string map {_ ""} [string trim $value]]]
    set bits {}
    if {[string range $text 0 1] eq "0x"} {
        set digits [string range $text 2 end]
        if {![_lbist_all_in $digits 0123456789abcdef]} {
            error "lbist: $what '$value' is not a number"
        }
        for {set i [expr {[string length $digits] - 1}]} {$i >= 0} {incr i -1} {
            set nibble [string first [string index $digits $i] 0123456789abcdef]
            for {set b 0} {$b < 4} {incr b} {
                lappend bits [expr {($nibble >> $b) & 1}]
            }
        }
    } else {
        if {![_lbist_all_in $text 0123456789]} {
            error "lbist: $what '$value' is not a number"
        }
        # halve the decimal digit string until nothing is left
        set digits [string trimleft $text 0]
        while {$digits ne ""} {
            set quotient ""
            set rem 0
            foreach d [split $digits ""] {
                set cur [expr {$rem * 10 + $d}]
                append quotient [expr {$cur / 2}]
                set rem [expr {$cur % 2}]
            }
            lappend bits $rem
            set digits [string trimleft $quotient 0]
        }
    }
    set used [llength $bits]
    while {$used > 0 && [lindex $bits [expr {$used - 1}]] == 0} {
        incr used -1
    }
    if {$used > $width} {
        error "lbist: $what '$value' does not fit in $width bits ($used needed)"
    }
    set bits [lrange $bits 0 [expr {$width - 1}]]
    while {[llength $bits] < $width} {
        lappend bits 0
    }
    return $bits
}

proc _lbist_bits_hex {bits} {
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

proc _lbist_hex_bits {hex n} {
    set hex [string tolower [string trim $hex]]
    if {[string range $hex 0 1] eq "0x"} {
        set hex [string range $hex 2 end]
    }
    set bits {}
    for {set i [expr {[string length $hex] - 1}]} {$i >= 0 && [llength $bits] < $n} {incr i -1} {
        set nibble [string first [string index $hex $i] 0123456789abcdef]
        if {$nibble < 0} {
            error "lbist: drscan returned '$hex', not hex"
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

proc _lbist_field {reg name} {
    global lbist
    return [dict get $lbist(table) $reg fields $name]
}

proc _lbist_put {bits reg name value} {
    lassign [_lbist_field $reg $name] lsb width
    set vbits [_lbist_value_bits $value $width "-$name"]
    return [lreplace $bits $lsb [expr {$lsb + $width - 1}] {*}$vbits]
}

# A field of at most 32 bits as an integer; wider fields come back as hex with _lbist_get_hex.
proc _lbist_get {bits reg name} {
    lassign [_lbist_field $reg $name] lsb width
    set value 0
    for {set b [expr {$width - 1}]} {$b >= 0} {incr b -1} {
        set value [expr {($value << 1) | [lindex $bits [expr {$lsb + $b}]]}]
    }
    return $value
}

proc _lbist_get_hex {bits reg name} {
    lassign [_lbist_field $reg $name] lsb width
    return [_lbist_bits_hex [lrange $bits $lsb [expr {$lsb + $width - 1}]]]
}

proc _lbist_opts {cmd argv allowed} {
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

proc _lbist_small {value what lo hi} {
    set bits [_lbist_value_bits $value 32 $what]
    set number 0
    foreach bit [lreverse $bits] {
        set number [expr {($number << 1) | $bit}]
    }
    if {$number < $lo || $number > $hi} {
        error "lbist: $what $value is out of range $lo..$hi"
    }
    return $number
}

# ---------------------------------------------------------------- scans

proc _lbist_scan {reg bits} {
    global lbist
    set ir [dict get $lbist(table) $reg ir]
    set len [dict get $lbist(table) $reg len]
    irscan $lbist(tap) $ir
    set captured [drscan $lbist(tap) $len [_lbist_bits_hex $bits]]
    return [_lbist_hex_bits $captured $len]
}

# STATUS is always read with its IR scan first: the TCK cycles of the IR scan let the status
# copy catch up, where a DR-only read after TCK was stopped can return a stale copy.
proc _lbist_read_status {} {
    global lbist
    set bits [_lbist_scan STATUS [_lbist_zeros [dict get $lbist(table) STATUS len]]]
    set status [dict create]
    foreach name [dict keys [dict get $lbist(table) STATUS fields]] {
        dict set status $name [_lbist_get $bits STATUS $name]
    }
    return $status
}

proc _lbist_active {status} {
    set state [dict get $status state]
    return [expr {$state >= 1 && $state <= 7 || $state == 9}]
}

# One scan of a written register and the STATUS read that shows its result.
proc _lbist_write_once {reg bits} {
    global lbist
    _lbist_scan $reg $bits
    set result [dict get [_lbist_read_status] result]
    switch -exact -- $result {
        0 { return ok }
        1 { return busy }
        2 { error "lbist: $reg write dropped: fewer shifts than its length (DROPPED_SHORT)" }
        default { error "lbist: $reg write: result code $result" }
    }
}

# A dropped CONFIG, CHAINLEN, MASK or EXPECT write leaves LOST_WRITE set until the next CONFIG,
# so the writes since the last CONFIG are replayed from it; CONTROL and DIAG are simply retried.
proc _lbist_write {reg bits} {
    global lbist
    set sticky [expr {[lsearch -exact {CONFIG CHAINLEN MASK EXPECT} $reg] >= 0}]
    if {$reg eq "CONFIG"} {
        set lbist(journal) [list [list CONFIG $bits]]
    } elseif {$sticky} {
        lappend lbist(journal) [list $reg $bits]
    }
    set pending [list [list $reg $bits]]
    for {set attempt 0} {$attempt < 4} {incr attempt} {
        set dropped 0
        foreach entry $pending {
            if {[_lbist_write_once {*}$entry] ne "ok"} {
                set dropped 1
                break
            }
        }
        if {!$dropped} {
            return
        }
        if {$sticky} {
            if {[lindex $lbist(journal) 0 0] ne "CONFIG"} {
                error "lbist: $reg write dropped (DROPPED_BUSY); run lbist_config again"
            }
            set pending $lbist(journal)
        }
    }
    error "lbist: $reg write dropped (DROPPED_BUSY) $attempt times"
}

proc _lbist_refuse_during_run {cmd} {
    set status [_lbist_read_status]
    if {[_lbist_active $status]} {
        error "$cmd: a run is active (state [_lbist_name state_names [dict get $status state]]);\
            lbist_stop first"
    }
}

# ---------------------------------------------------------------- commands

proc lbist_config {args} {
    global lbist
    set opts [_lbist_opts lbist_config $args \
        {-patterns -seed -shift_div -poly -chain_len -ckpt_log2 -settle}]
    foreach required {patterns seed} {
        if {![dict exists $opts $required]} {
            error "lbist_config: -$required is required"
        }
    }
    set p $lbist(params)
    set defaults [dict create shift_div 1 settle 4 poly [dict get $p default_poly] \
        chain_len [dict get $p max_chain_len]]
    set opts [dict merge $defaults $opts]
    set len [dict get $lbist(table) CONFIG len]
    set bits [_lbist_zeros $len]

    # every value is checked before the first scan
    set bits [_lbist_put $bits CONFIG patterns [dict get $opts patterns]]
    set patterns [_lbist_small [dict get $opts patterns] -patterns 0 65535]
    set bits [_lbist_put $bits CONFIG seed [dict get $opts seed]]
    set bits [_lbist_put $bits CONFIG poly [dict get $opts poly]]
    set bits [_lbist_put $bits CONFIG chain_len [dict get $opts chain_len]]
    set chain_len [_lbist_small [dict get $opts chain_len] -chain_len 0 \
        [expr {(1 << [lindex [_lbist_field CONFIG chain_len] 1]) - 1}]]
    set div [_lbist_small [dict get $opts shift_div] -shift_div 1 16]
    set bits [_lbist_put $bits CONFIG shift_div [expr {$div - 1}]]
    set settle [_lbist_small [dict get $opts settle] -settle 1 4]
    set bits [_lbist_put $bits CONFIG settle [expr {$settle - 1}]]
    if {[dict exists $opts ckpt_log2]} {
        set klog [_lbist_small [dict get $opts ckpt_log2] -ckpt_log2 0 15]
    } else {
        # smallest k with N <= CKPT_DEPTH x 2^k
        set klog 0
        while {$patterns > ([dict get $p ckpt_depth] << $klog) && $klog < 15} {
            incr klog
        }
    }
    set bits [_lbist_put $bits CONFIG ckpt_log2 $klog]

    _lbist_refuse_during_run lbist_config
    # CONFIG empties the mask table and the chain lengths; the journal restarts with it
    set lbist(chain_len) $chain_len
    set lbist(masks) 0
    _lbist_write CONFIG $bits
    set lbist(patterns) $patterns
    set lbist(klog) $klog
    return [dict create patterns $patterns ckpt_log2 $klog shift_div $div settle $settle]
}

# lbist_chain_len -chain C -length LC: chain C has LC cells, fewer than the configured L, so the
# flush checks it against LC (0 restores L). Give it after lbist_config, which clears them all.
proc lbist_chain_len {args} {
    global lbist
    set opts [_lbist_opts lbist_chain_len $args {-chain -length}]
    foreach required {chain length} {
        if {![dict exists $opts $required]} {
            error "lbist_chain_len: -$required is required"
        }
    }
    if {$lbist(chain_len) eq ""} {
        error "lbist_chain_len: no lbist_config yet, so the chain length L is not known"
    }
    set chains [dict get $lbist(params) num_chains]
    set max_len [dict get $lbist(params) max_chain_len]
    set chain [_lbist_small [dict get $opts chain] -chain 0 [expr {$chains - 1}]]
    set length [_lbist_small [dict get $opts length] -length 0 $max_len]
    if {$length > $lbist(chain_len)} {
        error "lbist_chain_len: -length $length is over the configured chain length\
            $lbist(chain_len)"
    }
    set bits [_lbist_zeros [dict get $lbist(table) CHAINLEN len]]
    set bits [_lbist_put $bits CHAINLEN chain $chain]
    set bits [_lbist_put $bits CHAINLEN length $length]
    _lbist_refuse_during_run lbist_chain_len
    _lbist_write CHAINLEN $bits
    return
}

proc lbist_mask {args} {
    global lbist
    set bits [_lbist_zeros [dict get $lbist(table) MASK len]]
    if {$args eq "-clear"} {
        set bits [_lbist_put $bits MASK op 2]
        _lbist_refuse_during_run lbist_mask
        _lbist_write MASK $bits
        set lbist(masks) 0
        return
    }
    set opts [_lbist_opts lbist_mask $args {-chain -from -to}]
    foreach required {chain from to} {
        if {![dict exists $opts $required]} {
            error "lbist_mask: -$required is required"
        }
    }
    set chains [dict get $lbist(params) num_chains]
    set chain [_lbist_small [dict get $opts chain] -chain 0 [expr {$chains - 1}]]
    set first [_lbist_small [dict get $opts from] -from 0 65535]
    set last [_lbist_small [dict get $opts to] -to 0 65535]
    if {$first > $last} {
        error "lbist_mask: -from $first is after -to $last"
    }
    if {$lbist(masks) >= [dict get $lbist(params) mask_entries]} {
        error "lbist_mask: the mask table holds [dict get $lbist(params) mask_entries] windows"
    }
    set bits [_lbist_put $bits MASK op 1]
    set bits [_lbist_put $bits MASK chain $chain]
    set bits [_lbist_put $bits MASK first $first]
    set bits [_lbist_put $bits MASK last $last]
    _lbist_refuse_during_run lbist_mask
    _lbist_write MASK $bits
    incr lbist(masks)
    return
}

# lbist_expect <final> ?{ckpt0 ckpt1 ...}?: signatures from the model; "-" skips an entry.
proc lbist_expect {final {checkpoints {}}} {
    global lbist
    set len [dict get $lbist(table) EXPECT len]
    set depth [dict get $lbist(params) ckpt_depth]
    if {[llength $checkpoints] > $depth} {
        error "lbist_expect: [llength $checkpoints] checkpoints given, $depth kept"
    }
    set writes {}
    set j 0
    foreach sig $checkpoints {
        if {$sig ne "-"} {
            set bits [_lbist_put [_lbist_zeros $len] EXPECT index $j]
            lappend writes [_lbist_put $bits EXPECT signature $sig]
        }
        incr j
    }
    if {$final ne "-"} {
        set bits [_lbist_put [_lbist_zeros $len] EXPECT final 1]
        lappend writes [_lbist_put $bits EXPECT signature $final]
    }
    _lbist_refuse_during_run lbist_expect
    foreach bits $writes {
        _lbist_write EXPECT $bits
    }
    return
}

proc _lbist_control {bit} {
    global lbist
    set bits [_lbist_put [_lbist_zeros [dict get $lbist(table) CONTROL len]] CONTROL $bit 1]
    _lbist_write CONTROL $bits
}

# Leaves DONE through CLEAR first, so that a DONE seen afterwards belongs to this run.
proc lbist_run {} {
    set status [_lbist_read_status]
    if {[_lbist_active $status]} {
        error "lbist_run: a run is active; lbist_stop first"
    }
    if {[dict get $status state] != 0} {
        _lbist_control clear
        for {set polls 0} {[dict get $status state] != 0} {incr polls} {
            if {$polls == 16} {
                error "lbist_run: CLEAR not taken (state [dict get $status state])"
            }
            set status [_lbist_read_status]
        }
    }
    _lbist_control run
    for {set polls 0} {[dict get $status state] == 0} {incr polls} {
        if {$polls == 16} {
            error "lbist_run: RUN not taken, still IDLE"
        }
        set status [_lbist_read_status]
    }
    return
}

proc lbist_stop {} {
    _lbist_control stop
    return
}

# Prints one line and returns the STATUS fields as a dict with names for the codes.
proc lbist_status {} {
    global lbist
    set raw [_lbist_read_status]
    set state [_lbist_name state_names [dict get $raw state]]
    set verdict [_lbist_name verdict_names [dict get $raw verdict]]
    set cause [_lbist_name error_names [dict get $raw err_code]]
    set phase [expr {[dict get $raw err_phase] ? "post" : "pre"}]
    set access {}
    for {set b 0} {$b < 4} {incr b} {
        if {([dict get $raw access] >> $b) & 1} {
            lappend access [_lbist_name access_names $b]
        }
    }
    set checkpoint [expr {[dict get $raw fail_final] ? "FINAL" : [dict get $raw fail_ckpt]}]
    set done [expr {$state eq "DONE" || ($state eq "IDLE" && $verdict ne "NONE")}]
    set report [dict create state $state done $done verdict $verdict error $cause \
        chain [dict get $raw err_chain] phase $phase checkpoint $checkpoint \
        win_first [dict get $raw win_first] win_last [dict get $raw win_last] \
        access $access progress [dict get $raw progress] \
        result [_lbist_name result_names [dict get $raw result]]]

    if {!$done} {
        set line "$state progress [dict get $raw progress]"
    } elseif {$verdict eq "FAIL"} {
        set line "FAIL patterns [dict get $raw win_first]..[dict get $raw win_last]\
            checkpoint $checkpoint"
    } elseif {$verdict eq "ERROR"} {
        set line "ERROR $cause"
        if {[dict get $raw err_code] >= 7 && [dict get $raw err_code] <= 12} {
            append line " chain [dict get $raw err_chain] phase $phase"
        } elseif {$cause eq "ACCESS"} {
            append line " flags [join $access ,]"
        }
    } else {
        set line $verdict
    }
    _lbist_say "lbist_status: $line"
    return $report
}

# Reads one DIAG item; the data comes through the status copy, so it is re-read until the
# echoed index matches.
proc _lbist_diag_item {index} {
    global lbist
    set bits [_lbist_put [_lbist_zeros [dict get $lbist(table) DIAG len]] DIAG index $index]
    for {set tries 0} {$tries < 16} {incr tries} {
        set captured [_lbist_scan DIAG $bits]
        if {$tries > 0 && [_lbist_get $captured DIAG echo] == $index} {
            set data [lrange $captured [lindex [_lbist_field DIAG data] 0] end]
            return $data
        }
    }
    error "lbist_diag: item $index never echoed"
}

proc lbist_diag {} {
    global lbist
    set p $lbist(params)
    set report [dict create chains {} checkpoints {} final {}]
    for {set c 0} {$c < [dict get $p num_chains]} {incr c} {
        set data [_lbist_diag_item $c]
        set length [_lbist_get $data DITEM length]
        set code [_lbist_get $data DITEM code]
        set name [expr {$code == 0 ? "OK" : [_lbist_name error_names $code]}]
        _lbist_say "lbist_diag: chain $c length $length $name"
        dict set report chains $c [list $length $name]
    }
    for {set j 0} {$j < [dict get $p ckpt_depth]} {incr j} {
        set data [_lbist_diag_item [expr {64 + $j}]]
        if {[_lbist_get $data DITEM valid]} {
            set sig [_lbist_get_hex $data DITEM signature]
            _lbist_say "lbist_diag: checkpoint $j $sig"
            dict set report checkpoints $j $sig
        }
    }
    set data [_lbist_diag_item 128]
    if {[_lbist_get $data DITEM valid]} {
        set sig [_lbist_get_hex $data DITEM signature]
        _lbist_say "lbist_diag: final $sig"
        dict set report final $sig
    } else {
        _lbist_say "lbist_diag: final none"
    }
    return $report
}
