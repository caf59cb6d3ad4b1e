# Cell and macro count

# Count cells and macros, leaving out fill and tap cells
proc bx_cell_count {} {
  set cells 0
  set macros 0
  foreach instance [[ord::get_db_block] getInsts] {
    set master [$instance getMaster]
    if {[$master isBlock]} {
      incr macros
    } elseif {![$master isFiller] && [$master getType] ni {CORE_WELLTAP ENDCAP}} {
      incr cells
    }
  }
  return [list $cells $macros]
}
