# ARGUMENTS
lassign $argv filelist outdir
set defines [lrange $argv 2 end]

set top hn_top
set unit_modules {hn_regs hn_rst hn_qctx hn_arb hn_fetch hn_trk hn_qm hn_prp hn_dma hn_buf
                  hn_mport hn_cmb hn_cpl hn_intr hn_beif hn_pi}

# The claim and dispatch stages of hn_fetch are kept as modules of their own, so
# the equivalence check can prove each apart and the rest of the unit with both as
# black boxes. The unit as a whole gave the checker no answer.
set split_modules {hn_fetch_claim hn_fetch_disp}

file mkdir $outdir

# FILE LISTS
proc read_filelist {path sources_var incdirs_var} {
  upvar $sources_var sources $incdirs_var incdirs
  set dir [file dirname $path]
  set fh [open $path]
  set text [read $fh]
  close $fh
  foreach line [split $text \n] {
    regsub {//.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      if {$word eq "-F" || $word eq "-f"} {
        incr i
        read_filelist [file join $dir [lindex $words $i]] sources incdirs
      } elseif {[string match +incdir+* $word]} {
        foreach inc [lrange [split $word +] 2 end] {
          if {$inc ne ""} { lappend incdirs [file join $dir $inc] }
        }
      } elseif {[string match +define+* $word]} {
        foreach def [lrange [split $word +] 2 end] {
          if {$def ne ""} { lappend ::defines $def }
        }
      } else {
        lappend sources [file join $dir $word]
      }
    }
  }
}

set sources {}
set incdirs {}
read_filelist $filelist sources incdirs

# LIBRARIES
# Taken from the OpenROAD flow's variables, which syn/synth.mk sets. LIB_FILES ends
# with the Liberty files of the memory macros, because the first file read sets the
# units.
read_liberty {*}$env(LIB_FILES)
if {[info exists env(DONT_USE_CELLS)]} {
  set_dont_use -quiet $env(DONT_USE_CELLS)
}
read_lef $env(TECH_LEF) {*}$env(SC_LEF)
if {[info exists env(ADDITIONAL_LEFS)]} {
  read_lef {*}$env(ADDITIONAL_LEFS)
}
if {[info exists env(LAYER_PARASITICS_FILE)]} {
  flow_source $env(LAYER_PARASITICS_FILE)
}

# DESIGN
# The RAM wrappers instantiate the memory macros by their cell names, so they link
# to the Liberty cells read above.
set rtl_options [list -top $top -ignore_assertions]
foreach inc $incdirs { lappend rtl_options -include $inc }
foreach def $defines { lappend rtl_options -define $def }
read_rtl {*}$rtl_options {*}$sources

# The boot build has no CMB and no PI engine.
if {"HN_ENTERPRISE" ni $defines} {
  set unit_modules [lsearch -all -inline -not -regexp $unit_modules {^(hn_cmb|hn_pi)$}]
}
set_keep_hierarchy -in_place {*}$unit_modules {*}$split_modules
set_reset_inputs rst_ni
set_design_rules -same_polarity
set_thread_count [expr {[info exists env(NUM_CORES)] ? $env(NUM_CORES) : 4}]

read_sdc $env(SDC_FILE)

# SYNTHESIS
synthesize -effort medium

# RESULTS
# The netlist is flat, with the unit in each name, so the timing run can read it
# as written.
write_netlist -flat -paths $outdir/$top.v

# The same netlist with the units as modules, for the equivalence checks of
# each unit against its RTL
write_netlist $outdir/${top}_units.v
report_results > $outdir/results.txt
report_cell_usage > $outdir/cells.txt
report_estimate -path_count 4 > $outdir/estimate.txt
