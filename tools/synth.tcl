lassign $argv top file_list sdc out_dir threads
set libs [lrange $argv 5 end]
file mkdir $out_dir

# SOURCES
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle

# LIBRARIES AND DESIGN
# The first library sets the units, so cell libraries come before macros.
foreach lib $libs {
  read_liberty $lib
}
set_thread_count $threads

# Registers keep the polarity of the source, so that the netlist can be
# proved against the RTL register by register.
set_design_rules -same_polarity

read_rtl -top $top -ignore_assertions {*}$sources
read_sdc $sdc

# BUILD
synthesize -stages $out_dir/stages

# NETLIST AND REPORTS
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks > $out_dir/worst_path.txt
report_memories > $out_dir/memories.txt
write_reference -findings $out_dir/ref.findings $out_dir/ref.v
