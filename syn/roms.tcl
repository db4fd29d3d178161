# Constant tables are indexed lookups that synthesis would turn into read-only memories
# and then refuse for their size. Mapping the lookups to multiplexers here keeps them in
# logic, so the memory size limit applies to writable arrays only.
bmuxmap

# CUT MODULES
# A piece laid out without some of its sub-modules names them in SYNTH_BLACKBOXES. Their
# instances are removed here and every pin of them becomes a port of the top, so that the
# netlist holds no cell without a library view.
if { [env_var_exists_and_non_empty SYNTH_BLACKBOXES] } {
  foreach module $::env(SYNTH_BLACKBOXES) {
    select -none
    select -set cut $::env(DESIGN_NAME)/t:$module
    if { [llength [tee -q -s result.string select -list @cut]] == 0 } {
      error "no instance of $module in $::env(DESIGN_NAME)"
    }
    expose -evert @cut
  }
  select -clear
}
