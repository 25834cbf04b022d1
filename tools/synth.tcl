# Synthesis at the slow corner

proc env_or {name default} {
    if {[info exists ::env($name)] && $::env($name) ne ""} {
        return $::env($name)
    }
    return $default
}

set top     $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT)
file mkdir $out_dir
file mkdir $out_dir/stages

# Read the cell libraries first, because the first one sets the units
foreach lib $::env(SYNTH_LIBS) {
    puts "synth: library [file tail $lib]"
    read_liberty $lib
}
foreach pattern [env_or SYNTH_DONT_USE ""] {
    set_dont_use -quiet $pattern
}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# Expand file lists and read the design
set sources {}
foreach word $::env(SYNTH_SOURCES) {
    if {[file extension $word] ne ".f"} {
        lappend sources $word
        continue
    }
    set handle [open $word]
    foreach line [split [read $handle] "\n"] {
        set line [string trim $line]
        if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
            lappend sources $line
        }
    }
    close $handle
}
puts "synth: reading [llength $sources] files for $top"
read_rtl -top $top -empty_blackboxes {*}$sources
set_reset_inputs $::env(SYNTH_RESET)

# Keep every register in the polarity of its source, for the equivalence check
set_design_rules -same_polarity
set_thread_count [env_or SYNTH_THREADS 4]

link_design $top
read_sdc $::env(SYNTH_SDC)

puts "synth: building $top"
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Write the reports
report_results               > $out_dir/results.rpt
report_cell_usage            > $out_dir/cells.rpt
report_estimate -path_count 10 > $out_dir/estimate.rpt
report_checks -path_count 10 > $out_dir/paths.rpt
report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
report_check_types -violators > $out_dir/checks.rpt
report_results

# Fail on a negative setup slack, naming the worst paths
set worst [worst_slack -max]
if {$worst eq "" || $worst eq "none"} {
    puts "synth: fail: no timed path"
    exit 1
}
if {$worst < 0} {
    puts "synth: fail: worst setup slack $worst ps, failing endpoints:"
    report_checks -path_count 20 -slack_max 0 -format end
    exit 1
}
puts "synth: pass: worst setup slack $worst ps"
