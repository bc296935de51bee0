# =============================================================================
# keep_units.tcl
# Keeps the units of the top and the canceller paths
# =============================================================================

# The slang front end names each instance's module <module>$<top>.<path>, so a
# unit of the top has exactly one dot after the top's name. The FIR and update
# lanes of every canceller path are kept as well, which splits the canceller's
# area into its parts and gives ABC a few hundred thousand cells less at once.
set top [string map {. \\.} $::env(DESIGN_NAME)]
set unit "^\[A-Za-z0-9_\]+\\\$${top}\\.u_\[A-Za-z0-9_\]+\$"
set part "^\[A-Za-z0-9_\]+\\\$${top}\\.(\[^\$\]*\\.)?u_canceller\\.\[^\$\]*\\.u_(fir|lanes)\$"
set modules [tee -q -s result.string select -list-mod *]

foreach module [split [string trim $modules] "\n"] {
  set module [string trim $module]
  if { [regexp $unit $module] || [regexp $part $module] } {
    puts "keep unit $module"
    setattr -mod -set keep_hierarchy 1 $module
  }
}
