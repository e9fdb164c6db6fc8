`verilator_config
// idl_pkg holds the project-wide widths and encodings; every unit uses only a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/idl_pkg.sv"
// idl_ts_link_pkg holds the link's constants; each link unit uses only a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/ts/idl_ts_link_pkg.sv"
