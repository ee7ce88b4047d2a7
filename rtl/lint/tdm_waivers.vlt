`verilator_config

// Package constants that only some units read
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tdm_pkg.sv"

// Macro models keep the PDK's module names in one library file
lint_off -rule DECLFILENAME -file "*rtl/common/tdm_fakeram_models.sv"

// Names that clash with C++ words matter only to a Verilator model, which renames them itself
lint_off -rule SYMRSVDWORD
