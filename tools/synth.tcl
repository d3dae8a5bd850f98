# Receiver synthesis with gatesyn

set by_instance [expr {[lindex $argv 0] eq "-by_instance"}]
if {$by_instance} {
  set argv [lrange $argv 1 end]
}
if {[llength $argv] != 6} {
  puts "synth: expected \[-by_instance\] THREADS LIBERTY_FILES TOP FILE_LIST SDC OUT_DIR"
  exit 1
}
lassign $argv threads liberty_files top file_list sdc_file out_dir

# Expand a file list, nested lists included
proc expand_file_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend files {*}[expand_file_list $nested]
    } elseif {[string index $line 0] eq "-" || [string index $line 0] eq "+"} {
      puts "synth: $path holds an option that this script does not take: $line"
      exit 1
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# Read the libraries and bar the cells that the layout flow bars, but for the clock gates that
# the clock gate wrapper places. No clock gating of gatesyn's own is asked for.
# The first file sets the time unit, so the caller gives the standard cells ahead of the macros.
puts "synth: reading [llength $liberty_files] Liberty files"
read_liberty {*}$liberty_files
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# Keep every module as a group of cells when counting by instance. Logic is still optimized
# across the borders, so the netlist and its figures are those of a flat run.
if {$by_instance} {
  set_keep_hierarchy -all -across
}

# Name the sources, with the RAM wrappers mapped to macros and the clock gate wrapper to the
# library's clock gate
set sources [expand_file_list $file_list]
puts "synth: $top from [llength $sources] source files"
read_rtl -top $top -define KD_RAM_MACROS -define KD_GATE_CELLS {*}$sources
set_reset_inputs rst_n

# Keep every register in its written polarity, so an equivalence check can pair them
set_design_rules -same_polarity
set_thread_count $threads

puts "synth: reading the constraints"
read_sdc $sdc_file

# Keep the inner stages, which guide an equivalence check of this netlist
puts "synth: synthesizing $top"
file mkdir $out_dir
synthesize -stages $out_dir/stages

# Write the netlist and the reports, flat also where the modules were kept
if {$by_instance} {
  write_netlist -flat $out_dir/$top.v
  report_cell_usage -flat > $out_dir/cells.rpt
} else {
  write_netlist $out_dir/$top.v
  report_cell_usage > $out_dir/cells.rpt
}
report_results > $out_dir/results.rpt
report_checks -path_count 20 > $out_dir/timing.rpt

# Time port paths and internal paths apart, since the register port's paths hide the rest
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set sequential [concat [all_registers -cells] [get_cells -quiet -filter "is_memory==true"]]
report_checks -from $inputs -path_count 5 > $out_dir/timing_inputs.rpt
report_checks -to $outputs -path_count 5 > $out_dir/timing_outputs.rpt
report_checks -from $sequential -to $sequential -path_count 5 > $out_dir/timing_internal.rpt
write_register_record $out_dir/registers.tsv
report_memories > $out_dir/memories.rpt
report_estimate > $out_dir/estimate.rpt

# Count the cells that each kept instance holds itself, by the path in the cell name
if {$by_instance} {
  set counts [dict create]
  foreach cell [get_cells *] {
    set path [join [lrange [split [get_full_name $cell] /] 0 end-1] /]
    dict incr counts $path
  }
  set handle [open $out_dir/instance_cells.tsv w]
  puts $handle "# instance\tcells"
  foreach path [lsort [dict keys $counts]] {
    puts $handle "[expr {$path eq {} ? {-} : $path}]\t[dict get $counts $path]"
  }
  close $handle
}
puts "synth: netlist and reports in $out_dir"
