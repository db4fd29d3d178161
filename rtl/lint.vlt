`verilator_config

// The shared package defines every format and limit; each build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Field names such as abort are renamed in the generated C++ and mean nothing in the RTL.
lint_off -rule SYMRSVDWORD
