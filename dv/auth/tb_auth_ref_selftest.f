// Self-test of the SipHash-2-4 reference of the debug unlock (no RTL).
dv/model/siphash_ref_pkg.sv
dv/auth/tb_auth_ref_selftest.sv
