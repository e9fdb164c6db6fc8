`verilator_config
// idl_pkg holds the project-wide widths and encodings; every unit uses only a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/idl_pkg.sv"
// idl_auth_pkg holds the frame 11 map and the message constants; each user takes a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/auth/idl_auth_pkg.sv"
// idl_tport_pkg holds the trace port's register map and constants; the replicator, the
// frame and the port domain each use a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/tport/idl_tport_pkg.sv"
// idl_ts_link_pkg holds the link's constants; each link unit uses only a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/ts/idl_ts_link_pkg.sv"
