rtl/tap/idl_axi_tracker_pkg.sv
rtl/tap/idl_axi_capture.sv
rtl/tap/idl_axi_tracker_age.sv
rtl/tap/idl_axi_tracker_ut.sv
rtl/tap/idl_axi_tracker_pre.sv
rtl/tap/idl_axi_tracker_rd.sv
rtl/tap/idl_axi_tracker_wr.sv
rtl/tap/idl_axi_tracker.sv
