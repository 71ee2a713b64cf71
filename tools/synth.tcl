set out_dir [lindex $argv 0]
file mkdir $out_dir

proc read_file_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set dir [file dirname [file normalize $path]]
  set channel [open $path r]
  set words [split [read $channel]]
  close $channel
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq ""} {
      continue
    } elseif {[string match //* $word] || [string match #* $word]} {
      continue
    } elseif {$word eq "-F" || $word eq "-f"} {
      incr i
      read_file_list [file join $dir [lindex $words $i]] sources includes
    } elseif {[string match +incdir+* $word]} {
      foreach folder [split [string range $word 8 end] +] {
        if {$folder ne ""} {
          lappend includes [file join $dir $folder]
        }
      }
    } else {
      lappend sources [file join $dir $word]
    }
  }
}

# libraries, standard cells first for the time unit
set_thread_count $env(SYN_THREADS)
read_liberty $env(SYN_CELL_LIBS)
read_liberty $env(SYN_MACRO_LIBS)
set_dont_use $env(SYN_DONT_USE)
read_lef -tech $env(SYN_TECH_LEF)
read_lef -library [concat $env(SYN_CELL_LEF) $env(SYN_MACRO_LEFS)]

# build every buffer tree here, so that the path reports hold them, and
# lengthen register paths by 5% so that the adders are not built to the
# estimate's last picosecond
set_layout_estimate -figures {hand_over 0 pin_trees 16 derate 0.05}

# design
set sources {}
set includes {}
foreach list $env(SYN_FILE_LISTS) {
  read_file_list $list sources includes
}
set options [list -top $env(SYN_TOP) -empty_blackboxes]
foreach folder [lsort -unique $includes] {
  lappend options -include $folder
}
foreach parameter $env(SYN_PARAMETERS) {
  lappend options -parameter $parameter
}
read_rtl {*}$options [concat $env(SYN_STUBS) $sources]

# units keep their borders so that area and flops are reported per unit
if {$env(SYN_UNITS) ne ""} {
  set_keep_hierarchy $env(SYN_UNITS)
}

# a netlist for the equivalence check stores every register as written and
# leaves the stage files that guide the checker's search
set stage_options {}
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) ne ""} {
  set_design_rules -same_polarity
  set stage_options [list -stages $env(SYN_STAGES)]
}

read_sdc $env(SYN_SDC)
synthesize -effort $env(SYN_EFFORT) {*}$stage_options

set channel [open $out_dir/clock.rpt w]
foreach clock [all_clocks] {
  puts $channel "clock [get_name $clock] period [get_property $clock period]"
}
close $channel

report_results > $out_dir/results.rpt
report_wns > $out_dir/wns.rpt
report_tns > $out_dir/tns.rpt
report_checks -path_count 10 -format end > $out_dir/worst_ends.rpt
report_checks -path_count 10 > $out_dir/worst_paths.rpt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/violations.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
write_netlist $out_dir/$env(SYN_TOP).v
