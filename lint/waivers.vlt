`verilator_config
// Both builds share the packages; a unit reads only the constants it needs
lint_off -rule UNUSEDPARAM -file "rtl/pkg/*"
