# Synthesis of one build for ASAP7 at the slow corner, with timing reports per unit.
# Words: FILE_LIST OUT_DIR THREADS [TOP SDC [STAGES_DIR [PARAMETERS [PARTS]]]], by default the
# whole block under syn/chr_rbe.sdc. STAGES_DIR receives the inner stages that guide eqcheck,
# PARAMETERS (NAME=VALUE, parted by spaces) set parameters of the top, and PARTS names modules
# that stay modules of their own with the ports of the RTL, so that eqcheck can take them apart.
lassign $argv file_list out_dir threads top sdc stages_dir parameters parts
if {$top eq ""} { set top chr_rbe }
if {$sdc eq ""} { set sdc syn/chr_rbe.sdc }
file mkdir $out_dir

set platform $::env(FLOW_HOME)/platforms/asap7
# The multi-bit flops (*_FAKE.lib) have no LEF in the platform's default set, so the router
# could not place them.
set libs [lsearch -all -inline -not [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] *FAKE*]
set macro_libs [glob -nocomplain $platform/lib/NLDM/fakeram7_*.lib $platform/lib/NLDM/fakeregfile_*.lib \
                $platform/lib/fakeram7_*.lib $platform/lib/fakeregfile_*.lib]

set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [concat $libs $macro_libs]

# File list words: +incdir+, +define+ and sources
set sources {}
set defines {CHR_USE_MACROS}
set includes {}
foreach word [split [string trim [read [open $file_list]]] "\n"] {
  set word [string trim $word]
  if {$word eq ""} continue
  if {[string match "+incdir+*" $word]} {
    lappend includes [string range $word 8 end]
  } elseif {[string match "+define+*" $word]} {
    lappend defines [string range $word 8 end]
  } else {
    lappend sources $word
  }
}
set read_args [list -top $top -ignore_assertions]
foreach include $includes { lappend read_args -include $include }
foreach define $defines { lappend read_args -define $define }
foreach parameter $parameters { lappend read_args -parameter $parameter }
read_rtl {*}$read_args {*}$sources

set_keep_hierarchy -min_size 2000
if {$parts ne ""} {
  set_keep_hierarchy -ports {*}$parts
}
set_design_rules -same_polarity
link_design $top
read_sdc $sdc
if {$stages_dir eq ""} {
  synthesize -effort medium
} else {
  synthesize -effort medium -stages $stages_dir
}

write_verilog $out_dir/$top.v
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_wns -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_delay max -group_path_count 20000 -format end > $out_dir/endpoints.rpt
report_checks -path_delay max -path_count 5 > $out_dir/paths.rpt
report_memories > $out_dir/memories.rpt
