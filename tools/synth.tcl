# Block synthesis script

# Top, file list, constraints, output folder, then Liberty files with the macros last
lassign $argv top file_list sdc_file out_dir
set lib_files [lrange $argv 4 end]
file mkdir $out_dir/eq

# Expand a file list, leaving out the macro models
proc list_sources {path includes_var sources_var} {
  upvar $includes_var includes
  upvar $sources_var sources
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set word [string trim $line]
    if {$word eq "" || [string match "//*" $word] || [string match "#*" $word]} {
      continue
    }
    if {[string match "+incdir+*" $word]} {
      lappend includes [string trimright [string range $word 8 end] "+"]
    } elseif {[string match "-f *" $word]} {
      list_sources [string trim [string range $word 3 end]] includes sources
    } elseif {[string match "rtl/macros/*" $word]} {
      continue
    } elseif {[lsearch -exact $sources $word] < 0} {
      lappend sources $word
    }
  }
  close $handle
}

set includes {}
set sources {}
list_sources $file_list includes sources
puts "synth: $top, [llength $sources] sources, [llength $lib_files] libraries"

# Read cells and design
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
}
foreach lib $lib_files {
  read_liberty $lib
}
# Keep each module's build, so that a run killed for memory, or one after an edit of one unit,
# takes the unchanged modules from the cache
if {[info exists ::env(SYNTH_CACHE)] && $::env(SYNTH_CACHE) ne ""} {
  file mkdir $::env(SYNTH_CACHE)
  set_build_cache $::env(SYNTH_CACHE)
}
set read_words [list -top $top]
foreach dir [lsort -unique $includes] {
  lappend read_words -include $dir
}
read_rtl {*}$read_words {*}$sources

# Build repeated units once, to bound the run time and memory of the whole block
if {[info exists ::env(SYNTH_BUILD_ONCE)] && $::env(SYNTH_BUILD_ONCE) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_BUILD_ONCE)
}

# Keep the polarity of every register so the equivalence check can pair them
set_design_rules -same_polarity
read_sdc $sdc_file

# Effort and goal of the build, when given (SYNTH_EFFORT high, SYNTH_GOAL speed)
set build_words [list -stages $out_dir/stages]
if {[info exists ::env(SYNTH_EFFORT)] && $::env(SYNTH_EFFORT) ne ""} {
  lappend build_words -effort $::env(SYNTH_EFFORT)
}
if {[info exists ::env(SYNTH_GOAL)] && $::env(SYNTH_GOAL) ne ""} {
  lappend build_words -goal $::env(SYNTH_GOAL)
}

puts "synth: building $top"
synthesize {*}$build_words

# Reports
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -group_path_count 20 -format end > $out_dir/endpoints.txt
report_checks -group_path_count 5 > $out_dir/paths.txt
report_check_types > $out_dir/design_rules.txt
write_register_record -flat $out_dir/registers.tsv
write_netlist -flat $out_dir/$top.v

# Reference for the equivalence check, one folder below its job
write_reference -findings $out_dir/eq/ref.findings $out_dir/eq/ref.v

set setup_slack [worst_slack -max]
puts "synth: $top worst setup slack [format %.1f $setup_slack] ps with ideal clocks"
