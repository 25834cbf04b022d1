# Routed block sign-off figures

set report_file $::env(REPORTS_DIR)/signoff.rpt
set failures {}
set lines {}

# Time each corner from the extracted parasitics
foreach corner $::env(CORNERS) {
    foreach {check limit} {-max setup -min hold} {
        set worst [worst_slack $check -corner $corner]
        set total [total_negative_slack $check -corner $corner]
        lappend lines [format "%-5s %-2s worst_slack %9.2f tns %10.2f" $limit $corner $worst $total]
        if {$worst < 0} {
            lappend failures "$limit slack at $corner is [format %.2f $worst]"
        }
    }
}

# Count signal nets that carry no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    incr signal_nets
    if {[$net getWire] eq "NULL"} {
        incr unrouted
    }
}
lappend lines "nets $signal_nets unrouted $unrouted"
if {$unrouted > 0} {
    lappend failures "$unrouted nets unrouted"
}

# Count the router's remaining violations
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
    lappend failures "no router DRC report"
    set violations unknown
} else {
    set handle [open $drc_file]
    set text [read $handle]
    close $handle
    set violations [regexp -all -line {^\s*violation type:} $text]
    if {$violations == 0 && [string trim $text] ne ""} {
        lappend failures "router DRC report not understood"
    } elseif {$violations > 0} {
        lappend failures "$violations router DRC violations"
    }
}
lappend lines "drc_violations $violations"

# Write the figures and the verdict
if {[llength $failures] == 0} {
    lappend lines "signoff: pass"
} else {
    foreach failure $failures {
        lappend lines "signoff: fail: $failure"
    }
}
set handle [open $report_file w]
puts $handle [join $lines "\n"]
close $handle
puts [join $lines "\n"]
