# Slow-corner setup slack of each unit of the synthesized netlist

source [file dirname [info script]]/sta_load.tcl

set paths_per_unit 5
set groups_per_unit 12
set clock_period 2003.0

# Name the units after the hierarchical instances of the top and of the
# shared core, whose own instances hold the units of both builds
set wrappers {core core/frame}
set units {}
foreach parent [concat [list {}] $wrappers] {
  if {$parent eq ""} {
    set cells [get_cells *]
  } else {
    set cells [get_cells $parent/*]
  }
  foreach cell $cells {
    set name [get_full_name $cell]
    if {[get_property $cell is_hierarchical] && [lsearch -exact $wrappers $name] < 0} {
      lappend units $name
    }
  }
}
set units [lsort $units]
puts "units: [llength $units] instances of $design: [join $units {, }]"

# Walk down through the core wrappers until the path names a unit. Logic of
# the tops and of the wrappers themselves counts as top.
proc unit_of {name units wrappers} {
  set prefix ""
  foreach part [lrange [split $name /] 0 end-1] {
    set part [lindex [split $part .] 0]
    if {$prefix eq ""} {
      set prefix $part
    } else {
      set prefix $prefix/$part
    }
    if {[lsearch -exact $units $prefix] >= 0} {
      return $prefix
    }
    if {[lsearch -exact $wrappers $prefix] < 0} {
      break
    }
  }
  return top
}

# Collect the setup slack of every endpoint by unit and by register
puts "units: reading endpoint slacks"
foreach unit [concat $units top] {
  set count($unit) 0
  set failing($unit) 0
  set tns($unit) 0.0
  set worst($unit) inf
}
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if {![string is double -strict $slack] || $slack > 1e20} {
    continue
  }
  set name [get_full_name $pin]
  set unit [unit_of $name $units $wrappers]
  incr count($unit)
  if {$worst($unit) eq "inf" || $slack < $worst($unit)} {
    set worst($unit) $slack
  }
  if {$slack < 0} {
    incr failing($unit)
    set tns($unit) [expr {$tns($unit) + $slack}]

    # Group the bits of one register or port
    regsub -all {\[[0-9]+\]} $name {[*]} group
    regsub -all {_[0-9]+_} $group {_*_} group
    if {![info exists group_slack($unit,$group)] || $slack < $group_slack($unit,$group)} {
      set group_slack($unit,$group) $slack
      set group_pin($unit,$group) $pin
    }
    if {[info exists group_count($unit,$group)]} {
      incr group_count($unit,$group)
    } else {
      set group_count($unit,$group) 1
    }
  }
}

# Summary table
puts ""
puts [format "%-16s %10s %10s %12s %14s" unit endpoints failing "worst (ps)" "total neg (ps)"]
set all_pass 1
foreach unit [concat $units top] {
  if {$count($unit) == 0} {
    puts [format "%-16s %10d %10s %12s %14s" $unit 0 - - -]
    continue
  }
  puts [format "%-16s %10d %10d %12.1f %14.1f" $unit $count($unit) $failing($unit) \
    $worst($unit) $tns($unit)]
  if {$worst($unit) < 0} {
    set all_pass 0
  }
}

# Failing registers of each unit, worst first
foreach unit [concat $units top] {
  if {$failing($unit) == 0} {
    continue
  }
  set rows {}
  foreach key [array names group_slack "$unit,*"] {
    lappend rows [list $group_slack($key) [string range $key [string length $unit,] end] \
      $group_count($key) $group_pin($key)]
  }
  set rows [lsort -real -index 0 $rows]
  puts ""
  puts "units: $unit, [llength $rows] failing registers or ports, worst first"
  foreach row [lrange $rows 0 [expr {$groups_per_unit - 1}]] {
    puts [format "  %10.1f ps %6d bits  %s" [lindex $row 0] [lindex $row 2] [lindex $row 1]]
  }
  set unit_rows($unit) $rows
}

# Worst paths of each failing unit, one per register
foreach unit [concat $units top] {
  if {![info exists unit_rows($unit)]} {
    continue
  }
  foreach row [lrange $unit_rows($unit) 0 [expr {$paths_per_unit - 1}]] {
    puts ""
    puts "units: $unit path to [lindex $row 1]"
    report_checks -to [lindex $row 3] -path_delay max -format full -fields {fanout} -digits 1
  }
}

puts ""
foreach unit [concat $units top] {
  if {$count($unit) > 0} {
    puts [format "unit: %-16s worst setup slack %9.1f ps, %d of %d endpoints failing" $unit \
      $worst($unit) $failing($unit) $count($unit)]
  }
}
if {$all_pass} {
  puts "units: PASS"
} else {
  puts "units: FAIL"
}
