# Hierarchical synthesis on ASAP7

yosys -import

set top $::env(SYNTH_TOP)
set filelist $::env(SYNTH_FILELIST)
set out $::env(SYNTH_DIR)
set platform $::env(FLOW_HOME)/platforms/asap7
set script_dir [file dirname [info script]]

# Unpack the slow-corner RVT libraries
file mkdir $out/lib
set libs {}
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  set target $out/lib/[string map {.gz ""} $name]
  if {![file exists $target]} {
    puts "synth: unpacking $name"
    exec gzip -dcf $platform/lib/NLDM/$name > $target.part
    file rename -force $target.part $target
  }
  lappend libs $target
}
set seq_lib [lindex $libs end]
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}

# Same cells left out as in the layout flow, with the xp drive strengths only under
# PNR_XP_CELLS=1
set patterns {*x1p*_ASAP7*}
if {![info exists ::env(PNR_XP_CELLS)] || $::env(PNR_XP_CELLS) ne "1"} {
  lappend patterns *xp*_ASAP7*
}
lappend patterns SDF* ICG*
set dont_use {}
foreach pattern $patterns {
  lappend dont_use -dont_use $pattern
}

# Read the top-level parameters of a reduced build, one NAME=VALUE a line
set overrides {}
if {[info exists ::env(SYNTH_PARAMS)] && $::env(SYNTH_PARAMS) ne ""} {
  set handle [open $::env(SYNTH_PARAMS)]
  set lines [split [read $handle] "\n"]
  close $handle
  foreach line $lines {
    if {[regexp {^\s*(#|//|$)} $line]} {
      continue
    }
    if {![regexp {^\s*([A-Za-z_][A-Za-z0-9_]*)\s*=\s*([^\s"]+)\s*$} $line -> name value]} {
      error "synth: cannot parse $::env(SYNTH_PARAMS) line: $line"
    }
    lappend overrides -G $name=$value
  }
  puts "synth: [expr {[llength $overrides] / 2}] parameters from $::env(SYNTH_PARAMS)"
}

# Read the design with one module per instance
puts "synth: reading $filelist"
foreach lib $libs {
  read_liberty -lib $lib
}
read_slang --std 1364-2005 --top $top -f $filelist {*}$overrides --keep-hierarchy \
  --blackboxed-module wm_clk_gate
hierarchy -check -top $top

# Map the clock gate wrapper to the integrated clock gate cell
techmap -map $script_dir/clock_gate_map.v
hierarchy -check -top $top

# Generic synthesis, with constants and unused ports optimized across instances
puts "synth: generic synthesis"
synth -top $top -noabc -hieropt
opt_clean -purge

# Name flops after their registers, which the constraints select by name
yosys rename -wire t:$*dff* t:$*DFF*

# Map latches, flops and logic
puts "synth: mapping to ASAP7 cells"
techmap -map $platform/yoSys/cells_latch_R.v
# DFFHQx4 is the only non-inverting flop, and DFFHQNx1 with an inverter is smaller
dfflibmap -liberty $seq_lib {*}$dont_use -dont_use DFFHQx4* -dont_use DFFLQx4*
opt_clean
abc -D 2222 {*}$liberty_args {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
check -assert -mapped

# Area and netlist
puts "synth: writing area report and netlist"
tee -q -o $out/stat.json stat -json {*}$liberty_args -top $top
tee -q -o $out/stat.txt stat {*}$liberty_args -top $top
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
puts "synth: done"
