# Synthesis of one module of Kennet-FMI at the slow corner of ASAP7
#
# usage: gatesyn synth.tcl TOP OUTPUT_FOLDER REPOSITORY_ROOT [NAME=VALUE ...]
# The extra words are parameters of the top. Arrays over 4,096 bits become
# fakeram and fakeregfile macros (KN_MACROS).
set top [lindex $argv 0]
set output [lindex $argv 1]
set root [lindex $argv 2]
set parameters [lrange $argv 3 end]
set library_folder $env(FLOW_HOME)/platforms/asap7/lib/NLDM

# File lists: -F and -f nest, +incdir+ and +define+ are kept, // starts a comment
set sources {}
set includes {}
set defines {KN_MACROS=1}
proc read_list {path relative} {
  global sources includes defines
  set folder [file dirname [file normalize $path]]
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      if {[regexp {^\+incdir\+(.*)$} $word -> dir]} {
        foreach d [split [string trimright $dir +] +] {
          lappend includes [expr {$relative ? [file join $folder $d] : $d}]
        }
      } elseif {[regexp {^\+define\+(.*)$} $word -> name]} {
        lappend defines [string trimright $name +]
      } elseif {$word eq "-F" || $word eq "-f"} {
        set next $word
        continue
      } elseif {[info exists next]} {
        set nested [expr {$relative ? [file join $folder $word] : $word}]
        read_list $nested [expr {$next eq "-F"}]
        unset next
      } else {
        lappend sources [expr {$relative ? [file join $folder $word] : $word}]
      }
    }
  }
  close $handle
}
set file_list [expr {[info exists env(SYNTH_FILELIST)] ? $env(SYNTH_FILELIST) : "$root/rtl/kn_top.f"}]
read_list $file_list 1
lappend includes $root/rtl

# Slow corner cells, then the macros, since the first file sets the time unit
foreach pattern {
  asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib asap7sc7p5t_INVBUF_RVT_SS_nldm_*.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_*.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_*.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_*.lib.gz
} {
  read_liberty [lsort [glob $library_folder/$pattern]]
}
read_liberty [lsort [glob $library_folder/fakeram7_*.lib $library_folder/fakeregfile_*.lib]]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# A register never holds its complement, so the equivalence check can pair
# registers
set_design_rules -same_polarity

# For layout, macros that nothing reads stay too, because the equivalence
# check pairs every macro of the reference with one of the netlist
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  set_design_rules -same_polarity -keep_macros
}

set options [list -top $top]
foreach include $includes { lappend options -include $include }
foreach define $defines { lappend options -define $define }
foreach parameter $parameters { lappend options -parameter $parameter }

# SYNTH_KEEP names modules that keep their borders, for a count of cells by unit
if {[info exists env(SYNTH_KEEP)] && $env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP)
}
read_rtl {*}$options {*}$sources

set_reset_inputs rst_n
read_sdc $root/syn/kn.sdc
set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 2}]

# SYNTH_STAGES keeps the inner stages as hints for the equivalence check
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}

file mkdir $output
write_netlist $output/netlist.v
puts "KN-REPORT results"
report_results
puts "KN-REPORT estimate"
report_estimate -path_count 2
puts "KN-REPORT area"
report_design_area
puts "KN-REPORT slack"
report_worst_slack
puts "KN-REPORT paths"
report_checks -path_count 5
puts "KN-REPORT cells"
report_cell_usage
puts "KN-REPORT end"
