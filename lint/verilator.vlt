`verilator_config
// idl_pkg holds the project-wide widths and encodings; every unit uses only a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/idl_pkg.sv"
// idl_tport_pkg holds the trace port's register map and constants; the replicator, the
// frame and the port domain each use a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/tport/idl_tport_pkg.sv"
