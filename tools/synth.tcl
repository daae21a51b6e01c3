# Synthesis and timing of one top, run by the synth rule of tools.mk, which sets
# the SYNTH_ variables below. The cell libraries come ahead of the macros'.

foreach name {SYNTH_TOP SYNTH_SOURCES SYNTH_LIBS SYNTH_SDC SYNTH_OUT SYNTH_THREADS} {
  if {![info exists env($name)] || [string trim $env($name)] eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 3
  }
}
set top $env(SYNTH_TOP)
set out $env(SYNTH_OUT)

# Libraries
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
if {[info exists env(SYNTH_DONT_USE)] && [string trim $env(SYNTH_DONT_USE)] ne ""} {
  set_dont_use $env(SYNTH_DONT_USE)
}

# Design
#
# The RAM wrappers instantiate the macros by their cell names, and the macro
# models are not among the sources, so each macro is taken from its Liberty file.
set_thread_count $env(SYNTH_THREADS)
# Registers keep the polarity of the RTL, which the equivalence check needs
set_design_rules -no_loops -same_polarity
# The mean reciprocal fans out to 32 lanes, about 768 loads a bit; copies of
# high-fanout registers keep that path inside the cycle
set_register_copies -max_fanout 64
# Two arrays stay in flops on purpose. nh_mshr keeps its waiter links
# (512 x 9 bits) there, because both cache banks may append to lists in one
# cycle, which no one-write macro allows. nh_agen_meta keeps the control half
# of its row metadata (128 x 38 bits, with the row-bag flag of the training
# path) there, so that a row whose RAM word is lost still walks its own ROB
# slots. SYNTH_MEMORY_LIMIT can change the limit for one run.
set memory_limit 4864
if {[info exists env(SYNTH_MEMORY_LIMIT)] && [string trim $env(SYNTH_MEMORY_LIMIT)] ne ""} {
  set memory_limit $env(SYNTH_MEMORY_LIMIT)
}
set_memory_limit $memory_limit

# Top parameters (NAME=VALUE, blank-separated), for a unit laid out at a
# reduced size
set params {}
if {[info exists env(SYNTH_PARAMS)]} {
  foreach param $env(SYNTH_PARAMS) {
    lappend params -parameter $param
  }
}
read_rtl -top $top {*}$params $env(SYNTH_SOURCES)
read_sdc $env(SYNTH_SDC)

# Build
#
# SYNTH_HINTS=1 keeps the inner stages and the hints that eqcheck needs to
# prove the netlist of this same run.
set hints [expr { [info exists env(SYNTH_HINTS)] && $env(SYNTH_HINTS) eq "1" }]
if { $hints } {
  synthesize -stages $out/stages
  write_hints $out/hints
} else {
  synthesize
}

# Reports
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_checks -path_count 3 > $out/paths.txt
report_estimate -path_count 4 > $out/estimate.txt
report_check_types > $out/design_rules.txt
report_memories > $out/memories.txt
report_self_check > $out/self_check.txt

# Netlist (kept in the build folder only)
write_netlist $out/$top.v
