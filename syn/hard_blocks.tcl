# Run by synthesis after the sources are read (SYNTH_CANONICALIZE_TCL in config.mk).

# a hard block of its own takes its cell name here, and the rest of the flow runs under that name
if {[info exists ::env(BLOCK_CELL)] && $::env(BLOCK_CELL) ne ""} {
  yosys rename $::env(DESIGN_NAME) $::env(BLOCK_CELL)
  hierarchy -top $::env(BLOCK_CELL)
}

# The two CORDIC pipelines are one module with different parameters, so each instance of a module
# with hard blocks is given the cell of the block whose parameters it has. Each entry of
# HARD_BLOCK_MAP is the cell, the module and the parameters of the block's own layout. The cell
# keeps no parameters, because it is a macro of the layout.
if {[info exists ::env(HARD_BLOCK_MAP)] && $::env(HARD_BLOCK_MAP) ne ""} {
  foreach block $::env(HARD_BLOCK_MAP) {
    lassign $block cell module params
    set cells [list t:$module]
    dict for {key value} $params {
      lappend cells r:$key>=$value %i r:$key<=$value %i
    }
    select -set block_cells {*}$cells
    set names {}
    foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+)} \
      [tee -q -s result.string dump @block_cells]] {
      lappend names $name
    }
    foreach name [lsort -unique $names] {
      setparam -unset $name @block_cells
    }
    chtype -set $cell @block_cells
  }

  # an instance that no block matches would be left as an empty box
  foreach block $::env(HARD_BLOCK_MAP) {
    set left [tee -q -s result.string select -list t:[lindex $block 1]]
    if {$left ne ""} {
      error "no hard block has the parameters of [join $left {, }]"
    }
  }
}
