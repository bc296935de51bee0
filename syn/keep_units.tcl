# =============================================================================
# keep_units.tcl
# Keeps every unit of the top as its own module
# =============================================================================

# The slang front end names each instance's module <module>$<top>.<instance>,
# so a unit of the top has exactly one dot after the top's name.
set top $::env(DESIGN_NAME)
set modules [tee -q -s result.string select -list-mod *]

foreach module [split [string trim $modules] "\n"] {
  set module [string trim $module]
  if { [regexp "^\[A-Za-z0-9_\]+\\\$[string map {. \\.} $top]\\.u_\[A-Za-z0-9_\]+\$" $module] } {
    puts "keep unit $module"
    setattr -mod -set keep_hierarchy 1 $module
  }
}
