# Synthesis of a top level (stn_top unless STN_TOP names another) for ASAP7 at the slow corner.
# Environment: STN_LIBS (Liberty files, macros last), STN_OUT (output folder), STN_ROOT (repository),
# STN_THREADS (threads), and optionally STN_PARAMS (top-level overrides, NAME=VALUE words) and
# STN_TOP (top module, with its file list rtl/TOP.f and constraints syn/TOP.sdc).
set root $::env(STN_ROOT)
set out  $::env(STN_OUT)
set top  stn_top
if {[info exists ::env(STN_TOP)] && $::env(STN_TOP) ne ""} {
    set top $::env(STN_TOP)
}
file mkdir $out

# Units kept whole, for a proof unit by unit (STN_KEEP, module names)
if {[info exists ::env(STN_KEEP)] && $::env(STN_KEEP) ne ""} {
    set_keep_hierarchy -in_place {*}$::env(STN_KEEP)
}

foreach lib $::env(STN_LIBS) {
    read_liberty $lib
}
set sources {}
set list_file [open $root/rtl/$top.f]
foreach line [split [read $list_file] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "+*" $line]} {
        continue
    }
    lappend sources $root/$line
}
close $list_file
set overrides {}
if {[info exists ::env(STN_PARAMS)]} {
    foreach word $::env(STN_PARAMS) {
        if {![regexp {^[A-Z_]+=[0-9]+$} $word]} {
            error "STN_PARAMS: $word is not NAME=VALUE"
        }
        lappend overrides -parameter $word
    }
}
read_rtl -top $top -include $root/rtl/include {*}$overrides {*}$sources
read_sdc $root/syn/$top.sdc
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $::env(STN_THREADS)
# The stages guide the equivalence checker and leave the netlist as it is
synthesize -stages $out/stages
report_results > $out/results.rpt
report_checks -path_count 400 -format end > $out/paths_end.rpt
report_checks -path_count 5 > $out/paths_full.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt
write_netlist $out/$top.v
