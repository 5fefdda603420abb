# Hook of the layout flow: the RAMs are fenced MACRO_FENCE_INSET um inside the core.
if {![info exists ::env(MACRO_FENCE_INSET)] || $::env(MACRO_FENCE_INSET) eq ""} {
  return
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set inset $::env(MACRO_FENCE_INSET)
set ::env(RTLMP_FENCE_LX) [expr {double([$core xMin]) / $dbu + $inset}]
set ::env(RTLMP_FENCE_LY) [expr {double([$core yMin]) / $dbu + $inset}]
set ::env(RTLMP_FENCE_UX) [expr {double([$core xMax]) / $dbu - $inset}]
set ::env(RTLMP_FENCE_UY) [expr {double([$core yMax]) / $dbu - $inset}]
puts "macro fence: $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY) $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY)"
