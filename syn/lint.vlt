`verilator_config
// abort is also a C++ library name, which Verilator mangles on its own
lint_off -rule SYMRSVDWORD -file "*/qh_beat_if.sv" -match "*abort*"
// a solve job travels whole between the solver units, and each stage reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*/qh_subspace_if.sv" -match "*job*"
