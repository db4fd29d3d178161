# Constant tables are indexed lookups that synthesis would turn into read-only memories
# and then refuse for their size. Mapping the lookups to multiplexers here keeps them in
# logic, so the memory size limit applies to writable arrays only.
bmuxmap

# CUT MODULES
# A piece laid out without some of its sub-modules names them in SYNTH_BLACKBOXES. Their
# instances are removed here and every pin of them becomes a port of the top, so that the
# netlist holds no cell without a library view. The clock and reset pins are dropped
# rather than turned into outputs, so that no clock net leaves the piece.
if { [env_var_exists_and_non_empty SYNTH_BLACKBOXES] } {
  set top $::env(DESIGN_NAME)
  foreach module $::env(SYNTH_BLACKBOXES) {
    select -none
    select -set cut $top/t:$module
    set cells [tee -q -s result.string select -list @cut]
    if { [llength $cells] == 0 } {
      error "no instance of $module in $top"
    }
    expose -evert @cut
    foreach cell $cells {
      set instance [lindex [split $cell /] end]
      delete -port $top/w:$instance.clk $top/w:$instance.rst_n
    }
  }
  select -clear
}
