# idl_auth: proof of the lock machine (doc/auth.rst) with the SipHash datapath abstracted
# (idl_siphash_abs.sv replaces rtl/auth/idl_siphash.sv: the page's schedule, a free tag per
# computation). One unbounded abc pdr task per property group of idl_auth_lock_fv.sv (level,
# accept, nonce, rng); the covers show that an unlock at each level, a failure, a relock
# during a computation and a repeated random value are reached.
[tasks]
prove_level
prove_accept
prove_nonce
prove_rng
cover

[options]
prove_level: mode prove
prove_accept: mode prove
prove_nonce: mode prove
prove_rng: mode prove
cover: mode cover
cover: depth 48

[engines]
prove_level: abc pdr
prove_accept: abc pdr
prove_nonce: abc pdr
prove_rng: abc pdr
cover: smtbmc yices

[script]
prove_level: read_slang -D P_LEVEL idl_pkg.sv idl_reg_if.sv idl_auth_pkg.sv idl_siphash_abs.sv idl_auth_regs.sv idl_auth.sv idl_auth_lock_fv.sv --top idl_auth_lock_fv
prove_accept: read_slang -D P_ACCEPT idl_pkg.sv idl_reg_if.sv idl_auth_pkg.sv idl_siphash_abs.sv idl_auth_regs.sv idl_auth.sv idl_auth_lock_fv.sv --top idl_auth_lock_fv
prove_nonce: read_slang -D P_NONCE idl_pkg.sv idl_reg_if.sv idl_auth_pkg.sv idl_siphash_abs.sv idl_auth_regs.sv idl_auth.sv idl_auth_lock_fv.sv --top idl_auth_lock_fv
prove_rng: read_slang -D P_RNG idl_pkg.sv idl_reg_if.sv idl_auth_pkg.sv idl_siphash_abs.sv idl_auth_regs.sv idl_auth.sv idl_auth_lock_fv.sv --top idl_auth_lock_fv
cover: read_slang idl_pkg.sv idl_reg_if.sv idl_auth_pkg.sv idl_siphash_abs.sv idl_auth_regs.sv idl_auth.sv idl_auth_lock_fv.sv --top idl_auth_lock_fv
prep -top idl_auth_lock_fv

[files]
../../../rtl/pkg/idl_pkg.sv
../../../rtl/if/idl_reg_if.sv
../../../rtl/auth/idl_auth_pkg.sv
idl_siphash_abs.sv
../../../rtl/auth/idl_auth_regs.sv
../../../rtl/auth/idl_auth.sv
idl_auth_lock_fv.sv
