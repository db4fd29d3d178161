# Constant tables are indexed lookups that synthesis would turn into read-only memories
# and then refuse for their size. Mapping the lookups to multiplexers here keeps them in
# logic, so the memory size limit applies to writable arrays only.
bmuxmap

# CUT MODULES
# A piece laid out without some of its sub-modules names them in SFEC_CUT, by module or by
# instance in the top. Those instances are removed here and every pin of them becomes a
# port of the top, so that the netlist holds no cell without a library view. The modules
# are elaborated rather than black-boxed, because slang takes no black box with interface
# ports. The clock and reset pins are dropped rather than turned into outputs, so that no
# clock net leaves the piece.
if { [env_var_exists_and_non_empty SFEC_CUT] } {
  set top $::env(DESIGN_NAME)
  foreach name $::env(SFEC_CUT) {
    select -none
    select -set cut $top/t:$name $top/t:$name\$* $top/c:$name
    set cells [tee -q -s result.string select -list @cut]
    if { [llength $cells] == 0 } {
      error "no instance of $name in $top"
    }
    expose -evert @cut
    foreach cell $cells {
      set instance [lindex [split $cell /] end]
      delete -port $top/w:$instance.clk $top/w:$instance.rst_n
    }
  }
  select -clear
}
