# SETTINGS
set out_dir $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)
set_thread_count $::env(SYNTH_THREADS)
set_memory_limit $::env(SYNTH_MEM_MAX_BITS)

# LIBRARIES
read_liberty -dont_use $::env(SYNTH_DONT_USE) [concat $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)]

# SOURCES
# Lists as in synth.tcl; -G lines set parameters of the unit, for a reduced size
set sources {}
foreach list_file $::env(SYNTH_LISTS) {
  set channel [open $list_file]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*} $line {}]]
    if {[regexp {^-G(\w+)=(\S+)$} $line -> name value]} {
      read_rtl -parameter $name=$value
    } elseif {$line ne ""} {
      lappend sources $line
    }
  }
  close $channel
}

# Submodules named in SYNTH_BOXES stay instances, for a unit laid out apart from its submodules
foreach box [expr {[info exists ::env(SYNTH_BOXES)] ? $::env(SYNTH_BOXES) : {}}] {
  read_rtl -blackbox $box
}
read_rtl -top $top {*}$sources

# The reference for the equivalence check is the unit as read, before any optimisation
write_reference -findings $out_dir/reference.findings $out_dir/reference.v

# A register must keep its own polarity, or the check cannot pair it with the RTL
set_design_rules -same_polarity
link_design $top
read_sdc $::env(SYNTH_SDC)

# BUILD
synthesize -effort $::env(SYNTH_EFFORT) -stages $out_dir/stages
write_netlist -flat $out_dir/$top.v

# The register record carries the activity of the RTL onto the routed netlist for power
write_register_record -flat $out_dir/registers.txt

# REPORTS
report_results > $out_dir/results.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.txt
