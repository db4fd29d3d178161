# Constant tables are indexed lookups that synthesis would turn into read-only memories
# and then refuse for their size. Mapping the lookups to multiplexers here keeps them in
# logic, so the memory size limit applies to writable arrays only.
bmuxmap
