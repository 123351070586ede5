# Modules kept through mapping

# Keep every unit and tracker entry as a module of its own. ABC then maps each
# one alone instead of the whole netlist at once, and the cells of a unit keep
# its instance name for the per-unit figures.
foreach unit {zci_ace_port zci_lite_port zci_arb zci_trk zci_trk_entry zci_trk_cam zci_sf
              zci_lbuf zci_mem_if zci_snp zci_bar_dvm zci_resp zci_regs} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}

# Keep the modules named in ZCI_KEEP too, for the breakdown of one unit
if {[info exists ::env(ZCI_KEEP)]} {
  foreach module $::env(ZCI_KEEP) {
    setattr -mod -set keep_hierarchy 1 "${module}\$*"
  }
}

# Map the copies of a unit with the same logic once. The front end elaborates
# every instance into a module of its own, named by its instance path, and
# keeps no parameter values, so a copy is pointed at another only when their
# texts match with private names numbered alike and every submodule in the
# same class. A parameter that changes the logic (SLICE of zci_sf) therefore
# keeps a module of its own for each value.
proc logic_class {module} {
  global logic_of classes
  if {[dict exists $logic_of $module]} {
    return [dict get $logic_of $module]
  }
  set lines {}
  foreach line [split [tee -q -s result.string dump $module] "\n"] {
    if {[regexp {^(autoidx|module) |^\s*attribute \\src } $line]} {
      continue
    }
    if {[regexp {^(  cell \\)([^$ ]+)\$(\S+)( .*)$} $line -> head base path tail]} {
      set line "$head$base#[logic_class "$base\$$path"]$tail"
    }
    lappend lines $line
  }
  regexp {^[^$]+} $module base
  set key [list $base [join $lines "\n"]]
  if {![dict exists $classes $key]} {
    dict set classes $key [dict size $classes]
  }
  set class [dict get $classes $key]
  dict set logic_of $module $class
  return $class
}

# Sort the copies by logic on a renamed copy of the design
set units {zci_trk_entry zci_sf zci_lbuf zci_mem_if}
set ::logic_of {}
set ::classes {}
set groups {}
design -push-copy
yosys rename -enumerate
foreach unit $units {
  set copies [lsort [split [string trim \
    [tee -q -s result.string select -list-mod "${unit}\$*"]] "\n"]]
  foreach copy $copies {
    dict lappend groups [list $unit [logic_class $copy]] $copy
  }
}
design -pop

# Point every copy at the first of its class
dict for {key copies} $groups {
  set count [llength $copies]
  puts "keep: [lindex $copies 0] stands for $count [expr {$count == 1 ? "instance" : "instances"}]\
    of [lindex $key 0]"
  foreach copy [lrange $copies 1 end] {
    chtype -map $copy [lindex $copies 0]
  }
}
