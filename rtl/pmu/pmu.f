rtl/pmu/idl_pmu_pkg.sv
rtl/pmu/idl_pmu_ctr.sv
rtl/pmu/idl_pmu_hist.sv
rtl/pmu/idl_pmu_match.sv
rtl/pmu/idl_pmu_count.sv
rtl/pmu/idl_pmu_regs.sv
rtl/pmu/idl_pmu.sv
