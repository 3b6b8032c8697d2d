# Elaborated design checkpoint
set build $::env(APL_BUILD)
set out $::env(APL_SYNTH_DIR)

# Load cells and fakeram macros as black boxes
foreach lib [concat $::env(APL_CELL_LIBS) $::env(APL_MACRO_LIBS)] {
  yosys read_liberty -lib $lib
}

# Elaborate with one module per instance
yosys read_slang -F rtl/apl_$build.f --top apl_top --keep-hierarchy
yosys hierarchy -check -top apl_top
yosys write_rtlil $out/$build.il

# List the modules that make synth keeps, the deepest first
# read_slang gives every instance a module of its own, named after the instance. The modules down
# to the second level below apl_top are kept, and so is every unit of syn/units.txt.
source syn/units.tcl
set kept {}
foreach selection {{A:top %M %M} {A:top %M} A:top *} {
  yosys tee -q -o $out/$build.depth select -list-mod {*}$selection =A:blackbox %d
  set list [open $out/$build.depth]
  lappend kept [split [string trim [read $list]] \n]
  close $list
}
file delete $out/$build.depth
set all [lindex $kept 3]
set kept [lrange $kept 0 2]
dict for {unit fields} [read_units syn/units.txt] {
  set module [unit_module $fields]
  if {$module in $all && $module ni [concat {*}$kept]} {
    lset kept 0 [linsert [lindex $kept 0] 0 $module]
  }
}
set file [open $out/$build.modules w]
foreach modules $kept {
  foreach module $modules {
    puts $file [list $module]
  }
}
close $file
