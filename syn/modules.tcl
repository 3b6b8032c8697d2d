# Kept module tree
# A kept module is named by the Yosys module of its instance (apl_x$apl_top.u_a.u_b) and, in the
# netlists, by the same text with every other character turned into an underscore.
proc module_name {module} {
  return [regsub -all {[^A-Za-z0-9_]+} [regsub {\$apl_top\.} $module _] _]
}

proc module_path {module} {
  set position [string first "\$apl_top." $module]
  if {$position < 0} {
    return ""
  }
  return [string range $module [expr {$position + 9}] end]
}

# Read the list that read.tcl writes and give each module its direct kept children
proc read_modules {path} {
  set file [open $path]
  set entries {}
  foreach line [split [string trim [read $file]] \n] {
    lappend entries [lindex $line 0]
  }
  close $file

  # Map each module to the kept module closest above it
  set tree {}
  foreach module $entries {
    dict set tree [module_name $module] [dict create module $module children {}]
  }
  foreach module $entries {
    set path [module_path $module]
    if {$path eq ""} {
      continue
    }
    set parent apl_top
    set depth -1
    foreach other $entries {
      set other_path [module_path $other]
      if {$other eq $module || ($other_path ne "" && [string first "$other_path." $path] != 0)} {
        continue
      }
      set other_depth [string length $other_path]
      if {$other_depth > $depth} {
        set parent [module_name $other]
        set depth $other_depth
      }
    }
    set children [dict get $tree $parent children]
    dict set tree $parent children [linsert $children end [module_name $module]]
  }
  return $tree
}

# Print the make prerequisites of one build
if {[info exists argv0] && [file tail $argv0] eq "modules.tcl"} {
  lassign $argv list_file directory
  if {[catch {read_modules $list_file} tree]} {
    puts stderr "modules: $tree"
    exit 1
  }
  puts "MODULES := [dict keys $tree]"
  dict for {name fields} $tree {
    set children [dict get $fields children]
    if {[llength $children]} {
      puts "$directory/$name.done: [join [lmap child $children {string cat $directory/$child.done}]]"
    }
  }
}
