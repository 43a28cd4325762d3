# Uppsala-DTE synthesis to ASAP7 cells
yosys -import

set top $::env(TOP)
set out $::env(OUT)
set libs $::env(WC_LIBS)
set macro_libs $::env(MACRO_LIBS)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read cells and macros as black boxes
proc read_cells {libs} {
  foreach lib $libs {
    read_liberty -lib $lib
  }
}

# Turn every instance of a child module into one black box of the child's own
# name, whose netlist is synthesized on its own and linked in repair and timing
proc keep_children {} {
  tee -q -o $::env(OUT)/modules.txt ls
  set file [open $::env(OUT)/modules.txt]
  set modules [lmap line [split [read $file] "\n"] {string trim $line}]
  close $file
  foreach child $::env(CHILDREN) {
    set variants [lsearch -all -inline -glob $modules "$child\$*"]
    if {[llength $variants] == 0} {
      error "synth: no instance of $child under $::env(TOP)"
    }
    puts "synth: keeping [llength $variants] instances of $child as one black box"
    blackbox "$child\$*"
    yosys rename [lindex $variants 0] $child
    foreach variant $variants {
      chtype -map $variant $child
    }
  }
}

# Read the design, keeping the hierarchy where child modules are linked later
proc read_design {top args} {
  if {$::env(CHILDREN) ne ""} {
    lappend args --best-effort-hierarchy
  }
  read_slang -D SYNTHESIS -D UD_RAM_MACROS {*}$::env(DEFINES) --ignore-assertions \
    {*}[lsort -unique $args] -f $::env(RTL_F) --top $top
  if {$::env(CHILDREN) ne ""} {
    keep_children
  }
  setattr -unset init
  hierarchy -check -top $top
}

# Count generic gates per submodule on a copy that keeps the hierarchy
read_cells [concat $libs $macro_libs]
read_design $top --best-effort-hierarchy
synth -top $top -noabc -run :check
tee -o $out/submodules.txt stat -top $top
design -reset

# Read the flat design again
read_cells [concat $libs $macro_libs]
read_design $top

# Run coarse synthesis and list the memories left to flops
synth -top $top -flatten -noabc -run :fine \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
tee -o $out/memories.txt select -list t:\$mem_v2

# Map to gates
synth -top $top -flatten -noabc -run fine:check
opt -purge

# Map flops
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
dfflibmap {*}$liberty_args {*}$dont_use_args
opt_clean

# Name flops after their outputs, so that timing reports show registers
yosys rename -wire -suffix _reg t:*DFF*

# Map logic against the slow corner, with a lighter ABC script on request
set abc_script {}
if {[info exists ::env(ABC_FAST)] && $::env(ABC_FAST)} {
  set abc_script [list -script "+strash;dch;map -D 2560;topo;buffer -c;stime -c"]
}
abc -D 2560 -constr $::env(SYN_DIR)/abc.constr {*}$abc_script {*}$liberty_args {*}$dont_use_args
opt_clean -purge

# Tie constants and buffer feedthroughs
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
opt_clean -purge

# Report and write
tee -o $out/check.txt check
set stat_libs {}
foreach lib [concat $libs $macro_libs] {
  lappend stat_libs -liberty $lib
}
tee -o $out/stat.txt stat {*}$stat_libs
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
