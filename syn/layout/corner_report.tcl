# PER-CORNER REPORTS
# The flow's own timing figures are the worst over all corners, so each corner is reported
# here on its own, with every failing endpoint listed for the total negative slack.
set reports $::env(REPORTS_DIR)

report_units > $reports/6_units.rpt

foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
        report_checks -path_delay $delay -corner $corner -slack_max 0 \
            -group_path_count 1000000 -endpoint_path_count 1 -format end -no_line_splits \
            > $reports/6_${corner}_${check}_failing.rpt
        report_checks -path_delay $delay -corner $corner -group_path_count 10 \
            -endpoint_path_count 1 -format json > $reports/6_${corner}_${check}_worst.json
        report_checks -path_delay $delay -corner $corner -group_path_count 3 \
            -format full_clock_expanded > $reports/6_${corner}_${check}_paths.rpt
    }
}

# CLOCK INSERTION DELAY
# The port delays count from the clock edge at the clock port, and the registers behind the
# ports see the propagated clock, so each corner's tree latency is kept for the interface.
foreach corner $::env(CORNERS) {
    report_clock_latency -corner $corner -digits 1 > $reports/6_${corner}_clock_latency.rpt
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is counted as unrouted.
set unrouted {}
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ne "SIGNAL"} {
        continue
    }
    incr signal_nets
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] >= 2 && [$net getWire] eq "NULL"} {
        lappend unrouted [$net getName]
    }
}
set file [open $reports/6_unrouted.rpt w]
puts $file "signal nets $signal_nets"
puts $file "unrouted nets [llength $unrouted]"
foreach name $unrouted {
    puts $file "unrouted $name"
}
close $file

# PORT CONSTRAINTS
write_sdc $reports/6_constraints.sdc
