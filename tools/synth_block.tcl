# Synthesis of one block with gatesyn at the slow corner.
# Settings come from the environment (tools/synth.mk sets them):
#   SYNTH_TOP      top module of the block
#   SYNTH_LIST     file list, paths from the repository root
#   SYNTH_SDC      constraints
#   SYNTH_OUT      folder for the netlist and reports
#   SYNTH_LIBS     cell libraries of the slow corner
#   SYNTH_MODELS   timing models of blocks built before (read last)
#   SYNTH_BOXES    modules left as boxes without a model
#   SYNTH_KEEP     modules kept whole
#   SYNTH_DONT_USE cells that synthesis may not choose
#   SYNTH_THREADS  threads

proc setting {name {default ""}} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return $default
}

# File lists: one word a line, // comments, +incdir+ and nested -f
proc read_list {path sources includes} {
  upvar $sources files
  upvar $includes folders
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set nested ""
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    foreach word $line {
      if {$nested ne ""} {
        read_list $word files folders
        set nested ""
      } elseif {$word eq "-f"} {
        set nested $word
      } elseif {[string match "+incdir+*" $word]} {
        foreach folder [split [string range $word 8 end] "+"] {
          if {$folder ne "" && [lsearch -exact $folders $folder] < 0} {
            lappend folders $folder
          }
        }
      } else {
        lappend files $word
      }
    }
  }
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
file mkdir $out

# Libraries, cells first and block models last
foreach library [concat [setting SYNTH_LIBS] [setting SYNTH_MODELS]] {
  read_liberty $library
}
set_dont_use [setting SYNTH_DONT_USE]
set_thread_count [setting SYNTH_THREADS 2]

# Sources
set files [list]
set folders [list]
read_list [setting SYNTH_LIST] files folders
set options [list -top $top -ignore_assertions]
foreach folder $folders {
  lappend options -include $folder
}
foreach box [setting SYNTH_BOXES] {
  lappend options -blackbox $box
}
read_rtl {*}$options {*}$files

set keep [setting SYNTH_KEEP]
if {$keep ne ""} {
  set_keep_hierarchy {*}$keep
}

# Registers hold the value of the source, so equivalence checks can pair them
set_design_rules -same_polarity
set_reset_inputs rst_ni

# Blocks meet each other without port buffers, so every block drives and
# loads its own ports
set_layout_estimate -no_port_buffers

read_sdc [setting SYNTH_SDC]
synthesize

# Reports
report_results > $out/synth.rpt
report_cell_usage > $out/cells.rpt
report_checks -path_count 10 > $out/paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt
write_netlist $out/$top.boxes.v

# The timer reads no parameters on instances of boxes. Every box is built at
# its default parameters, which are the ones its instances give, so they are
# left out.
set channel [open $out/$top.boxes.v r]
set netlist [read $channel]
close $channel
foreach box [setting SYNTH_BOXES] {
  regsub -all "\n(\\s*)$box #\\(\[^\n\]*?\\)\\) " $netlist "\n\\1$box " netlist
}
set channel [open $out/$top.v w]
puts -nonewline $channel $netlist
close $channel
file delete $out/$top.boxes.v
