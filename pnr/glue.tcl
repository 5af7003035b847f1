# The submodules of the unit are read as black boxes and laid out as blocks of their own. Their
# instances are removed here and the nets that reached them become ports, so that this block
# holds exactly the cells outside them.
set top $::env(DESIGN_NAME)
flatten
set parts {}
foreach part $::env(LH_GLUE_PARTS) {
  lappend parts $top/t:$part
}
expose -evert -sep __ {*}$parts

# PASS-THROUGH PORTS
# A port on a net that reaches no cell of this block is a wire between two other blocks, or
# between a block and the unit's port, and would time as a path through this block. Internal
# wires are renamed private first so that every cell pin is seen on the port it drives.
yosys rename -hide $top/w:* $top/x:* %d
opt_clean -purge
select -set used $top/x:* $top/c:* %x %i
delete -port $top/x:* @used %d
opt_clean -purge

# PORT NAMES
# Instance paths such as u_pipe.g_pair[4].u_pair become plain identifiers.
yosys cd $top
foreach port [split [string trim [tee -q -s result.string select -list x:*]] "\n"] {
  set name [string range $port [expr {[string first / $port] + 1}] end]
  set plain [string trim [regsub -all {[^A-Za-z0-9_]+} $name _] _]
  if {$plain ne $name} {
    yosys rename "\\$name" $plain
  }
}
yosys cd ..
